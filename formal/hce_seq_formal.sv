// ============================================================================
// hce_seq_formal.sv  Formal harness of the sequencer at small sizes
// ============================================================================

module hce_seq_formal (
    input logic        clk,
    input logic        req_in,
    input logic        we_in,
    input logic [14:0] addr_in,
    input logic [31:0] wdata_in,
    input logic [ 1:0] lag_in,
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
  // One request at a time, never in the clock right after an answer, with
  // the payload held and an acceptance count up to four clocks back.
  logic          host_req;
  logic          host_we;
  logic [  14:0] host_addr;
  logic [  31:0] host_wdata;
  logic [TW-1:0] host_count = '0;
  logic          host_ack;
  logic [  31:0] host_rdata;
  logic          host_err;
  logic          open_q = 1'b0;
  logic          gap_q = 1'b0;

  wire           issue = rst_n & req_in & ~open_q & ~gap_q & ~host_req;
  wire  [  14:0] word_addr = {addr_in[14:2], 2'b00};
  wire           ram_addr = addr_in[14];
  wire  [   3:0] ram_word = addr_in[5:2];

  always @(*) begin
    if (issue) begin
      assume (addr_in[1:0] == 2'b00);
      assume ((ram_addr && addr_in[12:8] == 5'd0) ||
              (word_addr >= 15'h0200 && word_addr <= 15'h020C) ||
              (word_addr >= 15'h0300 && word_addr <= 15'h0314) ||
              (word_addr >= 15'h1000 && word_addr < 15'h1080));
      if (ram_addr && we_in && ram_word == 4'd15) assume (wdata_in == 32'd0);
      if (ram_addr && we_in && ram_word == 4'd14) assume (wdata_in < 32'd4096);
      if (word_addr == 15'h0204 && we_in) assume (wdata_in[7] == 1'b0);
    end
  end

  always @(posedge clk) begin
    host_req <= issue;
    gap_q    <= host_ack;
    if (host_req) open_q <= 1'b1;
    else if (host_ack) open_q <= 1'b0;
    if (issue) begin
      host_we    <= we_in;
      host_addr  <= word_addr;
      host_wdata <= wdata_in;
      host_count <= (count_q >= TW'(16)) ? count_q - TW'({lag_in, 2'b00}) - TW'(4) : count_q;
    end
  end

  initial host_req = 1'b0;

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
  logic                seq_ev_busy;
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
      .host_req         (host_req),
      .host_we          (host_we),
      .host_addr        (host_addr),
      .host_wdata       (host_wdata),
      .host_count       (host_count),
      .host_ack         (host_ack),
      .host_rdata       (host_rdata),
      .host_err         (host_err),
      .regs_trig        (regs_trig),
      .regs_trig_time   (regs_trig_time),
      .seq_pend_fields  (seq_pend_fields),
      .seq_pend_mask    (seq_pend_mask),
      .seq_pend_valid   (seq_pend_valid),
      .seq_apply        (seq_apply),
      .seq_apply_lane   (seq_apply_lane),
      .seq_ev_late      (seq_ev_late),
      .seq_ev_busy      (seq_ev_busy),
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

  wire                       ram_write_done = host_ack & host_we & ~host_err & host_addr[14];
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

  // The ghost takes a write with its answer, one clock after the RAM
  logic [2*BANK_RECORDS-1:0] past_shadow = '0;

  always @(posedge clk) begin
    past_shadow <= u_seq.shadow_last;
    if (!rst_n) ghost_shadow <= '0;
    else if (ram_write_done && host_addr[5:2] == 4'd0)
      ghost_shadow[{host_addr[13], host_addr[6+:RB]}] <= host_wdata[30];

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
      assert (!(pend_armed && !u_seq.pend_group_q) || (u_seq.pend_commit_q && u_seq.pend_live_q));
      assert (!(pend_armed && u_seq.pend_group_q && !u_seq.pend_drain_q) || play_run);
      assert (!(pend_armed && u_seq.pend_drain_q) || (u_seq.pend_group_q && u_seq.pend_live_q));
      assert (!u_seq.u_fetch.staged_q || u_seq.u_fetch.active_q);
      assert (host_count <= count_q);

      // One request in the sequencer at a time, each stage inside the
      // request window of the driver
      assert (!u_seq.req_s1_q || (open_q && !u_seq.req_s2_q));
      assert (!u_seq.req_s2_q || open_q);
      assert (!host_req || !(open_q || u_seq.req_s1_q || u_seq.req_s2_q));
      assert (!(u_seq.u_ram.host_wait_q || u_seq.u_ram.host_data_q) || open_q);
      assert (!(u_seq.u_ram.host_wait_q && u_seq.u_ram.host_data_q));
      assert (!(u_seq.req_s2_q && (u_seq.u_ram.host_wait_q || u_seq.u_ram.host_data_q)));
      assert (!(host_ack && (u_seq.req_s1_q || u_seq.req_s2_q || u_seq.u_ram.host_wait_q)));
      assert (!pend_load || !pend_armed);
      assert (!slot_end || pend_armed);
      assert (!past_end || !pend_armed);
      assert (!(past_armed && !pend_armed) || past_end || past_drop);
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
      assert (ghost_shadow == past_shadow);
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
