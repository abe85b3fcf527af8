[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 26

[engines]
smtbmc yices

[script]
read_slang -I. trn_pld_vit_trace.v trn_pld_vit_trace_formal.sv --top trn_pld_vit_trace_formal
prep -top trn_pld_vit_trace_formal

[files]
../../rtl/include/trn_pld_defs.vh
../../rtl/pld/trn_pld_vit_trace.v
trn_pld_vit_trace_formal.sv
