// Sequencer local definitions

// Output FIFO and packets
localparam integer TRN_SEQ_FIFO_DEPTH = 96;
localparam integer TRN_SEQ_FIFO_AW = 7;
localparam integer TRN_SEQ_KEEP_W = 4;
localparam integer TRN_SEQ_FIFO_W = 37;
localparam integer TRN_SEQ_WORDS_W = 8;
localparam integer TRN_SEQ_WORD_IDX_W = 4;
localparam integer TRN_SEQ_PKT_IDX_W = 6;
localparam [6:0] TRN_SEQ_FIFO_LAST = 7'd95;
localparam [8:0] TRN_SEQ_FIFO_ROOM = 9'd96;
localparam [7:0] TRN_SEQ_REPORT_WORDS = 8'd16;
localparam [5:0] TRN_SEQ_LAST_REPORT_WORD = 6'd15;
localparam [5:0] TRN_SEQ_FIRST_PLD_WORD = 6'd16;

// Report writer states
localparam integer TRN_SEQ_WR_W = 2;
localparam [1:0] TRN_SEQ_WR_IDLE = 2'd0;
localparam [1:0] TRN_SEQ_WR_WAIT = 2'd1;
localparam [1:0] TRN_SEQ_WR_WRITE = 2'd2;

// Window reads
localparam integer TRN_SEQ_WIN_WAIT = 16;
localparam integer TRN_SEQ_WAIT_W = 5;
localparam [4:0] TRN_SEQ_WAIT_LIMIT = 5'd16;
localparam integer TRN_SEQ_P_W = 12;

// Attempt counters and timers
localparam integer TRN_SEQ_CYCLE_W = 32;
localparam integer TRN_SEQ_EVENT_W = 8;
localparam integer TRN_SEQ_COUNT_W = 32;
localparam integer TRN_SEQ_ATTEMPT_W = 8;
localparam integer TRN_SEQ_FIRST_W = 3;
localparam [2:0] TRN_SEQ_FIRST_DELAY = 3'd7;
localparam integer TRN_SEQ_TIMEOUT_W = 24;
localparam integer TRN_SEQ_TIMEOUT_SHIFT = 8;

// Register write masks, one bit per stored field bit
localparam [31:0] TRN_SEQ_MASK_CTRL = 32'h0000_0300;
localparam [31:0] TRN_SEQ_MASK_IRQ = 32'h0000_003F;
localparam [31:0] TRN_SEQ_MASK_FRAME = 32'h0F3F_037F;
localparam [31:0] TRN_SEQ_MASK_FULL = 32'hFFFF_FFFF;
localparam [31:0] TRN_SEQ_MASK_CODE7 = 32'h3FFF_FFFF;
localparam [31:0] TRN_SEQ_MASK_FE_DC = 32'h0000_00F1;
localparam [31:0] TRN_SEQ_MASK_FE_GAIN = 32'h0000_00FF;
localparam [31:0] TRN_SEQ_MASK_AGC_CFG = 32'h001F_03F1;
localparam [31:0] TRN_SEQ_MASK_AGC_TARGET = 32'h0FFF_FFFF;
localparam [31:0] TRN_SEQ_MASK_AGC_TIMING = 32'h00FF_FFFF;
localparam [31:0] TRN_SEQ_MASK_NCO_FREQ = 32'h00FF_FFFF;
localparam [31:0] TRN_SEQ_MASK_TRK_CFG = 32'h0001_1FF1;
localparam [31:0] TRN_SEQ_MASK_DRIFT = 32'h0000_FFFF;
localparam [31:0] TRN_SEQ_MASK_ACQ_CFG = 32'h000F_707F;
localparam [31:0] TRN_SEQ_MASK_ACQ_THRESH = 32'h0000_0FFF;
localparam [31:0] TRN_SEQ_MASK_ACQ_TIMEOUT = 32'h00FF_FFFF;
localparam [31:0] TRN_SEQ_MASK_RECIP_P = 32'h0003_FFFF;
localparam [31:0] TRN_SEQ_MASK_SFD_CFG = 32'h0000_FFFF;
localparam [31:0] TRN_SEQ_MASK_SFD_THRESH = 32'h00FF_FFFF;
localparam [31:0] TRN_SEQ_MASK_FP_CFG = 32'h03FF_FFFF;
localparam [31:0] TRN_SEQ_MASK_FP_NOISE = 32'h000F_03FF;
localparam [31:0] TRN_SEQ_MASK_ANT_DELAY = 32'h0000_FFFF;
localparam [31:0] TRN_SEQ_MASK_TRK_STEP = 32'h000F_1F0F;
localparam [31:0] TRN_SEQ_MASK_TRK_LIMIT = 32'h0000_FFFF;
localparam [31:0] TRN_SEQ_MASK_FP_QUALITY = 32'h0000_FFFF;

// Register reset values
localparam [31:0] TRN_SEQ_RESET_FRAME = 32'h0008_007F;
localparam [31:0] TRN_SEQ_RESET_FE_DC = 32'h0000_00A1;
localparam [31:0] TRN_SEQ_RESET_FE_GAIN = 32'h0000_0040;
localparam [31:0] TRN_SEQ_RESET_AGC_CFG = 32'h0010_01A0;
localparam [31:0] TRN_SEQ_RESET_AGC_TARGET = 32'h0010_180C;
localparam [31:0] TRN_SEQ_RESET_AGC_TIMING = 32'h0010_0190;
localparam [31:0] TRN_SEQ_RESET_TRK_CFG = 32'h0001_0E21;
localparam [31:0] TRN_SEQ_RESET_DRIFT = 32'h0000_2000;
localparam [31:0] TRN_SEQ_RESET_ACQ_CFG = 32'h0008_105A;
localparam [31:0] TRN_SEQ_RESET_ACQ_THRESH = 32'h0000_0100;
localparam [31:0] TRN_SEQ_RESET_RECIP_P = 32'h0000_4081;
localparam [31:0] TRN_SEQ_RESET_SFD_CFG = 32'h0000_202C;
localparam [31:0] TRN_SEQ_RESET_SFD_THRESH = 32'h0080_9080;
localparam [31:0] TRN_SEQ_RESET_FP_CFG = 32'h0040_4040;
localparam [31:0] TRN_SEQ_RESET_FP_NOISE = 32'h0006_0100;
localparam [31:0] TRN_SEQ_RESET_TRK_STEP = 32'h0003_0D01;
localparam [31:0] TRN_SEQ_RESET_TRK_LIMIT = 32'h0000_0800;
localparam [31:0] TRN_SEQ_RESET_FP_QUALITY = 32'h0000_0600;
