// Trnava-UWB register map

localparam integer TRN_APB_AW = 14;
localparam integer TRN_APB_DW = 32;

// Register byte addresses
localparam [13:0] TRN_REG_ID = 14'h000;
localparam [13:0] TRN_REG_CTRL = 14'h004;
localparam [13:0] TRN_REG_STATUS = 14'h008;
localparam [13:0] TRN_REG_IRQ_STATUS = 14'h00C;
localparam [13:0] TRN_REG_IRQ_ENABLE = 14'h010;
localparam [13:0] TRN_REG_FRAME = 14'h014;
localparam [13:0] TRN_REG_SFD_PATTERN = 14'h018;
localparam [13:0] TRN_REG_CODE0 = 14'h020;
localparam [13:0] TRN_REG_FE_DC = 14'h040;
localparam [13:0] TRN_REG_FE_GAIN = 14'h044;
localparam [13:0] TRN_REG_AGC_CFG = 14'h048;
localparam [13:0] TRN_REG_AGC_TARGET = 14'h04C;
localparam [13:0] TRN_REG_AGC_TIMING = 14'h050;
localparam [13:0] TRN_REG_NCO_FREQ = 14'h054;
localparam [13:0] TRN_REG_TRK_CFG = 14'h058;
localparam [13:0] TRN_REG_DRIFT_RATIO = 14'h05C;
localparam [13:0] TRN_REG_ACQ_CFG = 14'h060;
localparam [13:0] TRN_REG_ACQ_THRESH = 14'h064;
localparam [13:0] TRN_REG_ACQ_TIMEOUT = 14'h068;
localparam [13:0] TRN_REG_RECIP_P = 14'h06C;
localparam [13:0] TRN_REG_SFD_CFG = 14'h070;
localparam [13:0] TRN_REG_SFD_THRESH = 14'h074;
localparam [13:0] TRN_REG_FP_CFG = 14'h078;
localparam [13:0] TRN_REG_FP_NOISE = 14'h07C;
localparam [13:0] TRN_REG_ANT_DELAY = 14'h080;
localparam [13:0] TRN_REG_FP_QUALITY = 14'h08C;
localparam [13:0] TRN_REG_STS_LIMITS = 14'h084;
localparam [13:0] TRN_REG_PATH_LIMIT = 14'h088;
localparam [13:0] TRN_REG_STS_KEY0 = 14'h090;
localparam [13:0] TRN_REG_STS_COUNTER0 = 14'h0A0;
localparam [13:0] TRN_REG_STS_COMMIT = 14'h0B0;
localparam [13:0] TRN_REG_STS_CFG = 14'h0B4;
localparam [13:0] TRN_REG_TRK_STEP = 14'h0B8;
localparam [13:0] TRN_REG_TRK_LIMIT = 14'h0BC;
localparam [13:0] TRN_REG_CNT_RAM_CORR = 14'h0C0;
localparam [13:0] TRN_REG_CNT_SFD_REJECT = 14'h0C4;
localparam [13:0] TRN_REG_CNT_GAIN_STEP = 14'h0C8;
localparam [13:0] TRN_REG_CNT_SAT = 14'h0CC;
localparam [13:0] TRN_REG_CNT_REPORTS = 14'h0D0;
localparam [13:0] TRN_REG_PLD_CFG = 14'h0D4;
localparam [13:0] TRN_REG_PLD_STATUS = 14'h0D8;
localparam [13:0] TRN_REG_RF_GAIN = 14'h0E0;
localparam [13:0] TRN_REG_NCO_STATUS = 14'h0E4;
localparam [13:0] TRN_REG_FP_DRIFT = 14'h0F8;
localparam [13:0] TRN_REG_STS_STATUS = 14'h0FC;

// Read windows
localparam [13:0] TRN_WIN_STS_BASE = 14'h1000;
localparam [13:0] TRN_WIN_PRE_BASE = 14'h2000;

// Register block size
localparam integer TRN_REG_SPAN = 256;
localparam integer TRN_CODE_REGS = 8;
localparam integer TRN_KEY_REGS = 4;

// Identification value
localparam [31:0] TRN_ID_VALUE = 32'h544E5201;

// CTRL fields
localparam integer TRN_CTRL_ARM = 0;
localparam integer TRN_CTRL_ABORT = 1;
localparam integer TRN_CTRL_RELEASE = 2;
localparam integer TRN_CTRL_AUTO_REARM = 8;
localparam integer TRN_CTRL_CIR_HOLD = 9;

// STATUS fields
localparam integer TRN_STATUS_STATE_LSB = 0;
localparam integer TRN_STATUS_BUSY = 4;
localparam integer TRN_STATUS_CIR_HELD = 5;
localparam integer TRN_STATUS_FIFO_WAIT = 6;
localparam integer TRN_STATUS_WRITER_BUSY = 7;
localparam integer TRN_STATUS_LAST_CODE_LSB = 8;
localparam integer TRN_STATUS_FIFO_WORDS_LSB = 16;

// Interrupt bits, shared by IRQ_STATUS and IRQ_ENABLE
localparam integer TRN_IRQ_REPORT = 0;
localparam integer TRN_IRQ_ERROR = 1;
localparam integer TRN_IRQ_FIFO_WAIT = 2;
localparam integer TRN_IRQ_RAM_CORR = 3;
localparam integer TRN_IRQ_GAIN_STEP = 4;
localparam integer TRN_IRQ_SYNC = 5;
localparam integer TRN_IRQ_W = 6;

// Sequence unit fields
localparam integer TRN_STS_COMMIT_BIT = 0;
localparam integer TRN_STS_CFG_TRK_EN = 0;
localparam [31:0] TRN_STS_CFG_RESET = 32'h00000001;
localparam [31:0] TRN_STS_CFG_MASK = 32'h00000001;
localparam integer TRN_STS_STATUS_FRESH = 0;
localparam integer TRN_STS_STATUS_DONE = 1;
localparam integer TRN_STS_STATUS_SATURATED = 2;
localparam integer TRN_STS_STATUS_STALE = 3;
localparam [31:0] TRN_STS_LIMITS_RESET = 32'h008003E0;
localparam integer TRN_STS_PNR_MIN_LSB = 0;
localparam integer TRN_STS_AMP_MIN_LSB = 16;
localparam [31:0] TRN_PATH_LIMIT_RESET = 32'h00300080;
localparam [31:0] TRN_PATH_LIMIT_MASK = 32'h00FFFFFF;
localparam integer TRN_PATH_LIMIT_LSB = 0;
localparam integer TRN_PATH_MULT_LSB = 16;

// FRAME fields
localparam integer TRN_FRAME_L_LSB = 0;
localparam integer TRN_FRAME_S16 = 8;
localparam integer TRN_FRAME_SFD16 = 9;
localparam integer TRN_FRAME_STS_BLOCKS_LSB = 16;
localparam integer TRN_FRAME_STS_BLOCKS_W = 6;
localparam integer TRN_FRAME_PLD_EN = 24;
localparam integer TRN_FRAME_PLD_BURST_LSB = 25;
localparam integer TRN_FRAME_PLD_BURST_W = 3;

// FE_DC fields
localparam integer TRN_DC_EN = 0;
localparam integer TRN_DC_SHIFT_LSB = 4;
localparam integer TRN_DC_SHIFT_W = 4;

// AGC_CFG fields
localparam integer TRN_AGC_EN = 0;
localparam integer TRN_AGC_WIN_LSB = 4;
localparam integer TRN_AGC_WIN_W = 4;
localparam integer TRN_AGC_STEP_LSB = 8;
localparam integer TRN_AGC_STEP_W = 2;
localparam integer TRN_AGC_INIT_LSB = 16;

// AGC_TARGET fields
localparam integer TRN_AGC_LO_LSB = 0;
localparam integer TRN_AGC_HI_LSB = 8;
localparam integer TRN_AGC_SAT_LSB = 16;
localparam integer TRN_AGC_SAT_W = 12;

// AGC_TIMING fields
localparam integer TRN_AGC_HOLDOFF_LSB = 0;
localparam integer TRN_AGC_HOLDOFF_W = 16;
localparam integer TRN_AGC_SETTLE_LSB = 16;
localparam integer TRN_AGC_SETTLE_W = 8;

// TRK_CFG fields
localparam integer TRN_TRK_EN = 0;
localparam integer TRN_TRK_KP_LSB = 4;
localparam integer TRN_TRK_KP_W = 4;
localparam integer TRN_TRK_KI_LSB = 8;
localparam integer TRN_TRK_KI_W = 5;
localparam integer TRN_TRK_DRIFT_EN = 16;

// TRK_STEP and TRK_LIMIT fields
localparam integer TRN_TRK_KP_START_LSB = 0;
localparam integer TRN_TRK_KI_START_LSB = 8;
localparam integer TRN_TRK_EVENTS_LSB = 16;
localparam integer TRN_TRK_EVENTS_W = 4;
localparam integer TRN_TRK_LIMIT_W = 16;

// ACQ_CFG fields
localparam integer TRN_ACQ_MAG_SHIFT_LSB = 0;
localparam integer TRN_ACQ_MAG_SHIFT_W = 4;
localparam integer TRN_ACQ_LEAK_LSB = 4;
localparam integer TRN_ACQ_LEAK_W = 3;
localparam integer TRN_ACQ_CONFIRM_LSB = 12;
localparam integer TRN_ACQ_CONFIRM_W = 3;
localparam integer TRN_ACQ_CFO_SYM_LSB = 16;
localparam integer TRN_ACQ_CFO_SYM_W = 4;

// SFD_CFG fields
localparam integer TRN_SFD_TIMEOUT_LSB = 0;
localparam integer TRN_SFD_TIMEOUT_W = 12;
localparam integer TRN_SFD_MISMATCH_LSB = 12;
localparam integer TRN_SFD_MISMATCH_W = 4;

// SFD_THRESH fields
localparam integer TRN_SFD_PLUS_LSB = 0;
localparam integer TRN_SFD_CORR_LSB = 8;
localparam integer TRN_SFD_FALSE_LSB = 16;

// FP_CFG fields
localparam integer TRN_FP_NOISE_MULT_LSB = 0;
localparam integer TRN_FP_PEAK_FRAC_LSB = 8;
localparam integer TRN_FP_BACK_LSB = 16;
localparam integer TRN_FP_BACK_W = 10;

// FP_NOISE fields
localparam integer TRN_FP_NOISE_OFFSET_LSB = 0;
localparam integer TRN_FP_NOISE_LOG2_LSB = 16;
localparam integer TRN_FP_NOISE_LOG2_W = 4;

// FP_QUALITY and FP_DRIFT fields
localparam integer TRN_FP_PNR_MIN_W = 16;
localparam integer TRN_FP_DRIFT_W = 16;
