// ============================================================================
// hce_tap_pipe.v  Datapath delay line without reset
// ============================================================================

module hce_tap_pipe #(
    parameter WIDTH  = 1,
    parameter STAGES = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  reg  [    WIDTH*STAGES-1:0] chain_q;
  wire [WIDTH*(STAGES+1)-1:0] chain = {chain_q, din};

  always @(posedge clk) begin
    chain_q <= chain[WIDTH*STAGES-1:0];
  end

  assign dout = chain[WIDTH*(STAGES+1)-1-:WIDTH];

endmodule
