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
      wire [METRIC_W-1:0] difference;

      assign metric_0 = metric_in[FROM_0*METRIC_W+:METRIC_W];
      assign metric_1 = metric_in[FROM_1*METRIC_W+:METRIC_W];
      assign candidate_0 = metric_in[FROM_0*METRIC_W+:METRIC_W] + {
        {(METRIC_W - GAMMA_W) {gamma[BRANCH_0*GAMMA_W+GAMMA_W-1]}}, gamma[BRANCH_0*GAMMA_W+:GAMMA_W]
      };
      assign candidate_1 = metric_in[FROM_1*METRIC_W+:METRIC_W] + {
        {(METRIC_W - GAMMA_W) {gamma[BRANCH_1*GAMMA_W+GAMMA_W-1]}}, gamma[BRANCH_1*GAMMA_W+:GAMMA_W]
      };

      // Modular metrics, so the sign of the difference picks the smaller. The
      // difference takes the branch difference from the branch metric unit,
      // which keeps one adder off the recursion.
      assign difference = metric_0 - metric_1 + {
        {(METRIC_W - DIFFERENCE_W) {gamma_difference[s*DIFFERENCE_W+DIFFERENCE_W-1]}},
        gamma_difference[s*DIFFERENCE_W+:DIFFERENCE_W]
      };

      always @(posedge clk) begin
        if (enable) begin
          metric_q[s*METRIC_W+:METRIC_W] <= difference[METRIC_W-1] ? candidate_0 : candidate_1;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
