// ============================================================================
// tb_seq_pkg.sv  Reference model of commits and scenario playback
// ============================================================================

package tb_seq_pkg;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int TAPS = 12;
  localparam int WORDS = 16;
  localparam int FIELD_WIDTH = 341;
  localparam int LEAD = 64;
  localparam int S_MIN = 128;
  localparam int GROUP_MAX = 12;
  localparam int BANK_RECORDS = 128;

  localparam int OKAY = 0;
  localparam int SLVERR = 2;

  localparam int ST_LATE = 0;
  localparam int ST_BUSY = 1;
  localparam int ST_PROG_ERR = 2;
  localparam int ST_UNDERRUN = 3;
  localparam int ST_COMMIT = 7;
  localparam int ST_BANK0_FREE = 8;
  localparam int ST_BANK1_FREE = 9;
  localparam int ST_PLAY_END = 10;

  localparam int PLAY_IDLE = 0;
  localparam int PLAY_ARMED = 1;
  localparam int PLAY_RUNNING = 2;

  localparam bit [14:0] A_STATUS = 15'h0020;
  localparam bit [14:0] A_COMMIT_LO = 15'h0200;
  localparam bit [14:0] A_COMMIT_HI = 15'h0204;
  localparam bit [14:0] A_COMMIT_CTRL = 15'h0208;
  localparam bit [14:0] A_SEQ_STATE = 15'h020C;
  localparam bit [14:0] A_PLAY_CTRL = 15'h0300;
  localparam bit [14:0] A_BANK0_ARM = 15'h0304;
  localparam bit [14:0] A_BANK1_ARM = 15'h0308;
  localparam bit [14:0] A_START_LO = 15'h0310;
  localparam bit [14:0] A_START_HI = 15'h0314;
  localparam bit [14:0] A_STAGE = 15'h1000;
  localparam bit [14:0] A_SCEN = 15'h4000;

  // Completion events reach STATUS between E(m) and E(m + 6)

  typedef bit [31:0] record_t[WORDS];

  typedef struct {
    longint               edge_k;
    bit [1:0]             lane;
    bit [TAPS-1:0]        mask;
    bit [FIELD_WIDTH-1:0] fields[TAPS];
    int                   tag;
  } apply_t;

  typedef struct {
    int     bit_index;
    longint lo;
    longint hi;
    bit     optional;
    int     tag;
  } event_t;

  typedef struct {
    bit        valid;
    bit        late;
    bit [63:0] time_t0;
    bit [63:0] done;
    int        bank;
    bit        end_of_bank;
    bit        last_scenario;
    bit        draining;
    int        tag;
  } group_t;

  // --------------------------------------------------------------------------
  // Record functions
  // --------------------------------------------------------------------------
  function automatic bit [31:0] word_mask(int word);
    case (word)
      0: return 32'hC00F_017F;
      2: return 32'h001F_FFFF;
      9: return 32'h0000_FFFF;
      10, 11: return 32'h000F_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit [FIELD_WIDTH-1:0] pack(record_t r);
    bit [19:0] offset0 = r[10][19:0];
    bit [19:0] offset1 = r[11][19:0];
    if (offset0 > 20'h80000) offset0 = 20'h80000;
    if (offset1 > 20'h80000) offset1 = 20'h80000;
    return {
      r[12][31:16],
      r[12][15:0],
      offset1,
      offset0,
      r[9][15:0],
      r[8],
      r[7],
      r[6][31:16],
      r[6][15:0],
      r[5],
      r[4],
      r[3],
      r[2][20:0],
      r[1],
      r[0][8],
      r[0][6:0]
    };
  endfunction

  // --------------------------------------------------------------------------
  // Sequencer model
  // --------------------------------------------------------------------------
  // Requests are taken in the order of the interface specification: at each
  // clock m the events of output clock m, then the write and the read
  // accepted at m. Every time rule uses the acceptance clock. An event of
  // output clock m pulses at the sequencer port in clock m + 2, which the
  // monitor samples at E(m + 3).
  localparam int EVENT_LAG = 3;
  localparam int STOP_HOLD = LEAD / 4 - 1;
  localparam int FIRST_OVERFLOW = LEAD / 4;

  // Flags answered with a write
  localparam int WF_LATE = 0;
  localparam int WF_BUSY = 1;
  localparam int WF_PROG_ERR = 2;
  localparam int WF_BANK0_FREE = 3;
  localparam int WF_BANK1_FREE = 4;

  class seq_model;

    record_t        ram            [2*BANK_RECORDS];
    bit             ram_known      [2*BANK_RECORDS] [WORDS];
    bit             last_shadow    [2*BANK_RECORDS];
    record_t        stage          [          TAPS];
    bit      [31:0] commit_lo;
    bit      [31:0] commit_hi;

    bit             pend_live;
    bit      [63:0] pend_time;
    int             pend_tag;

    int             state;
    bit             owned          [             2];
    int             count          [             2];
    longint         arm_k          [             2];
    bit      [63:0] start_time;
    bit      [63:0] limit;
    int             bank;
    int             record;
    bit             scenario_done;
    group_t         group;
    longint         hold_until;
    longint         overflow_k;

    apply_t         applies        [             $];
    event_t         events         [             $];
    int             next_tag;

    int             groups_applied;
    int             groups_late;
    int             underruns;
    int             play_ends;
    int             overflows;
    int             swaps;
    int             holds;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (last_shadow[i]) last_shadow[i] = 1'b0;
      foreach (ram_known[r, w]) ram_known[r][w] = 1'b0;
      foreach (stage[t, w]) stage[t][w] = '0;
      commit_lo = '0;
      commit_hi = '0;
      pend_live = 1'b0;
      pend_time = '0;
      pend_tag = -1;
      state = PLAY_IDLE;
      owned = '{1'b0, 1'b0};
      count = '{0, 0};
      arm_k = '{0, 0};
      start_time = '0;
      limit = '0;
      bank = 0;
      record = 0;
      scenario_done = 1'b0;
      group.valid = 1'b0;
      hold_until = -1;
      overflow_k = -1;
      applies.delete();
      events.delete();
      next_tag = 0;
    endfunction

    function void add_event(int bit_index, longint m, bit optional = 1'b0, int tag = -1);
      event_t e;
      e.bit_index = bit_index;
      e.lo = m + EVENT_LAG;
      e.hi = m + EVENT_LAG;
      e.optional = optional;
      e.tag = tag;
      events.push_back(e);
    endfunction

    function void drop_tag(int tag);
      apply_t kept_applies[$];
      event_t kept_events [$];
      foreach (applies[i]) if (applies[i].tag != tag) kept_applies.push_back(applies[i]);
      foreach (events[i]) if (events[i].tag != tag) kept_events.push_back(events[i]);
      applies = kept_applies;
      events  = kept_events;
    endfunction

    // ------------------------------------------------------------------------
    // Banks and playback end, by an event of clock m
    // ------------------------------------------------------------------------
    function void bank_return(int b, longint m);
      if (!owned[b]) return;
      owned[b] = 1'b0;
      add_event(b ? ST_BANK1_FREE : ST_BANK0_FREE, m);
    endfunction

    function void play_end(longint m);
      bank_return(0, m);
      bank_return(1, m);
      state = PLAY_IDLE;
      overflow_k = -1;
    endfunction

    function void overflow_end(longint m);
      overflows++;
      group.valid = 1'b0;
      add_event(ST_PROG_ERR, m);
      play_end(m);
    endfunction

    // ------------------------------------------------------------------------
    // Next group, decided from sample times only
    // ------------------------------------------------------------------------
    function void load_group(longint m, bit first);
      int base = bank * BANK_RECORDS;
      int first_record = record;
      int last = first_record;
      bit [63:0] offset;
      apply_t ap;

      if (scenario_done) begin
        group.valid = 1'b0;
        return;
      end
      while (last < count[bank] - 1 && !last_shadow[base+last]) last++;
      if (last - first_record + 1 > GROUP_MAX) begin
        group.valid = 1'b0;
        if (first) overflow_k = longint'(start_time >> 2) + FIRST_OVERFLOW;
        else overflow_end(m);
        return;
      end

      group.valid = 1'b1;
      group.bank = bank;
      group.draining = 1'b0;
      group.tag = next_tag++;
      ap.mask = '0;
      foreach (ap.fields[t]) ap.fields[t] = '0;
      for (int r = first_record; r <= last; r++) begin
        int tap = ram[base+r][0][19:16];
        if (tap < TAPS) begin
          ap.mask[tap]   = 1'b1;
          ap.fields[tap] = pack(ram[base+r]);
        end
      end
      offset = {ram[base+last][15], ram[base+last][14]};
      group.time_t0 = start_time + offset;
      group.late = group.time_t0 < limit;
      if (group.late) begin
        group.done = limit;
        limit = limit + S_MIN;
      end else begin
        group.done = group.time_t0;
        limit = group.time_t0 + S_MIN;
      end
      group.end_of_bank   = (last == count[bank] - 1);
      group.last_scenario = ram[base+last][0][31];
      if (group.last_scenario) scenario_done = 1'b1;
      record = last + 1;

      if (!group.late) begin
        ap.edge_k = longint'(group.done >> 2) + EVENT_LAG;
        ap.lane = group.done[1:0];
        ap.tag = group.tag;
        applies.push_back(ap);
        add_event(ST_COMMIT, group.done >> 2, 1'b0, group.tag);
      end else begin
        add_event(ST_LATE, group.done >> 2, 1'b0, group.tag);
      end
      if (group.end_of_bank && !group.last_scenario) begin
        bank   = 1 - bank;
        record = 0;
      end
    endfunction

    function void start(longint m, bit [63:0] s0);
      state = PLAY_RUNNING;
      start_time = s0;
      limit = s0 + S_MIN;
      bank = 0;
      record = 0;
      scenario_done = 1'b0;
      overflow_k = -1;
      load_group(m, 1'b1);
    endfunction

    // Completion of the current group at clock floor(done / 4)
    function void complete(longint m);
      int b;
      if (!group.valid) return;
      group.valid = 1'b0;
      if (group.late) groups_late++;
      else groups_applied++;
      if (group.draining) return;

      b = group.bank;
      if (group.end_of_bank || group.last_scenario) bank_return(b, m);
      if (group.last_scenario) begin
        play_ends++;
        add_event(ST_PLAY_END, m);
        play_end(m);
        return;
      end
      if (group.end_of_bank) begin
        if (owned[1-b] && 4 * arm_k[1-b] + LEAD <= group.done) begin
          swaps++;
        end else begin
          underruns++;
          add_event(ST_UNDERRUN, m);
          play_end(m);
          return;
        end
      end
      load_group(m, 1'b0);
    endfunction

    // Events of output clock m, before the requests of that clock
    function void clock_events(longint m);
      if (group.valid && longint'(group.done >> 2) == m) complete(m);
      if (state == PLAY_RUNNING && overflow_k == m) overflow_end(m);
    endfunction

    // ------------------------------------------------------------------------
    // Writes accepted at clock k
    // ------------------------------------------------------------------------
    function bit held(longint k, bit [14:0] a, bit [31:0] data);
      bit command = (a >= A_SCEN) || (a >= A_STAGE && a < A_STAGE + 15'h0300) ||
          (a == A_COMMIT_CTRL && !data[31]) || a == A_BANK0_ARM || a == A_BANK1_ARM ||
          (a == A_PLAY_CTRL && !data[2] && (data[0] || data[1]));
      return command && k <= hold_until;
    endfunction

    function int write(longint k, bit [14:0] address, bit [31:0] data, output bit [4:0] flags);
      bit [14:0] a = {address[14:2], 2'b00};
      bit [63:0] count4 = 64'(4 * k);
      flags = '0;

      if (held(k, a, data)) begin
        holds++;
        flags[WF_BUSY] = 1'b1;
        return SLVERR;
      end

      if (a >= A_SCEN) begin
        int rec = (a - A_SCEN) / 64;
        int word = ((a - A_SCEN) % 64) / 4;
        if (owned[rec/BANK_RECORDS]) begin
          flags[WF_PROG_ERR] = 1'b1;
          return SLVERR;
        end
        ram[rec][word] = data & word_mask(word);
        ram_known[rec][word] = 1'b1;
        if (word == 0) last_shadow[rec] = data[30];
        return OKAY;
      end

      if (a >= A_STAGE && a < A_STAGE + 15'h0300) begin
        int tap = (a - A_STAGE) / 64;
        int word = ((a - A_STAGE) % 64) / 4;
        if (state != PLAY_IDLE) begin
          flags[WF_PROG_ERR] = 1'b1;
          return SLVERR;
        end
        stage[tap][word] = data & word_mask(word);
        return OKAY;
      end

      case (a)
        A_COMMIT_LO: begin
          commit_lo = data;
          return OKAY;
        end
        A_COMMIT_HI: begin
          commit_hi = data;
          return OKAY;
        end
        A_COMMIT_CTRL: return commit_ctrl(k, data, flags);
        A_SEQ_STATE, A_START_LO, A_START_HI: return SLVERR;
        A_PLAY_CTRL: begin
          if (data[2]) begin
            stop(k, flags);
            return OKAY;
          end
          if (!data[0] && !data[1]) return OKAY;
          if (state != PLAY_IDLE || !owned[0]) begin
            flags[WF_PROG_ERR] = 1'b1;
            return SLVERR;
          end
          if (pending_ahead(k)) begin
            flags[WF_BUSY] = 1'b1;
            return SLVERR;
          end
          foreach (stage[t, w]) stage[t][w] = '0;
          if (data[0]) start(k, count4);
          else state = PLAY_ARMED;
          return OKAY;
        end
        A_BANK0_ARM, A_BANK1_ARM: begin
          int b = (a == A_BANK1_ARM);
          int c = data[7:0];
          if (owned[b] || c == 0 || c > BANK_RECORDS || !last_shadow[b*BANK_RECORDS+c-1]) begin
            flags[WF_PROG_ERR] = 1'b1;
            return SLVERR;
          end
          owned[b] = 1'b1;
          count[b] = c;
          arm_k[b] = k;
          return OKAY;
        end
        default: return SLVERR;
      endcase
    endfunction

    function bit pending_ahead(longint k);
      return pend_live && pend_time >= 64'(4 * k + 4);
    endfunction

    function int commit_ctrl(longint k, bit [31:0] data, inout bit [4:0] flags);
      bit [63:0] t = {commit_hi, commit_lo};
      if (data[31]) begin
        if (pend_live && pend_time >= 64'(4 * k + LEAD)) begin
          pend_live = 1'b0;
          drop_tag(pend_tag);
        end
        return OKAY;
      end
      if (state != PLAY_IDLE) begin
        flags[WF_PROG_ERR] = 1'b1;
        return SLVERR;
      end
      if (pending_ahead(k)) begin
        flags[WF_BUSY] = 1'b1;
        return SLVERR;
      end
      if (t < 64'(4 * k + LEAD)) begin
        flags[WF_LATE] = 1'b1;
        return SLVERR;
      end
      begin
        apply_t ap;
        ap.edge_k = longint'(t >> 2) + EVENT_LAG;
        ap.lane   = t[1:0];
        ap.mask   = data[TAPS-1:0];
        for (int tap = 0; tap < TAPS; tap++) ap.fields[tap] = pack(stage[tap]);
        ap.tag = next_tag++;
        applies.push_back(ap);
        add_event(ST_COMMIT, t >> 2, 1'b0, ap.tag);
        pend_live = 1'b1;
        pend_time = t;
        pend_tag  = ap.tag;
      end
      return OKAY;
    endfunction

    // A group inside the lead is kept and still completes, and the host
    // commands of the next clocks are held off while it may be pending
    function void stop(longint k, inout bit [4:0] flags);
      bit [63:0] lead = 64'(4 * k + LEAD);
      if (state == PLAY_RUNNING) begin
        hold_until = k + STOP_HOLD;
        if (group.valid && !group.draining) begin
          if (group.done >= lead) begin
            group.valid = 1'b0;
            drop_tag(group.tag);
          end else begin
            group.draining = 1'b1;
          end
        end
      end
      flags[WF_BANK0_FREE] = owned[0];
      flags[WF_BANK1_FREE] = owned[1];
      owned = '{1'b0, 1'b0};
      state = PLAY_IDLE;
      overflow_k = -1;
    endfunction

    function void trigger(longint m, bit [63:0] t);
      if (state == PLAY_ARMED) start(m, t);
    endfunction

    function bit [31:0] seq_state(longint k);
      bit [31:0] v = '0;
      v[0] = pending_ahead(k);
      v[1] = (state == PLAY_ARMED);
      v[2] = (state == PLAY_RUNNING);
      v[4] = owned[0];
      v[5] = owned[1];
      return v;
    endfunction

  endclass

endpackage
