[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 72

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -I. trn_seq_writer.v trn_seq_fifo.v trn_seq_writer_formal.sv --top trn_seq_writer_formal
prep -top trn_seq_writer_formal

[files]
../../rtl/include/trn_defs.vh
../../rtl/include/trn_seq_defs.vh
../../rtl/include/trn_pld_defs.vh
../../rtl/seq/trn_seq_writer.v
../../rtl/seq/trn_seq_fifo.v
trn_seq_writer_formal.sv
