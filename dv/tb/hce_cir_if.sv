// ============================================================================
// hce_cir_if.sv  CIR accumulator top signals for the testbench
// ============================================================================

`timescale 1ps/1ps

interface hce_cir_if (input logic clk);

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic        rst_n;

  logic [14:0] s_axi_awaddr;
  logic [2:0]  s_axi_awprot;
  logic        s_axi_awvalid;
  logic        s_axi_awready;
  logic [31:0] s_axi_wdata;
  logic [3:0]  s_axi_wstrb;
  logic        s_axi_wvalid;
  logic        s_axi_wready;
  logic [1:0]  s_axi_bresp;
  logic        s_axi_bvalid;
  logic        s_axi_bready;
  logic [14:0] s_axi_araddr;
  logic [2:0]  s_axi_arprot;
  logic        s_axi_arvalid;
  logic        s_axi_arready;
  logic [31:0] s_axi_rdata;
  logic [1:0]  s_axi_rresp;
  logic        s_axi_rvalid;
  logic        s_axi_rready;

  logic        trigger;
  logic        irq;

  logic [47:0] adc_i;
  logic [47:0] adc_q;

  // --------------------------------------------------------------------------
  // Sampling
  // --------------------------------------------------------------------------
  // Every value is taken just before the edge. The drivers change their
  // outputs with nonblocking assignments at the edge or with blocking ones
  // away from it, never through this block.
  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input s_axi_awaddr, s_axi_awvalid, s_axi_awready;
    input s_axi_wdata, s_axi_wstrb, s_axi_wvalid, s_axi_wready;
    input s_axi_bresp, s_axi_bvalid, s_axi_bready;
    input s_axi_araddr, s_axi_arvalid, s_axi_arready;
    input s_axi_rdata, s_axi_rresp, s_axi_rvalid, s_axi_rready;
    input trigger, irq;
    input adc_i, adc_q;
  endclocking

endinterface
