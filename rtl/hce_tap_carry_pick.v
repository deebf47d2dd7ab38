// ============================================================================
// hce_tap_carry_pick.v  Middle and upper sum picked by a late carry
// ============================================================================

module hce_tap_carry_pick #(
    parameter MIDDLE      = 12,
    parameter UPPER       = 17,
    parameter CHOICES     = 1,
    parameter CHOICE_BITS = 1,
    parameter RESET       = 1
) (
    clk,
    rst_n,
    choice,
    low_carry,
    base_middle,
    step_middle,
    upper_ones,
    upper_zero,
    upper_q,
    upper_inc_q,
    upper_dec_q,
    over,
    under,
    sum
);

  input wire clk;
  input wire rst_n;
  input wire [CHOICE_BITS-1:0] choice;
  input wire [CHOICES-1:0] low_carry;
  input wire [MIDDLE-1:0] base_middle;
  input wire [CHOICES*MIDDLE-1:0] step_middle;
  input wire upper_ones;
  input wire upper_zero;
  input wire [UPPER-1:0] upper_q;
  input wire [UPPER-1:0] upper_inc_q;
  input wire [UPPER-1:0] upper_dec_q;
  output wire over;
  output wire under;
  output wire [UPPER+MIDDLE-1:0] sum;

  // --------------------------------------------------------------------------
  // Middle parts and upper step for both carries
  // --------------------------------------------------------------------------
  // The step is signed, so its top bit says which way the upper part moves.
  wire [CHOICES*MIDDLE-1:0] middles0;
  wire [CHOICES*MIDDLE-1:0] middles1;
  wire [CHOICES*2-1:0] ups;
  wire [CHOICES*2-1:0] downs;

  genvar c;
  generate
    for (c = 0; c < CHOICES; c = c + 1) begin : g_choice
      wire [MIDDLE-1:0] step = step_middle[c*MIDDLE+:MIDDLE];
      wire negative = step[MIDDLE-1];
      wire [MIDDLE:0] middle0 = {1'b0, base_middle} + {1'b0, step};
      wire [MIDDLE:0] middle1 = {1'b0, base_middle} + {1'b0, step} + 1'b1;

      assign middles0[c*MIDDLE+:MIDDLE] = middle0[MIDDLE-1:0];
      assign middles1[c*MIDDLE+:MIDDLE] = middle1[MIDDLE-1:0];
      assign ups[c*2+:2] = {middle1[MIDDLE], middle0[MIDDLE]} & {2{~negative}};
      assign downs[c*2+:2] = ~{middle1[MIDDLE], middle0[MIDDLE]} & {2{negative}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Choice and first register
  // --------------------------------------------------------------------------
  wire chosen_carry;
  wire [MIDDLE-1:0] chosen_middle0;
  wire [MIDDLE-1:0] chosen_middle1;
  wire [1:0] up;
  wire [1:0] down;

  generate
    if (CHOICES == 1) begin : g_single
      wire unused_choice = &{1'b0, choice};

      assign chosen_carry   = low_carry[0];
      assign chosen_middle0 = middles0;
      assign chosen_middle1 = middles1;
      assign up             = ups;
      assign down           = downs;
    end else begin : g_chosen
      assign chosen_carry   = low_carry[choice];
      assign chosen_middle0 = middles0[choice*MIDDLE+:MIDDLE];
      assign chosen_middle1 = middles1[choice*MIDDLE+:MIDDLE];
      assign up             = ups[choice*2+:2];
      assign down           = downs[choice*2+:2];
    end
  endgenerate

  // The first register is reset only where the caller needs it, so both
  // forms register one packed word.
  localparam STATE_WIDTH = 2 * MIDDLE + 9;

  wire [STATE_WIDTH-1:0] state = {
    chosen_carry,
    chosen_middle1,
    chosen_middle0,
    up,
    down,
    up & {2{upper_ones}},
    down & {2{upper_zero}}
  };
  reg [STATE_WIDTH-1:0] state_q;

  generate
    if (RESET != 0) begin : g_reset
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= {STATE_WIDTH{1'b0}};
        end else begin
          state_q <= state;
        end
      end
    end else begin : g_plain
      wire unused_reset = rst_n;

      always @(posedge clk) begin
        state_q <= state;
      end
    end
  endgenerate

  wire carry_q;
  wire [MIDDLE-1:0] middle1_q;
  wire [MIDDLE-1:0] middle0_q;
  wire [1:0] up_q;
  wire [1:0] down_q;
  wire [1:0] over_q;
  wire [1:0] under_q;

  assign {carry_q, middle1_q, middle0_q, up_q, down_q, over_q, under_q} = state_q;

  // --------------------------------------------------------------------------
  // Pick by the registered carry
  // --------------------------------------------------------------------------
  wire [MIDDLE-1:0] middle_sum = carry_q ? middle1_q : middle0_q;
  wire up_sum = carry_q ? up_q[1] : up_q[0];
  wire down_sum = carry_q ? down_q[1] : down_q[0];
  wire [UPPER-1:0] upper_sum = up_sum ? upper_inc_q : (down_sum ? upper_dec_q : upper_q);

  assign over = carry_q ? over_q[1] : over_q[0];
  assign under = carry_q ? under_q[1] : under_q[0];
  assign sum = over ? {(UPPER + MIDDLE) {1'b1}} :
      (under ? {(UPPER + MIDDLE) {1'b0}} : {upper_sum, middle_sum});

endmodule
