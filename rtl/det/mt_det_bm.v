`default_nettype none

module mt_det_bm (
    clk,
    sample,
    sample_1,
    sample_2,
    apriori,
    ideal_0,
    ideal_1,
    ideal_2,
    coef_1,
    coef_2,
    dshift,
    ashift,
    gamma,
    gamma_difference
);

  `include "mt_params.vh"

  parameter FORWARD = 1;

  localparam BRANCHES = 32;
  localparam STATES = 16;
  localparam SETS2 = 8;
  localparam IDEAL_W = 10;
  localparam NOISE_W = 10;
  localparam PROD_W = 15;
  localparam SUM_W = PROD_W + 1;
  localparam QUOT_W = SUM_W - 4;
  localparam WEIGHT_W = 12;
  localparam CLAMP_W = 7;
  localparam SQUARE_W = 12;
  localparam AMETRIC_W = 14;
  localparam GAMMA_W = 14;
  localparam DIFFERENCE_W = GAMMA_W + 1;
  localparam signed [WEIGHT_W-1:0] W_MAX = 63;
  localparam signed [SUM_W-1:0] ROUND_HALF = 8;

  input wire clk;
  input wire [SAMPLE_ERASED_W-1:0] sample;
  input wire [SAMPLE_ERASED_W-1:0] sample_1;
  input wire [SAMPLE_ERASED_W-1:0] sample_2;
  input wire [LLR_W-1:0] apriori;
  input wire [BRANCHES*IDEAL_W-1:0] ideal_0;
  input wire [STATES*IDEAL_W-1:0] ideal_1;
  input wire [SETS2*IDEAL_W-1:0] ideal_2;
  input wire [NP_SETS*COEF_W-1:0] coef_1;
  input wire [NP_SETS*COEF_W-1:0] coef_2;
  input wire [SHIFT_W-1:0] dshift;
  input wire [SHIFT_W-1:0] ashift;
  output wire [BRANCHES*GAMMA_W-1:0] gamma;
  output wire [STATES*DIFFERENCE_W-1:0] gamma_difference;

  wire signed [NOISE_W-1:0] received_0;
  wire signed [NOISE_W-1:0] received_1;
  wire signed [NOISE_W-1:0] received_2;
  wire erased_0;
  wire erased_1;
  wire erased_2;

  reg signed [NOISE_W-1:0] noise0_s1[0:BRANCHES-1];
  reg signed [NOISE_W-1:0] noise1_s1[0:STATES-1];
  reg signed [NOISE_W-1:0] noise2_s1[0:SETS2-1];
  reg erased_s1;
  reg signed [AMETRIC_W-1:0] ametric_s1;

  reg signed [PROD_W-1:0] prod1_s2[0:BRANCHES-1];
  reg signed [PROD_W-1:0] prod2_s2[0:BRANCHES-1];
  reg signed [NOISE_W-1:0] noise0_s2[0:BRANCHES-1];
  reg erased_s2;
  reg signed [AMETRIC_W-1:0] ametric_s2;

  reg signed [QUOT_W-1:0] quot_s3[0:BRANCHES-1];
  reg signed [NOISE_W-1:0] noise0_s3[0:BRANCHES-1];
  reg erased_s3;
  reg signed [AMETRIC_W-1:0] ametric_s3;

  reg signed [CLAMP_W-1:0] clamp_s4[0:BRANCHES-1];
  reg erased_s4;
  reg signed [AMETRIC_W-1:0] ametric_s4;

  reg [SQUARE_W-1:0] square_s5[0:BRANCHES-1];
  reg erased_s5;
  reg signed [AMETRIC_W-1:0] ametric_s5;

  reg signed [GAMMA_W-1:0] gamma_s6[0:BRANCHES-1];
  reg signed [DIFFERENCE_W-1:0] difference_s6[0:STATES-1];
  wire [SQUARE_W-1:0] distance[0:BRANCHES-1];

  assign received_0 = {{(NOISE_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample[SAMPLE_W-1:0]};
  assign received_1 = {{(NOISE_W - SAMPLE_W) {sample_1[SAMPLE_W-1]}}, sample_1[SAMPLE_W-1:0]};
  assign received_2 = {{(NOISE_W - SAMPLE_W) {sample_2[SAMPLE_W-1]}}, sample_2[SAMPLE_W-1:0]};
  assign erased_0   = sample[SAMPLE_W];
  assign erased_1   = sample_1[SAMPLE_W];
  assign erased_2   = sample_2[SAMPLE_W];

  genvar b;

  // noise terms and a-priori metric
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_noise0
      always @(posedge clk) begin
        noise0_s1[b] <= received_0 - $signed(ideal_0[b*IDEAL_W+:IDEAL_W]);
      end
    end

    for (b = 0; b < STATES; b = b + 1) begin : g_noise1
      always @(posedge clk) begin
        if (erased_1) begin
          noise1_s1[b] <= {NOISE_W{1'b0}};
        end else begin
          noise1_s1[b] <= received_1 - $signed(ideal_1[b*IDEAL_W+:IDEAL_W]);
        end
      end
    end

    for (b = 0; b < SETS2; b = b + 1) begin : g_noise2
      always @(posedge clk) begin
        if (erased_2) begin
          noise2_s1[b] <= {NOISE_W{1'b0}};
        end else begin
          noise2_s1[b] <= received_2 - $signed(ideal_2[b*IDEAL_W+:IDEAL_W]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    erased_s1  <= erased_0;
    ametric_s1 <= $signed({{(AMETRIC_W - LLR_W) {apriori[LLR_W-1]}}, apriori}) <<< ashift;
  end

  // predictor products
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_product
      wire signed [PROD_W-1:0] coef1_wide;
      wire signed [PROD_W-1:0] coef2_wide;
      wire signed [PROD_W-1:0] noise1_wide;
      wire signed [PROD_W-1:0] noise2_wide;

      assign coef1_wide = {
        {(PROD_W - COEF_W) {coef_1[(b%NP_SETS)*COEF_W+COEF_W-1]}},
        coef_1[(b%NP_SETS)*COEF_W+:COEF_W]
      };
      assign coef2_wide = {
        {(PROD_W - COEF_W) {coef_2[(b%NP_SETS)*COEF_W+COEF_W-1]}},
        coef_2[(b%NP_SETS)*COEF_W+:COEF_W]
      };
      assign noise1_wide = {{(PROD_W - NOISE_W) {noise1_s1[b/2][NOISE_W-1]}}, noise1_s1[b/2]};
      assign noise2_wide = {{(PROD_W - NOISE_W) {noise2_s1[b/4][NOISE_W-1]}}, noise2_s1[b/4]};

      always @(posedge clk) begin
        prod1_s2[b]  <= coef1_wide * noise1_wide;
        prod2_s2[b]  <= coef2_wide * noise2_wide;
        noise0_s2[b] <= noise0_s1[b];
      end
    end
  endgenerate

  always @(posedge clk) begin
    erased_s2  <= erased_s1;
    ametric_s2 <= ametric_s1;
  end

  // prediction, rounded to whole sample units
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_predict
      // the low bits are dropped by the shift
      // verilator lint_off UNUSEDSIGNAL
      wire signed [SUM_W-1:0] sum;
      // verilator lint_on UNUSEDSIGNAL

      assign sum = {prod1_s2[b][PROD_W-1], prod1_s2[b]} + {prod2_s2[b][PROD_W-1], prod2_s2[b]} +
          ROUND_HALF;

      always @(posedge clk) begin
        quot_s3[b]   <= sum[SUM_W-1:4];
        noise0_s3[b] <= noise0_s2[b];
      end
    end
  endgenerate

  always @(posedge clk) begin
    erased_s3  <= erased_s2;
    ametric_s3 <= ametric_s2;
  end

  // whitened noise and clamp
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_clamp
      wire signed [WEIGHT_W-1:0] weight;

      assign weight = {{(WEIGHT_W - NOISE_W) {noise0_s3[b][NOISE_W-1]}}, noise0_s3[b]} -
          {{(WEIGHT_W - QUOT_W) {quot_s3[b][QUOT_W-1]}}, quot_s3[b]};

      always @(posedge clk) begin
        if (weight > W_MAX) begin
          clamp_s4[b] <= W_MAX[CLAMP_W-1:0];
        end else if (weight < -W_MAX) begin
          clamp_s4[b] <= -W_MAX[CLAMP_W-1:0];
        end else begin
          clamp_s4[b] <= weight[CLAMP_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    erased_s4  <= erased_s3;
    ametric_s4 <= ametric_s3;
  end

  // square
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_square
      wire [CLAMP_W-2:0] magnitude;
      wire [2*(CLAMP_W-1)-1:0] product;

      assign magnitude = clamp_s4[b][CLAMP_W-1] ? -clamp_s4[b][CLAMP_W-2:0] :
          clamp_s4[b][CLAMP_W-2:0];
      assign product = magnitude * magnitude;

      always @(posedge clk) begin
        square_s5[b] <= product[SQUARE_W-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    erased_s5  <= erased_s4;
    ametric_s5 <= ametric_s4;
  end

  // distance and a-priori term
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_gamma
      wire signed [GAMMA_W-1:0] distance_wide;

      assign distance[b] = erased_s5 ? {SQUARE_W{1'b0}} : square_s5[b] >> dshift;
      assign distance_wide = {{(GAMMA_W - SQUARE_W) {1'b0}}, distance[b]};

      always @(posedge clk) begin
        if (b % 2 == 1) begin
          gamma_s6[b] <= distance_wide + ametric_s5;
        end else begin
          gamma_s6[b] <= distance_wide;
        end
      end

      assign gamma[b*GAMMA_W+:GAMMA_W] = gamma_s6[b];
    end
  endgenerate

  // Differences of the two branches into each state, for the compare of the
  // ACS. The a-priori term cancels on forward pairs, which share a_k.
  generate
    for (b = 0; b < STATES; b = b + 1) begin : g_difference
      localparam BRANCH_0 = FORWARD ? b : 2 * b;
      localparam BRANCH_1 = FORWARD ? b + STATES : 2 * b + 1;

      wire signed [DIFFERENCE_W-1:0] distance_0;
      wire signed [DIFFERENCE_W-1:0] distance_1;
      wire signed [DIFFERENCE_W-1:0] ametric_wide;

      assign distance_0 = {{(DIFFERENCE_W - SQUARE_W) {1'b0}}, distance[BRANCH_0]};
      assign distance_1 = {{(DIFFERENCE_W - SQUARE_W) {1'b0}}, distance[BRANCH_1]};
      assign ametric_wide = {{(DIFFERENCE_W - AMETRIC_W) {ametric_s5[AMETRIC_W-1]}}, ametric_s5};

      always @(posedge clk) begin
        if (FORWARD) begin
          difference_s6[b] <= distance_0 - distance_1;
        end else begin
          difference_s6[b] <= distance_0 - distance_1 - ametric_wide;
        end
      end

      assign gamma_difference[b*DIFFERENCE_W+:DIFFERENCE_W] = difference_s6[b];
    end
  endgenerate

endmodule

`default_nettype wire
