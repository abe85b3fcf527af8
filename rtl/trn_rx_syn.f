+define+TRN_ASAP7
+incdir+rtl/include
-f rtl/common/trn_common.f
-f rtl/fe/trn_fe.f
-f rtl/acq/trn_acq.f
-f rtl/pac/trn_pac.f
-f rtl/sts/trn_sts.f
-f rtl/fpt/trn_fpt.f
-f rtl/pld/trn_pld.f
-f rtl/seq/trn_seq.f
rtl/trn_rx.v
