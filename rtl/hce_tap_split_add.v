// ============================================================================
// hce_tap_split_add.v  Bank of two-clock adds, low half first
// ============================================================================

module hce_tap_split_add (
    clk,
    add_a,
    add_b,
    add_sum_q
);

  parameter WIDTH = 32;
  parameter COUNT = 1;
  localparam HALF = WIDTH / 2;

  input wire clk;
  input wire [COUNT*WIDTH-1:0] add_a;
  input wire [COUNT*WIDTH-1:0] add_b;
  output reg [COUNT*WIDTH-1:0] add_sum_q;

  // The operands must hold for two clocks. The low half and its carry are
  // registered first and the high half joins them a clock later.
  reg [COUNT*(HALF+1)-1:0] add_low_q;

  genvar i;
  generate
    for (i = 0; i < COUNT; i = i + 1) begin : g_sum
      wire [WIDTH-1:0] a = add_a[i*WIDTH+:WIDTH];
      wire [WIDTH-1:0] b = add_b[i*WIDTH+:WIDTH];
      wire [HALF:0] low = add_low_q[i*(HALF+1)+:HALF+1];
      wire [WIDTH-HALF-1:0] carry = {{(WIDTH - HALF - 1) {1'b0}}, low[HALF]};

      always @(posedge clk) begin
        add_low_q[i*(HALF+1)+:HALF+1] <= {1'b0, a[HALF-1:0]} + {1'b0, b[HALF-1:0]};
        add_sum_q[i*WIDTH+:WIDTH]     <= {a[WIDTH-1:HALF] + b[WIDTH-1:HALF] + carry, low[HALF-1:0]};
      end
    end
  endgenerate

endmodule
