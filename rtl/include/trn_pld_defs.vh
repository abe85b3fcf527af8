// Payload definitions

// Burst length code of FRAME.PLD_BURST, pulses per coded bit = 2^code
localparam integer TRN_PLD_BURST_W = 3;
localparam integer TRN_PLD_BURST_MAX_CODE = 4;
localparam integer TRN_PLD_PULSE_SPACING = 16;
localparam integer TRN_PLD_GAP_SAMPLES = 1024;
localparam integer TRN_PLD_FINGER_HALF = 8;
localparam integer TRN_PLD_FINGER_LEAD = 2;
localparam integer TRN_PLD_TRK_PULSES = 8;

// Fingers and soft bits
localparam integer TRN_PLD_FINGERS = 8;
localparam integer TRN_PLD_FINGER_AW = 3;
localparam integer TRN_PLD_WEIGHT_W = 8;
localparam integer TRN_PLD_ENERGY_W = 19;
localparam integer TRN_PLD_ENERGY_BITS_W = 5;
localparam integer TRN_PLD_PROD_W = 17;
localparam integer TRN_PLD_COMB_W = 25;
localparam integer TRN_PLD_ERR_W = 27;
localparam integer TRN_PLD_SOFT_W = 4;
localparam integer TRN_PLD_SHIFT_W = 5;
localparam integer TRN_PLD_TRK_W = 32;
localparam integer TRN_PLD_TRK_BITS = 30;

// Payload position, large enough for 2 x 1046 coded bits of 16 pulses
localparam integer TRN_PLD_POS_W = 20;

// Convolutional code, K = 7, generators 133 and 171 octal
localparam integer TRN_PLD_K = 7;
localparam integer TRN_PLD_STATES = 64;
localparam integer TRN_PLD_STATE_W = 6;
localparam [6:0] TRN_PLD_GEN_A = 7'o133;
localparam [6:0] TRN_PLD_GEN_B = 7'o171;

// Survivor register file and traceback
localparam integer TRN_PLD_SURV_DEPTH = 128;
localparam integer TRN_PLD_SURV_AW = 7;
localparam integer TRN_PLD_TB_DEPTH = 48;
localparam integer TRN_PLD_TB_BLOCK = 16;
localparam integer TRN_PLD_TB_BLOCK_W = 4;
localparam integer TRN_PLD_TB_FIRST_STEP = 63;
localparam integer TRN_PLD_TB_ORDER = 64;
localparam integer TRN_PLD_TB_COUNT_W = 7;

// Viterbi path and branch metrics, modulo 2^TRN_PLD_METRIC_W
localparam integer TRN_PLD_METRIC_W = 10;
localparam integer TRN_PLD_METRIC_INIT = 256;
localparam integer TRN_PLD_BRANCH_W = 5;
localparam integer TRN_PLD_BRANCHES = 4;
localparam [3:0] TRN_PLD_SOFT_OFFSET = 4'b1000;

// Viterbi control states
localparam integer TRN_PLD_VIT_STATE_W = 2;
localparam [1:0] TRN_PLD_VIT_IDLE = 2'd0;
localparam [1:0] TRN_PLD_VIT_RUN = 2'd1;
localparam [1:0] TRN_PLD_VIT_FINAL = 2'd2;

// Steps, octets and buffer
localparam integer TRN_PLD_STEP_W = 11;
localparam integer TRN_PLD_STEPS_MIN = 30;
localparam integer TRN_PLD_TRK_AGAIN_STEP = 80;
localparam integer TRN_PLD_LEN_W = 8;
localparam integer TRN_PLD_OCTET_W = 8;
localparam integer TRN_PLD_BUF_WORDS = 32;
localparam integer TRN_PLD_BUF_AW = 5;
localparam integer TRN_PLD_TAIL_BITS = 6;
localparam integer TRN_PLD_HEAD_OCTETS = 3;

// CRC-16-CCITT
localparam integer TRN_PLD_CRC_W = 16;
localparam [15:0] TRN_PLD_CRC_POLY = 16'h1021;
localparam [15:0] TRN_PLD_CRC_INIT = 16'hFFFF;

// PLD_CFG fields
localparam integer TRN_PLD_CFG_TRK_EN_LSB = 0;
localparam integer TRN_PLD_CFG_TRK_EN_W = 1;
localparam integer TRN_PLD_CFG_SOFT_SHIFT_LSB = 4;
localparam integer TRN_PLD_CFG_SOFT_SHIFT_W = 4;
localparam [31:0] TRN_PLD_CFG_RESET = 32'h0000_0031;
localparam [31:0] TRN_PLD_CFG_MASK = 32'h0000_00F1;

// PLD_STATUS fields
localparam integer TRN_PLD_STATUS_W = 32;
localparam integer TRN_PLD_STATUS_LENGTH_LSB = 0;
localparam integer TRN_PLD_STATUS_LENGTH_VALID = 8;
localparam integer TRN_PLD_STATUS_DONE = 9;
localparam integer TRN_PLD_STATUS_LENGTH_ERROR = 10;
localparam integer TRN_PLD_STATUS_CRC_ERROR = 11;
localparam integer TRN_PLD_STATUS_SHIFT_LSB = 16;

// Position follower states
localparam integer TRN_PLD_POS_STATE_W = 3;
localparam [2:0] TRN_PLD_POS_IDLE = 3'd0;
localparam [2:0] TRN_PLD_POS_WAIT = 3'd1;
localparam [2:0] TRN_PLD_POS_LOAD = 3'd2;
localparam [2:0] TRN_PLD_POS_ARM = 3'd3;
localparam [2:0] TRN_PLD_POS_TRACK = 3'd4;
localparam [2:0] TRN_PLD_POS_RUN = 3'd5;

// Finger reader states
localparam integer TRN_PLD_WGT_STATE_W = 4;
localparam [3:0] TRN_PLD_WGT_IDLE = 4'd0;
localparam [3:0] TRN_PLD_WGT_READ0 = 4'd1;
localparam [3:0] TRN_PLD_WGT_READ1 = 4'd2;
localparam [3:0] TRN_PLD_WGT_SCAN = 4'd3;
localparam [3:0] TRN_PLD_WGT_SCALE = 4'd4;
localparam [3:0] TRN_PLD_WGT_SHIFT = 4'd5;
localparam [3:0] TRN_PLD_WGT_SUM = 4'd6;
localparam [3:0] TRN_PLD_WGT_FINAL = 4'd7;
localparam [3:0] TRN_PLD_WGT_READY = 4'd8;

// Octet assembler states
localparam integer TRN_PLD_BUF_STATE_W = 2;
localparam [1:0] TRN_PLD_BUF_IDLE = 2'd0;
localparam [1:0] TRN_PLD_BUF_RUN = 2'd1;
localparam [1:0] TRN_PLD_BUF_END = 2'd2;
