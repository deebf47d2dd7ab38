// ============================================================================
// hce_cir_regmap.vh  CIR accumulator register addresses and fields
// ============================================================================

localparam HCE_CIR_ADDR_WIDTH      = 15;
localparam HCE_CIR_DATA_WIDTH      = 32;

// ----------------------------------------------------------------------------
// Global and timebase
// ----------------------------------------------------------------------------
localparam HCE_CIR_REG_ID          = 15'h0000;
localparam HCE_CIR_REG_LEADS       = 15'h0004;
localparam HCE_CIR_REG_DONE_FIXED  = 15'h0008;
localparam HCE_CIR_REG_CTRL        = 15'h0010;
localparam HCE_CIR_REG_STATE       = 15'h0014;
localparam HCE_CIR_REG_STATUS      = 15'h0020;
localparam HCE_CIR_REG_IRQ_EN      = 15'h0024;
localparam HCE_CIR_REG_COUNT_LO    = 15'h0030;
localparam HCE_CIR_REG_COUNT_HI    = 15'h0034;
localparam HCE_CIR_REG_TRIG_LO     = 15'h0038;
localparam HCE_CIR_REG_TRIG_HI     = 15'h003C;

localparam HCE_CIR_ID_VALUE        = 32'h4843_4952;  // "HCIR"

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
localparam HCE_CIR_REG_CODE_LEN    = 15'h0040;
localparam HCE_CIR_REG_SPACING     = 15'h0044;
localparam HCE_CIR_REG_SYMBOLS     = 15'h0048;
localparam HCE_CIR_REG_NOISE_WIN   = 15'h004C;
localparam HCE_CIR_REG_SEARCH      = 15'h0050;
localparam HCE_CIR_REG_THRESH      = 15'h0054;
localparam HCE_CIR_REG_START_LO    = 15'h0058;
localparam HCE_CIR_REG_START_HI    = 15'h005C;
localparam HCE_CIR_REG_CODE0       = 15'h0060;  // CODE0 to CODE7 up to 0x007C
localparam HCE_CIR_CODE_REGS       = 8;

localparam HCE_CIR_RESET_K         = 7'd1;
localparam HCE_CIR_RESET_S         = 5'd16;
localparam HCE_CIR_RESET_N         = 13'd1;
localparam HCE_CIR_RESET_W         = 10'd1;
localparam HCE_CIR_RESET_NF        = 16'h0300;
localparam HCE_CIR_RESET_PF        = 8'h40;

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
localparam HCE_CIR_REG_RESULT      = 15'h0080;
localparam HCE_CIR_REG_SCALE       = 15'h0084;
localparam HCE_CIR_REG_T0_LO       = 15'h0088;
localparam HCE_CIR_REG_T0_HI       = 15'h008C;
localparam HCE_CIR_REG_PEAK_INDEX  = 15'h0090;
localparam HCE_CIR_REG_PEAK_LO     = 15'h0094;
localparam HCE_CIR_REG_PEAK_HI     = 15'h0098;
localparam HCE_CIR_REG_NOISE_LO    = 15'h009C;
localparam HCE_CIR_REG_NOISE_HI    = 15'h00A0;
localparam HCE_CIR_REG_THRESH_LO   = 15'h00A4;
localparam HCE_CIR_REG_THRESH_HI   = 15'h00A8;
localparam HCE_CIR_REG_EDGE_INDEX  = 15'h00AC;
localparam HCE_CIR_REG_EDGE_PWR_LO = 15'h00B0;
localparam HCE_CIR_REG_EDGE_PWR_HI = 15'h00B4;
localparam HCE_CIR_REG_BEFORE_LO   = 15'h00B8;
localparam HCE_CIR_REG_BEFORE_HI   = 15'h00BC;
localparam HCE_CIR_REG_EDGE_FRAC   = 15'h00C0;
localparam HCE_CIR_REG_TS_FRAC     = 15'h00C4;
localparam HCE_CIR_REG_TS_LO       = 15'h00C8;
localparam HCE_CIR_REG_TS_HI       = 15'h00CC;

// ----------------------------------------------------------------------------
// CIR window, 2,048 entries of I and Q words
// ----------------------------------------------------------------------------
localparam HCE_CIR_WINDOW_BASE     = 15'h4000;

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
localparam HCE_CIR_CTRL_ABORT      = 4;
localparam HCE_CIR_STATE_VALID     = 8;
localparam HCE_CIR_RESULT_VALID    = 0;
localparam HCE_CIR_RESULT_NOT_FOUND = 1;
localparam HCE_CIR_RESULT_AT_START = 2;

localparam HCE_CIR_ST_DONE         = 0;
localparam HCE_CIR_ST_BUSY         = 1;
localparam HCE_CIR_ST_CONFIG       = 2;
localparam HCE_CIR_ST_LATE         = 3;
localparam HCE_CIR_ST_TRIG         = 4;
localparam HCE_CIR_STATUS_WIDTH    = 5;
