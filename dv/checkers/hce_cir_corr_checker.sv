// ============================================================================
// hce_cir_corr_checker.sv  Assertions on the correlator's read and write order
// ============================================================================

module hce_cir_corr_checker (
    clk,
    rst_n,
    corr_start,
    flush,
    run_k,
    run_s,
    corr_rd_en,
    corr_rd_addr,
    cir_wr_en,
    cir_wr_addr,
    cir_or
);

  `include "hce_cir_params.vh"

  input logic clk;
  input logic rst_n;
  input logic corr_start;
  input logic flush;
  input logic [HCE_CIR_K_WIDTH-1:0] run_k;
  input logic [HCE_CIR_S_WIDTH-1:0] run_s;
  input logic corr_rd_en;
  input logic [HCE_CIR_WORD_BITS-1:0] corr_rd_addr;
  input logic cir_wr_en;
  input logic [HCE_CIR_WORD_BITS-1:0] cir_wr_addr;
  input logic [HCE_CIR_H_WIDTH-1:0] cir_or;

  // --------------------------------------------------------------------------
  // Run window
  // --------------------------------------------------------------------------
  // A run opens at a corr_start without flush and closes at a flush. Reads
  // belong in clocks c0 to c0 + S(2K - 1) - 1, writes after c0 and before c1.
  logic   start;
  longint edge_q;
  logic   open_q;
  logic   frozen_q;
  longint start_q;
  longint read_last_q;
  longint detect_q;
  int     words_q;
  int     reads_q;
  int     writes_q;

  assign start = corr_start && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_q   <= 0;
      open_q   <= 1'b0;
      frozen_q <= 1'b0;
      reads_q  <= 0;
      writes_q <= 0;
    end else begin
      edge_q <= edge_q + 1;
      if (flush) begin
        open_q   <= 1'b0;
        frozen_q <= 1'b1;
      end else if (start) begin
        open_q <= 1'b1;
        frozen_q <= 1'b0;
        start_q <= edge_q;
        read_last_q <= edge_q + longint'(run_s) * (2 * longint'(run_k) - 1) - 1;
        detect_q    <= edge_q + longint'(run_s) * (2 * longint'(run_k) - 1) - longint'(run_k) +
            HCE_CIR_CORR_FIXED;
        words_q <= int'(run_k) * int'(run_s);
        reads_q <= int'(corr_rd_en);
        writes_q <= int'(cir_wr_en);
      end else begin
        reads_q  <= reads_q + int'(corr_rd_en);
        writes_q <= writes_q + int'(cir_wr_en);
      end
    end
  end

  logic in_read_window;
  logic in_write_window;
  logic at_detect;
  logic after_detect;
  int   read_index;
  int   read_group;
  int   read_m;
  int   read_addr;

  // Address of the read due in this clock: the n-th read of a run is read j
  // of group g, n = g(2K - 1) + j, at word mS + g with m = j or j - K
  always_comb begin
    read_index = start ? 0 : reads_q;
    read_group = read_index / (2 * int'(run_k) - 1);
    read_m     = read_index % (2 * int'(run_k) - 1);
    if (read_m >= int'(run_k)) read_m -= int'(run_k);
    read_addr = read_m * int'(run_s) + read_group;
  end

  always_comb begin
    in_read_window  = start || (open_q && (edge_q <= read_last_q));
    in_write_window = open_q && !start && (edge_q > start_q) && (edge_q < detect_q);
    at_detect       = open_q && !start && (edge_q == detect_q);
    after_detect    = open_q && !start && (edge_q > detect_q);
  end

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n) corr_rd_en |-> in_read_window)
  else $error("correlator read outside the read window of a run");

  a_read_every_clock :
  assert property (@(posedge clk) disable iff (!rst_n) (in_read_window && !flush) |-> corr_rd_en)
  else $error("no correlator read in a clock of the read window");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (corr_rd_en && in_read_window) |-> (int'(corr_rd_addr) == read_addr))
  else
    $error(
        "correlator read of word %0d, word %0d due", $sampled(corr_rd_addr), $sampled(read_addr)
    );

  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    (corr_rd_en && !start) |-> (int'(corr_rd_addr) < words_q))
  else $error("correlator read of word %0d past the symbol", corr_rd_addr);

  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    at_detect |-> (reads_q == words_q * 2 - int'(run_s)))
  else $error("%0d correlator reads in a run of %0d words", reads_q, words_q);

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n) cir_wr_en |-> in_write_window)
  else $error("CIR write outside the write window of a run");

  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) cir_wr_en |-> (int'(cir_wr_addr) < words_q))
  else $error("CIR write of word %0d past the symbol", cir_wr_addr);

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) at_detect |-> (writes_q == words_q))
  else $error("%0d CIR writes in a run of %0d words", writes_q, words_q);

  // --------------------------------------------------------------------------
  // Scale OR
  // --------------------------------------------------------------------------
  a_or_held :
  assert property (@(posedge clk) disable iff (!rst_n) after_detect |-> $stable(cir_or))
  else $error("scale OR changed after the detector's first read");

  a_or_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) frozen_q |-> $stable(cir_or))
  else $error("scale OR changed after a flush");

  a_or_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> (cir_or == '0))
  else $error("scale OR not cleared at corr_start");

endmodule
