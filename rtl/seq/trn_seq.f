+incdir+rtl/include
rtl/seq/trn_seq_apb.v
rtl/seq/trn_seq_regs.v
rtl/seq/trn_seq_shadow.v
rtl/seq/trn_seq_fsm.v
rtl/seq/trn_seq_writer.v
rtl/seq/trn_seq_fifo.v
rtl/seq/trn_seq.v
