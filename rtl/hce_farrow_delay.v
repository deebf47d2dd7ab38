// ============================================================================
// hce_farrow_delay.v  Fixed pipeline delay for the Farrow bank
// ============================================================================

module hce_farrow_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] data_in,
    output wire [WIDTH-1:0] data_out
);

  generate
    if (DEPTH == 0) begin : g_wire
      assign data_out = data_in;
    end else begin : g_chain
      reg [WIDTH-1:0] stage_q[0:DEPTH-1];
      integer index;

      always @(posedge clk) begin
        stage_q[0] <= data_in;
        for (index = 1; index < DEPTH; index = index + 1) stage_q[index] <= stage_q[index-1];
      end

      assign data_out = stage_q[DEPTH-1];
    end
  endgenerate

endmodule
