rtl/acq/trn_acq.v
rtl/acq/trn_acq_setup.v
rtl/acq/trn_acq_setup_count.v
rtl/acq/trn_acq_mf.v
rtl/acq/trn_acq_line.v
rtl/acq/trn_acq_mf_rail.v
rtl/acq/trn_acq_quarter.v
rtl/acq/trn_acq_csa_tree.v
rtl/acq/trn_acq_csa.v
rtl/acq/trn_acq_detect.v
rtl/acq/trn_acq_thresh.v
rtl/acq/trn_acq_mul_iter.v
rtl/acq/trn_acq_thr_rom.v
rtl/acq/trn_acq_cfo.v
rtl/acq/trn_acq_cordic.v
rtl/acq/trn_acq_preamble_test.v
rtl/acq/trn_acq_atan_rom.v
