// ============================================================================
// hce_cir_ctrl.v  CIR run control: start check, timeline, phases
// ============================================================================

module hce_cir_ctrl (
    clk,
    rst_n,
    regs_count_s0,
    regs_start_s0,
    regs_mode_s0,
    regs_abort_s0,
    regs_trig_ev,
    regs_trig_time,
    regs_k,
    regs_s,
    regs_n,
    regs_ns,
    regs_nl,
    regs_w,
    regs_nf,
    regs_pf,
    regs_start_time,
    regs_code,
    ctrl_busy_s2,
    ctrl_config_s2,
    ctrl_late_s2,
    ctrl_phase,
    ctrl_valid,
    ctrl_valid_seen,
    ctrl_done_ev,
    acc_valid,
    acc_first,
    acc_word,
    corr_start,
    det_start,
    stamp_start,
    flush,
    run_k,
    run_s,
    run_code,
    run_words,
    run_ns,
    run_nl,
    run_w,
    run_nf,
    run_pf,
    run_t0
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_cir_params.vh"
  localparam TIME_WIDTH = HCE_CIR_COUNT_WIDTH;
  `include "hce_time_chunk.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CW = HCE_CIR_COUNT_WIDTH;
  localparam KW = HCE_CIR_K_WIDTH;
  localparam SW = HCE_CIR_S_WIDTH;
  localparam NW = HCE_CIR_N_WIDTH;
  localparam NSW = HCE_CIR_TAU_WIDTH;
  localparam NLW = HCE_CIR_NL_WIDTH;
  localparam WW = HCE_CIR_W_WIDTH;
  localparam NFW = HCE_CIR_NF_WIDTH;
  localparam PFW = HCE_CIR_PF_WIDTH;
  localparam CODEW = HCE_CIR_CODE_WIDTH;
  localparam PHW = HCE_CIR_PHASE_WIDTH;
  localparam ABW = HCE_CIR_WORD_BITS;
  localparam RWW = ABW + 1;
  localparam KSW = KW + SW;
  localparam PW = KSW + 2;
  localparam TW = 11;

  // Samples from the acceptance count and the trigger time to t0
  localparam [CW-1:0] NOW_LEAD = HCE_CIR_LANES * HCE_CIR_L0;
  localparam [CW-1:0] TRIG_LEAD = HCE_CIR_LANES * HCE_CIR_L1;
  localparam [HCE_CHUNK-1:0] LATE_BOUND = HCE_CIR_LANES * HCE_CIR_L0;

  // The wait counter runs this many clocks ahead of the sample count
  localparam [CW-1:0] AHEAD_RESET = HCE_CIR_LANES;
  localparam [CW-1:0] COUNT_STEP = HCE_CIR_LANES;

  localparam [KSW-1:0] WORDS_MIN = HCE_CIR_P_MIN / HCE_CIR_LANES;
  localparam [KSW-1:0] WORDS_MAX = HCE_CIR_P_MAX / HCE_CIR_LANES;

  // Post counter values, in clocks after the last accumulated word
  localparam [TW-1:0] CORR_AT = HCE_CIR_ACC_DRAIN - 1;
  localparam [TW-1:0] CORR_EV_AT = 2;
  localparam [TW-1:0] DET_AT = HCE_CIR_DETECT_FROM - 1;
  localparam [TW-1:0] DET_EV_AT = HCE_CIR_DETECT_FROM + 1;
  localparam [TW-1:0] STAMP_AT = HCE_CIR_DETECT_FROM + HCE_CIR_DET_FIXED - 1;
  localparam [TW-1:0] DONE_EV_AT = HCE_CIR_DONE_FIXED + 1;

  input wire clk;
  input wire rst_n;

  input wire [CW-1:0] regs_count_s0;
  input wire regs_start_s0;
  input wire [1:0] regs_mode_s0;
  input wire regs_abort_s0;
  input wire regs_trig_ev;
  input wire [CW-1:0] regs_trig_time;
  input wire [KW-1:0] regs_k;
  input wire [SW-1:0] regs_s;
  input wire [NW-1:0] regs_n;
  input wire [NSW-1:0] regs_ns;
  input wire [NLW-1:0] regs_nl;
  input wire [WW-1:0] regs_w;
  input wire [NFW-1:0] regs_nf;
  input wire [PFW-1:0] regs_pf;
  input wire [CW-1:0] regs_start_time;
  input wire [CODEW-1:0] regs_code;

  output wire ctrl_busy_s2;
  output wire ctrl_config_s2;
  output wire ctrl_late_s2;
  output reg [PHW-1:0] ctrl_phase;
  output reg ctrl_valid;
  output wire ctrl_valid_seen;
  output wire ctrl_done_ev;

  output reg acc_valid;
  output reg acc_first;
  output reg [ABW-1:0] acc_word;
  output reg corr_start;
  output reg det_start;
  output reg stamp_start;
  output reg flush;
  output reg [KW-1:0] run_k;
  output reg [SW-1:0] run_s;
  output reg [CODEW-1:0] run_code;
  output reg [RWW-1:0] run_words;
  output reg [NSW-1:0] run_ns;
  output reg [NLW-1:0] run_nl;
  output reg [WW-1:0] run_w;
  output reg [NFW-1:0] run_nf;
  output reg [PFW-1:0] run_pf;
  output reg [CW-1:0] run_t0;

  // ---------------------------------------------------------------------------
  // Request pipeline
  // ---------------------------------------------------------------------------
  // A start accepted at clock k is checked over clocks k and k + 1 and
  // decided in clock k + 2. The configuration registers take every write in
  // its own acceptance clock, so during clocks k and k + 1 they hold exactly
  // what the writes before the start left, and both stages read them live.
  reg start_s1;
  reg start_s2;
  reg abort_s1;
  reg abort_s2;
  reg [1:0] mode_s1;
  reg [1:0] mode_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1 <= 1'b0;
      start_s2 <= 1'b0;
      abort_s1 <= 1'b0;
      abort_s2 <= 1'b0;
      mode_s1  <= HCE_CIR_START_NONE;
      mode_s2  <= HCE_CIR_START_NONE;
    end else begin
      start_s1 <= regs_start_s0;
      start_s2 <= start_s1;
      abort_s1 <= regs_abort_s0;
      abort_s2 <= abort_s1;
      mode_s1  <= regs_mode_s0;
      mode_s2  <= mode_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Check, clock k
  // ---------------------------------------------------------------------------
  reg [KSW-1:0] words_s1;
  reg range_bad_s1;
  reg [HCE_CHUNKED_WIDTH-1:0] late_diff_s1;
  reg [HCE_CHUNK_SUMS_WIDTH-1:0] now_sums_s1;

  wire misaligned_s0 = (regs_mode_s0 == HCE_CIR_START_TIME) && (regs_start_time[1:0] != 2'b00);

  always @(posedge clk) begin
    words_s1 <= regs_k * regs_s;
    range_bad_s1 <= (regs_k == {KW{1'b0}}) || (regs_s == {SW{1'b0}}) ||
        (regs_s > HCE_CIR_S_MAX) || (regs_n == {NW{1'b0}}) || (regs_n > HCE_CIR_N_MAX) ||
        (regs_nl > HCE_CIR_NL_MAX) || (regs_w == {WW{1'b0}}) || misaligned_s0;
    late_diff_s1 <= chunk_diff(regs_start_time, regs_count_s0);
    now_sums_s1 <= chunk_sum(regs_count_s0, NOW_LEAD);
  end

  // ---------------------------------------------------------------------------
  // Check and snapshot, clock k + 1
  // ---------------------------------------------------------------------------
  wire [PW-1:0] samples_s1 = {words_s1, 2'b00};
  wire [PW-1:0] half_s1 = {1'b0, words_s1, 1'b0};
  wire [PW-1:0] noise_len_s1 = {{(PW - 1) {1'b0}}, 1'b1} << regs_nl;
  wire window_bad_s1 = ({{(PW - NSW) {1'b0}}, regs_ns} >= samples_s1) ||
      (noise_len_s1 > samples_s1) || ({{(PW - WW) {1'b0}}, regs_w} > half_s1);
  wire words_bad_s1 = (words_s1 < WORDS_MIN) || (words_s1 > WORDS_MAX);

  reg config_bad_s2;
  reg late_s2;
  reg [TW-1:0] span_a_s2;
  reg [TW-1:0] span_b_s2;
  reg [KW-1:0] snap_k;
  reg [SW-1:0] snap_s;
  reg [CODEW-1:0] snap_code;
  reg [RWW-1:0] snap_words;
  reg [ABW-1:0] snap_words_last;
  reg [NW-2:0] snap_symbols_last;
  reg [NSW-1:0] snap_ns;
  reg [NLW-1:0] snap_nl;
  reg [WW-1:0] snap_w;
  reg [NFW-1:0] snap_nf;
  reg [PFW-1:0] snap_pf;
  reg [CW-1:0] snap_t0;

  // Timeline spans: S(2K - 1) - K for the correlator, KS plus the edge pass
  // for the detector
  wire [TW-1:0] search_words_s1 = ({1'b0, regs_w} + 11'd4) >> 2;
  wire [TW-1:0] span_a_s1 = {words_s1[TW-2:0], 1'b0} - {{(TW - SW) {1'b0}}, regs_s} -
      {{(TW - KW) {1'b0}}, regs_k};
  wire [TW-1:0] span_b_s1 = words_s1[TW-1:0] + search_words_s1;

  always @(posedge clk) begin
    config_bad_s2 <= range_bad_s1 | words_bad_s1 | window_bad_s1;
    late_s2 <= (mode_s1 == HCE_CIR_START_TIME) && !at_least(late_diff_s1, LATE_BOUND);
    span_a_s2 <= span_a_s1;
    span_b_s2 <= span_b_s1;
    if (start_s1) begin
      snap_k <= regs_k;
      snap_s <= regs_s;
      snap_code <= regs_code;
      snap_words <= words_s1[RWW-1:0];
      snap_words_last <= words_s1[ABW-1:0] - 1'b1;
      snap_symbols_last <= regs_n[NW-2:0] - 1'b1;
      snap_ns <= regs_ns;
      snap_nl <= regs_nl;
      snap_w <= regs_w;
      snap_nf <= regs_nf;
      snap_pf <= regs_pf;
      snap_t0 <= (mode_s1 == HCE_CIR_START_TIME) ? regs_start_time : chunk_join(now_sums_s1);
    end
  end

  // ---------------------------------------------------------------------------
  // Events of the decision clock
  // ---------------------------------------------------------------------------
  // An event of clock x reaches the decision stage in clock x + 2, with the
  // requests accepted at x, and acts before them.
  reg accum_ev;
  reg corr_ev;
  reg det_ev;
  reg done_ev;

  reg [PHW-1:0] phase_seen;
  always @(*) begin
    phase_seen = ctrl_phase;
    if (accum_ev) begin
      phase_seen = HCE_CIR_PHASE_ACCUM;
    end
    if (corr_ev) begin
      phase_seen = HCE_CIR_PHASE_CORR;
    end
    if (det_ev) begin
      phase_seen = HCE_CIR_PHASE_DETECT;
    end
    if (done_ev) begin
      phase_seen = HCE_CIR_PHASE_DONE;
    end
  end

  assign ctrl_done_ev = done_ev;
  assign ctrl_valid_seen = ctrl_valid | done_ev;

  // ---------------------------------------------------------------------------
  // Decision, clock k + 2
  // ---------------------------------------------------------------------------
  wire phase_free = (phase_seen == HCE_CIR_PHASE_IDLE) || (phase_seen == HCE_CIR_PHASE_DONE);
  wire start_busy = start_s2 & ~phase_free;
  wire start_config = start_s2 & phase_free & config_bad_s2;
  wire start_late = start_s2 & phase_free & ~config_bad_s2 & late_s2;
  wire start_ok = start_s2 & phase_free & ~config_bad_s2 & ~late_s2;
  wire kill = abort_s2;

  assign ctrl_busy_s2   = start_busy;
  assign ctrl_config_s2 = start_config;
  assign ctrl_late_s2   = start_late;

  reg  trig_armed_q;
  wire trig_go = trig_armed_q & regs_trig_ev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_phase   <= HCE_CIR_PHASE_IDLE;
      ctrl_valid   <= 1'b0;
      trig_armed_q <= 1'b0;
    end else begin
      if (kill) begin
        ctrl_phase <= HCE_CIR_PHASE_IDLE;
      end else if (start_ok) begin
        ctrl_phase <= HCE_CIR_PHASE_ARMED;
      end else begin
        ctrl_phase <= phase_seen;
      end
      ctrl_valid <= ctrl_valid_seen & ~kill & ~start_ok;
      trig_armed_q <= ~kill & ((trig_armed_q & ~regs_trig_ev) |
                               (start_ok & (mode_s2 == HCE_CIR_START_TRIG)));
    end
  end

  // ---------------------------------------------------------------------------
  // Run parameters
  // ---------------------------------------------------------------------------
  reg [ABW-1:0] run_words_last;
  reg [NW-2:0] run_symbols_last;
  reg [TW-1:0] run_det_at;
  reg [TW-1:0] run_det_ev_at;
  reg [TW-1:0] run_stamp_at;
  reg [TW-1:0] run_done_ev_at;

  // Trigger time to t0, two clocks after the capture
  reg [HCE_CHUNK_SUMS_WIDTH-1:0] trig_sums_q;
  reg [CW-1:0] trig_t0_q;

  always @(posedge clk) begin
    trig_sums_q <= chunk_sum(regs_trig_time, TRIG_LEAD);
    trig_t0_q   <= chunk_join(trig_sums_q);
  end

  reg trig_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_k            <= {KW{1'b0}};
      run_s            <= {SW{1'b0}};
      run_code         <= {CODEW{1'b0}};
      run_words        <= {RWW{1'b0}};
      run_ns           <= {NSW{1'b0}};
      run_nl           <= {NLW{1'b0}};
      run_w            <= {WW{1'b0}};
      run_nf           <= {NFW{1'b0}};
      run_pf           <= {PFW{1'b0}};
      run_t0           <= {CW{1'b0}};
      run_words_last   <= {ABW{1'b0}};
      run_symbols_last <= {(NW - 1) {1'b0}};
      run_det_at       <= {TW{1'b0}};
      run_det_ev_at    <= {TW{1'b0}};
      run_stamp_at     <= {TW{1'b0}};
      run_done_ev_at   <= {TW{1'b0}};
    end else if (start_ok) begin
      run_k            <= snap_k;
      run_s            <= snap_s;
      run_code         <= snap_code;
      run_words        <= snap_words;
      run_ns           <= snap_ns;
      run_nl           <= snap_nl;
      run_w            <= snap_w;
      run_nf           <= snap_nf;
      run_pf           <= snap_pf;
      run_t0           <= snap_t0;
      run_words_last   <= snap_words_last;
      run_symbols_last <= snap_symbols_last;
      run_det_at       <= span_a_s2 + DET_AT;
      run_det_ev_at    <= span_a_s2 + DET_EV_AT;
      run_stamp_at     <= span_a_s2 + span_b_s2 + STAMP_AT;
      run_done_ev_at   <= span_a_s2 + span_b_s2 + DONE_EV_AT;
    end else if (trig_load_q) begin
      run_t0 <= trig_t0_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Wait for t0
  // ---------------------------------------------------------------------------
  // The wait count is the sample count two clocks ahead, so a compare split
  // over two clocks starts the first word exactly at m0.
  localparam HIGH_WIDTH = CW - 32;
  localparam [31:0] LO_BEFORE_LAST = 32'hFFFF_FFFF - 2 * COUNT_STEP[31:0] + 1;

  reg [31:0] ahead_lo_q;
  reg [HIGH_WIDTH-1:0] ahead_hi_q;
  reg ahead_carry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_lo_q    <= AHEAD_RESET[31:0];
      ahead_hi_q    <= {HIGH_WIDTH{1'b0}};
      ahead_carry_q <= 1'b0;
    end else begin
      ahead_lo_q    <= ahead_lo_q + COUNT_STEP[31:0];
      ahead_hi_q    <= ahead_hi_q + {{(HIGH_WIDTH - 1) {1'b0}}, ahead_carry_q};
      ahead_carry_q <= (ahead_lo_q == LO_BEFORE_LAST);
    end
  end

  wire [CW-1:0] ahead_count = {ahead_hi_q, ahead_lo_q};

  reg wait_q;
  reg wait_seen_q;
  reg [HCE_CHUNKS-1:0] wait_equal_q;
  integer part;

  always @(posedge clk) begin
    for (part = 0; part < HCE_CHUNKS; part = part + 1) begin
      wait_equal_q[part] <= (ahead_count[part*HCE_CHUNK+:HCE_CHUNK] ==
                             run_t0[part*HCE_CHUNK+:HCE_CHUNK]);
    end
  end

  wire wait_hit = wait_q & wait_seen_q & (&wait_equal_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q      <= 1'b0;
      wait_seen_q <= 1'b0;
      trig_load_q <= 1'b0;
    end else begin
      wait_q <= ~kill & ((wait_q & ~wait_hit) | trig_load_q |
                         (start_ok & (mode_s2 != HCE_CIR_START_TRIG)));
      wait_seen_q <= ~kill & wait_q & ~wait_hit;
      trig_load_q <= ~kill & trig_go;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulation counters
  // ---------------------------------------------------------------------------
  reg [NW-2:0] symbol_q;
  wire word_last = (acc_word == run_words_last);
  wire symbol_last = (symbol_q == run_symbols_last);
  wire acc_last = acc_valid & word_last & symbol_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid <= 1'b0;
      acc_first <= 1'b0;
      acc_word  <= {ABW{1'b0}};
      symbol_q  <= {(NW - 1) {1'b0}};
    end else if (kill) begin
      acc_valid <= 1'b0;
      acc_first <= 1'b0;
      acc_word  <= {ABW{1'b0}};
      symbol_q  <= {(NW - 1) {1'b0}};
    end else if (wait_hit) begin
      acc_valid <= 1'b1;
      acc_first <= 1'b1;
      acc_word  <= {ABW{1'b0}};
      symbol_q  <= {(NW - 1) {1'b0}};
    end else if (acc_valid) begin
      acc_valid <= ~acc_last;
      if (word_last) begin
        acc_first <= 1'b0;
        acc_word  <= {ABW{1'b0}};
        symbol_q  <= symbol_q + 1'b1;
      end else begin
        acc_word <= acc_word + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Timeline after the last word
  // ---------------------------------------------------------------------------
  reg post_q;
  reg [TW-1:0] post_count_q;
  reg [1:0] accum_ev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q       <= 1'b0;
      post_count_q <= {TW{1'b0}};
      accum_ev_q   <= 2'b00;
      accum_ev     <= 1'b0;
      corr_ev      <= 1'b0;
      det_ev       <= 1'b0;
      done_ev      <= 1'b0;
      corr_start   <= 1'b0;
      det_start    <= 1'b0;
      stamp_start  <= 1'b0;
      flush        <= 1'b0;
    end else begin
      flush <= kill;
      if (kill) begin
        post_q       <= 1'b0;
        post_count_q <= {TW{1'b0}};
        accum_ev_q   <= 2'b00;
        accum_ev     <= 1'b0;
        corr_ev      <= 1'b0;
        det_ev       <= 1'b0;
        done_ev      <= 1'b0;
        corr_start   <= 1'b0;
        det_start    <= 1'b0;
        stamp_start  <= 1'b0;
      end else begin
        if (acc_last) begin
          post_q       <= 1'b1;
          post_count_q <= {{(TW - 1) {1'b0}}, 1'b1};
        end else if (post_q) begin
          post_q       <= (post_count_q != run_done_ev_at);
          post_count_q <= post_count_q + 1'b1;
        end
        accum_ev_q  <= {accum_ev_q[0], wait_hit};
        accum_ev    <= accum_ev_q[1];
        corr_ev     <= post_q && (post_count_q == CORR_EV_AT);
        corr_start  <= post_q && (post_count_q == CORR_AT);
        det_start   <= post_q && (post_count_q == run_det_at);
        det_ev      <= post_q && (post_count_q == run_det_ev_at);
        stamp_start <= post_q && (post_count_q == run_stamp_at);
        done_ev     <= post_q && (post_count_q == run_done_ev_at);
      end
    end
  end

endmodule
