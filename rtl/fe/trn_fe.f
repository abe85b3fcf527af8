+incdir+rtl/include
rtl/fe/trn_fe_dc_rail.v
rtl/fe/trn_fe_gain.v
rtl/fe/trn_fe_agc.v
rtl/fe/trn_fe_trk.v
rtl/fe/trn_fe_nco.v
rtl/fe/trn_fe_mid.v
rtl/fe/trn_fe_drift.v
rtl/fe/trn_fe_cordic.v
rtl/fe/trn_fe.v
