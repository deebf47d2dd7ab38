// ============================================================================
// hce_record.vh  Tap record words and fields
// ============================================================================

localparam HCE_REC_WORDS         = 16;
localparam HCE_REC_WIDTH         = HCE_REC_WORDS * 32;

// ----------------------------------------------------------------------------
// Word index
// ----------------------------------------------------------------------------
localparam HCE_W_CONTROL         = 0;
localparam HCE_W_DELAY_LO        = 1;
localparam HCE_W_DELAY_HI        = 2;
localparam HCE_W_RATE            = 3;
localparam HCE_W_PHASE           = 4;
localparam HCE_W_FREQ            = 5;
localparam HCE_W_GAIN            = 6;
localparam HCE_W_STEP_I          = 7;
localparam HCE_W_STEP_Q          = 8;
localparam HCE_W_RAMP            = 9;
localparam HCE_W_OFFSET0         = 10;
localparam HCE_W_OFFSET1         = 11;
localparam HCE_W_POFFSET         = 12;
localparam HCE_W_RESERVED        = 13;
localparam HCE_W_TIME_LO         = 14;
localparam HCE_W_TIME_HI         = 15;

// ----------------------------------------------------------------------------
// CONTROL word bits
// ----------------------------------------------------------------------------
localparam HCE_C_LD_DELAY        = 0;
localparam HCE_C_LD_RATE         = 1;
localparam HCE_C_LD_PHASE        = 2;
localparam HCE_C_LD_FREQ         = 3;
localparam HCE_C_LD_GAIN         = 4;
localparam HCE_C_LD_ENABLE       = 5;
localparam HCE_C_LD_OFFSET       = 6;
localparam HCE_C_ENABLE          = 8;
localparam HCE_C_TAP_LSB         = 16;
localparam HCE_C_TAP_MSB         = 19;
localparam HCE_C_LAST_GROUP      = 30;
localparam HCE_C_LAST_SCENARIO   = 31;

// ----------------------------------------------------------------------------
// Tap fields as carried from the sequencer to the tap controller
// ----------------------------------------------------------------------------
// One packed field vector per tap, LSB first in this order.
localparam HCE_TF_LOAD_WIDTH     = 7;
localparam HCE_TF_LOAD_LSB       = 0;
localparam HCE_TF_ENABLE_LSB     = HCE_TF_LOAD_LSB + HCE_TF_LOAD_WIDTH;        // 7
localparam HCE_TF_DELAY_LSB      = HCE_TF_ENABLE_LSB + 1;                      // 8
localparam HCE_TF_RATE_LSB       = HCE_TF_DELAY_LSB + 53;                      // 61
localparam HCE_TF_PHASE_LSB      = HCE_TF_RATE_LSB + 32;                       // 93
localparam HCE_TF_FREQ_LSB       = HCE_TF_PHASE_LSB + 32;                      // 125
localparam HCE_TF_GAIN_I_LSB     = HCE_TF_FREQ_LSB + 32;                       // 157
localparam HCE_TF_GAIN_Q_LSB     = HCE_TF_GAIN_I_LSB + 16;                     // 173
localparam HCE_TF_STEP_I_LSB     = HCE_TF_GAIN_Q_LSB + 16;                     // 189
localparam HCE_TF_STEP_Q_LSB     = HCE_TF_STEP_I_LSB + 32;                     // 221
localparam HCE_TF_RAMP_LSB       = HCE_TF_STEP_Q_LSB + 32;                     // 253
localparam HCE_TF_OFFSET0_LSB    = HCE_TF_RAMP_LSB + 16;                       // 269
localparam HCE_TF_OFFSET1_LSB    = HCE_TF_OFFSET0_LSB + 20;                    // 289
localparam HCE_TF_POFFSET0_LSB   = HCE_TF_OFFSET1_LSB + 20;                    // 309
localparam HCE_TF_POFFSET1_LSB   = HCE_TF_POFFSET0_LSB + 16;                   // 325
localparam HCE_TF_WIDTH          = HCE_TF_POFFSET1_LSB + 16;                   // 341
