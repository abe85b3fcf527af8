+incdir+rtl/include
rtl/pld/trn_pld_vit_acs.v
rtl/pld/trn_pld_vit_metric.v
rtl/pld/trn_pld_vit_best.v
rtl/pld/trn_pld_vit_trace.v
rtl/pld/trn_pld_vit.v
