// ============================================================================
// hce_regs_checker.sv  AXI4-Lite and host port assertions
// ============================================================================

module hce_regs_checker #(
    parameter int WRITES   = 8,
    parameter int READS    = 8,
    parameter int READ_LAT = 4,
    parameter int RAM_READ = 32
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
    input logic [63:0] regs_count,
    input logic        wr_valid_s0,
    input logic        rd_valid_s0,
    input logic [14:0] rd_addr_s0,
    input logic        b_push,
    input logic        r_push,
    input logic        host_wr_valid,
    input logic [14:0] host_wr_addr,
    input logic        host_rd_valid,
    input logic [14:0] host_rd_addr,
    input logic [63:0] host_count,
    input logic        host_ram_done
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
                   s_axi_bvalid || s_axi_rvalid || irq || host_wr_valid || host_rd_valid))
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
  // Credit and queues
  // --------------------------------------------------------------------------
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;
  int unsigned accept_count;
  int unsigned b_push_count;
  int unsigned r_push_count;

  wire aw_hs = s_axi_awvalid & s_axi_awready;
  wire w_hs = s_axi_wvalid & s_axi_wready;
  wire b_hs = s_axi_bvalid & s_axi_bready;
  wire ar_hs = s_axi_arvalid & s_axi_arready;
  wire r_hs = s_axi_rvalid & s_axi_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count     <= 0;
      w_count      <= 0;
      b_count      <= 0;
      ar_count     <= 0;
      r_count      <= 0;
      accept_count <= 0;
      b_push_count <= 0;
      r_push_count <= 0;
    end else begin
      aw_count     <= aw_count + aw_hs;
      w_count      <= w_count + w_hs;
      b_count      <= b_count + b_hs;
      ar_count     <= ar_count + ar_hs;
      r_count      <= r_count + r_hs;
      accept_count <= accept_count + wr_valid_s0;
      b_push_count <= b_push_count + b_push;
      r_push_count <= r_push_count + r_push;
    end
  end

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_bvalid |-> (b_count < aw_count) && (b_count < w_count))
  else $fatal(1, "a_b_after_request");
  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) s_axi_rvalid |-> r_count < ar_count)
  else $fatal(1, "a_r_after_request");

  // AW and W are paired one to one, so neither channel runs ahead by two
  a_aw_w_paired :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      (aw_count <= w_count + 1) && (w_count <= aw_count + 1))
  else $fatal(1, "a_aw_w_paired");
  a_write_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) aw_count - b_count <= WRITES)
  else $fatal(1, "a_write_credit");
  a_read_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) ar_count - r_count <= READS)
  else $fatal(1, "a_read_credit");

  // The queues hold exactly the answered requests not yet taken
  a_b_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_bvalid == (b_push_count != b_count) && b_push_count - b_count <= WRITES)
  else $fatal(1, "a_b_queue_level");
  a_r_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      s_axi_rvalid == (r_push_count != r_count) && r_push_count - r_count <= READS)
  else $fatal(1, "a_r_queue_level");

  // --------------------------------------------------------------------------
  // Pipeline timing
  // --------------------------------------------------------------------------
  a_accept_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      wr_valid_s0 |-> accept_count < aw_count && accept_count < w_count)
  else $fatal(1, "a_accept_is_handshake");
  a_write_response_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      wr_valid_s0 |-> ##3 b_push)
  else $fatal(1, "a_write_response_fixed");
  a_write_response_only :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      b_push |-> $past(wr_valid_s0, 3))
  else $fatal(1, "a_write_response_only");
  a_read_response_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      rd_valid_s0 && !rd_addr_s0[14] |-> ##READ_LAT r_push)
  else $fatal(1, "a_read_response_fixed");

  // --------------------------------------------------------------------------
  // Scenario RAM reads
  // --------------------------------------------------------------------------
  logic ram_open;
  int unsigned ram_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_open <= 1'b0;
      ram_age  <= 0;
    end else if (ar_hs && s_axi_araddr[14]) begin
      ram_open <= 1'b1;
      ram_age  <= 1;
    end else if (host_ram_done) begin
      ram_open <= 1'b0;
      ram_age  <= 0;
    end else if (ram_open) begin
      ram_age <= ram_age + 1;
    end
  end

  a_ram_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      ram_open |-> !(aw_hs || w_hs || ar_hs))
  else $fatal(1, "a_ram_read_alone");
  a_ram_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) host_ram_done |-> ram_open)
  else $fatal(1, "a_ram_done_expected");
  a_ram_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) ram_open |-> ram_age < RAM_READ)
  else $fatal(1, "a_ram_read_bound");

  // --------------------------------------------------------------------------
  // Host port and sample count
  // --------------------------------------------------------------------------
  a_host_word_address :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      (host_wr_valid |-> host_wr_addr[1:0] == 2'b00) and
      (host_rd_valid |-> host_rd_addr[1:0] == 2'b00))
  else $fatal(1, "a_host_word_address");
  a_host_count :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> host_count == $past(regs_count))
  else $fatal(1, "a_host_count");
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> regs_count == $past(regs_count) + 64'd4)
  else $fatal(1, "a_count_step");
  a_count_start :
  assert property (@(posedge clk) disable iff (!rst_n || !judged) !$past(rst_n) |-> regs_count == 64'd0)
  else $fatal(1, "a_count_start");

endmodule

// ============================================================================
// Status and interrupt, bound into hce_regs_file
// ============================================================================

module hce_regs_file_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        irq,
    input logic [10:0] status,
    input logic [10:0] irq_en,
    input logic [10:0] clear,
    input logic [10:0] clear_next,
    input logic [10:0] flags,
    input logic [10:0] event_set
);

  logic judged = 1'b0;
  logic [10:0] event_kept;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  // The write accepted in an event's own clock drops it
  assign event_kept = event_set & ~clear_next;

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> irq == $past(|(status & irq_en)))
  else $fatal(1, "a_irq_registered");

  // A flag falls only by a clear, and rises only by an event or a write
  a_status_falls_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> ($past(status) & ~status & ~$past(clear)) == 11'd0)
  else $fatal(1, "a_status_falls_by_clear");
  a_status_rises_by_event :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> (status & ~$past(status) & ~$past(event_kept | flags)) == 11'd0)
  else $fatal(1, "a_status_rises_by_event");

  // An event survives the clear applied beside it, unless the next clear,
  // the one of a write accepted in the event's own clock, removes it
  a_event_survives_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> (($past(event_kept | flags)) & ~status) == 11'd0)
  else $fatal(1, "a_event_survives_clear");
  a_event_of_clear_clock_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !judged)
      $past(rst_n) |-> (status & ~$past(status) & $past(event_set & clear_next & ~flags)) == 11'd0)
  else $fatal(1, "a_event_of_clear_clock_dropped");

endmodule
