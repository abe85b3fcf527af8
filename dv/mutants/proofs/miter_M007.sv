// First-path unit against its M007 mutant

// engine: abc dprove
// miter: outputs
// assert: (gold.peak_clear_r == mutant.peak_clear_r) || ((gold.state_r == TRN_FPT_ST_IDLE) && !gold.u_sweep.u_peak.quad_valid_s1 && !gold.u_sweep.u_peak.peak_done && (gold.u_sweep.u_peak.peak_mag == 0) && (gold.u_sweep.u_peak.peak_tap == 0))
