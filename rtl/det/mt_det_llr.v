`default_nettype none

module mt_det_llr (
    clk,
    rst_n,
    oshift,
    oscale,
    in_valid,
    in_last,
    in_position,
    alpha,
    beta,
    gamma,
    apriori_metric,
    out_valid,
    out_last,
    out_position,
    out_llr,
    busy,
    busy_next
);

  `include "mt_params.vh"

  localparam BRANCHES = 32;
  localparam STATES = 16;
  localparam HALF = BRANCHES / 2;
  localparam GAMMA_W = 15;
  localparam AMETRIC_W = 14;
  localparam POSITION_W = 6;
  localparam VECTOR_W = STATES * METRIC_W;
  localparam CONTROL_W = 1 + POSITION_W;
  localparam LAMBDA_W = METRIC_W + 2;
  localparam SCALED_W = LAMBDA_W + OSCALE_W;
  localparam ROUND_W = SCALED_W + 1;
  localparam signed [ROUND_W-1:0] LLR_LIMIT = LLR_MAX;
  localparam DEPTH = 11;
  localparam SCALE_COPIES = 4;
  localparam SLICE_W = LAMBDA_W / SCALE_COPIES;

  input wire clk;
  input wire rst_n;
  input wire [OSHIFT_W-1:0] oshift;
  input wire [OSCALE_W-1:0] oscale;
  input wire in_valid;
  input wire in_last;
  input wire [POSITION_W-1:0] in_position;
  input wire [VECTOR_W-1:0] alpha;
  input wire [VECTOR_W-1:0] beta;
  input wire [BRANCHES*GAMMA_W-1:0] gamma;
  input wire [AMETRIC_W-1:0] apriori_metric;
  output wire out_valid;
  output wire out_last;
  output wire [POSITION_W-1:0] out_position;
  output wire [LLR_W-1:0] out_llr;
  output wire busy;
  output wire busy_next;

  reg [METRIC_W-1:0] partial_s1[0:BRANCHES-1];
  reg [VECTOR_W-1:0] beta_s1;
  reg [METRIC_W-1:0] total_s2[0:BRANCHES-1];
  reg [METRIC_W-1:0] min8_s3[0:HALF-1];
  reg [METRIC_W-1:0] min4_s4[0:HALF/2-1];
  reg [METRIC_W-1:0] min2_s5[0:HALF/4-1];
  reg [METRIC_W-1:0] min1_s6[0:1];
  reg signed [METRIC_W-1:0] lambda_s7;
  reg signed [LAMBDA_W-1:0] extrinsic_s8;
  (* keep *) reg [SCALE_COPIES*OSCALE_W-1:0] oscale_q;
  (* keep *) reg signed [ROUND_W-1:0] rounding_q;
  reg signed [SCALED_W-1:0] scaled_s9;
  reg signed [ROUND_W-1:0] rounded_s10;
  reg [LLR_W-1:0] llr_s11;
  reg [DEPTH-1:0] valid_q;

  wire [AMETRIC_W-1:0] ametric_s7;
  wire [CONTROL_W-1:0] tag_out;
  wire [OSCALE_W*LAMBDA_W-1:0] masked;
  wire signed [ROUND_W-1:0] rounding;
  wire signed [ROUND_W-1:0] shifted;

  function [METRIC_W-1:0] smaller;
    input [METRIC_W-1:0] first;
    input [METRIC_W-1:0] second;
    reg [METRIC_W-1:0] difference;
    begin
      difference = first - second;
      smaller = difference[METRIC_W-1] ? first : second;
    end
  endfunction

  function signed [SCALED_W-1:0] row_sum;
    input [OSCALE_W*LAMBDA_W-1:0] rows;
    integer row;
    reg signed [LAMBDA_W-1:0] value;
    begin
      row_sum = {SCALED_W{1'b0}};
      for (row = 0; row < OSCALE_W; row = row + 1) begin
        value = rows[row*LAMBDA_W+:LAMBDA_W];
        row_sum = row_sum + ({{OSCALE_W{value[LAMBDA_W-1]}}, value} << row);
      end
    end
  endfunction

  genvar b;

  // path sums
  generate
    for (b = 0; b < BRANCHES; b = b + 1) begin : g_sum
      always @(posedge clk) begin
        partial_s1[b] <= alpha[(b/2)*METRIC_W+:METRIC_W] + {
          {(METRIC_W - GAMMA_W) {gamma[b*GAMMA_W+GAMMA_W-1]}}, gamma[b*GAMMA_W+:GAMMA_W]
        };
        total_s2[b] <= partial_s1[b] + beta_s1[(b%STATES)*METRIC_W+:METRIC_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    beta_s1 <= beta;
  end

  // minimum trees, even branches in the lower half of each level
  generate
    for (b = 0; b < HALF; b = b + 1) begin : g_min8
      localparam BIT = b / (HALF / 2);
      localparam PAIR = b % (HALF / 2);
      always @(posedge clk) begin
        min8_s3[b] <= smaller(total_s2[4*PAIR+BIT], total_s2[4*PAIR+2+BIT]);
      end
    end

    for (b = 0; b < HALF / 2; b = b + 1) begin : g_min4
      always @(posedge clk) begin
        min4_s4[b] <= smaller(min8_s3[2*b], min8_s3[2*b+1]);
      end
    end

    for (b = 0; b < HALF / 4; b = b + 1) begin : g_min2
      always @(posedge clk) begin
        min2_s5[b] <= smaller(min4_s4[2*b], min4_s4[2*b+1]);
      end
    end

    for (b = 0; b < 2; b = b + 1) begin : g_min1
      always @(posedge clk) begin
        min1_s6[b] <= smaller(min2_s5[2*b], min2_s5[2*b+1]);
      end
    end
  endgenerate

  // The output scale and shift change only between passes, and each unit
  // registers its own copies of the scale and of the rounding term. Each copy
  // of the scale masks one slice of the extrinsic value, which keeps the
  // loads of the multiply's selects light.
  assign rounding = (oshift == {OSHIFT_W{1'b0}}) ? {ROUND_W{1'b0}} : $signed(
      {{(ROUND_W - 1) {1'b0}}, 1'b1} << (oshift - 1'b1)
  );

  always @(posedge clk) begin
    oscale_q <= {SCALE_COPIES{oscale}};
    rounding_q <= rounding;
  end

  // scaling multiply as shifted rows of the extrinsic value, one per scale bit
  generate
    for (b = 0; b < OSCALE_W * SCALE_COPIES; b = b + 1) begin : g_mask
      localparam BIT = b % OSCALE_W;
      localparam SLICE = b / OSCALE_W;
      assign masked[BIT*LAMBDA_W+SLICE*SLICE_W+:SLICE_W] =
          extrinsic_s8[SLICE*SLICE_W+:SLICE_W] & {SLICE_W{oscale_q[b]}};
    end
  endgenerate

  // extrinsic value, output scale, rounding and saturation
  assign shifted = rounded_s10 >>> oshift;

  always @(posedge clk) begin
    lambda_s7 <= min1_s6[1] - min1_s6[0];
    extrinsic_s8 <= {{(LAMBDA_W - METRIC_W) {lambda_s7[METRIC_W-1]}}, lambda_s7} -
        {{(LAMBDA_W - AMETRIC_W) {ametric_s7[AMETRIC_W-1]}}, ametric_s7};
    scaled_s9 <= row_sum(masked);
    rounded_s10 <= {scaled_s9[SCALED_W-1], scaled_s9} + rounding_q;
    if (shifted > LLR_LIMIT) begin
      llr_s11 <= LLR_LIMIT[LLR_W-1:0];
    end else if (shifted < -LLR_LIMIT) begin
      llr_s11 <= -LLR_LIMIT[LLR_W-1:0];
    end else begin
      llr_s11 <= shifted[LLR_W-1:0];
    end
  end

  mt_det_delay #(
      .WIDTH(AMETRIC_W),
      .DEPTH(7)
  ) u_ametric_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(apriori_metric),
      .out_data(ametric_s7)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DEPTH{1'b0}};
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], in_valid};
    end
  end

  mt_det_delay #(
      .WIDTH(CONTROL_W),
      .DEPTH(DEPTH)
  ) u_tag_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({in_last, in_position}),
      .out_data(tag_out)
  );

  assign out_valid = valid_q[DEPTH-1];
  assign out_last = tag_out[CONTROL_W-1];
  assign out_position = tag_out[POSITION_W-1:0];
  assign busy = |valid_q;
  assign busy_next = in_valid || (|valid_q[DEPTH-2:0]);
  assign out_llr = llr_s11;

endmodule

`default_nettype wire
