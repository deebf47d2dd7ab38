# ============================================================================
# m89.eqy  Equivalence of mutant M89 with the original correlator sequencer
# ============================================================================
# The mutant changes the reset value of first_q, which is read only while en
# is high, and after reset en needs a start, which overwrites it. The two
# sides are therefore equal only from reset. Each side is wrapped so that
# reset is asserted in the first step, and only the ports keep their names,
# grouped into one partition, so the proof covers every reachable state.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_cir_corr_seq.v
read_verilog -sv -I ../../rtl/include <<EOT
module proof_top (clk, rst_n, start, flush, first_last, group_end, group_last, step, en, first, addr);
  `include "hce_cir_params.vh"
  input wire clk;
  input wire rst_n;
  input wire start;
  input wire flush;
  input wire [HCE_CIR_K_WIDTH-1:0] first_last;
  input wire [HCE_CIR_K_WIDTH:0] group_end;
  input wire [HCE_CIR_S_WIDTH-1:0] group_last;
  input wire [HCE_CIR_S_WIDTH-1:0] step;
  output wire en;
  output wire first;
  output wire [HCE_CIR_WORD_BITS-1:0] addr;
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  hce_cir_corr_seq u_seq (.clk(clk), .rst_n(rst_n & started), .start(start), .flush(flush),
      .first_last(first_last), .group_end(group_end), .group_last(group_last), .step(step),
      .en(en), .first(first), .addr(addr));
endmodule
EOT
prep -top proof_top
flatten
opt_clean
rename -hide w:* x:* %d

[gate]
read_verilog -sv -I ../../rtl/include ../../build/mutants/M89/rtl/hce_cir_corr_seq.v
read_verilog -sv -I ../../rtl/include <<EOT
module proof_top (clk, rst_n, start, flush, first_last, group_end, group_last, step, en, first, addr);
  `include "hce_cir_params.vh"
  input wire clk;
  input wire rst_n;
  input wire start;
  input wire flush;
  input wire [HCE_CIR_K_WIDTH-1:0] first_last;
  input wire [HCE_CIR_K_WIDTH:0] group_end;
  input wire [HCE_CIR_S_WIDTH-1:0] group_last;
  input wire [HCE_CIR_S_WIDTH-1:0] step;
  output wire en;
  output wire first;
  output wire [HCE_CIR_WORD_BITS-1:0] addr;
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  hce_cir_corr_seq u_seq (.clk(clk), .rst_n(rst_n & started), .start(start), .flush(flush),
      .first_last(first_last), .group_end(group_end), .group_last(group_last), .step(step),
      .en(en), .first(first), .addr(addr));
endmodule
EOT
prep -top proof_top
flatten
opt_clean
rename -hide w:* x:* %d

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
