[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
prove: read_slang -I. trn_seq_apb.v trn_seq_regs.v trn_seq_shadow.v trn_seq_fsm.v trn_seq_writer.v trn_seq_fifo.v trn_seq.v trn_seq_formal.sv --top trn_seq_formal
cover: read_slang -DTRN_COVER -I. trn_seq_apb.v trn_seq_regs.v trn_seq_shadow.v trn_seq_fsm.v trn_seq_writer.v trn_seq_fifo.v trn_seq.v trn_seq_formal.sv --top trn_seq_formal
prep -top trn_seq_formal

[files]
../../rtl/include/trn_defs.vh
../../rtl/include/trn_regs.vh
../../rtl/include/trn_seq_defs.vh
../../rtl/include/trn_sts_defs.vh
../../rtl/include/trn_pld_defs.vh
../../rtl/seq/trn_seq_apb.v
../../rtl/seq/trn_seq_regs.v
../../rtl/seq/trn_seq_shadow.v
../../rtl/seq/trn_seq_fsm.v
../../rtl/seq/trn_seq_writer.v
../../rtl/seq/trn_seq_fifo.v
../../rtl/seq/trn_seq.v
trn_seq_formal.sv
