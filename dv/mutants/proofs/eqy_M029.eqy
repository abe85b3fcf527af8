# Metric divider against its M029 mutant

[gold]
read_slang -f gold.f --top trn_pac_div
prep -flatten -top trn_pac_div

[gate]
read_slang -f gate.f --top trn_pac_div
prep -flatten -top trn_pac_div

# Keep the quotient and the step control inside the ratio partition, because
# the first quotient bits differ and are shifted out before the ratio is formed
[match trn_pac_div]
gold-nomatch quotient
gold-nomatch value
gold-nomatch busy
gold-nomatch count

[collect trn_pac_div]
join *

[strategy pdr]
use sby
engine abc pdr
