// Sequence unit definitions

// AES-128
localparam integer TRN_AES_ROUNDS = 10;
localparam integer TRN_AES_ROUND_W = 4;
localparam integer TRN_AES_WORD_W = 32;
localparam [7:0] TRN_AES_RCON_FIRST = 8'h01;
localparam [7:0] TRN_AES_POLY_LOW = 8'h1B;

// Pulses, blocks and window positions
localparam integer TRN_STS_PULSE_W = 13;
localparam integer TRN_STS_BLOCK_W = 6;
localparam integer TRN_STS_BIT_W = 7;
localparam integer TRN_STS_POS_W = 32;
localparam integer TRN_STS_TAP_AW = 8;
localparam integer TRN_STS_SMP_SUM_W = TRN_SMP_W + 1;
localparam integer TRN_STS_SHIFT_DEPTH = TRN_STS_COLS + 1;
localparam integer TRN_STS_CENTRE_COL = 8;
localparam integer TRN_STS_HALF = 128;
localparam integer TRN_STS_PULSE_SPACING = 16;
localparam integer TRN_STS_GAP_SAMPLES = 2 * TRN_GAP_CHIPS;
localparam integer TRN_STS_MID_LEAD = 2048;
localparam integer TRN_STS_ORIGIN_W = 12;
localparam integer TRN_STS_DRIFT_W = 16;
localparam integer TRN_STS_DSUM_W = 32;
localparam integer TRN_STS_DCOUNT_W = 16;

// Tracking sums and error vector
localparam integer TRN_STS_PART_W = 17;
localparam integer TRN_STS_RUN_W = 21;
localparam integer TRN_STS_PROD_W = TRN_STS_PART_W + TRN_STS_RUN_W;
localparam integer TRN_STS_ERR_W = 36;
localparam integer TRN_STS_TRK_W = 32;
localparam integer TRN_STS_TRK_KEEP = 30;

// Attempt states
localparam integer TRN_STS_STATE_W = 3;
localparam [2:0] TRN_STS_IDLE = 3'd0;
localparam [2:0] TRN_STS_WAIT = 3'd1;
localparam [2:0] TRN_STS_LOAD = 3'd2;
localparam [2:0] TRN_STS_ARM = 3'd3;
localparam [2:0] TRN_STS_RUN = 3'd4;
localparam [2:0] TRN_STS_DONE = 3'd5;

// STS first-path run and cross-check
localparam integer TRN_CHK_STATE_W = 3;
localparam [2:0] TRN_CHK_IDLE = 3'd0;
localparam [2:0] TRN_CHK_WAIT = 3'd1;
localparam [2:0] TRN_CHK_START = 3'd2;
localparam [2:0] TRN_CHK_RUN = 3'd3;
localparam [2:0] TRN_CHK_MEASURE = 3'd4;
localparam [2:0] TRN_CHK_DECIDE = 3'd5;
localparam integer TRN_CHK_AMP_SHIFT = 2;
localparam integer TRN_CHK_LIMIT_W = 16;
localparam integer TRN_CHK_RATIO_W = 32;
