// ============================================================================
// hce_seq_checker.sv  Commit port, playback and host port assertions
// ============================================================================

module hce_seq_checker #(
    parameter int TAPS = 12,
    parameter int FIELD_WIDTH = 341,
    parameter int TIME_WIDTH = 64,
    parameter int GROUP_MAX = 12,
    parameter int BANK_RECORDS = 128,
    parameter int STABLE_BEFORE = 8,
    parameter int APPLY_DELAY = 3,
    parameter int FETCH_BOUND = 20,
    parameter int STOP_HOLD = 15,
    parameter int SPACING = 128,
    parameter int FIRST_SLACK = 20,
    parameter int COMMIT_LEAD = 64,
    parameter int FETCH_LAST = (GROUP_MAX + 2 > 10) ? GROUP_MAX + 2 : 10
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [          TIME_WIDTH-1:0] regs_count,
    input logic                            commit_cmd,
    input logic                            cancel_cmd,
    input logic                            start_cmd,
    input logic                            arm_cmd,
    input logic                            stop_cmd,
    input logic                            bank_arm_cmd,
    input logic                            ram_write,
    input logic                            ram_write_bank,
    input logic [                     1:0] owned,
    input logic                            fetch_bank,
    input logic                            stop_hold,
    input logic                            stopping,
    input logic                            host_live,
    input logic [    TAPS*FIELD_WIDTH-1:0] seq_pend_fields,
    input logic [                TAPS-1:0] seq_pend_mask,
    input logic                            seq_pend_valid,
    input logic                            seq_apply,
    input logic [                     1:0] seq_apply_lane,
    input logic                            seq_ev_commit,
    input logic                            seq_ev_late,
    input logic [          TIME_WIDTH-1:0] pend_time,
    input logic                            pend_armed,
    input logic                            pend_group,
    input logic                            pend_late,
    input logic                            pend_commit,
    input logic                            pend_drain,
    input logic                            play_running,
    input logic                            commit_accept,
    input logic                            transfer,
    input logic [          TIME_WIDTH-1:0] group_time,
    input logic                            group_late,
    input logic                            cancel_drop,
    input logic                            slot_kill,
    input logic                            slot_done,
    input logic                            play_idle,
    input logic                            stage_write,
    input logic                            record_write,
    input logic                            stage_clear,
    input logic [    TAPS*FIELD_WIDTH-1:0] stage_fields,
    input logic [            TAPS*512-1:0] stage_record,
    input logic [      2*BANK_RECORDS-1:0] shadow_last,
    input logic                            group_start,
    input logic                            group_bank,
    input logic [$clog2(BANK_RECORDS)-1:0] group_first,
    input logic [  $clog2(BANK_RECORDS):0] group_last,
    input logic                            group_overflow,
    input logic [                TAPS-1:0] group_mask,
    input logic                            fetch_req,
    input logic                            fetch_grant,
    input logic [$clog2(BANK_RECORDS)-1:0] fetch_record,
    input logic [                   511:0] fetch_data,
    input logic                            fetch_active,
    input logic                            fetch_staged,
    input logic [                     4:0] stop_hold_count,
    input logic [                     2:1] host_accepted,
    input logic                            pend_bank,
    input logic                            pend_end_bank,
    input logic                            fetch_end_bank,
    input logic                            fetch_overflow,
    input logic [                     7:1] fetch_stage_done,
    input logic [                     1:0] fetch_limit_init,
    input logic [          TIME_WIDTH-1:0] fetch_limit,
    input logic                            play_first,
    input logic [          TIME_WIDTH-1:0] play_start_time,
    input logic [          TIME_WIDTH-1:0] bank0_arm_time,
    input logic [          TIME_WIDTH-1:0] bank1_arm_time,
    input logic [          TIME_WIDTH-1:0] stop_count,
    input logic                            fetch_scenario_end,
    input logic                            slot_mark_drain,
    input logic [          TIME_WIDTH-1:0] fetch_time,
    input logic                            play_armed
);

  // The first edge is not judged. With a random start state a reset net that
  // starts low never falls, so the flops keep their start values until then.
  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  localparam int CW = TIME_WIDTH - 2;

  wire [CW-1:0] count_clock = regs_count[TIME_WIDTH-1:2];
  wire [CW-1:0] pend_clock = pend_time[TIME_WIDTH-1:2];
  wire [CW-1:0] group_clock = group_time[TIME_WIDTH-1:2];
  wire pend_load = commit_accept | transfer;
  wire slot_end = seq_apply | slot_done;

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
      seq_apply |-> count_clock == pend_clock + CW'(APPLY_DELAY))
  else $fatal(1, "a_apply_clock");
  a_apply_lane :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      seq_apply |-> seq_apply_lane == pend_time[1:0])
  else $fatal(1, "a_apply_lane");
  a_late_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_armed && pend_late |-> !seq_pend_valid)
  else $fatal(1, "a_late_not_applied");
  a_late_completes :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      slot_done && pend_late |-> count_clock == pend_clock + CW'(APPLY_DELAY))
  else $fatal(1, "a_late_completes");

  // --------------------------------------------------------------------------
  // Pending set stability and atomicity
  // --------------------------------------------------------------------------
  // Edges from the load edge, so at the apply it counts the clocks the
  // pending set has stood before the apply edge
  int unsigned load_clocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_clocks <= 0;
    end else if (pend_load) begin
      load_clocks <= 0;
    end else begin
      load_clocks <= load_clocks + 1;
    end
  end

  a_pending_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      seq_apply |-> load_clocks >= STABLE_BEFORE)
  else $fatal(1, "a_pending_stable");
  a_no_change_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) pend_armed && $past(
      pend_armed
  ) && !$past(
      pend_load
  ) |-> $stable(
      seq_pend_fields
  ) && $stable(
      seq_pend_mask
  ) && $stable(
      pend_time
  ))
  else $fatal(1, "a_no_change_while_pending");

  // Every field of a masked tap comes from staging as it stood at the load
  logic [TAPS*FIELD_WIDTH-1:0] fields_at_load;
  always @(posedge clk) begin
    fields_at_load <= stage_fields;
  end

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      a_fields_from_staging :
      assert property (@(posedge clk) disable iff (!rst_n || !judged) $past(
          pend_load
      ) && seq_pend_mask[tap] |-> seq_pend_fields[tap*FIELD_WIDTH+:FIELD_WIDTH] ==
          fields_at_load[tap*FIELD_WIDTH+:FIELD_WIDTH])
      else $fatal(1, "a_fields_from_staging");
    end
  endgenerate

  // Staging belongs to one writer at a time, and no group's staging is
  // written by the host
  a_staging_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      !(stage_write && (record_write || stage_clear)))
  else $fatal(1, "a_staging_one_writer");
  a_host_staging_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) stage_write |-> play_idle)
  else $fatal(1, "a_host_staging_when_idle");


  // --------------------------------------------------------------------------
  // Group atomicity
  // --------------------------------------------------------------------------
  // A group is the records from its first up to the first LAST_GROUP, the
  // mask is the taps they name, and each tap holds the last record naming
  // it. The ghost keeps, per tap, the fetched record of the highest index.
  localparam int RB = $clog2(BANK_RECORDS);
  localparam logic [511:0] WORD_MASKS = {
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h000F_FFFF,
    32'h000F_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h001F_FFFF,
    32'hFFFF_FFFF,
    32'hC00F_017F
  };

  logic expected_found;
  logic [RB:0] expected_last;
  always_comb begin
    expected_found = 1'b0;
    expected_last  = '0;
    for (int i = GROUP_MAX - 1; i >= 0; i--) begin
      if (int'(group_first) + i < BANK_RECORDS &&
          shadow_last[int'(group_bank)*BANK_RECORDS+int'(group_first)+i]) begin
        expected_found = 1'b1;
        expected_last  = (RB + 1)'(int'(group_first) + i);
      end
    end
  end

  a_group_extent :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      group_start |-> (group_overflow == !expected_found) &&
      (group_overflow || group_last == expected_last))
  else $fatal(1, "a_group_extent");

  logic data_phase;
  logic [RB-1:0] data_record;
  logic [TAPS-1:0] ghost_mask;
  logic [RB-1:0] ghost_index[TAPS];
  logic [511:0] ghost_record[TAPS];
  wire [3:0] fetch_tap = fetch_data[19:16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_phase <= 1'b0;
      ghost_mask <= '0;
    end else begin
      data_phase  <= fetch_req & fetch_grant;
      data_record <= fetch_record;
      if (group_start) begin
        ghost_mask <= '0;
      end else if (data_phase && fetch_tap < TAPS) begin
        if (!ghost_mask[fetch_tap] || data_record > ghost_index[fetch_tap]) begin
          ghost_mask[fetch_tap]   <= 1'b1;
          ghost_index[fetch_tap]  <= data_record;
          ghost_record[fetch_tap] <= fetch_data & WORD_MASKS;
        end
      end
    end
  end

  a_group_mask :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      transfer |-> group_mask == ghost_mask)
  else $fatal(1, "a_group_mask");

  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_ghost
      a_group_record :
      assert property (@(posedge clk) disable iff (!rst_n || !judged)
          transfer && ghost_mask[tap] |-> stage_record[tap*512+:512] == ghost_record[tap])
      else $fatal(1, "a_group_record");
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Order, uniqueness and loss
  // --------------------------------------------------------------------------
  logic [TIME_WIDTH-1:0] last_end_time;
  logic any_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_end_time <= '0;
      any_end       <= 1'b0;
    end else if (slot_end) begin
      last_end_time <= pend_time;
      any_end       <= 1'b1;
    end
  end

  // A slot holds a host commit or a group, a late slot is a group that is
  // never applied, and a group not kept by a stop belongs to running playback
  // until the clock after its completion ends playback
  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_armed |-> (pend_commit || pend_group) && (!pend_late || (pend_group && !pend_commit)))
  else $fatal(1, "a_slot_kind");
  a_host_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_armed && !pend_group |-> host_live)
  else $fatal(1, "a_host_slot_live");
  a_group_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_armed && pend_group && !slot_done |-> pend_drain || play_running)
  else $fatal(1, "a_group_slot_owner");

  // A host commit accepted in the clock of the commit before it is loaded at
  // the edge that retires that commit
  a_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_load |-> !pend_armed || (slot_end && commit_accept))
  else $fatal(1, "a_load_when_free");
  a_end_needs_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) slot_end |-> pend_armed)
  else $fatal(1, "a_end_needs_slot");
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      slot_end && !pend_load |=> !pend_armed)
  else $fatal(1, "a_end_once");
  a_end_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      slot_end && any_end |-> pend_time > last_end_time)
  else $fatal(1, "a_end_in_order");
  a_slot_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) $fell(
      pend_armed
  ) |-> $past(
      slot_end
  ) || $past(
      cancel_drop
  ) || $past(
      slot_kill
  ))
  else $fatal(1, "a_slot_ends");
  a_drop_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      cancel_drop || slot_kill |-> pend_armed)
  else $fatal(1, "a_drop_only_pending");
  a_late_event :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      slot_done && pend_late |-> seq_ev_late)
  else $fatal(1, "a_late_event");

  // No pending commit or group outlives its clock
  a_slot_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_armed |-> count_clock <= pend_clock + CW'(APPLY_DELAY))
  else $fatal(1, "a_slot_not_stale");

  // A group reaches the pending set early enough to be applied at its time
  a_group_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      transfer && !group_late |-> group_clock >= count_clock + CW'(STABLE_BEFORE - 2))
  else $fatal(1, "a_group_in_time");
  a_late_group_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      transfer && group_late |-> group_clock >= count_clock + 1)
  else $fatal(1, "a_late_group_in_time");

  // A group is staged within FETCH_BOUND clocks of the start of its fetch
  int unsigned fetch_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fetch_age <= 0;
    else if (!fetch_active || fetch_staged) fetch_age <= 0;
    else fetch_age <= fetch_age + 1;
  end

  a_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) fetch_age < FETCH_BOUND)
  else $fatal(1, "a_fetch_bound");

  // --------------------------------------------------------------------------
  // Host port
  // --------------------------------------------------------------------------
  // One write is decided per clock, so at most one command acts
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $onehot0({commit_cmd, cancel_cmd, start_cmd, arm_cmd, stop_cmd, bank_arm_cmd, stage_write,
                ram_write}))
  else $fatal(1, "a_one_command");

  // The host writes only banks it owns, and never beside the fetch
  a_ram_write_host_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) ram_write |-> !owned[ram_write_bank])
  else $fatal(1, "a_ram_write_host_bank");
  a_fetch_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      fetch_req && !stopping |-> owned[fetch_bank])
  else $fatal(1, "a_fetch_own_bank");
  a_no_bank_clash :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      !(ram_write && fetch_grant && ram_write_bank == fetch_bank))
  else $fatal(1, "a_no_bank_clash");

  // A stop drains the group being fetched within the clocks in which host
  // commands are refused, so no host write meets a draining fetch. The age
  // of the fetch and the hold add to at least the hold loaded by the stop.
  a_drain_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) stopping |-> stop_hold)
  else $fatal(1, "a_drain_in_hold");
  a_commit_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      commit_cmd |-> !stop_hold && !stopping)
  else $fatal(1, "a_commit_when_free");
  a_drain_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      stopping && fetch_active && !fetch_staged |-> stop_hold_count + fetch_age >= STOP_HOLD + 1)
  else $fatal(1, "a_drain_fetch_hold");
  a_drain_staged_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      stopping && fetch_staged |-> stop_hold_count >= STOP_HOLD - FETCH_LAST)
  else $fatal(1, "a_drain_staged_hold");
  a_drain_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      stopping && !fetch_active |-> stop_hold_count >= 1)
  else $fatal(1, "a_drain_done_hold");
  a_drain_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      stopping && pend_armed |-> pend_drain && !fetch_active)
  else $fatal(1, "a_drain_slot");
  a_fetch_last :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) fetch_age <= FETCH_LAST)
  else $fatal(1, "a_fetch_last");
  // A group is drained only when its completion floor lies inside the lead
  // of the stop. Until its seventh stage the fetch limit is that floor.
  a_drain_floor_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      stopping && fetch_active && !fetch_stage_done[7] && fetch_limit_init == 2'b00 |->
      {1'b0, fetch_limit} < {1'b0, stop_count} + (TIME_WIDTH + 1)'(COMMIT_LEAD))
  else $fatal(1, "a_drain_floor_inside");

  // A group kept or drained after a stop and inside the stop's lead ends
  // before the hold does, and one outside it is dropped by the judge
  a_drain_slot_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_armed && pend_drain |-> stop_hold)
  else $fatal(1, "a_drain_slot_hold");
  // The stop count a kept or drained group is judged against. A later stop
  // moves the count only after the judge has decided.
  logic drain_mark;
  logic [TIME_WIDTH-1:0] drain_base;
  wire [TIME_WIDTH-1:0] drain_count = drain_mark ? stop_count : drain_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_mark <= 1'b0;
    else drain_mark <= slot_mark_drain || (transfer && stopping);
  end

  always @(posedge clk) begin
    if (drain_mark) drain_base <= stop_count;
  end

  a_drain_slot_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_armed && pend_drain &&
      {1'b0, pend_time} < {1'b0, drain_count} + (TIME_WIDTH + 1)'(COMMIT_LEAD) |->
      {1'b0, pend_clock} + CW'(APPLY_DELAY + 1) <= {1'b0, count_clock} + stop_hold_count)
  else $fatal(1, "a_drain_slot_ends");
  a_fetch_when_playing :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      fetch_active |-> play_running || stopping)
  else $fatal(1, "a_fetch_when_playing");

  // The fetch reads the bank after the slot's group, found from the slot's
  // bank and its bank end
  wire next_bank = pend_end_bank ? !pend_bank : pend_bank;
  wire fetch_next_bank = fetch_end_bank ? !fetch_bank : fetch_bank;

  a_fetch_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      !play_running && !stopping |-> !group_bank && group_first == '0 && !fetch_scenario_end)
  else $fatal(1, "a_fetch_idle");
  a_armed_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) play_armed |-> owned[0])
  else $fatal(1, "a_armed_bank");
  a_first_fetch_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      play_running && play_first && !fetch_active |->
      owned[0] && !group_bank && group_first == '0 && !fetch_scenario_end)
  else $fatal(1, "a_first_fetch_ready");
  a_fetch_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      fetch_req && !stopping |-> owned[fetch_bank])
  else $fatal(1, "a_fetch_read_owned");
  a_fetch_pointer_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      play_running && fetch_active && !fetch_overflow |-> group_bank == fetch_next_bank)
  else $fatal(1, "a_fetch_pointer_bank");
  a_fetch_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      play_running && fetch_active && !fetch_overflow && !play_first |-> fetch_bank == next_bank)
  else $fatal(1, "a_fetch_after_slot");
  a_pointer_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      play_running && !fetch_active && !play_first |-> group_bank == next_bank)
  else $fatal(1, "a_pointer_after_slot");

  // --------------------------------------------------------------------------
  // Cancel
  // --------------------------------------------------------------------------
  // A cancel drops only a host commit still in the slot. A host commit stays
  // live after its apply, when its clock has passed.
  a_cancel_host_only :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      cancel_drop |-> pend_armed && !pend_group)
  else $fatal(1, "a_cancel_host_only");
  a_host_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      host_live && !(pend_armed && !pend_group) |->
      !pend_armed && pend_clock + CW'(APPLY_DELAY + 1) <= count_clock)
  else $fatal(1, "a_host_live_slot");
  a_group_not_live :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      pend_armed && pend_group |-> !host_live)
  else $fatal(1, "a_group_not_live");
  a_accepted_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      host_live && host_accepted != 2'b00 |-> pend_armed && !pend_group)
  else $fatal(1, "a_accepted_in_slot");

  // --------------------------------------------------------------------------
  // Group time
  // --------------------------------------------------------------------------
  // The group being fetched takes its limit from the group before it, or
  // from the start time for the first group. Its fetch starts no later than
  // the clock of the group before it, unless the next bank was armed too
  // late and playback ends with an underrun first.
  wire playing = play_running || stopping;
  wire [TIME_WIDTH:0] arm_time_next = {1'b0, pend_bank ? bank0_arm_time : bank1_arm_time};
  wire bank_late = pend_armed && pend_group && pend_end_bank &&
      arm_time_next + (TIME_WIDTH + 1)'(4 * 16) > {1'b0, pend_time};
  wire group_fetched = fetch_active && !fetch_overflow;

  logic [CW-1:0] fetch_start_clock;
  always @(posedge clk) begin
    if (group_start) fetch_start_clock <= count_clock;
  end

  a_stages_when_active :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      fetch_stage_done != 7'd0 |-> fetch_active)
  else $fatal(1, "a_stages_when_active");
  wire [TIME_WIDTH-1:0] base_time = (play_first ? play_start_time : pend_time) + TIME_WIDTH'(SPACING);

  a_limit_after_stage :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      fetch_stage_done[7] |-> fetch_limit == group_time + TIME_WIDTH'(SPACING))
  else $fatal(1, "a_limit_after_stage");
  a_limit_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      playing && !play_first && !fetch_stage_done[7] |-> fetch_limit == base_time)
  else $fatal(1, "a_limit_from_slot");
  a_limit_from_start :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      playing && play_first && !fetch_stage_done[7] && fetch_limit_init == 2'b00 |->
      fetch_limit == base_time)
  else $fatal(1, "a_limit_from_start");
  a_done_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      playing && fetch_stage_done[5] && !group_late |->
      group_time == fetch_time && group_time >= base_time)
  else $fatal(1, "a_done_on_time");
  a_done_late :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      playing && fetch_stage_done[5] && group_late |-> group_time == base_time)
  else $fatal(1, "a_done_late");
  a_start_passed :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      playing |-> play_start_time <= regs_count)
  else $fatal(1, "a_start_passed");
  a_slot_left_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      play_running && !play_first && !pend_armed |->
      pend_clock + CW'(APPLY_DELAY + 1) <= count_clock)
  else $fatal(1, "a_slot_left_behind");
  a_first_fetch_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      play_running && play_first && !fetch_active |->
      {1'b0, count_clock, 2'b00} <= {1'b0, play_start_time} + (TIME_WIDTH + 1)'(FIRST_SLACK))
  else $fatal(1, "a_first_fetch_wait");
  a_first_fetch_start :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      playing && group_fetched && play_first |->
      {1'b0, fetch_start_clock, 2'b00} <= {1'b0, play_start_time} + (TIME_WIDTH + 1)'(FIRST_SLACK))
  else $fatal(1, "a_first_fetch_start");
  a_fetch_start :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      playing && group_fetched && !play_first && !bank_late |-> fetch_start_clock <= pend_clock)
  else $fatal(1, "a_fetch_start");
  a_staged_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      playing && fetch_staged && !fetch_overflow |->
      group_clock >= count_clock + CW'(STABLE_BEFORE - 2))
  else $fatal(1, "a_staged_in_time");

endmodule
