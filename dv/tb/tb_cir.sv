// ============================================================================
// tb_cir.sv  Top-level testbench of the CIR accumulator
// ============================================================================

`timescale 1ps/1ps

module tb_cir;

  import hce_cir_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, 450 MHz
  // --------------------------------------------------------------------------
  logic clk;

  initial begin
    clk = 1'b0;
    forever #1111ps clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  hce_cir_if bus (clk);

  hce_cir_top u_dut (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .s_axi_awaddr (bus.s_axi_awaddr),
      .s_axi_awprot (bus.s_axi_awprot),
      .s_axi_awvalid(bus.s_axi_awvalid),
      .s_axi_awready(bus.s_axi_awready),
      .s_axi_wdata  (bus.s_axi_wdata),
      .s_axi_wstrb  (bus.s_axi_wstrb),
      .s_axi_wvalid (bus.s_axi_wvalid),
      .s_axi_wready (bus.s_axi_wready),
      .s_axi_bresp  (bus.s_axi_bresp),
      .s_axi_bvalid (bus.s_axi_bvalid),
      .s_axi_bready (bus.s_axi_bready),
      .s_axi_araddr (bus.s_axi_araddr),
      .s_axi_arprot (bus.s_axi_arprot),
      .s_axi_arvalid(bus.s_axi_arvalid),
      .s_axi_arready(bus.s_axi_arready),
      .s_axi_rdata  (bus.s_axi_rdata),
      .s_axi_rresp  (bus.s_axi_rresp),
      .s_axi_rvalid (bus.s_axi_rvalid),
      .s_axi_rready (bus.s_axi_rready),
      .trigger      (bus.trigger),
      .irq          (bus.irq),
      .adc_i        (bus.adc_i),
      .adc_q        (bus.adc_q)
  );

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  initial begin
    string             name;
    hce_cir_env        env;
    hce_cir_test_base  test;

    bus.rst_n = 1'b1;
    bus.trigger = 1'b0;
    bus.adc_i = '0;
    bus.adc_q = '0;
    if (!$value$plusargs("TEST=%s", name))
      $fatal(1, "no test named, give +TEST=<name>");
    env = new(bus);
    test = hce_cir_tests_pkg::hce_cir_make_test(name, env);
    if (test == null)
      test = hce_cir_tests_host_pkg::hce_cir_make_host_test(name, env);
    if (test == null)
      $fatal(1, "unknown test %s", name);
    $display("test %s", name);
    test.run();
    $finish;
  end

endmodule
