// ============================================================================
// hce_seq_formal.sv  Formal harness of the sequencer at small sizes
// ============================================================================

module hce_seq_formal (
    input logic        clk,
    input logic        wr_in,
    input logic [14:0] wr_addr_in,
    input logic [31:0] wr_data_in,
    input logic        rd_in,
    input logic [14:0] rd_addr_in,
    input logic        trig_in
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int TAPS = 2;
  localparam int GROUP_MAX = 2;
  localparam int BANK_RECORDS = 4;
  localparam int TW = 16;
  localparam int CW = TW - 2;
  localparam int TFW = 341;
  localparam int RW = 512;
  localparam int RB = 2;
  localparam int STABLE_BEFORE = 8;
  localparam int APPLY_DELAY = 3;
  localparam int FETCH_BOUND = 16;

  // Records move as whole words with one control, so one bit stands for the
  // data: DELAY_LO bit 0, which is field bit HCE_TF_DELAY_LSB of a tap.
  localparam int DATA_BIT = 32;
  localparam int FIELD_BIT = 8;

  // --------------------------------------------------------------------------
  // Reset and sample count
  // --------------------------------------------------------------------------
  logic          rst_n = 1'b0;
  logic          past_valid = 1'b0;
  logic [CW-1:0] clock_q = '0;
  wire  [TW-1:0] count_q = {clock_q, 2'b00};

  always @(posedge clk) begin
    rst_n      <= 1'b1;
    past_valid <= rst_n;
    if (rst_n) clock_q <= clock_q + CW'(1);
  end

  // Times stay below half the range, so no compare sees a wrap
  always @(*) assume (!count_q[TW-1]);

  // --------------------------------------------------------------------------
  // Host port driver
  // --------------------------------------------------------------------------
  // A write and a read may be accepted in every clock, as by the front end:
  // the slot of clock k carries the count 4k, and while a scenario RAM read
  // is outstanding no other request is accepted.
  logic          host_wr_valid = 1'b0;
  logic [  14:0] host_wr_addr;
  logic [  31:0] host_wr_data;
  logic          host_rd_valid = 1'b0;
  logic [  14:0] host_rd_addr;
  wire  [TW-1:0] host_count = (count_q >= TW'(4)) ? count_q - TW'(4) : '0;
  logic          host_wr_err;
  logic          host_wr_late;
  logic          host_wr_busy;
  logic          host_wr_prog_err;
  logic [   1:0] host_wr_bank_free;
  logic [  31:0] host_rd_data;
  logic          host_rd_err;
  logic          host_ram_done;
  logic [  31:0] host_ram_data;
  logic          ram_open_q = 1'b0;

  wire           ram_busy = ram_open_q | (host_rd_valid & host_rd_addr[14]);
  wire  [  14:0] wr_word = {wr_addr_in[14:2], 2'b00};
  wire  [   3:0] ram_word = wr_addr_in[5:2];

  function automatic logic mapped(input logic [14:0] word);
    mapped = (word[14] && word[12:8] == 5'd0) || (word >= 15'h0200 && word <= 15'h020C) ||
        (word >= 15'h0300 && word <= 15'h0314) || (word >= 15'h1000 && word < 15'h1080);
  endfunction

  always @(*) begin
    if (wr_in) begin
      assume (wr_addr_in[1:0] == 2'b00);
      assume (mapped(wr_word));
      if (wr_addr_in[14] && ram_word == 4'd15) assume (wr_data_in == 32'd0);
      if (wr_addr_in[14] && ram_word == 4'd14) assume (wr_data_in < 32'd4096);
      if (wr_word == 15'h0204) assume (wr_data_in[7] == 1'b0);
    end
    if (rd_in) begin
      assume (rd_addr_in[1:0] == 2'b00);
      assume (mapped(rd_addr_in));
    end
    if (ram_busy) assume (!wr_in && !rd_in);
  end

  always @(posedge clk) begin
    host_wr_valid <= rst_n & wr_in;
    host_rd_valid <= rst_n & rd_in;
    host_wr_addr  <= wr_word;
    host_wr_data  <= wr_data_in;
    host_rd_addr  <= rd_addr_in;
    if (!rst_n || host_ram_done) ram_open_q <= 1'b0;
    else if (host_rd_valid && host_rd_addr[14]) ram_open_q <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Trigger
  // --------------------------------------------------------------------------
  logic regs_trig = 1'b0;
  logic [TW-1:0] regs_trig_time = '0;

  always @(posedge clk) begin
    regs_trig      <= rst_n & trig_in & ~regs_trig;
    regs_trig_time <= (count_q >= TW'(4)) ? count_q - TW'(4) : count_q;
  end

  // --------------------------------------------------------------------------
  // Device
  // --------------------------------------------------------------------------
  logic [TAPS*TFW-1:0] seq_pend_fields;
  logic [    TAPS-1:0] seq_pend_mask;
  logic                seq_pend_valid;
  logic                seq_apply;
  logic [         1:0] seq_apply_lane;
  logic                seq_ev_late;
  logic                seq_ev_prog_err;
  logic                seq_ev_underrun;
  logic                seq_ev_commit;
  logic                seq_ev_bank0_free;
  logic                seq_ev_bank1_free;
  logic                seq_ev_play_end;

  hce_seq #(
      .TAPS        (TAPS),
      .GROUP_MAX   (GROUP_MAX),
      .BANK_RECORDS(BANK_RECORDS),
      .TIME_WIDTH  (TW)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_count       (count_q),
      .host_wr_valid    (host_wr_valid),
      .host_wr_addr     (host_wr_addr),
      .host_wr_data     (host_wr_data),
      .host_rd_valid    (host_rd_valid),
      .host_rd_addr     (host_rd_addr),
      .host_count       (host_count),
      .host_wr_err      (host_wr_err),
      .host_wr_late     (host_wr_late),
      .host_wr_busy     (host_wr_busy),
      .host_wr_prog_err (host_wr_prog_err),
      .host_wr_bank_free(host_wr_bank_free),
      .host_rd_data     (host_rd_data),
      .host_rd_err      (host_rd_err),
      .host_ram_done    (host_ram_done),
      .host_ram_data    (host_ram_data),
      .regs_trig        (regs_trig),
      .regs_trig_time   (regs_trig_time),
      .seq_pend_fields  (seq_pend_fields),
      .seq_pend_mask    (seq_pend_mask),
      .seq_pend_valid   (seq_pend_valid),
      .seq_apply        (seq_apply),
      .seq_apply_lane   (seq_apply_lane),
      .seq_ev_late      (seq_ev_late),
      .seq_ev_prog_err  (seq_ev_prog_err),
      .seq_ev_underrun  (seq_ev_underrun),
      .seq_ev_commit    (seq_ev_commit),
      .seq_ev_bank0_free(seq_ev_bank0_free),
      .seq_ev_bank1_free(seq_ev_bank1_free),
      .seq_ev_play_end  (seq_ev_play_end)
  );

  // --------------------------------------------------------------------------
  // Internal views
  // --------------------------------------------------------------------------
  wire             pend_armed = u_seq.pend_armed_q;
  wire  [  TW-1:0] pend_time = u_seq.pend_time_q;
  wire             pend_late = u_seq.pend_late_q;
  wire             pend_load = u_seq.commit_accept | u_seq.transfer;
  wire             transfer = u_seq.transfer;
  wire             slot_done = u_seq.slot_done_q;
  wire             slot_end = seq_apply | slot_done;
  wire             slot_drop = u_seq.cancel_drop | u_seq.slot_kill;
  wire  [  TW-1:0] group_time = u_seq.group_time;
  wire             group_late = u_seq.group_late;
  wire  [  CW-1:0] count_clock = count_q[TW-1:2];
  wire  [  CW-1:0] pend_clock = pend_time[TW-1:2];
  wire  [  CW-1:0] group_clock = group_time[TW-1:2];

  logic [TAPS-1:0] stage_bits;
  logic [TAPS-1:0] field_bits;
  logic [TAPS-1:0] record_bits;
  always @(*) begin
    for (int t = 0; t < TAPS; t++) begin
      stage_bits[t]  = u_seq.stage_fields[t*TFW+FIELD_BIT];
      field_bits[t]  = seq_pend_fields[t*TFW+FIELD_BIT];
      record_bits[t] = u_seq.stage_record[t*RW+DATA_BIT];
    end
  end

  // --------------------------------------------------------------------------
  // History
  // --------------------------------------------------------------------------
  logic            past_apply = 1'b0;
  logic            past_end = 1'b0;
  logic            past_armed = 1'b0;
  logic            past_drop = 1'b0;
  logic            past_load = 1'b0;
  logic [TAPS-1:0] past_stage_bits;
  logic [TAPS-1:0] past_field_bits;
  logic [TAPS-1:0] past_mask;
  logic [  TW-1:0] past_time;
  logic [  TW-1:0] last_end_time = '0;
  logic            any_end = 1'b0;
  logic [     4:0] load_clocks = '0;

  always @(posedge clk) begin
    past_apply      <= seq_apply;
    past_end        <= slot_end;
    past_armed      <= pend_armed;
    past_drop       <= slot_drop;
    past_load       <= pend_load;
    past_stage_bits <= stage_bits;
    past_field_bits <= field_bits;
    past_mask       <= seq_pend_mask;
    past_time       <= pend_time;
    if (slot_end) begin
      last_end_time <= pend_time;
      any_end       <= 1'b1;
    end
    if (pend_load) load_clocks <= '0;
    else if (load_clocks != 5'd31) load_clocks <= load_clocks + 5'd1;
    if (!rst_n) begin
      any_end     <= 1'b0;
      load_clocks <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Group ghost
  // --------------------------------------------------------------------------
  // The ghost keeps the LAST_GROUP bits the host wrote and, for each group,
  // the last record fetched for each tap, with the record index deciding
  // which record names a tap last.
  logic [2*BANK_RECORDS-1:0] ghost_shadow = '0;
  logic [          TAPS-1:0] ghost_mask = '0;
  logic [          TAPS-1:0] ghost_record;
  logic [       TAPS*RB-1:0] ghost_index;
  logic                      data_phase = 1'b0;
  logic [            RB-1:0] data_record;
  logic [               4:0] fetch_age = '0;

  wire                       control_write = u_seq.ram_write & (u_seq.ram_write_word == 4'd0);
  wire                       group_start = u_seq.u_fetch.group_start;
  wire  [            RB-1:0] group_first = u_seq.u_fetch.pointer_q;
  wire  [              RB:0] group_last = u_seq.u_fetch.last_index;
  wire                       group_bank = u_seq.u_fetch.bank_q;
  wire                       group_overflow = u_seq.u_fetch.overflow_s2;
  wire  [            RW-1:0] fetch_data = u_seq.fetch_data;
  wire  [               3:0] fetch_tap = fetch_data[19:16];

  // Time offsets in the RAM, written or not, stay small as well
  always @(*) begin
    if (data_phase) begin
      assume (fetch_data[15*32+:32] == 32'd0);
      assume (fetch_data[14*32+:32] < 32'd4096);
    end
  end

  // The ghost takes each accepted CONTROL word write at its decision
  always @(posedge clk) begin
    if (!rst_n) ghost_shadow <= '0;
    else if (control_write)
      ghost_shadow[{u_seq.ram_write_bank, u_seq.ram_write_record[RB-1:0]}] <=
          u_seq.ram_write_data[30];

    data_phase  <= u_seq.fetch_req & u_seq.fetch_grant;
    data_record <= u_seq.fetch_record;
    if (!rst_n || group_start) begin
      ghost_mask  <= '0;
      ghost_index <= '0;
    end else if (data_phase && fetch_tap < TAPS) begin
      if (!ghost_mask[fetch_tap[0]] || data_record > ghost_index[fetch_tap[0]*RB+:RB]) begin
        ghost_mask[fetch_tap[0]] <= 1'b1;
        ghost_index[fetch_tap[0]*RB+:RB] <= data_record;
        ghost_record[fetch_tap[0]] <= fetch_data[DATA_BIT];
      end
    end

    if (!rst_n || !u_seq.u_fetch.active_q || u_seq.u_fetch.staged_q) fetch_age <= '0;
    else if (fetch_age != 5'd31) fetch_age <= fetch_age + 5'd1;
  end

  // First LAST_GROUP bit at or after the group's first record
  logic [RB:0] ghost_last;
  logic        ghost_found;
  always @(*) begin
    ghost_last  = '0;
    ghost_found = 1'b0;
    for (int i = GROUP_MAX - 1; i >= 0; i--) begin
      if (int'(group_first) + i < BANK_RECORDS &&
          ghost_shadow[group_bank*BANK_RECORDS+int'(group_first)+i]) begin
        ghost_last  = (RB + 1)'(int'(group_first) + i);
        ghost_found = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The parts are proven one at a time and checked together to a depth.
  // Parts other than the time part may take that property as given.
`ifdef HCE_ASSUME_TIME
  always @(*) begin
    if (rst_n && transfer && !group_late)
      assume ({1'b0, group_clock} >= {1'b0, count_clock} + (CW + 1)'(STABLE_BEFORE - 2));
    if (rst_n && transfer && group_late)
      assume ({1'b0, group_clock} >= {1'b0, count_clock} + (CW + 1)'(1));
  end
`endif

`ifdef HCE_PART_APPLY
  // Apply pulse at its clock and lane, one clock long, and a late group
  // never applied but completed at its limit
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (!seq_apply || seq_pend_valid);
      assert (!seq_apply || count_clock == pend_clock + CW'(APPLY_DELAY));
      assert (!seq_apply || seq_apply_lane == pend_time[1:0]);
      assert (!(seq_apply && past_apply));
      assert (seq_apply == seq_ev_commit);
      assert (!(pend_armed && pend_late) || !seq_pend_valid);
      assert (!(slot_done && pend_late) || count_clock == pend_clock + CW'(APPLY_DELAY));
      assert (!(slot_done && pend_late) || seq_ev_late);
    end
  end
`endif

`ifdef HCE_ASSUME_HOLD
  // Proven by the host part: a drain after a stop ends within the hold
  logic past_stop_hold = 1'b0;
  always @(posedge clk) past_stop_hold <= u_seq.stop_cmd;
  always @(*) begin
    if (rst_n && past_valid) assume (!(u_seq.u_play.state_q == 2'd3) || u_seq.u_host.hold ||
                                     past_stop_hold);
  end
`endif

`ifdef HCE_PART_SLOT
  // Each commit enters a free slot and leaves it once, by its apply, its
  // completion or a drop. A slot holds a host commit or a group, a late
  // slot is a group that is never applied, and a group not kept by a stop
  // belongs to running playback.
  wire play_run = (u_seq.u_play.state_q == 2'd2);
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (!pend_armed || u_seq.pend_commit_q || u_seq.pend_group_q);
      assert (!(pend_armed && pend_late) || (u_seq.pend_group_q && !u_seq.pend_commit_q));
      assert (!(pend_armed && !u_seq.pend_group_q) ||
              (u_seq.pend_commit_q && u_seq.u_host.host_live_q));
      assert (!(pend_armed && u_seq.pend_group_q && !u_seq.pend_drain_q && !slot_done) || play_run);
      assert (!(pend_armed && u_seq.pend_drain_q) || u_seq.pend_group_q);

      // A group kept by a stop is gone before host commands are taken again
      assert (u_seq.u_host.stop_hold_q <= 5'd15);
      assert (!(u_seq.u_play.state_q == 2'd1 || play_run) || !u_seq.u_host.hold);
      assert (!(pend_armed && u_seq.pend_drain_q) || u_seq.u_host.hold);
      assert (!u_seq.u_fetch.staged_q || u_seq.u_fetch.active_q);
      assert (!pend_load || !pend_armed || (slot_end && u_seq.commit_accept));
      assert (!slot_end || pend_armed);
      assert (!past_end || !pend_armed || past_load);
      assert (!(past_armed && !pend_armed) || past_end || past_drop);
    end
  end
`endif

`ifdef HCE_PART_DRAIN
  // A drain after a stop ends while host commands are still held off, and a
  // cancel finds its commit. They depend on the fetch time and on the apply
  // compare, so they are checked to the depth of the bounded task only.
  logic past_stop_drain = 1'b0;
  always @(posedge clk) past_stop_drain <= u_seq.stop_cmd;

  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (!(u_seq.u_play.state_q == 2'd3) || u_seq.u_host.hold || past_stop_drain);
      assert (!u_seq.commit_accept || u_seq.u_play.state_q != 2'd3);

      // A cancel drops only a host commit still in the slot, which stays
      // there until its apply edge
      assert (!u_seq.cancel_drop || (pend_armed && !u_seq.pend_group_q));
      assert (!u_seq.u_host.host_live_q || (pend_armed && !u_seq.pend_group_q) ||
              {1'b0, pend_clock} + (CW + 1)'(APPLY_DELAY) <= {1'b0, count_clock});
    end
  end
`endif

`ifdef HCE_PART_HOST
  // One write is decided per clock. The host writes only banks it owns and
  // never meets the fetch on a bank, and no host commit is taken while a
  // stop holds.

  wire [7:0] commands = {u_seq.commit_accept, u_seq.cancel_drop, u_seq.start_cmd, u_seq.arm_cmd,
                         u_seq.stop_cmd, u_seq.bank_arm_cmd, u_seq.stage_write, u_seq.ram_write};

  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert ((commands & (commands - 8'd1)) == 8'd0);
      assert (!u_seq.ram_write || !u_seq.owned[u_seq.ram_write_bank]);
      assert (!(u_seq.ram_write && u_seq.fetch_grant &&
                u_seq.ram_write_bank == u_seq.fetch_bank));
      assert (!u_seq.commit_accept || !u_seq.u_host.hold);
    end
  end
`endif

`ifdef HCE_PART_ORDER
  // Commits end in time order, and nothing is lost: no slot outlives its
  // clock
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (!(slot_end && any_end) || pend_time > last_end_time);
      assert (!any_end || {1'b0, last_end_time[TW-1:2]} + (CW + 1)'(APPLY_DELAY) <= {1'b0, count_clock});
      assert (!pend_armed || {1'b0, count_clock} <= {1'b0, pend_clock} + (CW + 1)'(APPLY_DELAY));
    end
  end
`endif

`ifdef HCE_PART_FETCH
  wire [BANK_RECORDS-1:0] bank_shadow_now =
      u_seq.shadow_last[u_seq.u_fetch.bank_q*BANK_RECORDS+:BANK_RECORDS];
  wire [BANK_RECORDS-1:0] window_shift = bank_shadow_now >> u_seq.u_fetch.pointer_q;
  wire [GROUP_MAX-1:0] window_now = window_shift[GROUP_MAX-1:0];

  // A fetched group is staged within FETCH_BOUND clocks. A group being
  // fetched always has a read, a record or its last staging write under way,
  // and its time stages fill in order.
  wire [7:1] time_valid = u_seq.u_fetch.time_valid_q;
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (!(u_seq.u_fetch.active_q && !u_seq.u_fetch.overflow_q && !u_seq.u_fetch.staged_q) ||
              u_seq.u_fetch.reading_q || u_seq.u_fetch.data_valid_q ||
              u_seq.u_fetch.record_valid_q || u_seq.u_fetch.written_q);
      assert (!(u_seq.u_fetch.reading_q || u_seq.u_fetch.data_valid_q ||
                u_seq.u_fetch.record_valid_q) || u_seq.u_fetch.active_q);
      assert (!u_seq.u_fetch.written_q || time_valid[1]);
      assert ((time_valid & ~{time_valid[6:1], 1'b1}) == 7'd0);
      assert (!u_seq.u_fetch.reading_q ||
              (u_seq.u_fetch.read_index_q >= u_seq.u_fetch.first_index_q &&
               u_seq.u_fetch.read_index_q - u_seq.u_fetch.first_index_q < RB'(GROUP_MAX)));
      assert (fetch_age < 5'(FETCH_BOUND));

      // The group extent in use belongs to the pointer, as the group starts
      if (u_seq.u_fetch.extent_age_q == 2'd2) begin
        assert (u_seq.u_fetch.window_s1 == window_now);
        assert (u_seq.u_fetch.overflow_s2 == (window_now == '0));
        assert (u_seq.u_fetch.overflow_s2 || u_seq.u_fetch.extent_s2 == (window_now[0] ? 1'b0 : 1'b1));
      end
      assert (u_seq.u_fetch.extent_age_q != 2'd3);
    end
  end
`endif

`ifdef HCE_PART_TIME
  // A group reaches the pending set in time for its clock
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (!(transfer && !group_late) ||
              {1'b0, group_clock} >= {1'b0, count_clock} + (CW + 1)'(STABLE_BEFORE - 2));
      assert (!(transfer && group_late) || {1'b0, group_clock} >= {1'b0, count_clock} + (CW + 1)'(1));
    end
  end
`endif

`ifdef HCE_PART_STABLE
  // The pending set is stable before the apply and changes only at a load
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (!seq_apply || load_clocks >= 5'(STABLE_BEFORE));
      assert (!(pend_armed && past_armed && !past_load) ||
              (field_bits == past_field_bits && seq_pend_mask == past_mask &&
               pend_time == past_time));
    end
  end
`endif

`ifdef HCE_PART_GROUP
  // A group is the records up to the first LAST_GROUP. The ghost shadow
  // follows the design's.
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (ghost_shadow == u_seq.shadow_last);
      if (group_start) begin
        assert (group_overflow == !ghost_found);
        assert (group_overflow || group_last == ghost_last);
      end
    end
  end
`endif

`ifdef HCE_PART_FIELDS
  // The mask of a group is the taps its records name, each tap's record is
  // the last one naming it, and the pending fields are those records
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      if (transfer) begin
        assert (u_seq.group_mask == ghost_mask);
        for (int t = 0; t < TAPS; t++) begin
          if (ghost_mask[t]) assert (record_bits[t] == ghost_record[t]);
        end
      end
      if (past_load) begin
        for (int t = 0; t < TAPS; t++) begin
          if (seq_pend_mask[t]) assert (field_bits[t] == past_stage_bits[t]);
        end
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
`ifdef HCE_PART_COVER
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
      cover (seq_apply && u_seq.pend_group_q);
      cover (slot_done && pend_late);
      cover (seq_ev_underrun);
      cover (seq_ev_play_end);
      cover (u_seq.slot_kill);
      cover (u_seq.u_play.bank_end && !u_seq.u_play.underrun && !u_seq.u_play.scenario_end);
    end
  end
`endif

endmodule
