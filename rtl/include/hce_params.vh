// ============================================================================
// hce_params.vh  Block-wide sizes, formats and pipeline budget
// ============================================================================

// ----------------------------------------------------------------------------
// Sample bus
// ----------------------------------------------------------------------------
localparam HCE_LANES            = 4;
localparam HCE_LANE_BITS        = 2;
localparam HCE_ADC_WIDTH        = 12;
localparam HCE_DAC_WIDTH        = 16;
localparam HCE_SAMPLE_WIDTH     = 2 * HCE_ADC_WIDTH;  // I in [11:0], Q in [23:12]
localparam HCE_ADC_BUS_WIDTH    = HCE_LANES * HCE_ADC_WIDTH;
localparam HCE_DAC_BUS_WIDTH    = HCE_LANES * HCE_DAC_WIDTH;
localparam HCE_OUTPUTS          = 2;
localparam HCE_COUNT_WIDTH      = 64;

// ----------------------------------------------------------------------------
// Taps and delay formats
// ----------------------------------------------------------------------------
localparam HCE_TAPS             = 12;
localparam HCE_TAP_BITS         = 4;
localparam HCE_DELAY_INT        = 13;
localparam HCE_DELAY_FRAC       = 40;
localparam HCE_DELAY_WIDTH      = HCE_DELAY_INT + HCE_DELAY_FRAC;  // 53
localparam HCE_RATE_WIDTH       = 32;
localparam HCE_MU_WIDTH         = 16;
localparam HCE_PHASE_WIDTH      = 32;
localparam HCE_FREQ_WIDTH       = 32;
localparam HCE_GAIN_WIDTH       = 16;   // scale 2^-14
localparam HCE_GAIN_FRAC        = 14;
localparam HCE_GAIN_ACC_WIDTH   = 32;   // scale 2^-30
localparam HCE_RAMP_WIDTH       = 16;
localparam HCE_OFFSET_WIDTH     = 20;   // 4.16 samples, at most 8.0
localparam HCE_OFFSET_MAX       = 20'h8_0000;
localparam HCE_POFFSET_WIDTH    = 16;   // turns
localparam HCE_INT_WIDTH        = 14;   // integer delay plus Array offset
localparam HCE_RING_SAMPLES     = 8192;

// ----------------------------------------------------------------------------
// Sine and cosine, coefficients, combiner
// ----------------------------------------------------------------------------
localparam HCE_TRIG_ADDR_WIDTH  = 12;   // rounded phase, 1,024 entries a quadrant
localparam HCE_TRIG_WIDTH       = 18;   // scale 2^-16, holds +-1.0
localparam HCE_COEF_WIDTH       = 18;   // scale 2^-14
localparam HCE_INTERP_WIDTH     = 18;   // scale 2^-4 ADC LSB
localparam HCE_ATT_WIDTH        = 16;   // scale 2^-15, reset 0x8000
localparam HCE_ATT_UNITY        = 16'h8000;
localparam HCE_NOISE_WIDTH      = 24;   // scale 2^-8 DAC LSB
localparam HCE_OUT_SHIFT        = 29;
localparam HCE_NOISE_ALIGN      = 21;
localparam HCE_SAT_COUNT_WIDTH  = 32;

// ----------------------------------------------------------------------------
// Delay memory block read
// ----------------------------------------------------------------------------
localparam HCE_ROW_SAMPLES      = 8;
localparam HCE_BANKS            = 8;
localparam HCE_BANK_ROWS        = 128;
localparam HCE_BLOCK_SAMPLES    = HCE_ROW_SAMPLES * HCE_BANKS;  // 64
localparam HCE_BLOCK_WIDTH      = HCE_BLOCK_SAMPLES * HCE_SAMPLE_WIDTH;
localparam HCE_ROW_ADDR_WIDTH   = 14;   // absolute row index modulo 2^14
localparam HCE_OFFSET_SEL_WIDTH = 6;    // window start inside a block

// ----------------------------------------------------------------------------
// Pipeline budget in clocks
// ----------------------------------------------------------------------------
// ADC word m is captured at edge E(m). The tap controller registers the block
// row address of output clock m at E(m + HCE_LAT_ROW). The delay memory
// registers the block HCE_LAT_MEM clocks later, the Farrow bank its output
// HCE_LAT_FARROW clocks after that and the combiner the DAC word HCE_LAT_COMB
// clocks after that.
localparam HCE_LAT_APPLY        = 2;
localparam HCE_LAT_ROW          = 6;
localparam HCE_LAT_MEM          = 5;
localparam HCE_LAT_FARROW       = 20;
localparam HCE_LAT_COMB         = 10;
localparam HCE_LATENCY          = HCE_LAT_ROW + HCE_LAT_MEM + HCE_LAT_FARROW + HCE_LAT_COMB;
localparam HCE_LAT_SETTING      = 8;    // ATTEN, OUT_CTRL write to DAC word

// ----------------------------------------------------------------------------
// Commit timing in samples
// ----------------------------------------------------------------------------
localparam HCE_COMMIT_LEAD      = 64;
localparam HCE_S_MIN            = 128;
localparam HCE_GROUP_MAX        = 12;
localparam HCE_RAM_READ_BOUND   = 32;   // host read of scenario RAM, clocks

// ----------------------------------------------------------------------------
// Host path
// ----------------------------------------------------------------------------
// A write accepted at E(k) is decoded in clock k, decided in clock k + 2 and
// performed at E(k + HCE_HOST_DEPTH). Register read data is ready at
// E(k + HCE_LAT_REG_READ).
localparam HCE_HOST_DEPTH       = 3;
localparam HCE_LAT_REG_READ     = 5;
localparam HCE_HOST_WRITES      = 8;    // writes outstanding, B queue depth
localparam HCE_HOST_READS       = 8;    // reads outstanding, R queue depth
localparam HCE_STOP_HOLD        = HCE_COMMIT_LEAD / 4 - 1;  // clocks refused after a stop
