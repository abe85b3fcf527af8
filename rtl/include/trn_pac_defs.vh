// Accumulator unit constants

// Peak search range and metric window
localparam integer TRN_PAC_PEAK_WIN = 16;
localparam integer TRN_PAC_MET_TAPS = 5;
localparam [15:0] TRN_PAC_PEAK_SYMBOLS = 16'd4;

// Pending gain scale, unsigned with 14 fraction bits
localparam integer TRN_PAC_SCALE_W = 18;
localparam integer TRN_PAC_SCALE_FRAC = 14;
localparam [17:0] TRN_PAC_SCALE_ONE = 18'd16384;
localparam [17:0] TRN_PAC_SCALE_MAX = 18'h3FFFF;

// Metric widths
localparam integer TRN_PAC_R_W = 10;
localparam integer TRN_PAC_M_W = 48;
localparam integer TRN_PAC_E_W = 58;
localparam integer TRN_PAC_X_W = 72;
localparam integer TRN_PAC_N_W = 16;
localparam integer TRN_PAC_TRK_BITS = 30;
localparam [9:0] TRN_PAC_R_ONE = 10'd256;

// Drift fraction, signed with 14 fraction bits, and drift sum
localparam integer TRN_PAC_DRIFT_W = 16;
localparam integer TRN_PAC_DRIFT_SUM_W = 32;

// Pass length and counters
localparam integer TRN_PAC_LEN_W = 11;
localparam integer TRN_PAC_PASS_W = 16;
localparam integer TRN_PAC_SLIPS_W = 8;

// Event queues
localparam integer TRN_PAC_TAG_DEPTH = 4;
localparam integer TRN_PAC_SLIP_DEPTH = 2;

// Read ports
localparam integer TRN_PAC_RD_LAT = 3;

// Search sum limit
localparam [27:0] TRN_PAC_ESUM_MAX = 28'hFFFFFFF;

// Lane descriptor fields
localparam integer TRN_PAC_LD_V = 0;
localparam integer TRN_PAC_LD_RD = 1;
localparam integer TRN_PAC_LD_WR = 2;
localparam integer TRN_PAC_LD_SRCH = 3;
localparam integer TRN_PAC_LD_FIRST = 4;
localparam integer TRN_PAC_LD_FWD = 5;
localparam integer TRN_PAC_LD_CAP = 6;
localparam integer TRN_PAC_LD_PAR = 7;
localparam integer TRN_PAC_LD_RSET = 8;
localparam integer TRN_PAC_LD_WSET = 9;
localparam integer TRN_PAC_LD_RPOS = 10;
localparam integer TRN_PAC_LD_TAP = 20;
localparam integer TRN_PAC_LD_RESC = 30;
localparam integer TRN_PAC_LD_W = 31;

// Lane data fields (in-phase, quadrature, magnitude)
localparam integer TRN_PAC_LY_I = 0;
localparam integer TRN_PAC_LY_Q = 16;
localparam integer TRN_PAC_LY_MAG = 32;
localparam integer TRN_PAC_LY_W = 52;
