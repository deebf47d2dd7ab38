// ============================================================================
// hce_cir_params.vh  CIR accumulator sizes, formats and timeline
// ============================================================================

// ----------------------------------------------------------------------------
// Run parameters
// ----------------------------------------------------------------------------
localparam HCE_CIR_K_WIDTH         = 7;    // code length, 1 to 127
localparam HCE_CIR_K_MAX           = 127;
localparam HCE_CIR_S_WIDTH         = 5;    // pulse spacing in words, 1 to 16
localparam HCE_CIR_S_MAX           = 16;
localparam HCE_CIR_N_WIDTH         = 13;   // symbols, 1 to 4,096
localparam HCE_CIR_N_MAX           = 4096;
localparam HCE_CIR_TAU_WIDTH       = 11;   // tap index, P at most 2,048
localparam HCE_CIR_P_MIN           = 64;
localparam HCE_CIR_P_MAX           = 2048;
localparam HCE_CIR_NL_WIDTH        = 4;    // log2 noise window, 0 to 10
localparam HCE_CIR_NL_MAX          = 10;
localparam HCE_CIR_W_WIDTH         = 10;   // search back, 1 to 1,023
localparam HCE_CIR_NF_WIDTH        = 16;   // 8.8 unsigned
localparam HCE_CIR_PF_WIDTH        = 8;    // 0.8 unsigned
localparam HCE_CIR_CODE_BITS       = 2;    // bit 0 nonzero, bit 1 negative
localparam HCE_CIR_CODE_WIDTH      = HCE_CIR_K_MAX * HCE_CIR_CODE_BITS;  // 254

// ----------------------------------------------------------------------------
// Data formats
// ----------------------------------------------------------------------------
localparam HCE_CIR_LANES           = 4;
localparam HCE_CIR_ADC_WIDTH       = 12;
localparam HCE_CIR_ACC_WIDTH       = 24;   // A(n), I and Q each
localparam HCE_CIR_ACC_WORD_WIDTH  = HCE_CIR_LANES * 2 * HCE_CIR_ACC_WIDTH;  // 192
localparam HCE_CIR_H_WIDTH         = 32;   // h(tau), I and Q each
localparam HCE_CIR_H_WORD_WIDTH    = HCE_CIR_LANES * 2 * HCE_CIR_H_WIDTH;  // 256
localparam HCE_CIR_WORDS           = 512;  // P / 4 at most
localparam HCE_CIR_WORD_BITS       = 9;
localparam HCE_CIR_SCALED_WIDTH    = 18;   // h'(tau)
localparam HCE_CIR_SCALE_WIDTH     = 5;    // s, 0 to 14
localparam HCE_CIR_POWER_WIDTH     = 36;   // p(tau), at most 2^35
localparam HCE_CIR_NOISE_SUM_WIDTH = 46;
localparam HCE_CIR_THRESH_WIDTH    = 44;   // T
localparam HCE_CIR_FRAC_WIDTH      = 16;   // g and the timestamp fraction
localparam HCE_CIR_COUNT_WIDTH     = 64;
localparam HCE_CIR_TS_WIDTH        = HCE_CIR_COUNT_WIDTH + HCE_CIR_FRAC_WIDTH;  // 80

// ----------------------------------------------------------------------------
// Correlator
// ----------------------------------------------------------------------------
localparam HCE_CIR_TAPS            = 127;
localparam HCE_CIR_CORR_DELAY      = HCE_CIR_TAPS - 1;  // read of m = q to h_r(q)

// ----------------------------------------------------------------------------
// Timeline in clocks
// ----------------------------------------------------------------------------
// Word m of the ADC bus is held by the input register during clock m. With
// m_last the last accumulated word, the run control pulses corr_start in
// clock m_last + HCE_CIR_ACC_DRAIN, det_start HCE_CIR_CORR_FIXED clocks plus
// S(2K - 1) - K after that, stamp_start HCE_CIR_DET_FIXED clocks plus KS and
// floor((W + 4) / 4) after det_start, and publishes the results as events of
// clock d, HCE_CIR_STAMP_FIXED + HCE_CIR_PUBLISH clocks after stamp_start.
localparam HCE_CIR_L0              = 8;    // start now, t0 = 4(k + L0)
localparam HCE_CIR_L1              = 8;    // trigger start, t0 = 4(t + L1)
localparam HCE_CIR_ACC_DRAIN       = 5;
localparam HCE_CIR_CORR_FIXED      = HCE_CIR_CORR_DELAY + 8;  // 134
localparam HCE_CIR_DET_FIXED       = 33;
localparam HCE_CIR_STAMP_FIXED     = 24;
localparam HCE_CIR_PUBLISH         = 4;
localparam HCE_CIR_DONE_FIXED      = HCE_CIR_ACC_DRAIN + HCE_CIR_CORR_FIXED +
                                     HCE_CIR_DET_FIXED + HCE_CIR_STAMP_FIXED +
                                     HCE_CIR_PUBLISH;  // F = 200
localparam HCE_CIR_DETECT_FROM     = HCE_CIR_ACC_DRAIN + HCE_CIR_CORR_FIXED;  // 139

// ----------------------------------------------------------------------------
// Phases
// ----------------------------------------------------------------------------
localparam HCE_CIR_PHASE_WIDTH     = 3;
localparam HCE_CIR_PHASE_IDLE      = 3'd0;
localparam HCE_CIR_PHASE_ARMED     = 3'd1;
localparam HCE_CIR_PHASE_ACCUM     = 3'd2;
localparam HCE_CIR_PHASE_CORR      = 3'd3;
localparam HCE_CIR_PHASE_DETECT    = 3'd4;
localparam HCE_CIR_PHASE_DONE      = 3'd5;

// ----------------------------------------------------------------------------
// Start modes
// ----------------------------------------------------------------------------
localparam HCE_CIR_START_NONE      = 2'd0;
localparam HCE_CIR_START_NOW       = 2'd1;
localparam HCE_CIR_START_TIME      = 2'd2;
localparam HCE_CIR_START_TRIG      = 2'd3;
