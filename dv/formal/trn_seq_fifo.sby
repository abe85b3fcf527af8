[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 110

[engines]
smtbmc yices

[script]
read_slang -I. trn_seq_fifo.v trn_seq_fifo_formal.sv --top trn_seq_fifo_formal
prep -top trn_seq_fifo_formal

[files]
../../rtl/include/trn_defs.vh
../../rtl/include/trn_seq_defs.vh
../../rtl/seq/trn_seq_fifo.v
trn_seq_fifo_formal.sv
