// First-path unit against its M010 mutant

// engine: abc dprove
// miter: outputs
// assert: (gold.state_r == TRN_FPT_ST_IDLE) || (gold.state_r == TRN_FPT_ST_WAIT) || (gold.slip_r == mutant.slip_r)
