// ============================================================================
// hce_axi_checker.sv  AXI4-Lite and interrupt assertions at a block top
// ============================================================================

module hce_axi_checker #(
    // Reads of the top address half are served one at a time (the
    // emulator's scenario RAM), or at the register latency (the CIR window)
    parameter bit RAM_READS = 1'b1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [14:0] s_axi_awaddr,
    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic [31:0] s_axi_wdata,
    input logic [3:0]  s_axi_wstrb,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic [1:0]  s_axi_bresp,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [14:0] s_axi_araddr,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [31:0] s_axi_rdata,
    input logic [1:0]  s_axi_rresp,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic        irq
);

  // Host path limits of the specification
  localparam int WritesOutstanding = 8;
  localparam int ReadsOutstanding  = 8;
  localparam int ReadQueueDepth    = 64;

  // --------------------------------------------------------------------------
  // Reset window
  // --------------------------------------------------------------------------
  // The block serves AXI from the second edge after rst_n rises, E(0).
  logic [1:0] released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= '0;
    end else begin
      released <= {released[0], 1'b1};
    end
  end

  // Skip the first edge after time zero. Under a random start state a reset
  // net that starts low never falls, so its flops hold their start values
  // until that edge.
  logic powered = 1'b0;

  always_ff @(posedge clk) begin
    powered <= 1'b1;
  end

  logic in_service;

  assign in_service = rst_n && released[1];

  // --------------------------------------------------------------------------
  // Outstanding transfers
  // --------------------------------------------------------------------------
  logic [15:0] address_count;
  logic [15:0] data_count;
  logic [15:0] response_count;
  logic [15:0] read_count;
  logic [15:0] read_data_count;
  logic        write_waiting;
  logic        read_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_count   <= '0;
      data_count      <= '0;
      response_count  <= '0;
      read_count      <= '0;
      read_data_count <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) address_count <= address_count + 16'd1;
      if (s_axi_wvalid && s_axi_wready) data_count <= data_count + 16'd1;
      if (s_axi_bvalid && s_axi_bready) response_count <= response_count + 16'd1;
      if (s_axi_arvalid && s_axi_arready) read_count <= read_count + 16'd1;
      if (s_axi_rvalid && s_axi_rready) read_data_count <= read_data_count + 16'd1;
    end
  end

  logic [15:0] writes_accepted;
  logic [15:0] writes_open;
  logic [15:0] reads_open;
  logic [15:0] address_lead;

  // Writes pair AW and W in order, so the accepted count is the smaller one
  assign writes_accepted = (address_count - data_count < 16'h8000) ? data_count : address_count;
  assign writes_open     = writes_accepted - response_count;
  assign reads_open      = read_count - read_data_count;
  assign address_lead    = address_count - data_count;
  assign write_waiting   = writes_open != 16'd0;
  assign read_waiting    = reads_open != 16'd0;

  // Kind of every read in flight, in order. Unwritten scenario RAM words may
  // read as unknown, because reset does not clear the RAM, so reads from it
  // are not checked for known data.
  logic [ReadQueueDepth-1:0] read_is_ram;
  logic [5:0]                read_head;
  logic [5:0]                read_tail;
  logic                      head_is_ram;

  assign head_is_ram = read_is_ram[read_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_head <= '0;
      read_tail <= '0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) read_tail <= read_tail + 6'd1;
      if (s_axi_rvalid && s_axi_rready) read_head <= read_head + 6'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready) read_is_ram[read_tail] <= s_axi_araddr[14] && RAM_READS;
  end

  // --------------------------------------------------------------------------
  // Reset and first clocks
  // --------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk)
      powered && !in_service |-> !s_axi_awready && !s_axi_wready && !s_axi_arready
                                 && !s_axi_bvalid && !s_axi_rvalid && irq == 1'b0)
  else $error("AXI ready, valid or irq asserted before E(0)");

  a_master_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awvalid && !s_axi_wvalid && !s_axi_arvalid)
  else $error("AXI request valid while rst_n is low");

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(s_axi_awaddr))
  else $error("AWVALID dropped or AWADDR changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(s_axi_wdata)
                                         && $stable(s_axi_wstrb))
  else $error("WVALID dropped or W payload changed before WREADY");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(s_axi_bresp))
  else $error("BVALID dropped or BRESP changed before BREADY");

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> write_waiting)
  else $error("BVALID without an accepted write");

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> s_axi_bresp == 2'b00 || s_axi_bresp == 2'b10)
  else $error("BRESP neither OKAY nor SLVERR");

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(s_axi_araddr))
  else $error("ARVALID dropped or ARADDR changed before ARREADY");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(s_axi_rdata)
                                         && $stable(s_axi_rresp))
  else $error("RVALID dropped or R payload changed before RREADY");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> read_waiting)
  else $error("RVALID without an accepted read");

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !head_is_ram |-> !$isunknown(s_axi_rdata))
  else $error("read data unknown");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rresp == 2'b00 || s_axi_rresp == 2'b10)
  else $error("RRESP neither OKAY nor SLVERR");

  a_slverr_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rresp == 2'b10 |-> s_axi_rdata == 32'd0)
  else $error("read refused with SLVERR returns nonzero data");

  a_handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid}))
  else $error("AXI ready or valid output unknown");

  // --------------------------------------------------------------------------
  // Host path credit and ordering
  // --------------------------------------------------------------------------
  a_aw_w_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      address_lead == 16'd0 || address_lead == 16'd1 || address_lead == 16'hFFFF)
  else $error("AW and W handshakes more than one write apart");

  a_writes_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 16'(WritesOutstanding))
  else $error("more than %0d writes accepted without a B handshake", WritesOutstanding);

  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 16'(ReadsOutstanding))
  else $error("more than %0d reads accepted without an R handshake", ReadsOutstanding);

  // Writes and reads wait for a RAM read whose data is not yet ready. Only
  // the oldest read is seen at the ports, so the check is made while it
  // heads the queue.
  a_ram_read_holds_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_waiting && head_is_ram && !s_axi_rvalid
      |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)
  else $error("AWREADY, WREADY or ARREADY high while the oldest read, a scenario RAM read, waits for data");

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  a_irq_known :
  assert property (@(posedge clk) powered |-> !$isunknown(irq))
  else $error("irq unknown");

endmodule
