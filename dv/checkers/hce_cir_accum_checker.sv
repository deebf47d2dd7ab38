// ============================================================================
// hce_cir_accum_checker.sv  Assertions on the accumulation memory
// ============================================================================

module hce_cir_accum_checker (
    clk,
    rst_n,
    acc_valid,
    acc_first,
    acc_word,
    flush,
    corr_rd_en,
    ram_rd_en,
    valid_s1,
    valid_s2,
    wr_en_s3,
    wr_addr_s3
);

  `include "hce_cir_params.vh"

  // Clocks from an accepted word to its write
  localparam int RmwDepth = 3;

  input logic clk;
  input logic rst_n;
  input logic acc_valid;
  input logic acc_first;
  input logic [HCE_CIR_WORD_BITS-1:0] acc_word;
  input logic flush;
  input logic corr_rd_en;
  input logic ram_rd_en;
  input logic valid_s1;
  input logic valid_s2;
  input logic wr_en_s3;
  input logic [HCE_CIR_WORD_BITS-1:0] wr_addr_s3;

  // --------------------------------------------------------------------------
  // Clock count and last acceptance of each word
  // --------------------------------------------------------------------------
  // A flush drops every pending write, so acceptances before it no longer
  // count.
  longint                     edge_q;
  longint                     accepted_q[HCE_CIR_WORDS];
  logic   [HCE_CIR_WORDS-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_q    <= 0;
      pending_q <= '0;
    end else begin
      edge_q <= edge_q + 1;
      if (flush) begin
        pending_q <= '0;
      end else if (acc_valid) begin
        pending_q[acc_word]  <= 1'b1;
        accepted_q[acc_word] <= edge_q;
      end
    end
  end

  logic word_gap_ok;

  always_comb begin
    word_gap_ok = 1'b1;
    if (pending_q[acc_word]) word_gap_ok = (edge_q - accepted_q[acc_word]) > RmwDepth;
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  a_word_gap :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_valid && !acc_first) |-> word_gap_ok)
  else $error("word %0d read again before its last write", acc_word);

  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    corr_rd_en |-> !(acc_valid || valid_s1 || valid_s2 || wr_en_s3))
  else $error("correlator read while the read-modify-write is busy");

  a_first_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
    (acc_valid && acc_first && !corr_rd_en) |-> !ram_rd_en)
  else $error("first-symbol word %0d read", acc_word);

  // --------------------------------------------------------------------------
  // Write pipeline
  // --------------------------------------------------------------------------
  a_write_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    (acc_valid && !flush) ##1 !flush ##1 !flush |=> wr_en_s3 && (wr_addr_s3 == $past(
      acc_word, RmwDepth
  )))
  else $error("accepted word not written %0d clocks later", RmwDepth);

  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en_s3 |-> $past(acc_valid, RmwDepth))
  else $error("write of word %0d without an accepted word", wr_addr_s3);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !(valid_s1 || valid_s2 || wr_en_s3))
  else $error("write pipeline still valid after a flush");

endmodule
