// ============================================================================
// hce_delay_mem_checker.sv  Assertions on one delay memory replica
// ============================================================================

module hce_delay_mem_checker (
    clk,
    rst_n,
    req_row,
    head_wr_bank_en,
    head_wr_addr,
    rd_en_s2,
    rd_addr_s2,
    head_sel_s2,
    stage_sel_s2,
    block,
    block_prev
);

  `include "hce_params.vh"

  localparam int BANK_BITS = 3;
  localparam int ROW_SAMPLE_BITS = 3;
  localparam int BANK_ADDR_WIDTH = 7;
  localparam int RING_ROW_BITS = BANK_BITS + BANK_ADDR_WIDTH;
  localparam int ROWS = 1 << HCE_ROW_ADDR_WIDTH;
  localparam int HISTORY_SAMPLES = 8216;
  localparam int WINDOW_AHEAD = 14;
  localparam int REQUEST_STAGE = HCE_LAT_ROW + 1;
  localparam int MEM_STAGES = HCE_LAT_MEM;

  input logic clk;
  input logic rst_n;
  input logic [HCE_ROW_ADDR_WIDTH-1:0] req_row;
  input logic [HCE_BANKS-1:0] head_wr_bank_en;
  input logic [BANK_ADDR_WIDTH-1:0] head_wr_addr;
  input logic [HCE_BANKS-1:0] rd_en_s2;
  input logic [HCE_BANKS*BANK_ADDR_WIDTH-1:0] rd_addr_s2;
  input logic [HCE_BANKS-1:0] head_sel_s2;
  input logic [HCE_BANKS-1:0] stage_sel_s2;
  input logic [HCE_BLOCK_WIDTH-1:0] block;
  input logic [HCE_BLOCK_WIDTH-1:0] block_prev;

  // --------------------------------------------------------------------------
  // Own clock count and request pipeline
  // --------------------------------------------------------------------------
  // edge_q is x after E(x), and -1 in reset.
  int                            edge_q;
  logic [HCE_ROW_ADDR_WIDTH-1:0] req_pipe_q[MEM_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_q <= -1;
    end else begin
      edge_q <= edge_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    req_pipe_q[0] <= req_row;
    for (int stage = 1; stage < MEM_STAGES; stage++) begin
      req_pipe_q[stage] <= req_pipe_q[stage-1];
    end
  end

  // The absolute row of a request of output clock m is the one nearest to
  // row m / 2.
  function automatic int absolute_row(input int m, input logic [HCE_ROW_ADDR_WIDTH-1:0] row);
    int base;
    int offset;
    base   = m >>> 1;
    offset = int'(row) - (base & (ROWS - 1));
    if (offset >= ROWS / 2) offset -= ROWS;
    if (offset < -ROWS / 2) offset += ROWS;
    return base + offset;
  endfunction

  // --------------------------------------------------------------------------
  // Request taken at this edge
  // --------------------------------------------------------------------------
  int   req_m;
  int   req_abs;
  logic req_on;

  always_comb begin
    req_m   = edge_q + 1 - REQUEST_STAGE;
    req_on  = (req_m >= 0);
    req_abs = absolute_row(req_m, req_row);
  end

  a_request_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_on |-> (req_abs >= ((req_m >>> 1) - HISTORY_SAMPLES / HCE_ROW_SAMPLES)) &&
               (req_abs <= ((HCE_LANES * req_m + WINDOW_AHEAD) >>> ROW_SAMPLE_BITS)))
  else $error("row request %0d of clock %0d outside the served range", req_abs, req_m);

  // --------------------------------------------------------------------------
  // Macro ports
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < HCE_BANKS; bank++) begin : gen_bank
    a_no_read_during_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_en_s2[bank] && head_wr_bank_en[bank] &&
        (rd_addr_s2[bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] == head_wr_addr)))
    else $error("bank %0d read and written at row %0d in one clock", bank, head_wr_addr);

    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {rd_en_s2[bank], head_sel_s2[bank], stage_sel_s2[bank]}
    ))
    else $error("bank %0d has more than one source", bank);
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_wr_bank_en))
  else $error("more than one bank written in one clock");

  // Rows leave the head every other clock, in ring order.
  logic [RING_ROW_BITS-1:0] wr_ring_row;

  always_comb begin
    wr_ring_row = {head_wr_addr, BANK_BITS'(0)};
    for (int bank = 0; bank < HCE_BANKS; bank++) begin
      if (head_wr_bank_en[bank]) wr_ring_row[BANK_BITS-1:0] = BANK_BITS'(bank);
    end
  end

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (head_wr_bank_en != 0) |=> (head_wr_bank_en == 0) ##1
      ((head_wr_bank_en != 0) && (wr_ring_row == $past(
      wr_ring_row, 2
  ) + 1'b1)))
  else $error("macro write out of ring order");

  // --------------------------------------------------------------------------
  // Block of the oldest piped request
  // --------------------------------------------------------------------------
  int                         out_m;
  int                         out_abs;
  logic                       out_on;
  logic [HCE_BLOCK_WIDTH-1:0] zero_bits;
  logic [HCE_BLOCK_WIDTH-1:0] used_bits;

  always_comb begin
    longint sample;
    out_m = edge_q + 1 - REQUEST_STAGE - MEM_STAGES;
    out_on = (out_m >= -REQUEST_STAGE);
    out_abs = absolute_row(out_m, req_pipe_q[MEM_STAGES-1]);
    zero_bits = '0;
    used_bits = '0;
    for (int position = 0; position < HCE_BLOCK_SAMPLES; position++) begin
      sample = longint'(out_abs) * HCE_ROW_SAMPLES + position;
      if (sample < 0) begin
        zero_bits[position*HCE_SAMPLE_WIDTH+:HCE_SAMPLE_WIDTH] = '1;
      end else if ((sample >= HCE_LANES * longint'(out_m) - HISTORY_SAMPLES) &&
                   (sample <= HCE_LANES * longint'(out_m) + WINDOW_AHEAD)) begin
        used_bits[position*HCE_SAMPLE_WIDTH+:HCE_SAMPLE_WIDTH] = '1;
      end
    end
  end

  a_zero_before_reset :
  assert property (@(posedge clk) disable iff (!rst_n) out_on |-> ((block & zero_bits) == '0))
  else $error("block of clock %0d holds a sample from before the reset", out_m);

  a_used_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_on |-> !$isunknown(block & used_bits))
  else $error("block of clock %0d holds an unknown used sample", out_m);

  a_previous_block :
  assert property (@(posedge clk) disable iff (!rst_n) (edge_q >= 1) |-> (block_prev === $past(
      block
  )))
  else $error("previous block differs from the block of the last clock");

endmodule
