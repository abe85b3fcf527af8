+incdir+rtl/include
rtl/sts/trn_sts_sbox.v
rtl/sts/trn_sts_aes_key.v
rtl/sts/trn_sts_aes_round.v
rtl/sts/trn_sts_aes.v
rtl/sts/trn_sts_pol.v
rtl/sts/trn_sts_ctrl.v
rtl/sts/trn_sts_sign.v
rtl/sts/trn_sts_lane.v
rtl/sts/trn_sts_window.v
rtl/sts/trn_sts_trk.v
rtl/sts/trn_sts_drift.v
rtl/sts/trn_sts.v
