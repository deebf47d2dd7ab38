// ============================================================================
// hce_regs_checker.sv  AXI4-Lite and host port assertions
// ============================================================================

module hce_regs_checker #(
    parameter int REG_ACK_LIMIT = 4,
    parameter int RAM_ACK_LIMIT = 28
) (
    input logic        clk,
    input logic        rst_n,
    input logic [14:0] s_axi_awaddr,
    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic [31:0] s_axi_wdata,
    input logic [ 3:0] s_axi_wstrb,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic [ 1:0] s_axi_bresp,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [14:0] s_axi_araddr,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [31:0] s_axi_rdata,
    input logic [ 1:0] s_axi_rresp,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic        irq,
    input logic [10:0] status,
    input logic [10:0] irq_en,
    input logic [63:0] regs_count,
    input logic        host_req,
    input logic        host_we,
    input logic [14:0] host_addr,
    input logic [31:0] host_wdata,
    input logic [63:0] host_count,
    input logic        host_ack
);

  // The first edge is not judged. With a random start state a reset net that
  // starts low never falls, so the flops keep their start values until then.
  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk)
      judged && !rst_n |-> !(s_axi_awready || s_axi_wready || s_axi_arready ||
                   s_axi_bvalid || s_axi_rvalid || irq || host_req))
  else $fatal(1, "a_quiet_in_reset");

  // The ready outputs follow the reset without waiting for a clock
  always @(negedge rst_n) begin
    #0;
    a_ready_drop :
    assert (!(s_axi_awready || s_axi_wready || s_axi_arready))
    else $fatal(1, "a_ready_drop");
  end

  // --------------------------------------------------------------------------
  // Master side of the handshakes
  // --------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(s_axi_awaddr))
  else $fatal(1, "a_aw_held");
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_wvalid && !s_axi_wready |=>
      s_axi_wvalid && $stable(s_axi_wdata) && $stable(s_axi_wstrb))
  else $fatal(1, "a_w_held");
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(s_axi_araddr))
  else $fatal(1, "a_ar_held");

  // --------------------------------------------------------------------------
  // Slave side of the handshakes
  // --------------------------------------------------------------------------
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(s_axi_bresp))
  else $fatal(1, "a_b_held");
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(s_axi_rdata) && $stable(s_axi_rresp))
  else $fatal(1, "a_r_held");
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_bvalid |-> (s_axi_bresp == 2'b00 || s_axi_bresp == 2'b10))
  else $fatal(1, "a_bresp_legal");
  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_rvalid |-> (s_axi_rresp == 2'b00 || s_axi_rresp == 2'b10))
  else $fatal(1, "a_rresp_legal");
  a_rdata_zero_on_error :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_rvalid && s_axi_rresp == 2'b10 |-> s_axi_rdata == 32'd0)
  else $fatal(1, "a_rdata_zero_on_error");

  // --------------------------------------------------------------------------
  // One response per request, one transfer in flight per channel
  // --------------------------------------------------------------------------
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  wire aw_hs = s_axi_awvalid & s_axi_awready;
  wire w_hs = s_axi_wvalid & s_axi_wready;
  wire b_hs = s_axi_bvalid & s_axi_bready;
  wire ar_hs = s_axi_arvalid & s_axi_arready;
  wire r_hs = s_axi_rvalid & s_axi_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + aw_hs;
      w_count  <= w_count + w_hs;
      b_count  <= b_count + b_hs;
      ar_count <= ar_count + ar_hs;
      r_count  <= r_count + r_hs;
    end
  end

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_bvalid |-> (b_count < aw_count) && (b_count < w_count))
  else $fatal(1, "a_b_after_request");
  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) s_axi_rvalid |-> r_count < ar_count)
  else $fatal(1, "a_r_after_request");
  a_aw_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) aw_hs |-> aw_count == b_count)
  else $fatal(1, "a_aw_one_in_flight");
  a_w_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) w_hs |-> w_count == b_count)
  else $fatal(1, "a_w_one_in_flight");
  a_ar_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) ar_hs |-> ar_count == r_count)
  else $fatal(1, "a_ar_one_in_flight");

  // --------------------------------------------------------------------------
  // Host port
  // --------------------------------------------------------------------------
  logic host_open;
  int unsigned host_age;
  logic host_ram_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open     <= 1'b0;
      host_age      <= 0;
      host_ram_read <= 1'b0;
    end else if (host_req) begin
      host_open     <= 1'b1;
      host_age      <= 1;
      host_ram_read <= !host_we && host_addr[14];
    end else if (host_ack) begin
      host_open <= 1'b0;
      host_age  <= 0;
    end else if (host_open) begin
      host_age <= host_age + 1;
    end
  end

  a_host_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) host_req |-> !host_open)
  else $fatal(1, "a_host_one_outstanding");
  a_host_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) host_ack |-> host_open)
  else $fatal(1, "a_host_ack_expected");
  a_host_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      host_open |-> host_age <= (host_ram_read ? RAM_ACK_LIMIT : REG_ACK_LIMIT))
  else $fatal(1, "a_host_ack_bound");
  a_host_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      host_open |-> $stable(host_we) && $stable(host_addr) && $stable(host_wdata) &&
                    $stable(host_count))
  else $fatal(1, "a_host_payload_held");
  a_host_word_address :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) host_req |-> host_addr[1:0] == 2'b00)
  else $fatal(1, "a_host_word_address");

  // --------------------------------------------------------------------------
  // Interrupt and sample count
  // --------------------------------------------------------------------------
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> irq == $past(|(status & irq_en)))
  else $fatal(1, "a_irq_registered");
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> regs_count == $past(regs_count) + 64'd4)
  else $fatal(1, "a_count_step");
  a_count_start :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) !$past(rst_n) |-> regs_count == 64'd0)
  else $fatal(1, "a_count_start");

endmodule
