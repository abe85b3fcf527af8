[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 4

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. trn_secded_enc.v trn_secded_dec.v trn_secded_formal.sv --top trn_secded_formal
prep -top trn_secded_formal

[files]
../../rtl/common/trn_common.vh
../../rtl/common/trn_secded_enc.v
../../rtl/common/trn_secded_dec.v
trn_secded_formal.sv
