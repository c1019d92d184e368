`default_nettype none

module mt_det_acs (
    clk,
    enable,
    metric_in,
    gamma,
    gamma_difference,
    metric
);

  `include "mt_params.vh"

  parameter FORWARD = 1;

  localparam BRANCHES = 32;
  localparam STATES = 16;
  localparam GAMMA_W = 15;
  localparam DIFFERENCE_W = GAMMA_W + 1;
  localparam VECTOR_W = STATES * METRIC_W;

  input wire clk;
  input wire enable;
  input wire [VECTOR_W-1:0] metric_in;
  input wire [BRANCHES*GAMMA_W-1:0] gamma;
  input wire [STATES*DIFFERENCE_W-1:0] gamma_difference;
  output wire [VECTOR_W-1:0] metric;

  reg [VECTOR_W-1:0] metric_q;

  assign metric = metric_q;

  // carry out of the sum of two words, by a prefix tree
  function carry_out;
    input [METRIC_W-2:0] first;
    input [METRIC_W-2:0] second;
    reg [METRIC_W-2:0] generate_bits;
    reg [METRIC_W-2:0] propagate_bits;
    integer span;
    integer i;
    begin
      generate_bits = first & second;
      propagate_bits = first ^ second;
      for (span = 1; span < METRIC_W - 1; span = span * 2) begin
        for (i = METRIC_W - 2; i >= span; i = i - 1) begin
          generate_bits[i] = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
          propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
        end
      end
      carry_out = generate_bits[METRIC_W-2];
    end
  endfunction

  genvar s;
  generate
    for (s = 0; s < STATES; s = s + 1) begin : g_state
      localparam FROM_0 = FORWARD ? s / 2 : (2 * s) % STATES;
      localparam FROM_1 = FORWARD ? s / 2 + STATES / 2 : (2 * s + 1) % STATES;
      localparam BRANCH_0 = FORWARD ? s : 2 * s;
      localparam BRANCH_1 = FORWARD ? s + STATES : 2 * s + 1;

      wire [METRIC_W-1:0] metric_0;
      wire [METRIC_W-1:0] metric_1;
      wire [METRIC_W-1:0] candidate_0;
      wire [METRIC_W-1:0] candidate_1;
      wire [METRIC_W-1:0] difference_term;
      wire [METRIC_W-1:0] save_sum;
      wire [METRIC_W-1:0] save_carry;
      wire decision;

      assign metric_0 = metric_in[FROM_0*METRIC_W+:METRIC_W];
      assign metric_1 = metric_in[FROM_1*METRIC_W+:METRIC_W];
      assign candidate_0 = metric_in[FROM_0*METRIC_W+:METRIC_W] + {
        {(METRIC_W - GAMMA_W) {gamma[BRANCH_0*GAMMA_W+GAMMA_W-1]}}, gamma[BRANCH_0*GAMMA_W+:GAMMA_W]
      };
      assign candidate_1 = metric_in[FROM_1*METRIC_W+:METRIC_W] + {
        {(METRIC_W - GAMMA_W) {gamma[BRANCH_1*GAMMA_W+GAMMA_W-1]}}, gamma[BRANCH_1*GAMMA_W+:GAMMA_W]
      };

      // Modular metrics, so the sign of metric_0 - metric_1 plus the branch
      // difference picks the smaller. The branch difference comes from the
      // branch metric unit, which keeps one adder off the recursion. Only the
      // sign is needed, so the three terms are reduced to two and the carry
      // into the sign bit is taken from a prefix tree, which synthesis would
      // otherwise build as a ripple chain that leaves no margin at the clock.
      assign difference_term = {
        {(METRIC_W - DIFFERENCE_W) {gamma_difference[s*DIFFERENCE_W+DIFFERENCE_W-1]}},
        gamma_difference[s*DIFFERENCE_W+:DIFFERENCE_W]
      };
      assign save_sum = metric_0 ^ ~metric_1 ^ difference_term;
      assign save_carry = {
        (metric_0[METRIC_W-2:0] & ~metric_1[METRIC_W-2:0]) |
            (metric_0[METRIC_W-2:0] & difference_term[METRIC_W-2:0]) |
            (~metric_1[METRIC_W-2:0] & difference_term[METRIC_W-2:0]),
        1'b1
      };
      assign decision = save_sum[METRIC_W-1] ^ save_carry[METRIC_W-1] ^
          carry_out(save_sum[METRIC_W-2:0], save_carry[METRIC_W-2:0]);

      always @(posedge clk) begin
        if (enable) begin
          metric_q[s*METRIC_W+:METRIC_W] <= decision ? candidate_0 : candidate_1;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
