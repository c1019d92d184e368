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
    reader_enable,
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
  localparam SQUARE_W = 12;
  localparam DISTANCE_W = SQUARE_W + 1;
  localparam AMETRIC_W = 14;
  localparam AMETRIC_STAGES = 6;
  localparam GAMMA_W = 15;
  localparam DIFFERENCE_W = GAMMA_W + 1;
  localparam READER_IDEAL0_W = BRANCHES * IDEAL_W;
  localparam READER_IDEAL1_W = STATES * IDEAL_W;
  localparam READER_IDEAL2_W = SETS2 * IDEAL_W;
  localparam READER_COEF_W = NP_SETS * COEF_W;
  localparam READER_SQUARE_W = BRANCHES * SQUARE_W;

  input wire clk;
  input wire [READERS*SAMPLE_ERASED_W-1:0] sample;
  input wire [READERS*SAMPLE_ERASED_W-1:0] sample_1;
  input wire [READERS*SAMPLE_ERASED_W-1:0] sample_2;
  input wire [LLR_W-1:0] apriori;
  input wire [READERS*READER_IDEAL0_W-1:0] ideal_0;
  input wire [READERS*READER_IDEAL1_W-1:0] ideal_1;
  input wire [READERS*READER_IDEAL2_W-1:0] ideal_2;
  input wire [READERS*READER_COEF_W-1:0] coef_1;
  input wire [READERS*READER_COEF_W-1:0] coef_2;
  input wire [READERS*SHIFT_W-1:0] dshift;
  input wire [READERS-1:0] reader_enable;
  input wire [SHIFT_W-1:0] ashift;
  output wire [BRANCHES*GAMMA_W-1:0] gamma;
  output wire [STATES*DIFFERENCE_W-1:0] gamma_difference;

  wire [READERS*READER_SQUARE_W-1:0] square;
  wire [READERS-1:0] erased;

  reg signed [AMETRIC_W-1:0] ametric_q[0:AMETRIC_STAGES-1];
  reg [READERS*SHIFT_W-1:0] dshift_q;
  reg [DISTANCE_W-1:0] distance_s6[0:BRANCHES-1];
  reg signed [GAMMA_W-1:0] gamma_s7[0:BRANCHES-1];
  reg signed [DIFFERENCE_W-1:0] difference_s7[0:STATES-1];
  wire signed [AMETRIC_W-1:0] ametric_s6;

  integer index;
  genvar b;
  genvar r;

  // whitened noise squares, one unit a reader
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_reader
      mt_det_distance u_distance (
          .clk(clk),
          .sample(sample[r*SAMPLE_ERASED_W+:SAMPLE_ERASED_W]),
          .sample_1(sample_1[r*SAMPLE_ERASED_W+:SAMPLE_ERASED_W]),
          .sample_2(sample_2[r*SAMPLE_ERASED_W+:SAMPLE_ERASED_W]),
          .ideal_0(ideal_0[r*READER_IDEAL0_W+:READER_IDEAL0_W]),
          .ideal_1(ideal_1[r*READER_IDEAL1_W+:READER_IDEAL1_W]),
          .ideal_2(ideal_2[r*READER_IDEAL2_W+:READER_IDEAL2_W]),
          .coef_1(coef_1[r*READER_COEF_W+:READER_COEF_W]),
          .coef_2(coef_2[r*READER_COEF_W+:READER_COEF_W]),
          .square(square[r*READER_SQUARE_W+:READER_SQUARE_W]),
          .erased(erased[r])
      );
    end
  endgenerate

  // a-priori metric, alongside the distances
  always @(posedge clk) begin
    ametric_q[0] <= $signed({{(AMETRIC_W - LLR_W) {apriori[LLR_W-1]}}, apriori}) <<< ashift;
    for (index = 1; index < AMETRIC_STAGES; index = index + 1) begin
      ametric_q[index] <= ametric_q[index-1];
    end
  end

  assign ametric_s6 = ametric_q[AMETRIC_STAGES-1];

  // The distance shifts change only between passes, and each branch metric
  // unit registers its own copy, which splits their loads three ways.
  always @(posedge clk) begin
    dshift_q <= dshift;
  end

  // A reader left out by the mode or erased at this bit adds nothing, so the
  // reader-0 mode gives the single-reader distance whatever reader 1 carries.
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_distance
      wire [SQUARE_W-1:0] part_0;
      wire [SQUARE_W-1:0] part_1;

      assign part_0 = (reader_enable[0] && !erased[0]) ?
          square[b*SQUARE_W+:SQUARE_W] >> dshift_q[0+:SHIFT_W] : {SQUARE_W{1'b0}};
      assign part_1 = (reader_enable[1] && !erased[1]) ?
          square[READER_SQUARE_W+b*SQUARE_W+:SQUARE_W] >> dshift_q[SHIFT_W+:SHIFT_W] :
          {SQUARE_W{1'b0}};

      always @(posedge clk) begin
        distance_s6[b] <= {1'b0, part_0} + {1'b0, part_1};
      end
    end
  endgenerate

  // branch metric and a-priori term
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_gamma
      wire signed [GAMMA_W-1:0] distance_wide;
      wire signed [GAMMA_W-1:0] ametric_wide;

      assign distance_wide = {{(GAMMA_W - DISTANCE_W) {1'b0}}, distance_s6[b]};
      assign ametric_wide  = {{(GAMMA_W - AMETRIC_W) {ametric_s6[AMETRIC_W-1]}}, ametric_s6};

      always @(posedge clk) begin
        if (b % 2 == 1) begin
          gamma_s7[b] <= distance_wide + ametric_wide;
        end else begin
          gamma_s7[b] <= distance_wide;
        end
      end

      assign gamma[b*GAMMA_W+:GAMMA_W] = gamma_s7[b];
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

      assign distance_0   = {{(DIFFERENCE_W - DISTANCE_W) {1'b0}}, distance_s6[BRANCH_0]};
      assign distance_1   = {{(DIFFERENCE_W - DISTANCE_W) {1'b0}}, distance_s6[BRANCH_1]};
      assign ametric_wide = {{(DIFFERENCE_W - AMETRIC_W) {ametric_s6[AMETRIC_W-1]}}, ametric_s6};

      always @(posedge clk) begin
        if (FORWARD) begin
          difference_s7[b] <= distance_0 - distance_1;
        end else begin
          difference_s7[b] <= distance_0 - distance_1 - ametric_wide;
        end
      end

      assign gamma_difference[b*DIFFERENCE_W+:DIFFERENCE_W] = difference_s7[b];
    end
  endgenerate

endmodule

`default_nettype wire
