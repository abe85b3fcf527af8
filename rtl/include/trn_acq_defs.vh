// Acquisition unit definitions

// Matched filter geometry
localparam integer ACQ_TAPS = 127;
localparam integer ACQ_LINE = 1008;
localparam integer ACQ_WINDOW = ACQ_LINE + TRN_LANES;
localparam integer ACQ_MUX_TAPS = 32;
localparam integer ACQ_BLOCK = 8;
localparam integer ACQ_QUARTERS = 4;

// Tap range of each quarter tree over every allowed code length
localparam integer ACQ_Q0_LO = 12;
localparam integer ACQ_Q0_HI = 126;
localparam integer ACQ_Q1_LO = 8;
localparam integer ACQ_Q1_HI = 94;
localparam integer ACQ_Q2_LO = 4;
localparam integer ACQ_Q2_HI = 62;
localparam integer ACQ_Q3_LO = 0;
localparam integer ACQ_Q3_HI = 30;
localparam integer ACQ_Q0_TAPS = ACQ_Q0_HI - ACQ_Q0_LO + 1;
localparam integer ACQ_Q1_TAPS = ACQ_Q1_HI - ACQ_Q1_LO + 1;
localparam integer ACQ_Q2_TAPS = ACQ_Q2_HI - ACQ_Q2_LO + 1;
localparam integer ACQ_Q3_TAPS = ACQ_Q3_HI - ACQ_Q3_LO + 1;

// Filter arithmetic
localparam integer ACQ_BSUM_W = 11;
localparam [19:0] ACQ_MAG_MAX = 20'hFFFFF;
localparam integer ACQ_MF_LAT = 6;
localparam integer ACQ_PULSE_W = TRN_MF_W + 2;

// Setup
localparam integer ACQ_REM_W = 7;
localparam integer ACQ_P_W = 11;
localparam integer ACQ_NEG_W = 7;

// Detection
localparam integer ACQ_PSUM_W = 38;
localparam integer ACQ_PASS_W = 6;
localparam integer ACQ_COUNT_W = 4;
localparam integer ACQ_MEAN_W = 32;
localparam integer ACQ_GAIN_W = 27;
localparam integer ACQ_THRV_W = 41;
localparam integer ACQ_MEAN_SHIFT = 24;
localparam [ACQ_MEAN_W-1:0] ACQ_MEAN_FLOOR = 32'd64;
localparam integer ACQ_THR_SHIFT = 18;
localparam integer ACQ_FACTOR_W = 16;
localparam integer ACQ_CLIP_SHIFT = 4;
localparam [5:0] ACQ_CLIP_FIRST = 6'd3;
localparam [31:0] ACQ_CLIP_OPEN = 32'h0100_0000;
localparam [15:0] ACQ_RATIO_ONE = 16'd16384;
localparam [31:0] ACQ_STEP_FIRST = 32'd3;
localparam [31:0] ACQ_PEAK_LAG = 32'd4;
localparam integer ACQ_RESTART_EXTRA = 5;

// Candidates
localparam integer TRN_ACQ_SPAN = 16;
localparam integer ACQ_STRONG_SHIFT = 2;
localparam [ACQ_P_W-1:0] ACQ_RESTART_ONE_PASS = 11'd256;

// Carrier estimate
localparam integer ACQ_ZQ_W = 32;
localparam integer ACQ_ZS_W = 34;
localparam integer ACQ_CORDIC_W = 36;
localparam integer ACQ_CORDIC_ITER = 15;
localparam integer ACQ_ITER_W = 4;
localparam integer ACQ_THETA_W = 19;
localparam integer ACQ_PROD_W = 37;
localparam integer ACQ_RESID_W = 21;
localparam integer ACQ_STEP_W = 4;
localparam integer ACQ_SYM_W = 4;

// Preamble test
localparam integer ACQ_ENERGY_W = 37;
localparam integer ACQ_XSUM_W = 38;
localparam integer ACQ_TEST_W = 47;
localparam integer ACQ_TEST_SHIFT = 9;
localparam [ACQ_ENERGY_W-1:0] ACQ_TEST_FLOOR = 37'd1024;

// Unit states
localparam integer ACQ_STATE_W = 3;
localparam [2:0] ACQ_ST_IDLE = 3'd0;
localparam [2:0] ACQ_ST_SETUP = 3'd1;
localparam [2:0] ACQ_ST_SEARCH = 3'd2;
localparam [2:0] ACQ_ST_CARRIER = 3'd3;
localparam [2:0] ACQ_ST_DONE = 3'd4;
