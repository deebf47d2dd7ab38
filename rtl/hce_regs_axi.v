// ============================================================================
// hce_regs_axi.v  AXI4-Lite front end with credit and response queues
// ============================================================================

module hce_regs_axi #(
    parameter RAM_READS = 1
) (
    clk,
    rst_n,
    s_axi_awaddr,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_araddr,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rvalid,
    s_axi_rready,
    wr_valid_s0,
    wr_addr_s0,
    wr_data_s0,
    wr_strb_s0,
    rd_valid_s0,
    rd_addr_s0,
    b_push,
    b_resp,
    r_push,
    r_data,
    r_resp,
    ram_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HCE_ADDR_WIDTH;
  localparam DW = HCE_DATA_WIDTH;
  localparam WRITES = HCE_HOST_WRITES;
  localparam READS = HCE_HOST_READS;
  localparam WRITE_BITS = $clog2(WRITES);
  localparam READ_BITS = $clog2(READS);
  localparam [WRITE_BITS:0] WRITE_LIMIT = WRITES;
  localparam [READ_BITS:0] READ_LIMIT = READS;

  input wire clk;
  input wire rst_n;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] s_axi_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [DW-1:0] s_axi_wdata;
  input wire [3:0] s_axi_wstrb;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] s_axi_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output wire [DW-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  output reg wr_valid_s0;
  output reg [AW-1:0] wr_addr_s0;
  output reg [DW-1:0] wr_data_s0;
  output reg [3:0] wr_strb_s0;
  output reg rd_valid_s0;
  output reg [AW-1:0] rd_addr_s0;
  input wire b_push;
  input wire [1:0] b_resp;
  input wire r_push;
  input wire [DW-1:0] r_data;
  input wire [1:0] r_resp;
  input wire ram_done;

  // ---------------------------------------------------------------------------
  // Credit
  // ---------------------------------------------------------------------------
  // The ready outputs come from registers, so a handshake completes only when
  // the request can enter the pipeline in that clock. While a scenario RAM
  // read is outstanding nothing else is taken, which lets it issue after
  // every earlier write without a bypass. With RAM_READS clear the top
  // address bit is an ordinary address bit, so every read keeps the fixed
  // latency of the register reads.
  reg wr_credit_q;
  reg rd_credit_q;
  reg aw_held_q;
  reg w_held_q;
  reg ram_out_q;
  reg [WRITE_BITS:0] wr_level_q;
  reg [READ_BITS:0] rd_level_q;

  assign s_axi_awready = rst_n & wr_credit_q & ~aw_held_q;
  assign s_axi_wready  = rst_n & wr_credit_q & ~w_held_q;
  assign s_axi_arready = rst_n & rd_credit_q;

  wire aw_hs = s_axi_awvalid & s_axi_awready;
  wire w_hs = s_axi_wvalid & s_axi_wready;
  wire ar_hs = s_axi_arvalid & s_axi_arready;
  wire b_hs = s_axi_bvalid & s_axi_bready;
  wire r_hs = s_axi_rvalid & s_axi_rready;
  wire wr_accept = (aw_held_q | aw_hs) & (w_held_q | w_hs);
  wire ram_read = ar_hs & s_axi_araddr[AW-1] & (RAM_READS != 0);

  wire ram_out_nxt = (ram_out_q & ~ram_done) | ram_read;
  wire [WRITE_BITS:0] wr_level_nxt = wr_level_q + {{WRITE_BITS{1'b0}}, wr_accept} -
      {{WRITE_BITS{1'b0}}, b_hs};
  wire [READ_BITS:0] rd_level_nxt = rd_level_q + {{READ_BITS{1'b0}}, ar_hs} -
      {{READ_BITS{1'b0}}, r_hs};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_credit_q <= 1'b1;
      rd_credit_q <= 1'b1;
      aw_held_q   <= 1'b0;
      w_held_q    <= 1'b0;
      ram_out_q   <= 1'b0;
      wr_level_q  <= {(WRITE_BITS + 1) {1'b0}};
      rd_level_q  <= {(READ_BITS + 1) {1'b0}};
    end else begin
      aw_held_q   <= (aw_held_q | aw_hs) & ~wr_accept;
      w_held_q    <= (w_held_q | w_hs) & ~wr_accept;
      ram_out_q   <= ram_out_nxt;
      wr_level_q  <= wr_level_nxt;
      rd_level_q  <= rd_level_nxt;
      wr_credit_q <= (wr_level_nxt < WRITE_LIMIT) & ~ram_out_nxt;
      rd_credit_q <= (rd_level_nxt < READ_LIMIT) & ~ram_out_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Accepted requests
  // ---------------------------------------------------------------------------
  reg [AW-1:2] aw_addr_q;
  reg [DW-1:0] w_data_q;
  reg [3:0] w_strb_q;

  always @(posedge clk) begin
    if (aw_hs) begin
      aw_addr_q <= s_axi_awaddr[AW-1:2];
    end
    if (w_hs) begin
      w_data_q <= s_axi_wdata;
      w_strb_q <= s_axi_wstrb;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s0 <= 1'b0;
      rd_valid_s0 <= 1'b0;
    end else begin
      wr_valid_s0 <= wr_accept;
      rd_valid_s0 <= ar_hs;
    end
  end

  always @(posedge clk) begin
    if (wr_accept) begin
      wr_addr_s0 <= {aw_held_q ? aw_addr_q : s_axi_awaddr[AW-1:2], 2'b00};
      wr_data_s0 <= w_held_q ? w_data_q : s_axi_wdata;
      wr_strb_s0 <= w_held_q ? w_strb_q : s_axi_wstrb;
    end
    if (ar_hs) begin
      rd_addr_s0 <= {s_axi_araddr[AW-1:2], 2'b00};
    end
  end

  // ---------------------------------------------------------------------------
  // Response queues
  // ---------------------------------------------------------------------------
  // The credit bounds the requests between acceptance and response, so a
  // push never finds its queue full.
  reg [1:0] b_queue_q[0:WRITES-1];
  reg [WRITE_BITS-1:0] b_head_q;
  reg [WRITE_BITS-1:0] b_tail_q;
  reg [WRITE_BITS:0] b_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_head_q  <= {WRITE_BITS{1'b0}};
      b_tail_q  <= {WRITE_BITS{1'b0}};
      b_count_q <= {(WRITE_BITS + 1) {1'b0}};
    end else begin
      if (b_push) begin
        b_tail_q <= b_tail_q + 1'b1;
      end
      if (b_hs) begin
        b_head_q <= b_head_q + 1'b1;
      end
      b_count_q <= b_count_q + {{WRITE_BITS{1'b0}}, b_push} - {{WRITE_BITS{1'b0}}, b_hs};
    end
  end

  always @(posedge clk) begin
    if (b_push) begin
      b_queue_q[b_tail_q] <= b_resp;
    end
  end

  assign s_axi_bvalid = (b_count_q != {(WRITE_BITS + 1) {1'b0}});
  assign s_axi_bresp  = b_queue_q[b_head_q];

  reg [DW+1:0] r_queue_q[0:READS-1];
  reg [READ_BITS-1:0] r_head_q;
  reg [READ_BITS-1:0] r_tail_q;
  reg [READ_BITS:0] r_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_head_q  <= {READ_BITS{1'b0}};
      r_tail_q  <= {READ_BITS{1'b0}};
      r_count_q <= {(READ_BITS + 1) {1'b0}};
    end else begin
      if (r_push) begin
        r_tail_q <= r_tail_q + 1'b1;
      end
      if (r_hs) begin
        r_head_q <= r_head_q + 1'b1;
      end
      r_count_q <= r_count_q + {{READ_BITS{1'b0}}, r_push} - {{READ_BITS{1'b0}}, r_hs};
    end
  end

  always @(posedge clk) begin
    if (r_push) begin
      r_queue_q[r_tail_q] <= {r_resp, r_data};
    end
  end

  assign s_axi_rvalid = (r_count_q != {(READ_BITS + 1) {1'b0}});
  assign s_axi_rdata  = r_queue_q[r_head_q][DW-1:0];
  assign s_axi_rresp  = r_queue_q[r_head_q][DW+1:DW];

endmodule
