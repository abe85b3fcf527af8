// Trnava-UWB shared definitions

// Lanes and sample widths
localparam integer TRN_LANES = 3;
localparam integer TRN_ADC_W = 6;
localparam integer TRN_SMP_W = 8;
localparam integer TRN_INDEX_W = 32;
localparam integer TRN_TIME_W = 40;
localparam integer TRN_TIME_STEP = 192;
localparam integer TRN_TIME_PER_SAMPLE = 64;
localparam integer TRN_GAIN_W = 5;
localparam integer TRN_RATIO_W = 16;
localparam integer TRN_RATIO_FRAC = 14;

// Lane offset within a cycle, two's complement, -1 to 3
localparam integer TRN_LANE_OFFSET_W = 3;

// Frame format limits
localparam integer TRN_L_MIN = 16;
localparam integer TRN_L_MAX = 127;
localparam integer TRN_L_W = 7;
localparam integer TRN_P_MAX = 1024;
localparam integer TRN_POS_W = 10;
localparam integer TRN_SFD_MAX = 16;
localparam integer TRN_GAP_CHIPS = 512;
localparam integer TRN_STS_BLOCK = 128;
localparam integer TRN_STS_BLOCKS_MIN = 8;
localparam integer TRN_STS_BLOCKS_MAX = 32;
localparam integer TRN_PLD_MAX = 127;

// Ternary symbol encoding (code chips and SFD symbols)
localparam [1:0] TRN_TERN_ZERO = 2'b00;
localparam [1:0] TRN_TERN_PLUS = 2'b01;
localparam [1:0] TRN_TERN_MINUS = 2'b11;

// Carrier and phase
localparam integer TRN_PHASE_W = 24;
localparam integer TRN_FREQ_W = 24;
localparam integer TRN_ANGLE_W = 16;

// Matched filter and search sums
localparam integer TRN_MF_W = 16;
localparam integer TRN_QSUM_W = 16;
localparam integer TRN_MAG_W = 20;
localparam integer TRN_ESUM_W = 28;

// CIR words and RAM
localparam integer TRN_CIR_W = 28;
localparam integer TRN_CIR_DATA_W = 56;
localparam integer TRN_CIR_CODE_W = 63;
localparam integer TRN_RAM_W = 64;
localparam integer TRN_BANKS = 8;
localparam integer TRN_BANK_AW = 8;
localparam integer TRN_SET_AW = 7;
localparam integer TRN_RMW_LAT = 12;
localparam integer TRN_FPT_TAPS = 8;

// Fixed latencies seen at the pins, in cycles
localparam integer TRN_ARM_LAT = 8;
localparam integer TRN_AGC_LAT = 6;

// Distances between a decision and its effect, in samples
localparam integer TRN_EVENT_LEAD = 384;
localparam integer TRN_NCO_LEAD = 768;

// Preamble test of a candidate, ratio times the CORDIC gain in 1/256
localparam integer TRN_ACQ_PRE_RATIO = 274;

// Attempt outcome codes
localparam integer TRN_CODE_W = 4;
localparam [3:0] TRN_OK = 4'd0;
localparam [3:0] TRN_ERR_ACQ_TIMEOUT = 4'd1;
localparam [3:0] TRN_ERR_SFD_TIMEOUT = 4'd2;
localparam [3:0] TRN_ERR_FALSE_SFD = 4'd3;
localparam [3:0] TRN_ERR_RAM = 4'd4;
localparam [3:0] TRN_ERR_STS_QUALITY = 4'd5;
localparam [3:0] TRN_ERR_PATH_MISMATCH = 4'd6;
localparam [3:0] TRN_ERR_LENGTH = 4'd7;
localparam [3:0] TRN_ERR_CRC = 4'd8;
localparam [3:0] TRN_ERR_CIR_HELD = 4'd9;
localparam [3:0] TRN_ERR_ABORTED = 4'd10;
localparam [3:0] TRN_ERR_PRE_QUALITY = 4'd11;

// Sequencer states
localparam integer TRN_STATE_W = 4;
localparam [3:0] TRN_ST_IDLE = 4'd0;
localparam [3:0] TRN_ST_SEARCH = 4'd1;
localparam [3:0] TRN_ST_CFO = 4'd2;
localparam [3:0] TRN_ST_ACCUM = 4'd3;
localparam [3:0] TRN_ST_STS = 4'd4;
localparam [3:0] TRN_ST_PAYLOAD = 4'd5;
localparam [3:0] TRN_ST_REPORT = 4'd6;
localparam [3:0] TRN_ST_HOLD = 4'd7;

// Accumulator modes
localparam integer TRN_MODE_W = 2;
localparam [1:0] TRN_MODE_OFF = 2'd0;
localparam [1:0] TRN_MODE_SEARCH = 2'd1;
localparam [1:0] TRN_MODE_COHERENT = 2'd2;
localparam [1:0] TRN_MODE_FROZEN = 2'd3;

// Sequence unit
localparam integer TRN_AES_W = 128;
localparam integer TRN_STS_TAPS = 256;
localparam integer TRN_STS_ROWS = 16;
localparam integer TRN_STS_COLS = 16;
localparam integer TRN_STS_ACC_W = 20;
localparam integer TRN_STS_TAP_W = 2 * TRN_STS_ACC_W;
localparam integer TRN_STS_ROW_W = TRN_STS_COLS * TRN_STS_TAP_W;
localparam integer TRN_STS_ROW_AW = 4;

// Report
localparam integer TRN_REPORT_WORDS = 16;
localparam [7:0] TRN_REPORT_MAGIC = 8'hA5;
