# ============================================================================
# m93.eqy  Equivalence of mutant M93 with the original detector
# ============================================================================
# The mutant changes the reset value of found_q, which is read only while
# edge_s5 is high. After reset edge_s5 follows the edge pass, which needs
# det_start, and det_start clears found_q. The two sides are therefore equal
# only from reset. Each side is wrapped so that reset is asserted in the
# first step. Registers keep their names as match points, apart from the
# chain from det_start to edge_s5, found_q and the wrapper's flag, so every
# partition that reads found_q also holds that chain from reset.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_csa.v ../../rtl/hce_cir_detect_power.v ../../rtl/hce_cir_detect_product.v ../../rtl/hce_cir_detect.v
read_verilog -sv -I ../../rtl/include <<EOT
module proof_top (clk, rst_n, det_start, run_words, run_ns, run_nl, run_w, run_nf, run_pf, cir_or, flush,
    det_rd_en, det_rd_addr, rd_data, det_scale, det_peak_index, det_peak_power, det_noise, det_thresh,
    det_not_found, det_edge_at_start, det_edge_index, det_edge_power, det_before_power);
  `include "hce_cir_params.vh"
  input wire clk;
  input wire rst_n;
  input wire det_start;
  input wire [HCE_CIR_WORD_BITS:0] run_words;
  input wire [HCE_CIR_TAU_WIDTH-1:0] run_ns;
  input wire [HCE_CIR_NL_WIDTH-1:0] run_nl;
  input wire [HCE_CIR_W_WIDTH-1:0] run_w;
  input wire [HCE_CIR_NF_WIDTH-1:0] run_nf;
  input wire [HCE_CIR_PF_WIDTH-1:0] run_pf;
  input wire [HCE_CIR_H_WIDTH-1:0] cir_or;
  input wire flush;
  output wire det_rd_en;
  output wire [HCE_CIR_WORD_BITS-1:0] det_rd_addr;
  input wire [HCE_CIR_H_WORD_WIDTH-1:0] rd_data;
  output wire [HCE_CIR_SCALE_WIDTH-1:0] det_scale;
  output wire [HCE_CIR_TAU_WIDTH-1:0] det_peak_index;
  output wire [HCE_CIR_POWER_WIDTH-1:0] det_peak_power;
  output wire [HCE_CIR_POWER_WIDTH-1:0] det_noise;
  output wire [HCE_CIR_THRESH_WIDTH-1:0] det_thresh;
  output wire det_not_found;
  output wire det_edge_at_start;
  output wire [HCE_CIR_TAU_WIDTH-1:0] det_edge_index;
  output wire [HCE_CIR_POWER_WIDTH-1:0] det_edge_power;
  output wire [HCE_CIR_POWER_WIDTH-1:0] det_before_power;
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  hce_cir_detect u_det (.clk(clk), .rst_n(rst_n & started), .det_start(det_start), .run_words(run_words),
      .run_ns(run_ns), .run_nl(run_nl), .run_w(run_w), .run_nf(run_nf), .run_pf(run_pf), .cir_or(cir_or),
      .flush(flush), .det_rd_en(det_rd_en), .det_rd_addr(det_rd_addr), .rd_data(rd_data),
      .det_scale(det_scale), .det_peak_index(det_peak_index), .det_peak_power(det_peak_power),
      .det_noise(det_noise), .det_thresh(det_thresh), .det_not_found(det_not_found),
      .det_edge_at_start(det_edge_at_start), .det_edge_index(det_edge_index),
      .det_edge_power(det_edge_power), .det_before_power(det_before_power));
endmodule
EOT
prep -top proof_top
flatten
opt_clean
select -set state t:$adff t:$dff
rename -hide w:* @state %co:+[Q] @state %d x:* %u %d

[gate]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_csa.v ../../rtl/hce_cir_detect_power.v ../../rtl/hce_cir_detect_product.v ../../build/mutants/M93/rtl/hce_cir_detect.v
read_verilog -sv -I ../../rtl/include <<EOT
module proof_top (clk, rst_n, det_start, run_words, run_ns, run_nl, run_w, run_nf, run_pf, cir_or, flush,
    det_rd_en, det_rd_addr, rd_data, det_scale, det_peak_index, det_peak_power, det_noise, det_thresh,
    det_not_found, det_edge_at_start, det_edge_index, det_edge_power, det_before_power);
  `include "hce_cir_params.vh"
  input wire clk;
  input wire rst_n;
  input wire det_start;
  input wire [HCE_CIR_WORD_BITS:0] run_words;
  input wire [HCE_CIR_TAU_WIDTH-1:0] run_ns;
  input wire [HCE_CIR_NL_WIDTH-1:0] run_nl;
  input wire [HCE_CIR_W_WIDTH-1:0] run_w;
  input wire [HCE_CIR_NF_WIDTH-1:0] run_nf;
  input wire [HCE_CIR_PF_WIDTH-1:0] run_pf;
  input wire [HCE_CIR_H_WIDTH-1:0] cir_or;
  input wire flush;
  output wire det_rd_en;
  output wire [HCE_CIR_WORD_BITS-1:0] det_rd_addr;
  input wire [HCE_CIR_H_WORD_WIDTH-1:0] rd_data;
  output wire [HCE_CIR_SCALE_WIDTH-1:0] det_scale;
  output wire [HCE_CIR_TAU_WIDTH-1:0] det_peak_index;
  output wire [HCE_CIR_POWER_WIDTH-1:0] det_peak_power;
  output wire [HCE_CIR_POWER_WIDTH-1:0] det_noise;
  output wire [HCE_CIR_THRESH_WIDTH-1:0] det_thresh;
  output wire det_not_found;
  output wire det_edge_at_start;
  output wire [HCE_CIR_TAU_WIDTH-1:0] det_edge_index;
  output wire [HCE_CIR_POWER_WIDTH-1:0] det_edge_power;
  output wire [HCE_CIR_POWER_WIDTH-1:0] det_before_power;
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  hce_cir_detect u_det (.clk(clk), .rst_n(rst_n & started), .det_start(det_start), .run_words(run_words),
      .run_ns(run_ns), .run_nl(run_nl), .run_w(run_w), .run_nf(run_nf), .run_pf(run_pf), .cir_or(cir_or),
      .flush(flush), .det_rd_en(det_rd_en), .det_rd_addr(det_rd_addr), .rd_data(rd_data),
      .det_scale(det_scale), .det_peak_index(det_peak_index), .det_peak_power(det_peak_power),
      .det_noise(det_noise), .det_thresh(det_thresh), .det_not_found(det_not_found),
      .det_edge_at_start(det_edge_at_start), .det_edge_index(det_edge_index),
      .det_edge_power(det_edge_power), .det_before_power(det_before_power));
endmodule
EOT
prep -top proof_top
flatten
opt_clean
select -set state t:$adff t:$dff
rename -hide w:* @state %co:+[Q] @state %d x:* %u %d

[match *]
gold-nomatch started
gold-nomatch u_det.found_q
gold-nomatch u_det.edge_s5
gold-nomatch u_det.tag_edge_q
gold-nomatch u_det.read_edge_q
gold-nomatch u_det.running_q

[strategy pdr]
use sby
engine abc pdr
