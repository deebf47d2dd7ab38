// ============================================================================
// tb_accuracy.sv  Accuracy and latency measurement bench
// ============================================================================

`timescale 1ps/1ps

module tb_accuracy;

  `include "hce_params.vh"
  `include "hce_regmap.vh"
  `include "hce_record.vh"

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;

  logic [14:0] awaddr = '0;
  logic        awvalid = 1'b0;
  logic        awready;
  logic [31:0] wdata = '0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [1:0]  bresp;
  logic        bvalid;
  logic        bready = 1'b0;
  logic [14:0] araddr = '0;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  logic        rvalid;
  logic        rready = 1'b0;
  logic        irq;

  logic [47:0] adc_a_i = '0;
  logic [47:0] adc_a_q = '0;
  logic [47:0] adc_b_i = '0;
  logic [47:0] adc_b_q = '0;
  logic [63:0] dac_a_i;
  logic [63:0] dac_a_q;
  logic [63:0] dac_b_i;
  logic [63:0] dac_b_q;

  always #1111ps clk = ~clk;

  hce_duplex_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awaddr (awaddr),
      .s_axi_awprot (3'b000),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (4'hF),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_araddr (araddr),
      .s_axi_arprot (3'b000),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .trigger      (1'b0),
      .irq          (irq),
      .adc_a_i      (adc_a_i),
      .adc_a_q      (adc_a_q),
      .adc_b_i      (adc_b_i),
      .adc_b_q      (adc_b_q),
      .dac_a_i      (dac_a_i),
      .dac_a_q      (dac_a_q),
      .dac_b_i      (dac_b_i),
      .dac_b_q      (dac_b_q)
  );

  // ==========================================================================
  // Clock index
  // ==========================================================================
  // After edge E(x) and before the next edge, clock equals x. The first edge
  // that samples rst_n high is edge 1, so E(0) is edge 3.
  longint clock = -3;

  always @(posedge clk)
    if (rst_n) clock <= clock + 1;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  string       case_dir;
  logic [47:0] stim_a_i[$], stim_a_q[$];
  logic [47:0] stim_b_i[$], stim_b_q[$];

  task automatic load_stimulus(input string name, ref logic [47:0] word_i[$], ref logic [47:0] word_q[$]);
    int fd, lane, count;
    int value_i[4], value_q[4];
    logic [47:0] bus_i, bus_q;

    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) return;
    forever begin
      count = $fscanf(fd, "%d %d %d %d %d %d %d %d", value_i[0], value_q[0], value_i[1], value_q[1],
                      value_i[2], value_q[2], value_i[3], value_q[3]);
      if (count != 8) break;
      for (lane = 0; lane < 4; lane++) begin
        bus_i[12*lane +: 12] = value_i[lane][11:0];
        bus_q[12*lane +: 12] = value_q[lane][11:0];
      end
      word_i.push_back(bus_i);
      word_q.push_back(bus_q);
    end
    $fclose(fd);
  endtask

  // The word for clock x + 1 is driven between E(x) and E(x + 1), and the
  // stimulus file repeats with its own period
  always @(negedge clk) begin
    longint next;
    next = clock + 1;
    if (next >= 0 && stim_a_i.size() > 0) begin
      adc_a_i <= stim_a_i[next % stim_a_i.size()];
      adc_a_q <= stim_a_q[next % stim_a_q.size()];
    end
    if (next >= 0 && stim_b_i.size() > 0) begin
      adc_b_i <= stim_b_i[next % stim_b_i.size()];
      adc_b_q <= stim_b_q[next % stim_b_q.size()];
    end
  end

  // ==========================================================================
  // DAC dump
  // ==========================================================================
  // Each line holds the first output sample of the word, its launch clock and
  // the raw codes of dac_b and dac_a
  int  dump_fd;
  int  latency = -1;
  bit  dumping = 1'b0;

  always @(negedge clk)
    if (dumping && clock >= 0)
      $fdisplay(dump_fd, "%0d %0d %h %h %h %h", 4 * (clock - latency), clock, dac_b_i, dac_b_q, dac_a_i, dac_a_q);

  // ==========================================================================
  // AXI4-Lite host
  // ==========================================================================
  int errors = 0;

  task automatic axi_write(input logic [14:0] addr, input logic [31:0] data, output logic [1:0] resp);
    bit address_done, data_done;

    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wvalid  = 1'b1;
    bready  = 1'b1;
    address_done = 1'b0;
    data_done    = 1'b0;
    forever begin
      @(posedge clk);
      if (awvalid && awready) address_done = 1'b1;
      if (wvalid && wready) data_done = 1'b1;
      if (bvalid && bready) begin
        resp = bresp;
        break;
      end
      @(negedge clk);
      if (address_done) awvalid = 1'b0;
      if (data_done) wvalid = 1'b0;
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
  endtask

  task automatic axi_read(input logic [14:0] addr, output logic [31:0] data);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    rready  = 1'b1;
    forever begin
      @(posedge clk);
      if (rvalid && rready) begin
        data = rdata;
        if (rresp != 2'b00) begin
          $error("read of 0x%04h answered with response %0d", addr, rresp);
          errors++;
        end
        break;
      end
      if (arvalid && arready) begin
        @(negedge clk);
        arvalid = 1'b0;
      end
    end
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b0;
  endtask

  task automatic write_ok(input logic [14:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    if (resp != 2'b00) begin
      $error("write of 0x%08h to 0x%04h answered with response %0d", data, addr, resp);
      errors++;
    end
  endtask

  task automatic read_count(output longint count);
    logic [31:0] low, high;
    axi_read(HCE_REG_COUNT_LO, low);
    axi_read(HCE_REG_COUNT_HI, high);
    count = {high, low};
  endtask

  // ==========================================================================
  // Tap records
  // ==========================================================================
  function automatic logic [14:0] stage_address(input int tap, input int word);
    return HCE_REG_STAGE_BASE + 15'(64 * tap + 4 * word);
  endfunction

  task automatic stage_enable(input int tap, input longint whole, input longint fraction);
    logic [52:0] delay;
    delay = 53'(whole) << HCE_DELAY_FRAC | 53'(fraction) << (HCE_DELAY_FRAC - HCE_MU_WIDTH);
    write_ok(stage_address(tap, HCE_W_CONTROL),
             1 << HCE_C_LD_DELAY | 1 << HCE_C_LD_GAIN | 1 << HCE_C_LD_ENABLE | 1 << HCE_C_ENABLE);
    write_ok(stage_address(tap, HCE_W_DELAY_LO), delay[31:0]);
    write_ok(stage_address(tap, HCE_W_DELAY_HI), 32'(delay[52:32]));
    write_ok(stage_address(tap, HCE_W_GAIN), 32'h0000_4000);
    write_ok(stage_address(tap, HCE_W_RAMP), 32'h0);
  endtask

  task automatic stage_disable(input int tap);
    write_ok(stage_address(tap, HCE_W_CONTROL), 1 << HCE_C_LD_ENABLE);
  endtask

  // ==========================================================================
  // Plan
  // ==========================================================================
  // Each plan line is "time tap whole fraction atten format", and a line with
  // tap -1 gives the end of the run
  initial begin
    int          plan_fd, count;
    longint      commit_time, whole, fraction, now;
    int          tap, previous_tap, atten, format, current_atten, current_format;
    logic [31:0] value;
    logic [1:0]  resp;
    longint      lead;

    if (!$value$plusargs("CASE=%s", case_dir)) $fatal(1, "no +CASE directory given");
    load_stimulus("stim_a.txt", stim_a_i, stim_a_q);
    load_stimulus("stim_b.txt", stim_b_i, stim_b_q);
    if (stim_a_i.size() == 0) $fatal(1, "no stimulus in %s/stim_a.txt", case_dir);
    plan_fd = $fopen({case_dir, "/plan.txt"}, "r");
    if (plan_fd == 0) $fatal(1, "cannot open %s/plan.txt", case_dir);
    dump_fd = $fopen({case_dir, "/dump.txt"}, "w");
    if (dump_fd == 0) $fatal(1, "cannot write %s/dump.txt", case_dir);

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (clock == 0);

    axi_read(HCE_REG_LATENCY, value);
    latency = int'(value[7:0]);
    axi_read(HCE_REG_COMMIT_LEAD, value);
    lead = longint'(value);
    $fdisplay(dump_fd, "# latency %0d", latency);
    dumping = 1'b1;
    axi_read(HCE_REG_CONFIG, value);
    $display("latency %0d, commit lead %0d, config 0x%08h", latency, lead, value);

    previous_tap   = -1;
    current_atten  = 32'h8000;
    current_format = 0;
    forever begin
      count = $fscanf(plan_fd, "%d %d %d %d %d %d", commit_time, tap, whole, fraction, atten, format);
      if (count != 6) $fatal(1, "plan line has %0d fields", count);
      if (tap < 0) break;

      // Stage and commit
      stage_enable(tap, whole, fraction);
      if (previous_tap >= 0 && previous_tap != tap) stage_disable(previous_tap);
      write_ok(HCE_REG_COMMIT_LO, commit_time[31:0]);
      write_ok(HCE_REG_COMMIT_HI, commit_time[63:32]);
      read_count(now);
      if (commit_time < now + lead + 64)
        $fatal(1, "commit at %0d is too close to count %0d", commit_time, now);
      axi_write(HCE_REG_COMMIT_CTRL, 1 << tap | (previous_tap >= 0 ? 1 << previous_tap : 0), resp);
      if (resp != 2'b00) begin
        $error("commit at %0d refused with response %0d", commit_time, resp);
        errors++;
      end
      previous_tap = tap;

      do read_count(now); while (now < commit_time);

      // Output settings follow the commit because they act by DAC clock
      if (atten != current_atten) begin
        write_ok(HCE_REG_OUT_BASE + HCE_OUT_ATTEN, atten);
        write_ok(HCE_REG_OUT_BASE + HCE_REG_OUT_STRIDE + HCE_OUT_ATTEN, atten);
        current_atten = atten;
      end
      if (format != current_format) begin
        write_ok(HCE_REG_OUT_BASE + HCE_OUT_CTRL, format);
        write_ok(HCE_REG_OUT_BASE + HCE_REG_OUT_STRIDE + HCE_OUT_CTRL, format);
        current_format = format;
      end
    end
    $fclose(plan_fd);

    // Run to the end time and drain the pipeline
    do read_count(now); while (now < commit_time);
    repeat (latency + 16) @(negedge clk);
    dumping = 1'b0;
    $fclose(dump_fd);

    if (errors != 0) $fatal(1, "%0d bus errors", errors);
    $display("RUN DONE at clock %0d", clock);
    $finish;
  end

endmodule
