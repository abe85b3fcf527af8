+incdir+rtl/include
rtl/pld/trn_pld_vit_acs.v
rtl/pld/trn_pld_vit_metric.v
rtl/pld/trn_pld_vit_best.v
rtl/pld/trn_pld_vit_trace.v
rtl/pld/trn_pld_vit.v
rtl/pld/trn_pld_soft_pos.v
rtl/pld/trn_pld_soft_weight.v
rtl/pld/trn_pld_soft_comb.v
rtl/pld/trn_pld_soft.v
rtl/pld/trn_pld_soft_trk.v
rtl/pld/trn_pld_crc.v
rtl/pld/trn_pld_buf.v
rtl/pld/trn_pld.v
