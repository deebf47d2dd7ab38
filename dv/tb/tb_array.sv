// ============================================================================
// tb_array.sv  Top-level testbench of the Array build
// ============================================================================

`timescale 1ps/1ps

module tb_array;

  import hce_tb_pkg::*;
  import hce_tests_path_pkg::*;
  import hce_tests_host_pkg::*;
  import hce_tests_array_pkg::*;
  import hce_tests_array_noise_pkg::*;
  import hce_tests_hostpath_pkg::*;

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
  // The classes drive the duplex interface, so the one input is carried on
  // adc_a and the outputs on dac_b (output 0) and dac_a (output 1). adc_b
  // is held at zero and connects to nothing.
  hce_duplex_if bus (clk);

  hce_array_top u_dut (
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
      .adc_i        (bus.adc_a_i),
      .adc_q        (bus.adc_a_q),
      .dac_0_i      (bus.dac_b_i),
      .dac_0_q      (bus.dac_b_q),
      .dac_1_i      (bus.dac_a_i),
      .dac_1_q      (bus.dac_a_q)
  );

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  // Array versions come first and replace duplex tests of the same name.
  function automatic hce_test_base make_test(string name, hce_env env);
      hce_test_base test;
      test = hce_make_array_test(name, env);
      if (test == null)
        test = hce_make_array_noise_test(name, env);
      if (test == null)
        test = hce_make_path_test(name, env);
      if (test == null)
        test = hce_make_host_test(name, env);
      if (test == null)
        test = hce_make_hostpath_test(name, env);
      if (test == null)
        test = hce_tests_arith_pkg::hce_make_arith_test(name, env);
      return test;
  endfunction

  initial begin
    string        name;
    hce_env       env;
    hce_test_base test;

    bus.rst_n = 1'b1;
    bus.trigger = 1'b0;
    bus.adc_a_i = '0;
    bus.adc_a_q = '0;
    bus.adc_b_i = '0;
    bus.adc_b_q = '0;
    if (!$value$plusargs("TEST=%s", name))
      $fatal(1, "no test named, give +TEST=<name>");
    env = new(bus, HCE_MODEL_ARRAY);

    // The Array build has always carried the scenario RAM and playback
    env.playback_built = 1;
    test = make_test(name, env);
    if (test == null)
      $fatal(1, "unknown test %s", name);
    $display("array test %s, latency %0d", name, env.latency);
    test.run();
    $finish;
  end

endmodule
