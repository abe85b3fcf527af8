// Payload definitions

// Burst length code of FRAME.PLD_BURST, pulses per coded bit = 2^code
localparam integer TRN_PLD_BURST_MAX_CODE = 4;
localparam integer TRN_PLD_PULSE_SPACING = 16;
localparam integer TRN_PLD_GAP_SAMPLES = 1024;

// Fingers and soft bits
localparam integer TRN_PLD_FINGERS = 8;
localparam integer TRN_PLD_FINGER_AW = 3;
localparam integer TRN_PLD_WEIGHT_W = 8;
localparam integer TRN_PLD_SOFT_W = 4;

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
localparam integer TRN_PLD_LEN_W = 8;
localparam integer TRN_PLD_BUF_WORDS = 32;
localparam integer TRN_PLD_BUF_AW = 5;
localparam integer TRN_PLD_TAIL_BITS = 6;

// CRC-16-CCITT
localparam [15:0] TRN_PLD_CRC_POLY = 16'h1021;
localparam [15:0] TRN_PLD_CRC_INIT = 16'hFFFF;
