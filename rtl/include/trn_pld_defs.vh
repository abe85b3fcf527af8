// Payload definitions

// Burst length code of FRAME.PLD_BURST, pulses per coded bit = 2^code
localparam integer TRN_PLD_BURST_W = 3;
localparam integer TRN_PLD_BURST_MAX_CODE = 4;
localparam integer TRN_PLD_PULSE_SPACING = 16;
localparam integer TRN_PLD_GAP_SAMPLES = 1024;
localparam integer TRN_PLD_FINGER_HALF = 8;
localparam integer TRN_PLD_FINGER_LEAD = 2;
localparam integer TRN_PLD_TRK_PULSES = 4;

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

// Steps, octets and buffer
localparam integer TRN_PLD_STEP_W = 11;
localparam integer TRN_PLD_STEPS_MIN = 30;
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
