// ============================================================================
// hce_cir_corr_seq.v  Residue-group word order of the correlator
// ============================================================================

module hce_cir_corr_seq (
    clk,
    rst_n,
    start,
    flush,
    first_last,
    group_end,
    group_last,
    step,
    en,
    first,
    addr
);

  `include "hce_cir_params.vh"

  localparam INDEX_WIDTH = HCE_CIR_K_WIDTH + 1;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire flush;
  input wire [HCE_CIR_K_WIDTH-1:0] first_last;
  input wire [INDEX_WIDTH-1:0] group_end;
  input wire [HCE_CIR_S_WIDTH-1:0] group_last;
  input wire [HCE_CIR_S_WIDTH-1:0] step;
  output wire en;
  output wire first;
  output wire [HCE_CIR_WORD_BITS-1:0] addr;

  // --------------------------------------------------------------------------
  // Position in the sequence
  // --------------------------------------------------------------------------
  // Each group g reads m = 0 .. K - 1 (the first pass) and then m = 0 .. K - 2,
  // at word m S + g. A start restarts the sequence in its own clock, so the
  // current position is taken from it ahead of the registers.
  reg                          active_q;
  reg                          first_q;
  reg  [      INDEX_WIDTH-1:0] index_q;
  reg  [  HCE_CIR_S_WIDTH-1:0] group_q;
  reg  [HCE_CIR_WORD_BITS-1:0] addr_q;

  wire                         go = start && !flush;
  wire                         now_first = go || first_q;
  wire [      INDEX_WIDTH-1:0] now_index = go ? {INDEX_WIDTH{1'b0}} : index_q;
  wire [  HCE_CIR_S_WIDTH-1:0] now_group = go ? {HCE_CIR_S_WIDTH{1'b0}} : group_q;
  wire [HCE_CIR_WORD_BITS-1:0] now_addr = go ? {HCE_CIR_WORD_BITS{1'b0}} : addr_q;

  assign en    = go || active_q;
  assign first = en && now_first;
  assign addr  = now_addr;

  // --------------------------------------------------------------------------
  // Next position
  // --------------------------------------------------------------------------
  wire group_done = (now_index == group_end);
  wire run_done = (now_group == group_last);
  wire pass_done = (now_index == {1'b0, first_last});
  wire [HCE_CIR_S_WIDTH-1:0] next_group = now_group + 1'b1;
  wire [HCE_CIR_WORD_BITS-1:0] group_base = {
    {(HCE_CIR_WORD_BITS - HCE_CIR_S_WIDTH) {1'b0}}, now_group
  };
  wire [HCE_CIR_WORD_BITS-1:0] next_base = {
    {(HCE_CIR_WORD_BITS - HCE_CIR_S_WIDTH) {1'b0}}, next_group
  };
  wire [HCE_CIR_WORD_BITS-1:0] step_addr = now_addr + {{(HCE_CIR_WORD_BITS - HCE_CIR_S_WIDTH) {1'b0}}, step};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      first_q  <= 1'b0;
      index_q  <= {INDEX_WIDTH{1'b0}};
      group_q  <= {HCE_CIR_S_WIDTH{1'b0}};
      addr_q   <= {HCE_CIR_WORD_BITS{1'b0}};
    end else if (flush) begin
      active_q <= 1'b0;
      first_q  <= 1'b0;
    end else if (en) begin
      if (group_done && run_done) begin
        active_q <= 1'b0;
        first_q  <= 1'b0;
      end else if (group_done) begin
        active_q <= 1'b1;
        first_q  <= 1'b1;
        index_q  <= {INDEX_WIDTH{1'b0}};
        group_q  <= next_group;
        addr_q   <= next_base;
      end else begin
        active_q <= 1'b1;
        first_q  <= now_first && !pass_done;
        index_q  <= now_index + 1'b1;
        group_q  <= now_group;
        addr_q   <= pass_done ? group_base : step_addr;
      end
    end
  end

endmodule
