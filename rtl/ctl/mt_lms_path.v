`default_nettype none

module mt_lms_path (
    clk,
    rst_n,
    in_valid,
    in_first,
    in_last,
    in_bits,
    in_samples,
    taps,
    sums_last,
    read_set,
    read_r1,
    read_r2,
    read_s11,
    read_s12,
    read_s22
);

  `include "mt_params.vh"

  localparam HISTORY_BITS = TAPS - 1;
  localparam HISTORY_SAMPLES = 2;
  localparam BITS_EXT_W = LMS_LANES + HISTORY_BITS;
  localparam SAMPLES_W = LMS_LANES * SAMPLE_ERASED_W;
  localparam HISTORY_SAMPLES_W = HISTORY_SAMPLES * SAMPLE_ERASED_W;
  localparam SET_W = 3;
  localparam MASK_W = LMS_LANES * NP_SETS;
  localparam GROUPS = 4;
  localparam GROUP_LANES_CYCLE = LMS_LANES / GROUPS;

  // noise terms: e_0 in [-192, 191], e_1 in [-160, 159], e_2 in [-128, 127]
  localparam NOISE0_W = 9;
  localparam NOISE1_W = 9;
  localparam NOISE2_W = 8;
  localparam IDEAL_W = 10;

  // products: the cross terms fit 16 signed bits, the squares 15 unsigned bits
  localparam PRODUCT_W = 16;
  localparam SQUARE_W = 15;
  localparam GROUP_W = PRODUCT_W + 2;
  localparam GROUP_SQUARE_W = SQUARE_W + 2;
  localparam CYCLE_W = GROUP_W + 2;
  localparam CYCLE_SQUARE_W = GROUP_SQUARE_W + 2;

  // sums over at most 33,788 bits of a set
  localparam SUM_W = 31;
  localparam SUM_SQUARE_W = 30;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire [LMS_LANES-1:0] in_bits;
  input wire [SAMPLES_W-1:0] in_samples;
  input wire [TARGET_W-1:0] taps;
  output wire sums_last;
  input wire [SET_W-1:0] read_set;
  output wire [SUM_W-1:0] read_r1;
  output wire [SUM_W-1:0] read_r2;
  output wire [SUM_SQUARE_W-1:0] read_s11;
  output wire [SUM_W-1:0] read_s12;
  output wire [SUM_SQUARE_W-1:0] read_s22;

  // history across words and blocks
  reg [HISTORY_BITS-1:0] history_bits_q;
  reg [HISTORY_SAMPLES_W-1:0] history_samples_q;

  // noise stage
  reg valid_s1;
  reg first_s1;
  reg [LMS_LANES*NOISE0_W-1:0] noise0_s1;
  reg [LMS_LANES*NOISE1_W-1:0] noise1_s1;
  reg [LMS_LANES*NOISE2_W-1:0] noise2_s1;
  reg [LMS_LANES*SET_W-1:0] set_s1;
  reg [LMS_LANES-1:0] contributing_s1;

  // product stage
  reg valid_s2;
  reg [LMS_LANES*PRODUCT_W-1:0] product01_s2;
  reg [LMS_LANES*PRODUCT_W-1:0] product02_s2;
  reg [LMS_LANES*SQUARE_W-1:0] product11_s2;
  reg [LMS_LANES*PRODUCT_W-1:0] product12_s2;
  reg [LMS_LANES*SQUARE_W-1:0] product22_s2;
  reg [MASK_W-1:0] mask_s2;

  // group sums, four lanes each
  reg valid_s3;
  reg [NP_SETS*GROUPS*GROUP_W-1:0] group01_s3;
  reg [NP_SETS*GROUPS*GROUP_W-1:0] group02_s3;
  reg [NP_SETS*GROUPS*GROUP_SQUARE_W-1:0] group11_s3;
  reg [NP_SETS*GROUPS*GROUP_W-1:0] group12_s3;
  reg [NP_SETS*GROUPS*GROUP_SQUARE_W-1:0] group22_s3;

  // cycle sums per set
  reg valid_s4;
  reg [NP_SETS*CYCLE_W-1:0] cycle01_s4;
  reg [NP_SETS*CYCLE_W-1:0] cycle02_s4;
  reg [NP_SETS*CYCLE_SQUARE_W-1:0] cycle11_s4;
  reg [NP_SETS*CYCLE_W-1:0] cycle12_s4;
  reg [NP_SETS*CYCLE_SQUARE_W-1:0] cycle22_s4;

  // sector sums per set
  reg [NP_SETS*SUM_W-1:0] sum_r1_q;
  reg [NP_SETS*SUM_W-1:0] sum_r2_q;
  reg [NP_SETS*SUM_SQUARE_W-1:0] sum_s11_q;
  reg [NP_SETS*SUM_W-1:0] sum_s12_q;
  reg [NP_SETS*SUM_SQUARE_W-1:0] sum_s22_q;

  reg [SUM_W-1:0] read_r1_q;
  reg [SUM_W-1:0] read_r2_q;
  reg [SUM_SQUARE_W-1:0] read_s11_q;
  reg [SUM_W-1:0] read_s12_q;
  reg [SUM_SQUARE_W-1:0] read_s22_q;

  // The last flag runs beside the data whether or not this reader trains, so
  // both paths report the end of a sector on the same edge.
  reg [4:0] last_q;

  wire [BITS_EXT_W-1:0] bits_ext;
  wire [SAMPLES_W+HISTORY_SAMPLES_W-1:0] samples_ext;
  wire [LMS_LANES*NOISE0_W-1:0] noise0;
  wire [LMS_LANES*NOISE1_W-1:0] noise1;
  wire [LMS_LANES*NOISE2_W-1:0] noise2;
  wire [LMS_LANES*SET_W-1:0] set;
  wire [LMS_LANES-1:0] contributing;
  wire [LMS_LANES*PRODUCT_W-1:0] product01;
  wire [LMS_LANES*PRODUCT_W-1:0] product02;
  wire [LMS_LANES*SQUARE_W-1:0] product11;
  wire [LMS_LANES*PRODUCT_W-1:0] product12;
  wire [LMS_LANES*SQUARE_W-1:0] product22;
  wire [MASK_W-1:0] mask;
  wire [NP_SETS*GROUPS*GROUP_W-1:0] group01;
  wire [NP_SETS*GROUPS*GROUP_W-1:0] group02;
  wire [NP_SETS*GROUPS*GROUP_SQUARE_W-1:0] group11;
  wire [NP_SETS*GROUPS*GROUP_W-1:0] group12;
  wire [NP_SETS*GROUPS*GROUP_SQUARE_W-1:0] group22;
  wire [NP_SETS*CYCLE_W-1:0] cycle01;
  wire [NP_SETS*CYCLE_W-1:0] cycle02;
  wire [NP_SETS*CYCLE_SQUARE_W-1:0] cycle11;
  wire [NP_SETS*CYCLE_W-1:0] cycle12;
  wire [NP_SETS*CYCLE_SQUARE_W-1:0] cycle22;

  genvar lane;
  genvar group;
  genvar set_index;

  // sum of h_i x_{m-i} for the first count taps, bits[i] = a_{m-i}
  function [IDEAL_W-1:0] ideal_sum;
    input [TAPS-1:0] bits;
    input [TARGET_W-1:0] target;
    input integer count;
    integer i;
    reg [IDEAL_W-1:0] tap;
    begin
      ideal_sum = {IDEAL_W{1'b0}};
      for (i = 0; i < TAPS; i = i + 1) begin
        tap = {{(IDEAL_W - TAP_W) {target[i*TAP_W+TAP_W-1]}}, target[i*TAP_W+:TAP_W]};
        if (i < count) begin
          ideal_sum = bits[i] ? ideal_sum - tap : ideal_sum + tap;
        end
      end
    end
  endfunction

  assign bits_ext = {in_bits, history_bits_q};
  assign samples_ext = {in_samples, history_samples_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_bits_q    <= {HISTORY_BITS{1'b0}};
      history_samples_q <= {HISTORY_SAMPLES_W{1'b0}};
    end else if (in_valid) begin
      history_bits_q    <= in_bits[LMS_LANES-1-:HISTORY_BITS];
      history_samples_q <= in_samples[SAMPLES_W-1-:HISTORY_SAMPLES_W];
    end
  end

  // noise terms, set and contribution of every lane
  generate
    for (lane = 0; lane < LMS_LANES; lane = lane + 1) begin : g_noise
      localparam BIT = HISTORY_BITS + lane;
      localparam SAMPLE = HISTORY_SAMPLES + lane;

      wire [TAPS-1:0] window0;
      wire [TAPS-1:0] window1;
      wire [TAPS-1:0] window2;
      wire [IDEAL_W-1:0] received0;
      wire [IDEAL_W-1:0] received1;
      wire [IDEAL_W-1:0] received2;
      // the top bits of each difference are sign copies
      // verilator lint_off UNUSEDSIGNAL
      wire [IDEAL_W-1:0] difference0;
      wire [IDEAL_W-1:0] difference1;
      wire [IDEAL_W-1:0] difference2;
      // verilator lint_on UNUSEDSIGNAL
      wire erased0;
      wire erased1;
      wire erased2;

      assign window0 = {bits_ext[BIT-4], bits_ext[BIT-3], bits_ext[BIT-2], bits_ext[BIT-1], bits_ext[BIT]};
      assign window1 = {1'b0, bits_ext[BIT-4], bits_ext[BIT-3], bits_ext[BIT-2], bits_ext[BIT-1]};
      assign window2 = {2'b00, bits_ext[BIT-4], bits_ext[BIT-3], bits_ext[BIT-2]};

      assign received0 = {{(IDEAL_W - SAMPLE_W) {samples_ext[SAMPLE*SAMPLE_ERASED_W+SAMPLE_W-1]}},
                          samples_ext[SAMPLE*SAMPLE_ERASED_W+:SAMPLE_W]};
      assign received1 = {{(IDEAL_W - SAMPLE_W) {samples_ext[(SAMPLE-1)*SAMPLE_ERASED_W+SAMPLE_W-1]}},
                          samples_ext[(SAMPLE-1)*SAMPLE_ERASED_W+:SAMPLE_W]};
      assign received2 = {{(IDEAL_W - SAMPLE_W) {samples_ext[(SAMPLE-2)*SAMPLE_ERASED_W+SAMPLE_W-1]}},
                          samples_ext[(SAMPLE-2)*SAMPLE_ERASED_W+:SAMPLE_W]};
      assign erased0 = samples_ext[SAMPLE*SAMPLE_ERASED_W+SAMPLE_W];
      assign erased1 = samples_ext[(SAMPLE-1)*SAMPLE_ERASED_W+SAMPLE_W];
      assign erased2 = samples_ext[(SAMPLE-2)*SAMPLE_ERASED_W+SAMPLE_W];

      assign difference0 = received0 - ideal_sum(window0, taps, 5);
      assign difference1 = received1 - ideal_sum(window1, taps, 4);
      assign difference2 = received2 - ideal_sum(window2, taps, 3);

      assign noise0[lane*NOISE0_W+:NOISE0_W] = difference0[NOISE0_W-1:0];
      assign noise1[lane*NOISE1_W+:NOISE1_W] = difference1[NOISE1_W-1:0];
      assign noise2[lane*NOISE2_W+:NOISE2_W] = difference2[NOISE2_W-1:0];
      assign set[lane*SET_W+:SET_W] = {bits_ext[BIT-2], bits_ext[BIT-1], bits_ext[BIT]};

      // bits 0 to 3 of a sector lack a full window
      if (lane < HISTORY_BITS) begin : g_head
        assign contributing[lane] = !in_first && !erased0 && !erased1 && !erased2;
      end else begin : g_body
        assign contributing[lane] = !erased0 && !erased1 && !erased2;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      first_s1 <= in_valid && in_first;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      noise0_s1       <= noise0;
      noise1_s1       <= noise1;
      noise2_s1       <= noise2;
      set_s1          <= set;
      contributing_s1 <= contributing;
    end
  end

  // five products a lane
  generate
    for (lane = 0; lane < LMS_LANES; lane = lane + 1) begin : g_product
      wire signed [NOISE0_W-1:0] e0;
      wire signed [NOISE1_W-1:0] e1;
      wire signed [NOISE2_W-1:0] e2;
      wire signed [PRODUCT_W-1:0] e0_e1;
      wire signed [PRODUCT_W-1:0] e0_e2;
      wire [SQUARE_W-1:0] e1_e1;
      wire signed [PRODUCT_W-1:0] e1_e2;
      wire [SQUARE_W-1:0] e2_e2;

      assign e0 = noise0_s1[lane*NOISE0_W+:NOISE0_W];
      assign e1 = noise1_s1[lane*NOISE1_W+:NOISE1_W];
      assign e2 = noise2_s1[lane*NOISE2_W+:NOISE2_W];

      // every product lies inside its width, so the low bits are exact
      assign e0_e1 = e0 * e1;
      assign e0_e2 = e0 * e2;
      assign e1_e1 = e1 * e1;
      assign e1_e2 = e1 * e2;
      assign e2_e2 = e2 * e2;

      assign product01[lane*PRODUCT_W+:PRODUCT_W] = e0_e1;
      assign product02[lane*PRODUCT_W+:PRODUCT_W] = e0_e2;
      assign product11[lane*SQUARE_W+:SQUARE_W] = e1_e1;
      assign product12[lane*PRODUCT_W+:PRODUCT_W] = e1_e2;
      assign product22[lane*SQUARE_W+:SQUARE_W] = e2_e2;

      for (set_index = 0; set_index < NP_SETS; set_index = set_index + 1) begin : g_mask
        assign mask[lane*NP_SETS+set_index] = contributing_s1[lane] &&
            (set_s1[lane*SET_W+:SET_W] == set_index);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      product01_s2 <= product01;
      product02_s2 <= product02;
      product11_s2 <= product11;
      product12_s2 <= product12;
      product22_s2 <= product22;
      mask_s2      <= mask;
    end
  end

  // Masked group sums per set. The mask gates each operand and the four
  // operands go into one sum, which leaves synthesis a single adder tree
  // instead of a chain of adds and selects behind the mask flops.
  generate
    for (set_index = 0; set_index < NP_SETS; set_index = set_index + 1) begin : g_set
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        localparam INDEX = set_index * GROUPS + group;

        wire [GROUP_LANES_CYCLE*GROUP_W-1:0] term01;
        wire [GROUP_LANES_CYCLE*GROUP_W-1:0] term02;
        wire [GROUP_LANES_CYCLE*GROUP_SQUARE_W-1:0] term11;
        wire [GROUP_LANES_CYCLE*GROUP_W-1:0] term12;
        wire [GROUP_LANES_CYCLE*GROUP_SQUARE_W-1:0] term22;

        for (lane = 0; lane < GROUP_LANES_CYCLE; lane = lane + 1) begin : g_term
          localparam SOURCE = group * GROUP_LANES_CYCLE + lane;

          wire take;

          assign take = mask_s2[SOURCE*NP_SETS+set_index];
          assign term01[lane*GROUP_W+:GROUP_W] = {GROUP_W{take}} &
              {{(GROUP_W - PRODUCT_W) {product01_s2[SOURCE*PRODUCT_W+PRODUCT_W-1]}},
               product01_s2[SOURCE*PRODUCT_W+:PRODUCT_W]};
          assign term02[lane*GROUP_W+:GROUP_W] = {GROUP_W{take}} &
              {{(GROUP_W - PRODUCT_W) {product02_s2[SOURCE*PRODUCT_W+PRODUCT_W-1]}},
               product02_s2[SOURCE*PRODUCT_W+:PRODUCT_W]};
          assign term11[lane*GROUP_SQUARE_W+:GROUP_SQUARE_W] = {GROUP_SQUARE_W{take}} &
              {{(GROUP_SQUARE_W - SQUARE_W) {1'b0}}, product11_s2[SOURCE*SQUARE_W+:SQUARE_W]};
          assign term12[lane*GROUP_W+:GROUP_W] = {GROUP_W{take}} &
              {{(GROUP_W - PRODUCT_W) {product12_s2[SOURCE*PRODUCT_W+PRODUCT_W-1]}},
               product12_s2[SOURCE*PRODUCT_W+:PRODUCT_W]};
          assign term22[lane*GROUP_SQUARE_W+:GROUP_SQUARE_W] = {GROUP_SQUARE_W{take}} &
              {{(GROUP_SQUARE_W - SQUARE_W) {1'b0}}, product22_s2[SOURCE*SQUARE_W+:SQUARE_W]};
        end

        assign group01[INDEX*GROUP_W+:GROUP_W] = term01[0+:GROUP_W] + term01[GROUP_W+:GROUP_W] +
            term01[2*GROUP_W+:GROUP_W] + term01[3*GROUP_W+:GROUP_W];
        assign group02[INDEX*GROUP_W+:GROUP_W] = term02[0+:GROUP_W] + term02[GROUP_W+:GROUP_W] +
            term02[2*GROUP_W+:GROUP_W] + term02[3*GROUP_W+:GROUP_W];
        assign group11[INDEX*GROUP_SQUARE_W+:GROUP_SQUARE_W] = term11[0+:GROUP_SQUARE_W] +
            term11[GROUP_SQUARE_W+:GROUP_SQUARE_W] + term11[2*GROUP_SQUARE_W+:GROUP_SQUARE_W] +
            term11[3*GROUP_SQUARE_W+:GROUP_SQUARE_W];
        assign group12[INDEX*GROUP_W+:GROUP_W] = term12[0+:GROUP_W] + term12[GROUP_W+:GROUP_W] +
            term12[2*GROUP_W+:GROUP_W] + term12[3*GROUP_W+:GROUP_W];
        assign group22[INDEX*GROUP_SQUARE_W+:GROUP_SQUARE_W] = term22[0+:GROUP_SQUARE_W] +
            term22[GROUP_SQUARE_W+:GROUP_SQUARE_W] + term22[2*GROUP_SQUARE_W+:GROUP_SQUARE_W] +
            term22[3*GROUP_SQUARE_W+:GROUP_SQUARE_W];
      end

      // cycle sums of the four groups
      reg [CYCLE_W-1:0] total01;
      reg [CYCLE_W-1:0] total02;
      reg [CYCLE_SQUARE_W-1:0] total11;
      reg [CYCLE_W-1:0] total12;
      reg [CYCLE_SQUARE_W-1:0] total22;
      integer part;

      always @(*) begin
        total01 = {CYCLE_W{1'b0}};
        total02 = {CYCLE_W{1'b0}};
        total11 = {CYCLE_SQUARE_W{1'b0}};
        total12 = {CYCLE_W{1'b0}};
        total22 = {CYCLE_SQUARE_W{1'b0}};
        for (part = 0; part < GROUPS; part = part + 1) begin
          total01 = total01 + {{(CYCLE_W - GROUP_W) {group01_s3[(set_index*GROUPS+part)*GROUP_W+GROUP_W-1]}},
                               group01_s3[(set_index*GROUPS+part)*GROUP_W+:GROUP_W]};
          total02 = total02 + {{(CYCLE_W - GROUP_W) {group02_s3[(set_index*GROUPS+part)*GROUP_W+GROUP_W-1]}},
                               group02_s3[(set_index*GROUPS+part)*GROUP_W+:GROUP_W]};
          total11 = total11 + {{(CYCLE_SQUARE_W - GROUP_SQUARE_W) {1'b0}},
                               group11_s3[(set_index*GROUPS+part)*GROUP_SQUARE_W+:GROUP_SQUARE_W]};
          total12 = total12 + {{(CYCLE_W - GROUP_W) {group12_s3[(set_index*GROUPS+part)*GROUP_W+GROUP_W-1]}},
                               group12_s3[(set_index*GROUPS+part)*GROUP_W+:GROUP_W]};
          total22 = total22 + {{(CYCLE_SQUARE_W - GROUP_SQUARE_W) {1'b0}},
                               group22_s3[(set_index*GROUPS+part)*GROUP_SQUARE_W+:GROUP_SQUARE_W]};
        end
      end

      assign cycle01[set_index*CYCLE_W+:CYCLE_W] = total01;
      assign cycle02[set_index*CYCLE_W+:CYCLE_W] = total02;
      assign cycle11[set_index*CYCLE_SQUARE_W+:CYCLE_SQUARE_W] = total11;
      assign cycle12[set_index*CYCLE_W+:CYCLE_W] = total12;
      assign cycle22[set_index*CYCLE_SQUARE_W+:CYCLE_SQUARE_W] = total22;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      group01_s3 <= group01;
      group02_s3 <= group02;
      group11_s3 <= group11;
      group12_s3 <= group12;
      group22_s3 <= group22;
    end
    if (valid_s3) begin
      cycle01_s4 <= cycle01;
      cycle02_s4 <= cycle02;
      cycle11_s4 <= cycle11;
      cycle12_s4 <= cycle12;
      cycle22_s4 <= cycle22;
    end
  end

  // Sector sums. They are cleared while the first cycle of a sector is in
  // the noise stage, which keeps the restart off the adders. The stages
  // behind it are empty then, because a sector starts only after the update
  // has read the sums of the one before.
  generate
    for (set_index = 0; set_index < NP_SETS; set_index = set_index + 1) begin : g_sum
      wire [SUM_W-1:0] add01;
      wire [SUM_W-1:0] add02;
      wire [SUM_SQUARE_W-1:0] add11;
      wire [SUM_W-1:0] add12;
      wire [SUM_SQUARE_W-1:0] add22;

      assign add01 = {{(SUM_W - CYCLE_W) {cycle01_s4[set_index*CYCLE_W+CYCLE_W-1]}},
                      cycle01_s4[set_index*CYCLE_W+:CYCLE_W]};
      assign add02 = {{(SUM_W - CYCLE_W) {cycle02_s4[set_index*CYCLE_W+CYCLE_W-1]}},
                      cycle02_s4[set_index*CYCLE_W+:CYCLE_W]};
      assign add11 = {{(SUM_SQUARE_W - CYCLE_SQUARE_W) {1'b0}}, cycle11_s4[set_index*CYCLE_SQUARE_W+:CYCLE_SQUARE_W]};
      assign add12 = {{(SUM_W - CYCLE_W) {cycle12_s4[set_index*CYCLE_W+CYCLE_W-1]}},
                      cycle12_s4[set_index*CYCLE_W+:CYCLE_W]};
      assign add22 = {{(SUM_SQUARE_W - CYCLE_SQUARE_W) {1'b0}}, cycle22_s4[set_index*CYCLE_SQUARE_W+:CYCLE_SQUARE_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_r1_q[set_index*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
          sum_r2_q[set_index*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
          sum_s11_q[set_index*SUM_SQUARE_W+:SUM_SQUARE_W] <= {SUM_SQUARE_W{1'b0}};
          sum_s12_q[set_index*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
          sum_s22_q[set_index*SUM_SQUARE_W+:SUM_SQUARE_W] <= {SUM_SQUARE_W{1'b0}};
        end else if (first_s1) begin
          sum_r1_q[set_index*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
          sum_r2_q[set_index*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
          sum_s11_q[set_index*SUM_SQUARE_W+:SUM_SQUARE_W] <= {SUM_SQUARE_W{1'b0}};
          sum_s12_q[set_index*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
          sum_s22_q[set_index*SUM_SQUARE_W+:SUM_SQUARE_W] <= {SUM_SQUARE_W{1'b0}};
        end else if (valid_s4) begin
          sum_r1_q[set_index*SUM_W+:SUM_W] <= sum_r1_q[set_index*SUM_W+:SUM_W] + add01;
          sum_r2_q[set_index*SUM_W+:SUM_W] <= sum_r2_q[set_index*SUM_W+:SUM_W] + add02;
          sum_s11_q[set_index*SUM_SQUARE_W+:SUM_SQUARE_W] <=
              sum_s11_q[set_index*SUM_SQUARE_W+:SUM_SQUARE_W] + add11;
          sum_s12_q[set_index*SUM_W+:SUM_W] <= sum_s12_q[set_index*SUM_W+:SUM_W] + add12;
          sum_s22_q[set_index*SUM_SQUARE_W+:SUM_SQUARE_W] <=
              sum_s22_q[set_index*SUM_SQUARE_W+:SUM_SQUARE_W] + add22;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= 5'b0;
    end else begin
      last_q <= {last_q[3:0], in_last};
    end
  end

  assign sums_last = last_q[4];

  // read port, a cycle after the set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_r1_q  <= {SUM_W{1'b0}};
      read_r2_q  <= {SUM_W{1'b0}};
      read_s11_q <= {SUM_SQUARE_W{1'b0}};
      read_s12_q <= {SUM_W{1'b0}};
      read_s22_q <= {SUM_SQUARE_W{1'b0}};
    end else begin
      read_r1_q  <= sum_r1_q[read_set*SUM_W+:SUM_W];
      read_r2_q  <= sum_r2_q[read_set*SUM_W+:SUM_W];
      read_s11_q <= sum_s11_q[read_set*SUM_SQUARE_W+:SUM_SQUARE_W];
      read_s12_q <= sum_s12_q[read_set*SUM_W+:SUM_W];
      read_s22_q <= sum_s22_q[read_set*SUM_SQUARE_W+:SUM_SQUARE_W];
    end
  end

  assign read_r1  = read_r1_q;
  assign read_r2  = read_r2_q;
  assign read_s11 = read_s11_q;
  assign read_s12 = read_s12_q;
  assign read_s22 = read_s22_q;

endmodule

`default_nettype wire
