+incdir+rtl/include
rtl/fpt/trn_fpt_reader.v
rtl/fpt/trn_fpt_mag.v
rtl/fpt/trn_fpt_peak.v
rtl/fpt/trn_fpt_noise.v
rtl/fpt/trn_fpt_edge.v
rtl/fpt/trn_fpt_sweep.v
rtl/fpt/trn_fpt_mul.v
rtl/fpt/trn_fpt_div.v
rtl/fpt/trn_fpt_ops.v
rtl/fpt/trn_fpt_result.v
rtl/fpt/trn_fpt_engine.v
rtl/fpt/trn_fpt_src.v
rtl/fpt/trn_fpt_check.v
rtl/fpt/trn_fpt.v
