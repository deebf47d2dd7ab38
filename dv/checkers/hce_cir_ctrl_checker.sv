// ============================================================================
// hce_cir_ctrl_checker.sv  CIR run control and register unit assertions
// ============================================================================

module hce_cir_ctrl_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [ 63:0] regs_count_s0,
    input logic [ 63:0] regs_trig_time,
    input logic         start_s2,
    input logic         abort_s2,
    input logic [  1:0] mode_s2,
    input logic [  2:0] phase_seen,
    input logic         busy,
    input logic         config_bad,
    input logic         late,
    input logic         start_ok,
    input logic [ 63:0] snap_t0,
    input logic         trig_load,
    input logic [ 63:0] trig_t0,
    input logic [  2:0] ctrl_phase,
    input logic         ctrl_valid,
    input logic         accum_ev,
    input logic         corr_ev,
    input logic         det_ev,
    input logic         done_ev,
    input logic         acc_valid,
    input logic         acc_first,
    input logic [  8:0] acc_word,
    input logic         corr_start,
    input logic         det_start,
    input logic         stamp_start,
    input logic         flush,
    input logic [  6:0] run_k,
    input logic [  4:0] run_s,
    input logic [253:0] run_code,
    input logic [  9:0] run_words,
    input logic [ 10:0] run_ns,
    input logic [  3:0] run_nl,
    input logic [  9:0] run_w,
    input logic [ 15:0] run_nf,
    input logic [  7:0] run_pf,
    input logic [ 63:0] run_t0,
    input logic [ 11:0] run_symbols_last
);

  // Timeline constants of the specification
  localparam longint L0 = 8;
  localparam longint L1 = 8;
  localparam longint DoneFixed = 200;
  localparam longint CorrAfterLast = 5;
  localparam longint DetectFrom = 139;
  localparam longint DetFixed = 33;

  localparam logic [2:0] Idle = 3'd0;
  localparam logic [2:0] Armed = 3'd1;
  localparam logic [2:0] Accum = 3'd2;
  localparam logic [2:0] Corr = 3'd3;
  localparam logic [2:0] Detect = 3'd4;
  localparam logic [2:0] Done = 3'd5;

  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Start and abort outcomes
  // --------------------------------------------------------------------------
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) !(start_s2 && abort_s2))
  else $fatal(1, "a_one_request");
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      start_s2 ? $onehot({busy, config_bad, late, start_ok}) :
                 !(busy || config_bad || late || start_ok))
  else $fatal(1, "a_one_outcome");
  a_busy_outside_free :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      start_s2 |-> busy == !(phase_seen == Idle || phase_seen == Done))
  else $fatal(1, "a_busy_outside_free");
  a_late_only_at_time :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) late |-> mode_s2 == 2'd2)
  else $fatal(1, "a_late_only_at_time");
  a_start_arms :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      start_ok |=> ctrl_phase == Armed && !ctrl_valid)
  else $fatal(1, "a_start_arms");
  a_start_now_t0 :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      start_ok && mode_s2 == 2'd1 |-> snap_t0 == regs_count_s0 + 64'(4 * (L0 - 2)))
  else $fatal(1, "a_start_now_t0");
  a_trigger_t0 :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      trig_load |-> trig_t0 == $past(regs_trig_time) + 64'(4 * L1))
  else $fatal(1, "a_trigger_t0");
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      abort_s2 |=> ctrl_phase == Idle && !ctrl_valid && flush &&
      !(acc_valid || corr_start || det_start || stamp_start || accum_ev || corr_ev || det_ev ||
        done_ev))
  else $fatal(1, "a_abort_idle");
  a_flush_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) flush |-> $past(abort_s2))
  else $fatal(1, "a_flush_after_abort");

  // Run parameters change only at an accepted start, and t0 also at the
  // trigger of a trigger start
  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      !$past(start_ok) && $past(rst_n) |->
      $stable({run_k, run_s, run_code, run_words, run_ns, run_nl, run_w, run_nf, run_pf,
               run_symbols_last}))
  else $fatal(1, "a_run_stable");
  a_run_t0_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      !$past(start_ok) && !$past(trig_load) && $past(rst_n) |-> $stable(run_t0))
  else $fatal(1, "a_run_t0_stable");
  a_run_words :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(start_ok) |-> 12'(run_words) == 12'(run_k) * 12'(run_s))
  else $fatal(1, "a_run_words");

  // --------------------------------------------------------------------------
  // Phase order
  // --------------------------------------------------------------------------
  a_phase_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) ctrl_phase <= Done)
  else $fatal(1, "a_phase_legal");
  a_valid_in_done :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) ctrl_valid == (ctrl_phase == Done))
  else $fatal(1, "a_valid_in_done");
  a_accum_from_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) accum_ev |-> ctrl_phase == Armed)
  else $fatal(1, "a_accum_from_armed");
  a_corr_from_accum :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) corr_ev |-> ctrl_phase == Accum)
  else $fatal(1, "a_corr_from_accum");
  a_detect_from_corr :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) det_ev |-> ctrl_phase == Corr)
  else $fatal(1, "a_detect_from_corr");
  a_done_from_detect :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) done_ev |-> ctrl_phase == Detect)
  else $fatal(1, "a_done_from_detect");

  // A change of phase is one event, a start or an abort. An event and a
  // start of one clock take DETECT to ARMED, and an abort wins over all.
  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) && ctrl_phase != $past(ctrl_phase) |->
      ctrl_phase == Idle ||
      ctrl_phase == Armed && ($past(ctrl_phase) inside {Idle, Done, Detect}) ||
      ctrl_phase == Accum && $past(ctrl_phase) == Armed ||
      ctrl_phase == Corr && $past(ctrl_phase) == Accum ||
      ctrl_phase == Detect && $past(ctrl_phase) == Corr ||
      ctrl_phase == Done && $past(ctrl_phase) == Detect)
  else $fatal(1, "a_phase_step");

  // --------------------------------------------------------------------------
  // Accumulation words
  // --------------------------------------------------------------------------
  a_first_word_at_t0 :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $rose(acc_valid) |-> regs_count_s0 == run_t0 && acc_first && acc_word == 9'd0)
  else $fatal(1, "a_first_word_at_t0");
  a_word_step :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      acc_valid && $past(acc_valid) |->
      10'(acc_word) == ((10'($past(acc_word)) + 10'd1 == run_words) ? 10'd0 :
                        10'($past(acc_word)) + 10'd1))
  else $fatal(1, "a_word_step");
  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      acc_valid |-> 10'(acc_word) < run_words)
  else $fatal(1, "a_word_range");
  a_first_symbol :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      acc_valid && $past(acc_valid) && acc_word != 9'd0 |-> acc_first == $past(acc_first))
  else $fatal(1, "a_first_symbol");
  a_first_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      acc_valid && $past(acc_valid) && acc_word == 9'd0 |-> !acc_first)
  else $fatal(1, "a_first_ends");

  // --------------------------------------------------------------------------
  // Timeline after the last word
  // --------------------------------------------------------------------------
  // A reference of the specification's timeline: the word count of the run
  // and, from its last word, the clocks of every unit start and of DONE.
  longint cycle;
  longint words_seen;
  longint expect_corr;
  longint expect_det;
  longint expect_stamp;
  longint expect_done;
  logic acc_valid_last;
  longint run_count;
  longint span;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle          <= 0;
      words_seen     <= 0;
      expect_corr    <= -1;
      expect_det     <= -1;
      expect_stamp   <= -1;
      expect_done    <= -1;
      acc_valid_last <= 1'b0;
    end else begin
      cycle          <= cycle + 1;
      acc_valid_last <= acc_valid;
      if (acc_valid) begin
        words_seen <= acc_valid_last ? words_seen + 1 : 1;
      end
      if (judged && flush) begin
        expect_corr  <= -1;
        expect_det   <= -1;
        expect_stamp <= -1;
        expect_done  <= -1;
      end else if (judged && acc_valid_last && !acc_valid) begin
        run_count = (longint'(run_symbols_last) + 1) * longint'(run_words);
        a_word_count :
        assert (words_seen == run_count)
        else $fatal(1, "a_word_count: %0d words, %0d expected", words_seen, run_count);
        span = longint'(run_s) * (2 * longint'(run_k) - 1) - longint'(run_k);
        expect_corr  <= cycle - 1 + CorrAfterLast;
        expect_det   <= cycle - 1 + span + DetectFrom;
        expect_stamp <= cycle - 1 + span + DetectFrom + longint'(run_words) + (longint'(run_w) + 4) / 4 +
            DetFixed;
        expect_done <= cycle - 1 + 3 * longint'(run_words) - longint'(run_s) - longint'(run_k) +
            (longint'(run_w) + 4) / 4 + DoneFixed + 2;
      end
      if (judged && !flush) begin
        a_corr_start_clock :
        assert (corr_start == (cycle == expect_corr))
        else $fatal(1, "a_corr_start_clock");
        a_det_start_clock :
        assert (det_start == (cycle == expect_det))
        else $fatal(1, "a_det_start_clock");
        a_stamp_start_clock :
        assert (stamp_start == (cycle == expect_stamp))
        else $fatal(1, "a_stamp_start_clock");
        a_done_clock :
        assert (done_ev == (cycle == expect_done))
        else $fatal(1, "a_done_clock");
      end
    end
  end

  // The phase events reach the decision stage two clocks after their own
  // clocks m0, m_last + 1 and c, unless an abort of one of those clocks
  // cleared them
  a_accum_event :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $rose(acc_valid) |-> ##2 accum_ev || flush || $past(flush))
  else $fatal(1, "a_accum_event");
  a_corr_event :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $fell(acc_valid) && !flush |-> ##2 corr_ev || flush || $past(flush))
  else $fatal(1, "a_corr_event");
  a_detect_event :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      det_start |-> ##2 det_ev || flush || $past(flush))
  else $fatal(1, "a_detect_event");

endmodule

// ============================================================================
// Register unit, bound into hce_cir_regs
// ============================================================================

module hce_cir_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        wr_valid_s0,
    input logic        rd_valid_s0,
    input logic        b_push,
    input logic        r_push,
    input logic [31:0] r_data,
    input logic [ 1:0] r_resp,
    input logic        host_rd_en,
    input logic        ctrl_valid_seen,
    input logic        irq,
    input logic [ 4:0] status,
    input logic [ 4:0] irq_en,
    input logic [ 4:0] clear,
    input logic [ 4:0] flags,
    input logic [ 4:0] event_set,
    input logic [63:0] regs_count_s0
);

  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  // Clocks out of reset, so that a check reaching back never sees the
  // pipelines cleared by a reset
  logic [3:0] up;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up <= 4'b0000;
    end else begin
      up <= {up[2:0], 1'b1};
    end
  end

  // --------------------------------------------------------------------------
  // Fixed latencies
  // --------------------------------------------------------------------------
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      up[3] |-> r_push == $past(rd_valid_s0, 4))
  else $fatal(1, "a_read_latency");
  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      up[2] |-> b_push == $past(wr_valid_s0, 3))
  else $fatal(1, "a_write_latency");
  a_error_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      r_push && r_resp == 2'b10 |-> r_data == 32'd0)
  else $fatal(1, "a_error_data_zero");

  // A window read reaches the CIR memory only with a valid result
  a_window_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) host_rd_en |-> ctrl_valid_seen)
  else $fatal(1, "a_window_read_valid");

  // --------------------------------------------------------------------------
  // Status and interrupt
  // --------------------------------------------------------------------------
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> irq == $past(|(status & irq_en)))
  else $fatal(1, "a_irq_registered");
  a_status_falls_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> ($past(status) & ~status & ~$past(clear)) == 5'd0)
  else $fatal(1, "a_status_falls_by_clear");
  a_status_rises_by_event :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> (status & ~$past(status) & ~$past(event_set | flags)) == 5'd0)
  else $fatal(1, "a_status_rises_by_event");
  a_write_flag_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> ($past(flags) & ~status) == 5'd0)
  else $fatal(1, "a_write_flag_kept");

  // --------------------------------------------------------------------------
  // Sample count
  // --------------------------------------------------------------------------
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      up[1] |-> regs_count_s0 == $past(regs_count_s0) + 64'd4)
  else $fatal(1, "a_count_step");
  a_count_start :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      !$past(rst_n) |-> regs_count_s0 == 64'd0)
  else $fatal(1, "a_count_start");

endmodule
