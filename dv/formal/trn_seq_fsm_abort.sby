[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -I. trn_seq_fsm.v trn_seq_fsm_abort_formal.sv --top trn_seq_fsm
prep -top trn_seq_fsm

[files]
../../rtl/include/trn_defs.vh
../../rtl/include/trn_seq_defs.vh
../../rtl/include/trn_sts_defs.vh
../../rtl/include/trn_pld_defs.vh
../../rtl/seq/trn_seq_fsm.v
trn_seq_fsm_abort_formal.sv
