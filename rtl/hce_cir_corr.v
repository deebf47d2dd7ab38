// ============================================================================
// hce_cir_corr.v  Four-lane ternary correlator and CIR write
// ============================================================================

module hce_cir_corr (
    clk,
    rst_n,
    corr_start,
    run_k,
    run_s,
    run_code,
    flush,
    corr_rd_en,
    corr_rd_addr,
    corr_rd_data,
    cir_wr_en,
    cir_wr_addr,
    cir_wr_data,
    cir_or
);

  `include "hce_cir_params.vh"

  localparam INDEX_WIDTH = HCE_CIR_K_WIDTH + 1;

  // Read of m = q to the clock that holds h(q) at the end of the chains: the
  // accumulation memory's read latency, the input copy, the first tap, the
  // rest of the chain and the lag of the high halves
  localparam RD_LATENCY = 2;
  localparam WRITE_DELAY = RD_LATENCY + 1 + 1 + HCE_CIR_CORR_DELAY + 1;
  localparam DELAY_WIDTH = 8;
  localparam DELAY_LOAD = WRITE_DELAY - 2;

  input wire clk;
  input wire rst_n;
  input wire corr_start;
  input wire [HCE_CIR_K_WIDTH-1:0] run_k;
  input wire [HCE_CIR_S_WIDTH-1:0] run_s;
  input wire [HCE_CIR_CODE_WIDTH-1:0] run_code;
  input wire flush;
  output wire corr_rd_en;
  output wire [HCE_CIR_WORD_BITS-1:0] corr_rd_addr;
  input wire [HCE_CIR_ACC_WORD_WIDTH-1:0] corr_rd_data;
  output wire cir_wr_en;
  output wire [HCE_CIR_WORD_BITS-1:0] cir_wr_addr;
  output wire [HCE_CIR_H_WORD_WIDTH-1:0] cir_wr_data;
  output reg [HCE_CIR_H_WIDTH-1:0] cir_or;

  // ==========================================================================
  // Budget check
  // ==========================================================================
  // The last write and the final scale OR must land before the detector's
  // first read, so a chain longer than the timeline allows fails
  // elaboration.
  generate
    if (WRITE_DELAY + 1 > HCE_CIR_CORR_FIXED) begin : gen_budget_overrun
      hce_cir_corr_write_delay_overrun u_write_delay_overrun ();
    end
  endgenerate

  // ==========================================================================
  // Run settings
  // ==========================================================================
  // The run parameters hold from the start, long before corr_start, so the
  // values derived from them are registered without an enable.
  reg [HCE_CIR_K_WIDTH-1:0] first_last_q;
  reg [    INDEX_WIDTH-1:0] group_end_q;
  reg [HCE_CIR_S_WIDTH-1:0] group_last_q;
  reg [HCE_CIR_S_WIDTH-1:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_last_q <= {HCE_CIR_K_WIDTH{1'b0}};
      group_end_q  <= {INDEX_WIDTH{1'b0}};
      group_last_q <= {HCE_CIR_S_WIDTH{1'b0}};
      step_q       <= {HCE_CIR_S_WIDTH{1'b0}};
    end else begin
      first_last_q <= run_k - 1'b1;
      group_end_q  <= {run_k - 1'b1, 1'b0};
      group_last_q <= run_s - 1'b1;
      step_q       <= run_s;
    end
  end

  // Taps from K on add zero whatever the code register holds there
  wire [HCE_CIR_TAPS-1:0] tap_nonzero;
  wire [HCE_CIR_TAPS-1:0] tap_negative;

  genvar tap;
  generate
    for (tap = 0; tap < HCE_CIR_TAPS; tap = tap + 1) begin : gen_code
      assign tap_nonzero[tap]  = run_code[HCE_CIR_CODE_BITS*tap] && (tap < run_k);
      assign tap_negative[tap] = tap_nonzero[tap] && run_code[HCE_CIR_CODE_BITS*tap+1];
    end
  endgenerate

  // ==========================================================================
  // Read order
  // ==========================================================================
  // The first-pass flag of the reads is not needed here. The write sequencer
  // replays the same order and keeps only its first pass.
  /* verilator lint_off UNUSEDSIGNAL */
  wire read_first;
  /* verilator lint_on UNUSEDSIGNAL */

  hce_cir_corr_seq u_read_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (corr_start),
      .flush     (flush),
      .first_last(first_last_q),
      .group_end (group_end_q),
      .group_last(group_last_q),
      .step      (step_q),
      .en        (corr_rd_en),
      .first     (read_first),
      .addr      (corr_rd_addr)
  );

  // ==========================================================================
  // Correlator chains
  // ==========================================================================
  // One chain for each part of each lane, I in the low half of the lane
  genvar part_index;
  generate
    for (
        part_index = 0; part_index < 2 * HCE_CIR_LANES; part_index = part_index + 1
    ) begin : gen_part
      hce_cir_corr_chain u_chain (
          .clk         (clk),
          .x           (corr_rd_data[part_index*HCE_CIR_ACC_WIDTH+:HCE_CIR_ACC_WIDTH]),
          .tap_nonzero (tap_nonzero),
          .tap_negative(tap_negative),
          .h           (cir_wr_data[part_index*HCE_CIR_H_WIDTH+:HCE_CIR_H_WIDTH])
      );
    end
  endgenerate

  // ==========================================================================
  // Write order
  // ==========================================================================
  // h(q) of a group leaves the last tap WRITE_DELAY clocks after the read of
  // m = q, for every K, so the write sequencer replays the read order that
  // much later and writes on its first pass only. A flush stops both
  // sequencers and the pending start, so nothing of an aborted run is
  // written.
  reg                   delay_pending_q;
  reg [DELAY_WIDTH-1:0] delay_count_q;
  reg                   write_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_pending_q <= 1'b0;
      delay_count_q   <= {DELAY_WIDTH{1'b0}};
      write_start_q   <= 1'b0;
    end else if (flush) begin
      delay_pending_q <= 1'b0;
      write_start_q   <= 1'b0;
    end else if (corr_start) begin
      delay_pending_q <= 1'b1;
      delay_count_q   <= DELAY_LOAD[DELAY_WIDTH-1:0];
      write_start_q   <= 1'b0;
    end else begin
      write_start_q <= delay_pending_q && (delay_count_q == {DELAY_WIDTH{1'b0}});
      if (delay_count_q == {DELAY_WIDTH{1'b0}}) begin
        delay_pending_q <= 1'b0;
      end else begin
        delay_count_q <= delay_count_q - 1'b1;
      end
    end
  end

  wire write_en;
  wire write_first;

  hce_cir_corr_seq u_write_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (write_start_q),
      .flush     (flush),
      .first_last(first_last_q),
      .group_end (group_end_q),
      .group_last(group_last_q),
      .step      (step_q),
      .en        (write_en),
      .first     (write_first),
      .addr      (cir_wr_addr)
  );

  assign cir_wr_en = write_en && write_first;

  // ==========================================================================
  // Scale OR
  // ==========================================================================
  // One's-complement magnitudes of the eight parts written in this clock
  reg     [HCE_CIR_H_WIDTH-1:0] magnitude_or;
  integer                       part;

  always @(*) begin
    magnitude_or = {HCE_CIR_H_WIDTH{1'b0}};
    for (part = 0; part < 2 * HCE_CIR_LANES; part = part + 1) begin
      magnitude_or = magnitude_or |
          (cir_wr_data[part*HCE_CIR_H_WIDTH+:HCE_CIR_H_WIDTH] ^
           {HCE_CIR_H_WIDTH{cir_wr_data[part*HCE_CIR_H_WIDTH+HCE_CIR_H_WIDTH-1]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_or <= {HCE_CIR_H_WIDTH{1'b0}};
    end else if (flush) begin
      cir_or <= cir_or;
    end else if (corr_start) begin
      cir_or <= {HCE_CIR_H_WIDTH{1'b0}};
    end else if (cir_wr_en) begin
      cir_or <= cir_or | magnitude_or;
    end
  end

endmodule
