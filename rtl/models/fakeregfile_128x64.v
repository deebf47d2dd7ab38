// ============================================================================
// fakeregfile_128x64.v  Simulation model of the ASAP7 register file macro
// ============================================================================

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg  [63:0] mem     [0:127];
  reg  [63:0] rdata_q;
  wire [63:0] collide;

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  // The write pins are compared at the read edge, which is a simultaneous
  // write only when rclk and wclk share one clock, as in hce_ram_1r1w. Every
  // masked bit of such a collision reads as X.
  assign collide = (wen_in && (waddr_in == raddr_in)) ? wmask_in : 64'd0;

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_q <= (mem[raddr_in] & ~collide) | (collide & {64{1'bx}});
    end
  end

  assign rdata_out = rdata_q;

endmodule
