# AES core against its M032 mutant

# Map the S-box ROMs to logic, so that no partition holds them as free state
[gold]
read_slang -f gold.f --top trn_sts_aes
prep -flatten -top trn_sts_aes
memory_map
opt_clean

[gate]
read_slang -f gate.f --top trn_sts_aes
prep -flatten -top trn_sts_aes
memory_map
opt_clean

# Keep the round counter out of the match points, and pull the busy flag into
# every partition that reads the counter, because the two counters differ only
# while the core is idle and every start loads them
[match trn_sts_aes]
gold-nomatch round
gold-nomatch last_round
gold-nomatch u_round.round_last

[collect trn_sts_aes]
bind aes_busy
join *

[strategy pdr]
use sby
engine abc pdr
