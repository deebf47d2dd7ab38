// ============================================================================
// hce_regmap.vh  Register addresses and fields
// ============================================================================

localparam HCE_ADDR_WIDTH        = 15;
localparam HCE_DATA_WIDTH        = 32;

// ----------------------------------------------------------------------------
// Global and timebase
// ----------------------------------------------------------------------------
localparam HCE_REG_ID            = 15'h0000;
localparam HCE_REG_CONFIG        = 15'h0004;
localparam HCE_REG_LATENCY       = 15'h0008;
localparam HCE_REG_COMMIT_LEAD   = 15'h000C;
localparam HCE_REG_S_MIN         = 15'h0010;
localparam HCE_REG_STATUS        = 15'h0020;
localparam HCE_REG_IRQ_EN        = 15'h0024;
localparam HCE_REG_CLAMP         = 15'h0028;
localparam HCE_REG_COUNT_LO      = 15'h0030;
localparam HCE_REG_COUNT_HI      = 15'h0034;
localparam HCE_REG_TRIG_LO       = 15'h0038;
localparam HCE_REG_TRIG_HI       = 15'h003C;

localparam HCE_ID_VALUE          = 32'h4843_4531;  // "HCE1"
localparam HCE_BUILD_DUPLEX      = 4'd0;
localparam HCE_BUILD_ARRAY       = 4'd1;

// ----------------------------------------------------------------------------
// STATUS and IRQ_EN bits
// ----------------------------------------------------------------------------
localparam HCE_ST_LATE           = 0;
localparam HCE_ST_BUSY           = 1;
localparam HCE_ST_PROG_ERR       = 2;
localparam HCE_ST_UNDERRUN       = 3;
localparam HCE_ST_CLAMP          = 4;
localparam HCE_ST_SAT            = 5;
localparam HCE_ST_TRIG           = 6;
localparam HCE_ST_COMMIT         = 7;
localparam HCE_ST_BANK0_FREE     = 8;
localparam HCE_ST_BANK1_FREE     = 9;
localparam HCE_ST_PLAY_END       = 10;
localparam HCE_STATUS_WIDTH      = 11;

// ----------------------------------------------------------------------------
// Commit and playback
// ----------------------------------------------------------------------------
localparam HCE_REG_COMMIT_LO     = 15'h0200;
localparam HCE_REG_COMMIT_HI     = 15'h0204;
localparam HCE_REG_COMMIT_CTRL   = 15'h0208;
localparam HCE_REG_SEQ_STATE     = 15'h020C;
localparam HCE_REG_PLAY_CTRL     = 15'h0300;
localparam HCE_REG_BANK0_ARM     = 15'h0304;
localparam HCE_REG_BANK1_ARM     = 15'h0308;
localparam HCE_REG_START_LO      = 15'h0310;
localparam HCE_REG_START_HI      = 15'h0314;

localparam HCE_COMMIT_CANCEL     = 31;
localparam HCE_PLAY_START        = 0;
localparam HCE_PLAY_ARM_TRIG     = 1;
localparam HCE_PLAY_STOP         = 2;

localparam HCE_SEQ_PENDING       = 0;
localparam HCE_SEQ_ARMED         = 1;
localparam HCE_SEQ_RUNNING       = 2;
localparam HCE_SEQ_BANK0_SEQ     = 4;
localparam HCE_SEQ_BANK1_SEQ     = 5;

// ----------------------------------------------------------------------------
// Per output, base + 0x40 * output
// ----------------------------------------------------------------------------
localparam HCE_REG_OUT_BASE      = 15'h0100;
localparam HCE_REG_OUT_STRIDE    = 15'h0040;
localparam HCE_OUT_CTRL          = 6'h00;
localparam HCE_OUT_ATTEN         = 6'h04;
localparam HCE_OUT_NOISE_LEVEL   = 6'h08;
localparam HCE_OUT_NOISE_CTRL    = 6'h0C;
localparam HCE_OUT_SEED0         = 6'h10;
localparam HCE_OUT_SEED1         = 6'h14;
localparam HCE_OUT_SEED2         = 6'h18;
localparam HCE_OUT_SEED3         = 6'h1C;
localparam HCE_OUT_SAT_I         = 6'h20;
localparam HCE_OUT_SAT_Q         = 6'h24;
localparam HCE_OUT_SAT_CLEAR     = 6'h28;

localparam HCE_OUT_FORMAT_OFFSET = 0;

// ----------------------------------------------------------------------------
// Staging tap set and scenario RAM windows
// ----------------------------------------------------------------------------
localparam HCE_REG_STAGE_BASE    = 15'h1000;  // + 0x40 * tap + 4 * word
localparam HCE_REG_STAGE_END     = 15'h12FF;
localparam HCE_REG_SCEN_BASE     = 15'h4000;  // + 0x40 * record + 4 * word
localparam HCE_REG_SCEN_END      = 15'h7FFF;
localparam HCE_SCEN_RECORDS      = 256;
localparam HCE_SCEN_BANK_RECORDS = 128;
