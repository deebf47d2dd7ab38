// ============================================================================
// hce_cir_detect.v  Scale, power, peak, noise, threshold and edge
// ============================================================================

module hce_cir_detect (
    clk,
    rst_n,
    det_start,
    run_words,
    run_ns,
    run_nl,
    run_w,
    run_nf,
    run_pf,
    cir_or,
    flush,
    det_rd_en,
    det_rd_addr,
    rd_data,
    det_scale,
    det_peak_index,
    det_peak_power,
    det_noise,
    det_thresh,
    det_not_found,
    det_edge_at_start,
    det_edge_index,
    det_edge_power,
    det_before_power
);

  `include "hce_cir_params.vh"

  // verilog_format: off
  localparam LANES       = HCE_CIR_LANES;
  localparam H_WIDTH     = HCE_CIR_H_WIDTH;
  localparam S_WIDTH     = HCE_CIR_SCALED_WIDTH;
  localparam P_WIDTH     = HCE_CIR_POWER_WIDTH;
  localparam T_WIDTH     = HCE_CIR_THRESH_WIDTH;
  localparam TAU_WIDTH   = HCE_CIR_TAU_WIDTH;
  localparam ADDR_WIDTH  = HCE_CIR_WORD_BITS;
  localparam WORDS_WIDTH = ADDR_WIDTH + 1;
  localparam SUM_WIDTH   = HCE_CIR_NOISE_SUM_WIDTH;
  localparam SUM_LOW     = SUM_WIDTH / 2;
  localparam SUM_HIGH    = SUM_WIDTH - SUM_LOW;
  localparam SUM_PAD     = SUM_WIDTH - P_WIDTH;
  localparam NF_PRODUCT  = P_WIDTH + HCE_CIR_NF_WIDTH;
  localparam PF_PRODUCT  = P_WIDTH + HCE_CIR_PF_WIDTH;
  localparam FACTOR_SHIFT = 8;                     // NF and PF in 2^-8 units
  localparam SPAN_WIDTH  = TAU_WIDTH + 1;          // tap offsets up to P + 3
  localparam [SPAN_WIDTH-1:0] WORD_TAPS = LANES;
  localparam COUNT_WIDTH = 10;                     // clocks from det_start to c3
  localparam TAG_STAGES  = 5;                      // read to power register
  localparam FINISH_STAGES = 7;
  // The edge pass starts this many clocks after the statistics pass, once the
  // peak index has left the running compare and the window start is known.
  localparam EDGE_GAP    = 10;
  // verilog_format: on

  input wire clk;
  input wire rst_n;
  input wire det_start;
  input wire [WORDS_WIDTH-1:0] run_words;
  input wire [TAU_WIDTH-1:0] run_ns;
  input wire [HCE_CIR_NL_WIDTH-1:0] run_nl;
  input wire [HCE_CIR_W_WIDTH-1:0] run_w;
  input wire [HCE_CIR_NF_WIDTH-1:0] run_nf;
  input wire [HCE_CIR_PF_WIDTH-1:0] run_pf;
  // The one's-complement magnitude of a 32-bit value never sets bit 31
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [H_WIDTH-1:0] cir_or;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire flush;
  output wire det_rd_en;
  output wire [ADDR_WIDTH-1:0] det_rd_addr;
  input wire [HCE_CIR_H_WORD_WIDTH-1:0] rd_data;
  output reg [HCE_CIR_SCALE_WIDTH-1:0] det_scale;
  output reg [TAU_WIDTH-1:0] det_peak_index;
  output reg [P_WIDTH-1:0] det_peak_power;
  output reg [P_WIDTH-1:0] det_noise;
  output reg [T_WIDTH-1:0] det_thresh;
  output reg det_not_found;
  output reg det_edge_at_start;
  output reg [TAU_WIDTH-1:0] det_edge_index;
  output reg [P_WIDTH-1:0] det_edge_power;
  output reg [P_WIDTH-1:0] det_before_power;

  // s = max(0, b - 17), so bit 16 + k of the OR gives s = k
  function [HCE_CIR_SCALE_WIDTH-1:0] scale_of;
    input [H_WIDTH-2:0] magnitude;
    integer k;
    begin
      scale_of = {HCE_CIR_SCALE_WIDTH{1'b0}};
      for (k = 1; k < H_WIDTH - S_WIDTH + 1; k = k + 1) begin
        if (magnitude[k+S_WIDTH-2]) scale_of = k[HCE_CIR_SCALE_WIDTH-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Run constants
  // ==========================================================================
  // The run parameters hold from the accepted start, long before det_start,
  // so these follow them every clock.
  reg [ADDR_WIDTH-1:0] words_last_q;
  reg [SPAN_WIDTH-1:0] period_q;
  reg [TAU_WIDTH-1:0] noise_first_q;
  reg [TAU_WIDTH-1:0] noise_length_q;
  reg [ADDR_WIDTH-1:0] edge_words_last_q;
  reg [SPAN_WIDTH-1:0] window_back_q;
  reg [COUNT_WIDTH-1:0] edge_setup_at_q;
  reg [COUNT_WIDTH-1:0] load_at_q;

  wire [TAU_WIDTH-1:0] noise_first = (run_ns == {TAU_WIDTH{1'b0}}) ? {TAU_WIDTH{1'b0}} :
      period_q[TAU_WIDTH-1:0] - run_ns;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_last_q      <= {ADDR_WIDTH{1'b0}};
      period_q          <= {SPAN_WIDTH{1'b0}};
      noise_first_q     <= {TAU_WIDTH{1'b0}};
      noise_length_q    <= {TAU_WIDTH{1'b0}};
      edge_words_last_q <= {ADDR_WIDTH{1'b0}};
      window_back_q     <= {SPAN_WIDTH{1'b0}};
      edge_setup_at_q   <= {COUNT_WIDTH{1'b0}};
      load_at_q         <= {COUNT_WIDTH{1'b0}};
    end else begin
      words_last_q <= run_words[ADDR_WIDTH-1:0] - 1'b1;
      period_q <= {run_words, 2'b00};
      noise_first_q <= noise_first;
      noise_length_q <= {{(TAU_WIDTH - 1) {1'b0}}, 1'b1} << run_nl;
      edge_words_last_q <= {1'b0, run_w[HCE_CIR_W_WIDTH-1:2]} + 1'b1;
      window_back_q <= {{(SPAN_WIDTH - HCE_CIR_W_WIDTH) {1'b0}}, run_w} + 1'b1;
      edge_setup_at_q <= run_words + (EDGE_GAP - 1);
      load_at_q <= run_words + {1'b0, edge_words_last_q} + (HCE_CIR_DET_FIXED - 1);
    end
  end

  // ==========================================================================
  // Read sequence
  // ==========================================================================
  // The first read of the statistics pass goes out in the clock of det_start
  // itself, from the address register that rests at zero between passes.
  reg running_q;
  reg [COUNT_WIDTH-1:0] count_q;
  reg read_stat_q;
  reg read_edge_q;
  reg [ADDR_WIDTH-1:0] addr_q;
  reg [ADDR_WIDTH-1:0] edge_left_q;
  reg [TAU_WIDTH-1:0] noise_offset_q;
  reg signed [SPAN_WIDTH-1:0] window_offset_q;

  wire [ADDR_WIDTH-1:0] start_word;
  wire [1:0] start_lane;

  wire read_stat = det_start | read_stat_q;
  wire stat_last = read_stat && (addr_q == words_last_q);
  wire edge_setup = running_q && (count_q == edge_setup_at_q);
  wire load_results = running_q && (count_q == load_at_q);
  wire [ADDR_WIDTH-1:0] addr_next = (addr_q == words_last_q) ? {ADDR_WIDTH{1'b0}} : addr_q + 1'b1;

  wire [SPAN_WIDTH-1:0] noise_step = {1'b0, noise_offset_q} + WORD_TAPS;
  wire [TAU_WIDTH-1:0] noise_wrapped = noise_step[TAU_WIDTH-1:0] - period_q[TAU_WIDTH-1:0];
  wire [TAU_WIDTH-1:0] noise_offset_next = (noise_step >= period_q) ? noise_wrapped :
      noise_step[TAU_WIDTH-1:0];

  assign det_rd_en   = read_stat | read_edge_q;
  assign det_rd_addr = addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      count_q         <= {COUNT_WIDTH{1'b0}};
      read_stat_q     <= 1'b0;
      read_edge_q     <= 1'b0;
      addr_q          <= {ADDR_WIDTH{1'b0}};
      edge_left_q     <= {ADDR_WIDTH{1'b0}};
      noise_offset_q  <= {TAU_WIDTH{1'b0}};
      window_offset_q <= {SPAN_WIDTH{1'b0}};
    end else if (flush) begin
      running_q      <= 1'b0;
      read_stat_q    <= 1'b0;
      read_edge_q    <= 1'b0;
      addr_q         <= {ADDR_WIDTH{1'b0}};
      noise_offset_q <= noise_first_q;
    end else begin
      if (det_start) begin
        running_q <= 1'b1;
        count_q   <= {{(COUNT_WIDTH - 1) {1'b0}}, 1'b1};
      end else if (running_q) begin
        running_q <= !load_results;
        count_q   <= count_q + 1'b1;
      end

      // Statistics pass over every word
      if (read_stat) begin
        read_stat_q    <= !stat_last;
        addr_q         <= addr_next;
        noise_offset_q <= stat_last ? noise_first_q : noise_offset_next;
      end else begin
        noise_offset_q <= noise_first_q;
      end

      // Edge pass from the word before the window
      if (edge_setup) begin
        read_edge_q     <= 1'b1;
        addr_q          <= start_word;
        edge_left_q     <= edge_words_last_q;
        // -(r + 1) is the complement of r
        window_offset_q <= ~{{(SPAN_WIDTH - 2) {1'b0}}, start_lane};
      end else if (read_edge_q) begin
        read_edge_q     <= (edge_left_q != {ADDR_WIDTH{1'b0}});
        addr_q          <= (edge_left_q != {ADDR_WIDTH{1'b0}}) ? addr_next : {ADDR_WIDTH{1'b0}};
        edge_left_q     <= edge_left_q - 1'b1;
        window_offset_q <= window_offset_q + $signed(WORD_TAPS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane masks of the noise window and the search window
  // ---------------------------------------------------------------------------
  reg [LANES-1:0] noise_mask;
  reg [LANES-1:0] window_mask;

  integer lane;
  always @(*) begin : p_masks
    reg [SPAN_WIDTH-1:0] tap;
    reg [SPAN_WIDTH-1:0] wrapped;
    reg signed [SPAN_WIDTH-1:0] position;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      tap = {1'b0, noise_offset_q} + lane[SPAN_WIDTH-1:0];
      wrapped = (tap >= period_q) ? tap - period_q : tap;
      noise_mask[lane] = read_stat && (wrapped < {1'b0, noise_length_q});
      position = window_offset_q + $signed(lane[SPAN_WIDTH-1:0]);
      window_mask[lane] = read_edge_q && !position[SPAN_WIDTH-1] &&
          (position[SPAN_WIDTH-2:0] <= {1'b0, run_w});
    end
  end

  // ---------------------------------------------------------------------------
  // Tags from the read to the power register
  // ---------------------------------------------------------------------------
  reg [TAG_STAGES-1:0] tag_stat_q;
  reg [TAG_STAGES-1:0] tag_edge_q;
  reg [TAG_STAGES-1:0] tag_last_q;
  reg [TAG_STAGES*ADDR_WIDTH-1:0] tag_addr_q;
  reg [TAG_STAGES*LANES-1:0] tag_noise_q;
  reg [TAG_STAGES*LANES-1:0] tag_window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_stat_q <= {TAG_STAGES{1'b0}};
      tag_edge_q <= {TAG_STAGES{1'b0}};
      tag_last_q <= {TAG_STAGES{1'b0}};
    end else if (flush) begin
      tag_stat_q <= {TAG_STAGES{1'b0}};
      tag_edge_q <= {TAG_STAGES{1'b0}};
      tag_last_q <= {TAG_STAGES{1'b0}};
    end else begin
      tag_stat_q <= {tag_stat_q[TAG_STAGES-2:0], read_stat};
      tag_edge_q <= {tag_edge_q[TAG_STAGES-2:0], read_edge_q};
      tag_last_q <= {tag_last_q[TAG_STAGES-2:0], stat_last};
    end
  end

  always @(posedge clk) begin
    tag_addr_q   <= {tag_addr_q[(TAG_STAGES-1)*ADDR_WIDTH-1:0], addr_q};
    tag_noise_q  <= {tag_noise_q[(TAG_STAGES-1)*LANES-1:0], noise_mask};
    tag_window_q <= {tag_window_q[(TAG_STAGES-1)*LANES-1:0], window_mask};
  end

  wire stat_s4 = tag_stat_q[TAG_STAGES-1];
  wire edge_s4 = tag_edge_q[TAG_STAGES-1];
  wire last_s4 = tag_last_q[TAG_STAGES-1];
  wire [ADDR_WIDTH-1:0] addr_s4 = tag_addr_q[(TAG_STAGES-1)*ADDR_WIDTH+:ADDR_WIDTH];
  wire [LANES-1:0] noise_s4 = tag_noise_q[(TAG_STAGES-1)*LANES+:LANES];
  wire [LANES-1:0] window_s4 = tag_window_q[(TAG_STAGES-1)*LANES+:LANES];

  // ==========================================================================
  // Scale and power
  // ==========================================================================
  reg [HCE_CIR_SCALE_WIDTH-1:0] scale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= {HCE_CIR_SCALE_WIDTH{1'b0}};
    end else if (det_start) begin
      scale_q <= scale_of(cir_or[H_WIDTH-2:0]);
    end
  end

  // Stage 2: h >>> s keeps bits s + 17 down to s, so a plain shift does
  reg  [2*LANES*S_WIDTH-1:0] scaled_s2;
  wire [  LANES*P_WIDTH-1:0] power_s4;

  genvar part;
  genvar word_lane;
  generate
    for (part = 0; part < 2 * LANES; part = part + 1) begin : g_scale
      /* verilator lint_off UNUSEDSIGNAL */
      wire [H_WIDTH-1:0] shifted = rd_data[part*H_WIDTH+:H_WIDTH] >> scale_q;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        scaled_s2[part*S_WIDTH+:S_WIDTH] <= shifted[S_WIDTH-1:0];
      end
    end

    // Stages 3 and 4: squares, then the add
    for (word_lane = 0; word_lane < LANES; word_lane = word_lane + 1) begin : g_power
      hce_cir_detect_power u_power (
          .clk     (clk),
          .scaled_i(scaled_s2[(2*word_lane)*S_WIDTH+:S_WIDTH]),
          .scaled_q(scaled_s2[(2*word_lane+1)*S_WIDTH+:S_WIDTH]),
          .power_q (power_s4[word_lane*P_WIDTH+:P_WIDTH])
      );
    end
  endgenerate

  wire [P_WIDTH-1:0] power0_s4 = power_s4[0*P_WIDTH+:P_WIDTH];
  wire [P_WIDTH-1:0] power1_s4 = power_s4[1*P_WIDTH+:P_WIDTH];
  wire [P_WIDTH-1:0] power2_s4 = power_s4[2*P_WIDTH+:P_WIDTH];
  wire [P_WIDTH-1:0] power3_s4 = power_s4[3*P_WIDTH+:P_WIDTH];

  // ==========================================================================
  // Peak
  // ==========================================================================
  // A later lane or word wins only when strictly larger, which keeps the
  // lowest index on ties.
  reg stat_s5;
  reg last_s5;
  reg [ADDR_WIDTH-1:0] addr_s5;
  reg [P_WIDTH-1:0] pair_low_s5;
  reg [P_WIDTH-1:0] pair_high_s5;
  reg pair_low_lane_s5;
  reg pair_high_lane_s5;

  always @(posedge clk) begin
    addr_s5           <= addr_s4;
    pair_low_lane_s5  <= (power1_s4 > power0_s4);
    pair_low_s5       <= (power1_s4 > power0_s4) ? power1_s4 : power0_s4;
    pair_high_lane_s5 <= (power3_s4 > power2_s4);
    pair_high_s5      <= (power3_s4 > power2_s4) ? power3_s4 : power2_s4;
  end

  reg stat_s6;
  reg last_s6;
  reg [P_WIDTH-1:0] word_peak_s6;
  reg [TAU_WIDTH-1:0] word_index_s6;

  wire upper_pair = (pair_high_s5 > pair_low_s5);

  always @(posedge clk) begin
    word_peak_s6  <= upper_pair ? pair_high_s5 : pair_low_s5;
    word_index_s6 <= {addr_s5, upper_pair, upper_pair ? pair_high_lane_s5 : pair_low_lane_s5};
  end

  reg [  P_WIDTH-1:0] peak_q;
  reg [TAU_WIDTH-1:0] peak_index_q;

  always @(posedge clk) begin
    if (det_start) begin
      peak_q       <= {P_WIDTH{1'b0}};
      peak_index_q <= {TAU_WIDTH{1'b0}};
    end else if (stat_s6 && (word_peak_s6 > peak_q)) begin
      peak_q       <= word_peak_s6;
      peak_index_q <= word_index_s6;
    end
  end

  // ==========================================================================
  // Noise sum
  // ==========================================================================
  // The running sum stays in carry-save form, so the loop holds no carry
  // chain, and the two rows are added in halves after the pass.
  wire [  SUM_WIDTH-1:0] masked0 = {{SUM_PAD{1'b0}}, power0_s4 & {P_WIDTH{noise_s4[0]}}};
  wire [  SUM_WIDTH-1:0] masked1 = {{SUM_PAD{1'b0}}, power1_s4 & {P_WIDTH{noise_s4[1]}}};
  wire [  SUM_WIDTH-1:0] masked2 = {{SUM_PAD{1'b0}}, power2_s4 & {P_WIDTH{noise_s4[2]}}};
  wire [  SUM_WIDTH-1:0] masked3 = {{SUM_PAD{1'b0}}, power3_s4 & {P_WIDTH{noise_s4[3]}}};

  reg  [2*SUM_WIDTH-1:0] sum_rows_q;
  wire [2*SUM_WIDTH-1:0] sum_rows;

  hce_csa #(
      .WIDTH     (SUM_WIDTH),
      .INPUTS    (LANES + 2),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_noise_csa (
      .terms({masked3, masked2, masked1, masked0, sum_rows_q}),
      .sums (sum_rows)
  );

  always @(posedge clk) begin
    if (det_start) begin
      sum_rows_q <= {2 * SUM_WIDTH{1'b0}};
    end else if (stat_s4) begin
      sum_rows_q <= sum_rows;
    end
  end

  wire [SUM_WIDTH-1:0] sum_first = sum_rows_q[0+:SUM_WIDTH];
  wire [SUM_WIDTH-1:0] sum_second = sum_rows_q[SUM_WIDTH+:SUM_WIDTH];

  reg [SUM_LOW:0] sum_low_q;

  always @(posedge clk) begin
    if (last_s6) begin
      sum_low_q <= {1'b0, sum_first[SUM_LOW-1:0]} + {1'b0, sum_second[SUM_LOW-1:0]};
    end
  end

  // ==========================================================================
  // Statistics pass finish, window start and threshold
  // ==========================================================================
  // finish_q[k] is high in the clock k after the last word left the peak and
  // noise registers.
  reg [FINISH_STAGES-1:0] finish_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_s5  <= 1'b0;
      last_s5  <= 1'b0;
      stat_s6  <= 1'b0;
      last_s6  <= 1'b0;
      finish_q <= {FINISH_STAGES{1'b0}};
    end else if (flush) begin
      stat_s5  <= 1'b0;
      last_s5  <= 1'b0;
      stat_s6  <= 1'b0;
      last_s6  <= 1'b0;
      finish_q <= {FINISH_STAGES{1'b0}};
    end else begin
      stat_s5  <= stat_s4;
      last_s5  <= last_s4;
      stat_s6  <= stat_s5;
      last_s6  <= last_s5;
      finish_q <= {finish_q[FINISH_STAGES-2:0], last_s6};
    end
  end

  reg [SUM_WIDTH-1:0] noise_total_q;
  reg [P_WIDTH-1:0] noise_q;
  reg [ADDR_WIDTH-1:0] start_word_q;
  reg [1:0] start_lane_q;

  // Window start less one tap, (tau_pk - W - 1) mod P
  wire [SPAN_WIDTH-1:0] back = {1'b0, peak_index_q} - window_back_q;
  wire [TAU_WIDTH-1:0] back_wrapped = back[TAU_WIDTH-1:0] + period_q[TAU_WIDTH-1:0];
  wire [TAU_WIDTH-1:0] before_window = back[SPAN_WIDTH-1] ? back_wrapped : back[TAU_WIDTH-1:0];
  // 2^NL powers sum below 2^(NL + 36), so q fits in 36 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_WIDTH-1:0] noise_shifted = noise_total_q >> run_nl;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (finish_q[0]) begin
      noise_total_q <= {
        sum_first[SUM_WIDTH-1:SUM_LOW] + sum_second[SUM_WIDTH-1:SUM_LOW] +
            {{(SUM_HIGH - 1) {1'b0}}, sum_low_q[SUM_LOW]},
        sum_low_q[SUM_LOW-1:0]
      };
      start_word_q <= before_window[TAU_WIDTH-1:2];
      start_lane_q <= before_window[1:0];
    end
    if (finish_q[1]) begin
      noise_q <= noise_shifted[P_WIDTH-1:0];
    end
  end

  assign start_word = start_word_q;
  assign start_lane = start_lane_q;

  // Products: PF p_pk is ready 3 clocks after finish_q[0] and NF q 3 clocks
  // after finish_q[2]. The low byte of each goes in the floor of x / 256.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NF_PRODUCT-1:0] nf_product;
  wire [PF_PRODUCT-1:0] pf_product;
  /* verilator lint_on UNUSEDSIGNAL */

  hce_cir_detect_product #(
      .VALUE_WIDTH (P_WIDTH),
      .FACTOR_WIDTH(HCE_CIR_NF_WIDTH)
  ) u_nf_product (
      .clk      (clk),
      .value    (noise_q),
      .factor   (run_nf),
      .product_q(nf_product)
  );

  hce_cir_detect_product #(
      .VALUE_WIDTH (P_WIDTH),
      .FACTOR_WIDTH(HCE_CIR_PF_WIDTH)
  ) u_pf_product (
      .clk      (clk),
      .value    (peak_q),
      .factor   (run_pf),
      .product_q(pf_product)
  );

  reg [T_WIDTH-1:0] thresh_q;
  reg thresh_small_q;
  reg not_found_q;

  wire [T_WIDTH-1:0] nf_term = nf_product[NF_PRODUCT-1:FACTOR_SHIFT];
  wire [T_WIDTH-1:0] pf_term = {
    {(T_WIDTH - PF_PRODUCT + FACTOR_SHIFT) {1'b0}}, pf_product[PF_PRODUCT-1:FACTOR_SHIFT]
  };

  always @(posedge clk) begin
    if (finish_q[5]) begin
      thresh_q       <= (nf_term > pf_term) ? nf_term : pf_term;
      thresh_small_q <= (nf_term[T_WIDTH-1:P_WIDTH] == {(T_WIDTH - P_WIDTH) {1'b0}});
    end
    if (finish_q[6]) begin
      not_found_q <= (peak_q == {P_WIDTH{1'b0}}) || !thresh_small_q ||
          (thresh_q[P_WIDTH-1:0] > peak_q);
    end
  end

  // ==========================================================================
  // Edge pass
  // ==========================================================================
  // Stage 5 compares every lane with T. Stage 6 takes the first masked lane
  // that reaches it, with the power and compare of the tap before, which is
  // the lane below or lane 3 of the previous word.
  reg edge_s5;
  reg [LANES-1:0] window_s5;
  reg [LANES-1:0] reach_s5;
  reg [LANES*P_WIDTH-1:0] power_s5;

  wire [P_WIDTH-1:0] thresh_low = thresh_q[P_WIDTH-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_s5 <= 1'b0;
    end else if (flush) begin
      edge_s5 <= 1'b0;
    end else begin
      edge_s5 <= edge_s4;
    end
  end

  always @(posedge clk) begin
    window_s5 <= window_s4;
    power_s5 <= power_s4;
    reach_s5 <= {
      thresh_small_q && (power3_s4 >= thresh_low),
      thresh_small_q && (power2_s4 >= thresh_low),
      thresh_small_q && (power1_s4 >= thresh_low),
      thresh_small_q && (power0_s4 >= thresh_low)
    };
  end

  reg found_q;
  reg [TAU_WIDTH-1:0] edge_index_q;
  reg [P_WIDTH-1:0] edge_power_q;
  reg [P_WIDTH-1:0] before_power_q;
  reg before_reach_q;
  reg [P_WIDTH-1:0] previous_power_q;
  reg previous_reach_q;

  wire [LANES-1:0] hit = window_s5 & reach_s5;
  wire [LANES*P_WIDTH-1:0] before_s5 = {power_s5[0+:(LANES-1)*P_WIDTH], previous_power_q};
  wire [LANES-1:0] before_reach_s5 = {reach_s5[LANES-2:0], previous_reach_q};

  reg [1:0] first_lane;

  always @(*) begin
    casez (hit)
      4'b???1: first_lane = 2'd0;
      4'b??10: first_lane = 2'd1;
      4'b?100: first_lane = 2'd2;
      default: first_lane = 2'd3;
    endcase
  end

  always @(posedge clk) begin
    if (edge_s5) begin
      previous_power_q <= power_s5[(LANES-1)*P_WIDTH+:P_WIDTH];
      previous_reach_q <= reach_s5[LANES-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
    end else if (det_start) begin
      found_q <= 1'b0;
    end else if (edge_s5 && (hit != {LANES{1'b0}})) begin
      found_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (det_start) begin
      edge_index_q   <= {TAU_WIDTH{1'b0}};
      edge_power_q   <= {P_WIDTH{1'b0}};
      before_power_q <= {P_WIDTH{1'b0}};
      before_reach_q <= 1'b0;
    end else if (edge_s5 && !found_q && (hit != {LANES{1'b0}})) begin
      edge_index_q   <= {addr_s5, first_lane};
      edge_power_q   <= power_s5[first_lane*P_WIDTH+:P_WIDTH];
      before_power_q <= before_s5[first_lane*P_WIDTH+:P_WIDTH];
      before_reach_q <= before_reach_s5[first_lane];
    end
  end

  // ==========================================================================
  // Results, all in clock c3
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_scale         <= {HCE_CIR_SCALE_WIDTH{1'b0}};
      det_peak_index    <= {TAU_WIDTH{1'b0}};
      det_peak_power    <= {P_WIDTH{1'b0}};
      det_noise         <= {P_WIDTH{1'b0}};
      det_thresh        <= {T_WIDTH{1'b0}};
      det_not_found     <= 1'b0;
      det_edge_at_start <= 1'b0;
      det_edge_index    <= {TAU_WIDTH{1'b0}};
      det_edge_power    <= {P_WIDTH{1'b0}};
      det_before_power  <= {P_WIDTH{1'b0}};
    end else if (load_results && !flush) begin
      det_scale         <= scale_q;
      det_peak_index    <= peak_index_q;
      det_peak_power    <= peak_q;
      det_noise         <= noise_q;
      det_thresh        <= thresh_q;
      det_not_found     <= not_found_q;
      det_edge_at_start <= !not_found_q && before_reach_q;
      det_edge_index    <= not_found_q ? {TAU_WIDTH{1'b0}} : edge_index_q;
      det_edge_power    <= not_found_q ? {P_WIDTH{1'b0}} : edge_power_q;
      det_before_power  <= not_found_q ? {P_WIDTH{1'b0}} : before_power_q;
    end
  end

endmodule
