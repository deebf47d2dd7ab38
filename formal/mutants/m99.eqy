# ============================================================================
# m99.eqy  Equivalence of mutant M99 with the original detector
# ============================================================================
# The mutant wraps the noise window offset one word later, when the offset
# reaches P exactly, and holds P where the original holds 0. The lane masks
# subtract P once more from P plus the lane, so both give the same lanes, and
# the two offsets agree again from the next word. This holds while P stays
# fixed over the statistics pass, as the run parameters do from the start.
# Each side is wrapped so that reset is asserted in the first step and the
# size taken in that step holds for the whole trace. Between passes the
# offset is reloaded from its start value on both sides, so a later size
# starts afresh. Registers keep their names as match points, apart from the
# offset, P and the wrapper's own registers.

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
  reg [HCE_CIR_WORD_BITS:0] words_q;
  wire [HCE_CIR_WORD_BITS:0] words = started ? words_q : run_words;
  always @(posedge clk) begin
    started <= 1'b1;
    words_q <= words;
  end
  hce_cir_detect u_det (.clk(clk), .rst_n(rst_n & started), .det_start(det_start), .run_words(words),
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
read_verilog -sv -I ../../rtl/include ../../rtl/hce_csa.v ../../rtl/hce_cir_detect_power.v ../../rtl/hce_cir_detect_product.v ../../build/mutants/M99/rtl/hce_cir_detect.v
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
  reg [HCE_CIR_WORD_BITS:0] words_q;
  wire [HCE_CIR_WORD_BITS:0] words = started ? words_q : run_words;
  always @(posedge clk) begin
    started <= 1'b1;
    words_q <= words;
  end
  hce_cir_detect u_det (.clk(clk), .rst_n(rst_n & started), .det_start(det_start), .run_words(words),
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
gold-nomatch words_q
gold-nomatch u_det.noise_offset_q
gold-nomatch u_det.period_q

[strategy pdr]
use sby
engine abc pdr
