# Multiplier against its M009 mutant

[gold]
read_slang -f gold.f --top trn_fpt_mul
prep -flatten -top trn_fpt_mul

[gate]
read_slang -f gate.f --top trn_fpt_mul
prep -flatten -top trn_fpt_mul

# Keep the operand shifter and its control inside the product partition,
# because the shifted-in bits differ but never reach the top bit before the
# count runs out
[match trn_fpt_mul]
gold-nomatch a_r
gold-nomatch addend
gold-nomatch busy_r
gold-nomatch count_r

[strategy induction]
use sby
depth 24
engine smtbmc yices
