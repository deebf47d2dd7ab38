// ============================================================================
// hce_cir_detect_checker.sv  Assertions on the CIR detector passes
// ============================================================================

module hce_cir_detect_checker (
    clk,
    rst_n,
    det_start,
    flush,
    run_words,
    run_w,
    det_rd_en,
    det_rd_addr,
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

  localparam int PassWidth = 12;
  localparam int OutputWidth = HCE_CIR_SCALE_WIDTH + 2 * HCE_CIR_TAU_WIDTH +
      4 * HCE_CIR_POWER_WIDTH + HCE_CIR_THRESH_WIDTH + 2;

  input logic clk;
  input logic rst_n;
  input logic det_start;
  input logic flush;
  input logic [HCE_CIR_WORD_BITS:0] run_words;
  input logic [HCE_CIR_W_WIDTH-1:0] run_w;
  input logic det_rd_en;
  input logic [HCE_CIR_WORD_BITS-1:0] det_rd_addr;
  input logic [HCE_CIR_SCALE_WIDTH-1:0] det_scale;
  input logic [HCE_CIR_TAU_WIDTH-1:0] det_peak_index;
  input logic [HCE_CIR_POWER_WIDTH-1:0] det_peak_power;
  input logic [HCE_CIR_POWER_WIDTH-1:0] det_noise;
  input logic [HCE_CIR_THRESH_WIDTH-1:0] det_thresh;
  input logic det_not_found;
  input logic det_edge_at_start;
  input logic [HCE_CIR_TAU_WIDTH-1:0] det_edge_index;
  input logic [HCE_CIR_POWER_WIDTH-1:0] det_edge_power;
  input logic [HCE_CIR_POWER_WIDTH-1:0] det_before_power;

  wire [OutputWidth-1:0] outputs = {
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
  };

  // ---------------------------------------------------------------------------
  // Own count of the clocks of a run
  // ---------------------------------------------------------------------------
  // offset is the clock count from det_start (0 in its clock), and c3 is
  // reached at offset KS + floor((W + 4) / 4) + 33.
  logic active_q;
  logic [PassWidth-1:0] count_q;
  logic [PassWidth-1:0] reads_q;
  logic [PassWidth-1:0] bursts_q;
  logic loaded_q;

  wire in_run = det_start || active_q;
  wire [PassWidth-1:0] offset = det_start ? '0 : count_q;
  wire [PassWidth-1:0] edge_words = PassWidth'(run_w / 4 + 2);
  wire [PassWidth-1:0] c3_offset = PassWidth'(run_words + run_w / 4 + 1 + HCE_CIR_DET_FIXED);
  wire at_c3 = in_run && (offset == c3_offset);
  wire in_stat = in_run && (offset < PassWidth'(run_words));
  logic read_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      count_q     <= '0;
      reads_q     <= '0;
      bursts_q    <= '0;
      loaded_q    <= 1'b0;
      read_before <= 1'b0;
    end else begin
      read_before <= det_rd_en;
      if (flush) begin
        active_q <= 1'b0;
      end else if (in_run) begin
        active_q <= !at_c3;
        count_q <= offset + 1'b1;
        reads_q <= (det_start ? '0 : reads_q) + PassWidth'(det_rd_en);
        bursts_q <= (det_start ? '0 : bursts_q) + PassWidth'(det_rd_en && (det_start || !read_before));
      end
      if (at_c3 && !flush) loaded_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) det_start |-> !active_q);

  a_stat_pass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_stat |->
      det_rd_en && (det_rd_addr == offset[HCE_CIR_WORD_BITS-1:0]));

  a_edge_pass_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_run && !in_stat && det_rd_en && read_before |->
      det_rd_addr == ((($past(
      det_rd_addr
  ) + 1) % run_words)));

  a_pass_lengths :
  assert property (@(posedge clk) disable iff (!rst_n) at_c3 |->
      (reads_q == PassWidth'(run_words) + edge_words) && (bursts_q == 2));

  a_reads_inside_passes :
  assert property (@(posedge clk) disable iff (!rst_n) det_rd_en |->
      in_run && (offset < c3_offset));

  a_no_read_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !det_rd_en);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The first edge is not judged. With a random start state a reset net
  // that starts low never falls, so the flops keep their start values until
  // that edge.
  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  a_outputs_zero_in_reset :
  assert property (@(posedge clk) judged && !rst_n |-> outputs == '0);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(outputs));

  a_outputs_only_at_c3 :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      outputs
  ) |-> at_c3 && $past(
      !flush
  ));

  a_not_found_clears_edge :
  assert property (@(posedge clk) disable iff (!rst_n) det_not_found |->
      !det_edge_at_start && (det_edge_index == '0) && (det_edge_power == '0) &&
      (det_before_power == '0));

  a_edge_reaches_thresh :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q && !det_not_found |->
      (det_edge_power >= det_thresh) && (det_peak_power >= det_thresh) &&
      (det_peak_power >= det_edge_power));

  a_before_below_thresh :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q && !det_not_found |->
      det_edge_at_start == (det_before_power >= det_thresh));

endmodule
