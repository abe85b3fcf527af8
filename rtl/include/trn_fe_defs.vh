// Front-end unit definitions

// Pipeline latency, pins to fe_i
localparam integer TRN_FE_LAT = 12;

// DC removal
localparam integer TRN_FE_D_W = 11;
localparam integer TRN_FE_DC_W = 19;
localparam integer TRN_FE_DC_OUT_SHIFT = 8;
localparam integer TRN_FE_CS_W = 41;
localparam integer TRN_FE_DC_SHIFT_MIN = 4;
localparam integer TRN_FE_DC_SHIFT_MAX = 11;

// Digital gain
localparam integer TRN_FE_PROD_W = 19;
localparam integer TRN_FE_OUT_MAX = 127;

// AGC windows
localparam integer TRN_FE_WIN_MIN = 8;
localparam integer TRN_FE_WIN_MAX = 12;
localparam integer TRN_FE_MAG_W = 7;
localparam integer TRN_FE_SUM_W = 19;
localparam integer TRN_FE_HC_W = 14;
localparam [4:0] TRN_FE_GAIN_MAX = 5'd31;

// Rotation CORDIC
localparam integer TRN_FE_ROT_W = 16;
localparam integer TRN_FE_ROT_FRAC = 6;
localparam integer TRN_FE_ROT_ITER = 12;
localparam integer TRN_FE_ROT_GAIN = 622;
localparam integer TRN_FE_ROT_GAIN_W = 10;
localparam integer TRN_FE_ROT_PROD_W = 27;

// Tracking loop
localparam integer TRN_FE_VEC_W = 34;
localparam integer TRN_FE_VEC_ITER = 15;
localparam integer TRN_FE_TRK_CNT_W = 5;
localparam integer TRN_FE_TRK_DEPTH = 4;
localparam integer TRN_FE_CORR_W = 17;
localparam integer TRN_FE_GEAR_W = 5;

// Drift accumulator
localparam integer TRN_FE_DRIFT_W = 42;
localparam integer TRN_FE_RATE_LIMIT_LOG2 = 37;
localparam integer TRN_FE_FRAC_W = 16;

// Middle-pulse capture: slip history in cycles, its net count and the request lead in samples
localparam integer TRN_FE_MID_HIST = 17;
localparam integer TRN_FE_MID_NET_W = 6;
localparam [31:0] TRN_FE_MID_LEAD = 32'd2048;
