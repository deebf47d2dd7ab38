// ============================================================================
// hce_seq_checker.sv  Commit port and host port assertions
// ============================================================================

module hce_seq_checker #(
    parameter int TAPS = 12,
    parameter int FIELD_WIDTH = 341,
    parameter int STABLE_BEFORE = 8,
    parameter int ACK_LIMIT = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                63:0] regs_count,
    input logic                        host_req,
    input logic                        host_ack,
    input logic [TAPS*FIELD_WIDTH-1:0] seq_pend_fields,
    input logic [            TAPS-1:0] seq_pend_mask,
    input logic                        seq_pend_valid,
    input logic                        seq_apply,
    input logic [                 1:0] seq_apply_lane,
    input logic                        seq_ev_commit,
    input logic [                63:0] pend_time,
    input logic                        commit_accept,
    input logic                        cancel_drop
);

  // The first edge is not judged. With a random start state a reset net that
  // starts low never falls, so the flops keep their start values until then.
  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Apply pulse
  // --------------------------------------------------------------------------
  a_apply_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) seq_apply |-> seq_pend_valid)
  else $fatal(1, "a_apply_needs_pending");
  a_apply_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) seq_apply |=> !seq_apply)
  else $fatal(1, "a_apply_pulse");
  a_apply_event :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) seq_apply == seq_ev_commit)
  else $fatal(1, "a_apply_event");

  // Registered at E(floor(T / 4) + 2), so sampled with the count 4 * (floor(T / 4) + 3)
  a_apply_clock :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      seq_apply |-> regs_count[63:2] == pend_time[63:2] + 62'd3)
  else $fatal(1, "a_apply_clock");
  a_apply_lane :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      seq_apply |-> seq_apply_lane == pend_time[1:0])
  else $fatal(1, "a_apply_lane");

  // --------------------------------------------------------------------------
  // Pending set stability
  // --------------------------------------------------------------------------
  int unsigned stable_clocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stable_clocks <= 0;
    end else if (!seq_pend_valid || !$stable(seq_pend_fields) || !$stable(seq_pend_mask) ||
                 !$stable(pend_time)) begin
      stable_clocks <= 0;
    end else begin
      stable_clocks <= stable_clocks + 1;
    end
  end

  a_pending_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      seq_apply |-> stable_clocks >= STABLE_BEFORE)
  else $fatal(1, "a_pending_stable");
  a_no_change_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      seq_pend_valid && $past(seq_pend_valid) && !$past(commit_accept) |->
      $stable(seq_pend_fields) && $stable(seq_pend_mask) && $stable(pend_time))
  else $fatal(1, "a_no_change_while_pending");

  // --------------------------------------------------------------------------
  // Order of commits
  // --------------------------------------------------------------------------
  int unsigned accepted;
  int unsigned applied;
  int unsigned dropped;
  logic [63:0] last_applied_time;
  logic any_applied;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted          <= 0;
      applied           <= 0;
      dropped           <= 0;
      last_applied_time <= 64'd0;
      any_applied       <= 1'b0;
    end else begin
      accepted <= accepted + commit_accept;
      dropped  <= dropped + cancel_drop;
      if (seq_apply) begin
        applied           <= applied + 1;
        last_applied_time <= pend_time;
        any_applied       <= 1'b1;
      end
    end
  end

  a_accept_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) commit_accept |-> !seq_pend_valid)
  else $fatal(1, "a_accept_when_idle");
  a_apply_once :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      seq_apply |-> applied + dropped < accepted)
  else $fatal(1, "a_apply_once");
  a_apply_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      seq_apply && any_applied |-> pend_time > last_applied_time)
  else $fatal(1, "a_apply_in_order");
  a_pending_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $fell(seq_pend_valid) |-> $past(seq_apply) || $past(cancel_drop))
  else $fatal(1, "a_pending_ends");
  a_drop_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) cancel_drop |-> seq_pend_valid)
  else $fatal(1, "a_drop_only_pending");

  // --------------------------------------------------------------------------
  // Host port
  // --------------------------------------------------------------------------
  logic host_open;
  int unsigned host_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open <= 1'b0;
      host_age  <= 0;
    end else if (host_req) begin
      host_open <= 1'b1;
      host_age  <= 1;
    end else if (host_ack) begin
      host_open <= 1'b0;
      host_age  <= 0;
    end else if (host_open) begin
      host_age <= host_age + 1;
    end
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) host_req |-> !host_open)
  else $fatal(1, "a_one_request");
  a_ack_answers :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) host_ack |-> host_open)
  else $fatal(1, "a_ack_answers");
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) host_open |-> host_age <= ACK_LIMIT)
  else $fatal(1, "a_ack_bound");

endmodule
