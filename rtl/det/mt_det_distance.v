`default_nettype none

module mt_det_distance (
    clk,
    sample,
    sample_1,
    sample_2,
    ideal_0,
    ideal_1,
    ideal_2,
    coef_1,
    coef_2,
    square,
    erased
);

  `include "mt_params.vh"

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
  localparam signed [WEIGHT_W-1:0] W_MAX = 63;
  localparam signed [SUM_W-1:0] ROUND_HALF = 8;

  input wire clk;
  input wire [SAMPLE_ERASED_W-1:0] sample;
  input wire [SAMPLE_ERASED_W-1:0] sample_1;
  input wire [SAMPLE_ERASED_W-1:0] sample_2;
  input wire [BRANCHES*IDEAL_W-1:0] ideal_0;
  input wire [STATES*IDEAL_W-1:0] ideal_1;
  input wire [SETS2*IDEAL_W-1:0] ideal_2;
  input wire [NP_SETS*COEF_W-1:0] coef_1;
  input wire [NP_SETS*COEF_W-1:0] coef_2;
  output wire [BRANCHES*SQUARE_W-1:0] square;
  output wire erased;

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

  (* keep *) reg [NP_SETS*COEF_W-1:0] coef1_q;
  (* keep *) reg [NP_SETS*COEF_W-1:0] coef2_q;
  reg signed [PROD_W-1:0] prod1_s2[0:BRANCHES-1];
  reg signed [PROD_W-1:0] prod2_s2[0:BRANCHES-1];
  reg signed [NOISE_W-1:0] noise0_s2[0:BRANCHES-1];
  reg erased_s2;

  reg signed [QUOT_W-1:0] quot_s3[0:BRANCHES-1];
  reg signed [NOISE_W-1:0] noise0_s3[0:BRANCHES-1];
  reg erased_s3;

  reg signed [CLAMP_W-1:0] clamp_s4[0:BRANCHES-1];
  reg erased_s4;

  reg [SQUARE_W-1:0] square_s5[0:BRANCHES-1];
  reg erased_s5;

  assign received_0 = {{(NOISE_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample[SAMPLE_W-1:0]};
  assign received_1 = {{(NOISE_W - SAMPLE_W) {sample_1[SAMPLE_W-1]}}, sample_1[SAMPLE_W-1:0]};
  assign received_2 = {{(NOISE_W - SAMPLE_W) {sample_2[SAMPLE_W-1]}}, sample_2[SAMPLE_W-1:0]};
  assign erased_0   = sample[SAMPLE_W];
  assign erased_1   = sample_1[SAMPLE_W];
  assign erased_2   = sample_2[SAMPLE_W];

  // A coefficient times a noise term, as shifted rows of the noise term. Each
  // coefficient bit only masks a row, so synthesis shares no recoding of the
  // coefficient between the products of a set and keeps its loads light.
  function [PROD_W-1:0] predictor_product;
    input [COEF_W-1:0] coef;
    input [PROD_W-1:0] noise;
    integer k;
    begin
      predictor_product = {PROD_W{1'b0}};
      for (k = 0; k < COEF_W - 1; k = k + 1) begin
        predictor_product = predictor_product + ((noise & {PROD_W{coef[k]}}) << k);
      end
      predictor_product = predictor_product - ((noise & {PROD_W{coef[COEF_W-1]}}) << (COEF_W - 1));
    end
  endfunction

  genvar b;

  // noise terms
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
    erased_s1 <= erased_0;
  end

  // predictor products
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_product
      wire signed [PROD_W-1:0] noise1_wide;
      wire signed [PROD_W-1:0] noise2_wide;

      assign noise1_wide = {{(PROD_W - NOISE_W) {noise1_s1[b/2][NOISE_W-1]}}, noise1_s1[b/2]};
      assign noise2_wide = {{(PROD_W - NOISE_W) {noise2_s1[b/4][NOISE_W-1]}}, noise2_s1[b/4]};

      always @(posedge clk) begin
        prod1_s2[b]  <= predictor_product(coef1_q[(b%NP_SETS)*COEF_W+:COEF_W], noise1_wide);
        prod2_s2[b]  <= predictor_product(coef2_q[(b%NP_SETS)*COEF_W+:COEF_W], noise2_wide);
        noise0_s2[b] <= noise0_s1[b];
      end
    end
  endgenerate

  // The predictor sets change only between passes. Each distance unit
  // registers its own copy of them, so that a coefficient bit has few loads.
  always @(posedge clk) begin
    coef1_q <= coef_1;
    coef2_q <= coef_2;
  end

  always @(posedge clk) begin
    erased_s2 <= erased_s1;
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
    erased_s3 <= erased_s2;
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
    erased_s4 <= erased_s3;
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

      assign square[b*SQUARE_W+:SQUARE_W] = square_s5[b];
    end
  endgenerate

  always @(posedge clk) begin
    erased_s5 <= erased_s4;
  end

  assign erased = erased_s5;

endmodule

`default_nettype wire
