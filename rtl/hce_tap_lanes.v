// ============================================================================
// hce_tap_lanes.v  Lane sums and lane delays of the delay accumulator
// ============================================================================

module hce_tap_lanes #(
    parameter OUTPUTS = 1,
    parameter LOW     = 24
) (
    clk,
    rst_n,
    commit,
    commit_lane,
    commit_alt,
    delay_low_q,
    clamp_next,
    after_q,
    after_alt_q,
    after_lane_steps,
    far_middle_q,
    far_upper_q,
    far_upper_inc_q,
    far_upper_dec_q,
    far_upper_ones_q,
    far_upper_zero_q,
    pair_sums,
    pair_outs,
    alt_q,
    alt_out_q,
    load_offset_q,
    offset_load_q,
    offset_q,
    n_s5,
    mu_s5,
    first_s5,
    sel_s5,
    lead_s5,
    clamp_s5
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = HCE_DELAY_WIDTH;
  localparam SW = HCE_RATE_WIDTH + 4;
  localparam FRAC_DROP = HCE_DELAY_FRAC - HCE_MU_WIDTH;
  localparam POS_WIDTH = DW - FRAC_DROP;
  localparam OW = OUTPUTS * HCE_OFFSET_WIDTH;
  localparam PAIR_COUNT = 10;
  localparam ALT_LANES = 2 * HCE_LANES;
  localparam STEP_HIGH = SW - LOW;
  localparam UPPER = DW - LOW - STEP_HIGH;

  input wire clk;
  input wire rst_n;
  input wire commit;
  input wire [HCE_LANE_BITS-1:0] commit_lane;
  input wire commit_alt;
  input wire [LOW-1:0] delay_low_q;
  input wire clamp_next;
  input wire after_q;
  input wire after_alt_q;
  input wire [HCE_LANES*HCE_LANES*SW-1:0] after_lane_steps;
  input wire [STEP_HIGH-1:0] far_middle_q;
  input wire [UPPER-1:0] far_upper_q;
  input wire [UPPER-1:0] far_upper_inc_q;
  input wire [UPPER-1:0] far_upper_dec_q;
  input wire far_upper_ones_q;
  input wire far_upper_zero_q;
  input wire [PAIR_COUNT*DW-1:0] pair_sums;
  input wire [PAIR_COUNT-1:0] pair_outs;
  input wire [ALT_LANES*DW-1:0] alt_q;
  input wire [ALT_LANES-1:0] alt_out_q;
  input wire load_offset_q;
  input wire [OW-1:0] offset_load_q;
  input wire [OW-1:0] offset_q;
  output reg [OUTPUTS*HCE_LANES*HCE_INT_WIDTH-1:0] n_s5;
  output reg [OUTPUTS*HCE_LANES*HCE_MU_WIDTH-1:0] mu_s5;
  output reg [HCE_LANE_BITS-1:0] first_s5;
  output reg [HCE_LANES-1:0] sel_s5;
  output wire [HCE_LANES-1:0] lead_s5;
  output reg clamp_s5;

  // Lane sum pairs (j, k) in the order (0, 0) (0, 1) (0, 2) (0, 3) (1, 1)
  // (1, 2) (1, 3) (2, 2) (2, 3) (3, 3). The pairs (k, k) are also the old
  // lanes.
  function integer pair_index;
    input integer first;
    input integer column;
    begin
      pair_index = first * HCE_LANES - (first * (first - 1)) / 2 + column - first;
    end
  endfunction

  // ==========================================================================
  // Lane sums, registered at E(m + 3)
  // ==========================================================================
  // Every lane delay that a commit can give is summed from A(m - 1) here,
  // and the next clock only selects. The lane k under commit lane j is
  // A + k * R for k < j, A + j * R + (k - j) * R' from j onwards, and
  // alt_q[k - j] after a load or a restart. Where A(m) was clamped, a lane
  // k >= 1 clamps as well, and the sums from A(m - 1) give the bound. In the
  // clock after a commit that restarted, the old lanes take
  // alt_q[4 - j + k], chosen at the commit.
  reg [HCE_LANES*POS_WIDTH-1:0] after_lane_q;
  reg [HCE_LANES-1:0] after_lane_out_q;

  genvar j;
  generate
    for (j = 0; j < HCE_LANES; j = j + 1) begin : g_after_lane
      localparam [HCE_LANE_BITS:0] LANE = j;
      wire [HCE_LANE_BITS:0] distance = LANE + HCE_LANES - {1'b0, commit_lane};
      wire [DW-1:0] value = alt_q[distance*DW+:DW];
      wire unused_value = &{1'b0, value[FRAC_DROP-1:0]};

      always @(posedge clk) begin
        after_lane_q[j*POS_WIDTH+:POS_WIDTH] <= value[DW-1:FRAC_DROP];
        after_lane_out_q[j]                  <= alt_out_q[distance];
      end
    end
  endgenerate

  // The old lanes of the clock after a commit are A(m - 2) + W(j, k), over
  // three clocks: all sixteen low carries, then all sixteen middle parts for
  // both carries with the choice by the commit lane, then the choice by the
  // carry. Only bits from FRAC_DROP up are kept, and FRAC_DROP equals LOW, so
  // the low part leaves nothing but its carry.
  reg [UPPER-1:0] after_upper_q;
  reg [UPPER-1:0] after_upper_inc_q;
  reg [UPPER-1:0] after_upper_dec_q;
  wire [HCE_LANES*POS_WIDTH-1:0] after_sum;
  wire [HCE_LANES-1:0] after_sum_out;

  always @(posedge clk) begin
    after_upper_q     <= far_upper_q;
    after_upper_inc_q <= far_upper_inc_q;
    after_upper_dec_q <= far_upper_dec_q;
  end

  genvar k;
  generate
    for (k = 0; k < HCE_LANES; k = k + 1) begin : g_after_sum
      wire [HCE_LANES*SW-1:0] steps = after_lane_steps[k*HCE_LANES*SW+:HCE_LANES*SW];
      wire [HCE_LANES*STEP_HIGH-1:0] middles;
      reg [HCE_LANES-1:0] carries_q;
      wire over;
      wire under;

      for (j = 0; j < HCE_LANES; j = j + 1) begin : g_first
        wire [SW-1:0] step = steps[j*SW+:SW];
        wire [LOW:0] low = {1'b0, delay_low_q} + {1'b0, step[LOW-1:0]};
        wire unused_low = &{1'b0, low[LOW-1:0]};

        always @(posedge clk) begin
          carries_q[j] <= low[LOW];
        end

        assign middles[j*STEP_HIGH+:STEP_HIGH] = step[SW-1:LOW];
      end

      // far_middle_q holds the middle part of A(m - 2) in the clock after the
      // low carries
      hce_tap_carry_pick #(
          .MIDDLE     (STEP_HIGH),
          .UPPER      (UPPER),
          .CHOICES    (HCE_LANES),
          .CHOICE_BITS(HCE_LANE_BITS),
          .RESET      (0)
      ) u_pick (
          .clk        (clk),
          .rst_n      (rst_n),
          .choice     (commit_lane),
          .low_carry  (carries_q),
          .base_middle(far_middle_q),
          .step_middle(middles),
          .upper_ones (far_upper_ones_q),
          .upper_zero (far_upper_zero_q),
          .upper_q    (after_upper_q),
          .upper_inc_q(after_upper_inc_q),
          .upper_dec_q(after_upper_dec_q),
          .over       (over),
          .under      (under),
          .sum        (after_sum[k*POS_WIDTH+:POS_WIDTH])
      );

      assign after_sum_out[k] = over | under;
    end
  endgenerate

  reg [PAIR_COUNT*POS_WIDTH-1:0] pair_s3;
  reg [PAIR_COUNT-1:0] pair_out_s3;

  genvar pair;
  generate
    for (pair = 0; pair < PAIR_COUNT; pair = pair + 1) begin : g_pair
      wire [DW-1:0] sum = pair_sums[pair*DW+:DW];
      wire unused_fraction = &{1'b0, sum[FRAC_DROP-1:0]};
      reg [POS_WIDTH-1:0] value;
      reg value_out;
      integer old_lane;

      // Old lanes after a commit. Lane 0 of an old set never clamps, though
      // its sum from A(m - 1) does where A(m) was clamped.
      always @* begin
        value     = sum[DW-1:FRAC_DROP];
        value_out = (pair != 0) & pair_outs[pair];
        for (old_lane = 0; old_lane < HCE_LANES; old_lane = old_lane + 1) begin
          if (pair == pair_index(old_lane, old_lane) && after_q) begin
            value     = after_alt_q ? after_lane_q[old_lane*POS_WIDTH+:POS_WIDTH] :
                after_sum[old_lane*POS_WIDTH+:POS_WIDTH];
            value_out = (pair != 0) & (after_alt_q ? after_lane_out_q[old_lane] : after_sum_out[old_lane]);
          end
        end
      end

      always @(posedge clk) begin
        pair_s3[pair*POS_WIDTH+:POS_WIDTH] <= value;
        pair_out_s3[pair]                  <= value_out;
      end
    end
  endgenerate

  // Lanes before the commit lane keep the old set
  reg [HCE_LANES-1:0] sel_next;
  always @* begin
    case (commit_lane)
      2'd0:    sel_next = 4'b0000;
      2'd1:    sel_next = 4'b0001;
      2'd2:    sel_next = 4'b0011;
      default: sel_next = 4'b0111;
    endcase
  end

  reg [HCE_LANE_BITS-1:0] first_s3;
  reg [HCE_LANES-1:0] sel_s3;
  reg [HCE_LANES-1:0] new_s3;
  reg [HCE_LANES-1:0] alt_sel_s3;
  reg [HCE_LANES*POS_WIDTH-1:0] alt_s3;
  reg [HCE_LANES-1:0] alt_out_s3;
  reg [HCE_LANES*OW-1:0] offset_s3;
  reg clamp_s3;

  genvar lane;
  genvar o;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane_alt
      localparam [HCE_LANE_BITS-1:0] LANE = lane;
      wire [HCE_LANE_BITS-1:0] distance = LANE - commit_lane;
      wire is_new = commit & ~sel_next[lane];
      wire [DW-1:0] alt = alt_q[distance*DW+:DW];
      wire unused_alt_fraction = &{1'b0, alt[FRAC_DROP-1:0]};

      always @(posedge clk) begin
        new_s3[lane]                      <= is_new;
        alt_sel_s3[lane]                  <= is_new & commit_alt;
        alt_s3[lane*POS_WIDTH+:POS_WIDTH] <= alt[DW-1:FRAC_DROP];
        alt_out_s3[lane]                  <= alt_out_q[{1'b0, distance}];
        offset_s3[lane*OW+:OW]            <= (is_new & load_offset_q) ? offset_load_q : offset_q;
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s3 <= commit ? commit_lane : {HCE_LANE_BITS{1'b0}};
    sel_s3   <= commit ? sel_next : {HCE_LANES{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_s3 <= 1'b0;
    end else begin
      clamp_s3 <= clamp_next;
    end
  end

  // ==========================================================================
  // Lane delays, registered at E(m + 4)
  // ==========================================================================
  reg [               HCE_LANES*POS_WIDTH-1:0] position_s4;
  reg [OUTPUTS*HCE_LANES*HCE_OFFSET_WIDTH-1:0] offset_s4;
  reg [                         HCE_LANES-1:0] lane_clamp;
  reg [                         HCE_LANES-1:0] lane_clamp_s4;
  reg [                     HCE_LANE_BITS-1:0] first_s4;
  reg [                         HCE_LANES-1:0] sel_s4;
  reg                                          clamp_s4;

  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
      wire [HCE_LANES*POS_WIDTH-1:0] fresh;
      wire [HCE_LANES-1:0] fresh_out;
      reg [POS_WIDTH-1:0] position;

      // Sums of this lane by commit lane, for the commit lanes up to it
      for (j = 0; j < HCE_LANES; j = j + 1) begin : g_first
        localparam PAIR = (j <= lane) ? pair_index(j, lane) : pair_index(lane, lane);
        assign fresh[j*POS_WIDTH+:POS_WIDTH] = pair_s3[PAIR*POS_WIDTH+:POS_WIDTH];
        assign fresh_out[j] = pair_out_s3[PAIR];
      end

      always @* begin
        if (alt_sel_s3[lane]) begin
          position         = alt_s3[lane*POS_WIDTH+:POS_WIDTH];
          lane_clamp[lane] = alt_out_s3[lane];
        end else if (new_s3[lane]) begin
          position         = fresh[first_s3*POS_WIDTH+:POS_WIDTH];
          lane_clamp[lane] = fresh_out[first_s3];
        end else begin
          position         = pair_s3[pair_index(lane, lane)*POS_WIDTH+:POS_WIDTH];
          lane_clamp[lane] = pair_out_s3[pair_index(lane, lane)];
        end
      end

      always @(posedge clk) begin
        position_s4[lane*POS_WIDTH+:POS_WIDTH] <= position;
      end

      for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
        always @(posedge clk) begin
          offset_s4[(o*HCE_LANES+lane)*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH] <=
              offset_s3[lane*OW+o*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s4 <= first_s3;
    sel_s4   <= sel_s3;
  end

  // Lane flags are held low until the lane sums come from reset state
  reg lanes_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid_q <= 1'b0;
      lane_clamp_s4 <= {HCE_LANES{1'b0}};
      clamp_s4      <= 1'b0;
      clamp_s5      <= 1'b0;
    end else begin
      lanes_valid_q <= 1'b1;
      lane_clamp_s4 <= lanes_valid_q ? lane_clamp : {HCE_LANES{1'b0}};
      clamp_s4      <= clamp_s3;
      clamp_s5      <= clamp_s4 | (|lane_clamp_s4);
    end
  end

  // ==========================================================================
  // Integer delay and fraction per output, registered at E(m + 5)
  // ==========================================================================
  // The integer part is summed for both carries out of the fraction, so that
  // the Array offset adds no carry chain longer than the fraction.
  localparam POS_HIGH = POS_WIDTH - HCE_MU_WIDTH;
  localparam OFFSET_HIGH = HCE_OFFSET_WIDTH - HCE_MU_WIDTH;

  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_position
      for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
        localparam ELEMENT = o * HCE_LANES + lane;
        wire [POS_WIDTH-1:0] base = position_s4[lane*POS_WIDTH+:POS_WIDTH];
        wire [HCE_OFFSET_WIDTH-1:0] offset = offset_s4[ELEMENT*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH];
        wire [HCE_MU_WIDTH:0] fraction =
            {1'b0, base[HCE_MU_WIDTH-1:0]} + {1'b0, offset[HCE_MU_WIDTH-1:0]};
        wire [POS_HIGH:0] whole0 = {1'b0, base[POS_WIDTH-1:HCE_MU_WIDTH]}
            + {{(POS_HIGH + 1 - OFFSET_HIGH) {1'b0}}, offset[HCE_OFFSET_WIDTH-1:HCE_MU_WIDTH]};
        wire [POS_HIGH+1:0] whole1 = {1'b0, base[POS_WIDTH-1:HCE_MU_WIDTH], 1'b1}
            + {{(POS_HIGH + 1 - OFFSET_HIGH) {1'b0}}, offset[HCE_OFFSET_WIDTH-1:HCE_MU_WIDTH], 1'b1};
        wire unused_whole1 = whole1[0];

        always @(posedge clk) begin
          n_s5[ELEMENT*HCE_INT_WIDTH+:HCE_INT_WIDTH] <=
              fraction[HCE_MU_WIDTH] ? whole1[POS_HIGH+1:1] : whole0;
          mu_s5[ELEMENT*HCE_MU_WIDTH+:HCE_MU_WIDTH] <= fraction[HCE_MU_WIDTH-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s5 <= first_s4;
    sel_s5   <= sel_s4;
  end

  // Lanes where output 1 has the larger offset
  generate
    if (OUTPUTS == 2) begin : g_lead
      reg [HCE_LANES-1:0] lead_q;

      for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lead_lane
        always @(posedge clk) begin
          lead_q[lane] <= offset_s4[(HCE_LANES+lane)*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH]
              > offset_s4[lane*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH];
        end
      end

      assign lead_s5 = lead_q;
    end else begin : g_lead_none
      assign lead_s5 = {HCE_LANES{1'b0}};
    end
  endgenerate

endmodule
