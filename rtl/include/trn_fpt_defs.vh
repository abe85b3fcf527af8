// First-path unit widths and states

// Magnitudes and sums
localparam integer TRN_FPT_MAG_W = 38;
localparam integer TRN_FPT_MAG_STEPS = 4;
localparam integer TRN_FPT_MAG_SCALE = 10;
localparam integer TRN_FPT_SUM_W = 48;
localparam integer TRN_FPT_LOG2_MAX = 10;
localparam integer TRN_FPT_THR_SHIFT = 4;
localparam integer TRN_FPT_FRAC_SHIFT = 8;

// Tap numbers, unwrapped positions are signed
localparam integer TRN_FPT_TAP_W = 10;
localparam integer TRN_FPT_LEN_W = 11;
localparam integer TRN_FPT_POS_W = 13;
localparam integer TRN_FPT_LEN_MIN = 8;
localparam integer TRN_FPT_LEN_MAX = 1024;

// Sequential multiplier and divider
localparam integer TRN_FPT_MUL_A_W = 8;
localparam integer TRN_FPT_MUL_B_W = 49;
localparam integer TRN_FPT_MUL_W = 57;
localparam integer TRN_FPT_NUM_W = 56;
localparam integer TRN_FPT_DEN_W = 49;
localparam integer TRN_FPT_QUO_W = 16;

// Interpolation
localparam integer TRN_FPT_FRAC_W = 7;
localparam integer TRN_FPT_FRAC_MAX = 32;
localparam integer TRN_FPT_FRAC_BITS = 6;

// Results
localparam integer TRN_FPT_FP_W = 16;
localparam integer TRN_FPT_PNR_W = 16;
localparam integer TRN_FPT_AMP_W = 16;
localparam integer TRN_FPT_SYM_W = 16;
localparam integer TRN_FPT_SLIP_W = 2;
localparam integer TRN_FPT_ANT_W = 16;
localparam integer TRN_FPT_DRIFT_W = 16;
localparam integer TRN_FPT_DSUM_W = 32;
localparam integer TRN_FPT_PHASE_W = 16;
localparam integer TRN_FPT_DPROD_W = 34;
localparam integer TRN_FPT_DV_W = 40;
localparam integer TRN_FPT_DRIFT_FRAC = 14;
localparam integer TRN_FPT_DRIFT_MAX = 32767;
localparam integer TRN_FPT_AMP_SHIFT = 10;

// STS run of the engine
localparam integer TRN_FPT_STS_BACK_MAX = 255;
localparam integer TRN_FPT_STS_OFFSET = 128;
localparam integer TRN_FPT_STS_LOG2 = 6;

// Path test of the STS run
localparam integer TRN_FPT_REF_FIRST = 4;
localparam integer TRN_FPT_REF_READS = 8;
localparam integer TRN_FPT_REF_STEP = 16;
localparam integer TRN_FPT_PATH_MULT_W = 8;
localparam integer TRN_FPT_PATH_SHIFT = 8;
localparam integer TRN_FPT_PATH_SPAN = 255;
localparam integer TRN_FPT_PATH_POS_W = 23;

// Engine states
localparam integer TRN_FPT_ST_W = 5;
localparam [4:0] TRN_FPT_ST_IDLE = 5'd0;
localparam [4:0] TRN_FPT_ST_WAIT = 5'd1;
localparam [4:0] TRN_FPT_ST_PEAK = 5'd2;
localparam [4:0] TRN_FPT_ST_WRAP = 5'd3;
localparam [4:0] TRN_FPT_ST_NOISE = 5'd4;
localparam [4:0] TRN_FPT_ST_NOISE_MUL = 5'd5;
localparam [4:0] TRN_FPT_ST_NOISE_THR = 5'd6;
localparam [4:0] TRN_FPT_ST_PEAK_MUL = 5'd7;
localparam [4:0] TRN_FPT_ST_PNR = 5'd8;
localparam [4:0] TRN_FPT_ST_EDGE = 5'd9;
localparam [4:0] TRN_FPT_ST_CURVE = 5'd10;
localparam [4:0] TRN_FPT_ST_SHAPE = 5'd11;
localparam [4:0] TRN_FPT_ST_FRAC = 5'd12;
localparam [4:0] TRN_FPT_ST_AMP = 5'd13;
localparam [4:0] TRN_FPT_ST_FETCH = 5'd14;
localparam [4:0] TRN_FPT_ST_STAMP = 5'd15;
localparam [4:0] TRN_FPT_ST_SUM = 5'd16;
localparam [4:0] TRN_FPT_ST_DRIFT_MUL = 5'd17;
localparam [4:0] TRN_FPT_ST_DRIFT_DIV = 5'd18;
localparam [4:0] TRN_FPT_ST_DRIFT_ADD = 5'd19;
localparam [4:0] TRN_FPT_ST_PATH = 5'd20;
localparam [4:0] TRN_FPT_ST_REF = 5'd21;

// Cross-check states past those of the sequence unit include file
localparam [2:0] TRN_CHK_LOCATE = 3'd6;
localparam [2:0] TRN_CHK_PATH = 3'd7;
