// Common cell widths and tables

// RAM wrappers
localparam integer TRN_RAM_DEPTH = 256;
localparam integer TRN_RAM_AW = 8;
localparam integer TRN_RF_DEPTH = 128;
localparam integer TRN_RF_AW = 7;
localparam integer TRN_MEM_W = 64;

// SEC-DED codeword fields
localparam integer TRN_SECDED_DATA_W = 56;
localparam integer TRN_SECDED_CHECK_W = 6;
localparam integer TRN_SECDED_WORD_W = 64;

// Data bits covered by each check bit
localparam [55:0] TRN_SECDED_MASK0 = 56'h55555556AAAD5B;
localparam [55:0] TRN_SECDED_MASK1 = 56'h9999999B33366D;
localparam [55:0] TRN_SECDED_MASK2 = 56'hE1E1E1E3C3C78E;
localparam [55:0] TRN_SECDED_MASK3 = 56'hFE01FE03FC07F0;
localparam [55:0] TRN_SECDED_MASK4 = 56'hFFFE0003FFF800;
localparam [55:0] TRN_SECDED_MASK5 = 56'hFFFFFFFC000000;
