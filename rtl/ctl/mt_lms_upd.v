`default_nettype none

module mt_lms_upd (
    clk,
    rst_n,
    start,
    start_mu,
    sums_reader,
    read_set,
    read_r1,
    read_r2,
    read_s11,
    read_s12,
    read_s22,
    read_done,
    done,
    published,
    commit,
    commit_readers,
    seed,
    seed_readers,
    seed_predictors
);

  `include "mt_params.vh"

  localparam FRAC = LMS_FRAC;
  localparam SET_W = 3;
  localparam ITEMS = READERS * NP_SETS;
  localparam ITEM_W = 4;

  localparam SUM_W = 31;
  localparam SUM_SQUARE_W = 30;
  localparam TOTAL_W = SUM_SQUARE_W + 1;
  localparam LEAD_W = 5;
  localparam STEP_W = 6;

  // state q in [-16 * 2^F, 15 * 2^F]
  localparam Q_W = COEF_W + FRAC;

  // products split at bit 16 to keep each multiplier near 16 x 16
  localparam LOW_W = 16;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam LOW_PRODUCT_W = LOW_W + 1 + Q_W;
  localparam HIGH_PRODUCT_W = HIGH_W + Q_W;
  localparam PRODUCT_W = SUM_W + Q_W;
  localparam PAIR_W = PRODUCT_W + 1;
  localparam HIGH_PAIR_W = HIGH_PRODUCT_W + 1;
  localparam LOW_PAIR_W = LOW_PRODUCT_W + 1;
  localparam ERROR_W = PRODUCT_W + 2;
  localparam ROUNDED_W = ERROR_W + 1;
  localparam NEXT_W = ROUNDED_W + 1;
  localparam PUBLISH_W = COEF_W + 1;
  localparam SHIFTED_W = SUM_W + 4 + FRAC;
  localparam signed [NEXT_W-1:0] Q_MIN = -(16 <<< FRAC);
  localparam signed [NEXT_W-1:0] Q_MAX = 15 <<< FRAC;

  localparam STAGES = 9;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [LMS_MU_W-1:0] start_mu;
  output wire sums_reader;
  output wire [SET_W-1:0] read_set;
  input wire [SUM_W-1:0] read_r1;
  input wire [SUM_W-1:0] read_r2;
  input wire [SUM_SQUARE_W-1:0] read_s11;
  input wire [SUM_W-1:0] read_s12;
  input wire [SUM_SQUARE_W-1:0] read_s22;
  output wire read_done;
  output wire done;
  output wire [READERS*NP_W-1:0] published;
  input wire commit;
  input wire [READERS-1:0] commit_readers;
  input wire seed;
  input wire [READERS-1:0] seed_readers;
  input wire [READERS*NP_W-1:0] seed_predictors;

  // adaptation state, committed and computed
  reg [Q_W-1:0] q1_q[0:ITEMS-1];
  reg [Q_W-1:0] q2_q[0:ITEMS-1];
  reg [Q_W-1:0] next1_q[0:ITEMS-1];
  reg [Q_W-1:0] next2_q[0:ITEMS-1];
  reg [READERS*NP_W-1:0] published_q;

  // item sequencer
  reg reading_q;
  reg [ITEM_W-1:0] item_q;
  reg asked_q;
  reg [ITEM_W-1:0] asked_item_q;
  reg [LMS_MU_W-1:0] mu_q;
  reg read_done_q;
  reg done_q;

  reg [STAGES-1:0] valid_q;
  reg [ITEM_W-1:0] item_s[0:STAGES-1];
  reg [Q_W-1:0] q1_s[0:STAGES-1];
  reg [Q_W-1:0] q2_s[0:STAGES-1];
  reg [STAGES-1:1] idle_s;

  // sums
  reg signed [SUM_W-1:0] r1_s0;
  reg signed [SUM_W-1:0] r2_s0;
  reg [SUM_SQUARE_W-1:0] s11_s0;
  reg signed [SUM_W-1:0] s12_s0;
  reg [SUM_SQUARE_W-1:0] s22_s0;

  // split products
  reg signed [SUM_W-1:0] r1_s1;
  reg signed [SUM_W-1:0] r2_s1;
  reg [TOTAL_W-1:0] total_s1;
  reg signed [LOW_PRODUCT_W-1:0] low11_s1;
  reg signed [HIGH_PRODUCT_W-1:0] high11_s1;
  reg signed [LOW_PRODUCT_W-1:0] low12a_s1;
  reg signed [HIGH_PRODUCT_W-1:0] high12a_s1;
  reg signed [LOW_PRODUCT_W-1:0] low12b_s1;
  reg signed [HIGH_PRODUCT_W-1:0] high12b_s1;
  reg signed [LOW_PRODUCT_W-1:0] low22_s1;
  reg signed [HIGH_PRODUCT_W-1:0] high22_s1;

  // halves of S q and leading one
  reg signed [SUM_W-1:0] r1_s2;
  reg signed [SUM_W-1:0] r2_s2;
  reg [LEAD_W-1:0] lead_s2;
  reg signed [HIGH_PAIR_W-1:0] high1_s2;
  reg signed [LOW_PAIR_W-1:0] low1_s2;
  reg signed [HIGH_PAIR_W-1:0] high2_s2;
  reg signed [LOW_PAIR_W-1:0] low2_s2;

  // pairs and step
  reg signed [SUM_W-1:0] r1_s3;
  reg signed [SUM_W-1:0] r2_s3;
  reg [STEP_W-1:0] step_s3;
  reg signed [PAIR_W-1:0] pair1_s3;
  reg signed [PAIR_W-1:0] pair2_s3;

  // gradients
  reg [STEP_W-1:0] step_s4;
  reg signed [ERROR_W-1:0] t1_s4;
  reg signed [ERROR_W-1:0] t2_s4;

  // shift and rounding
  reg signed [ROUNDED_W-1:0] v1_s5;
  reg signed [ROUNDED_W-1:0] v2_s5;
  reg signed [ROUNDED_W-1:0] d1_s6;
  reg signed [ROUNDED_W-1:0] d2_s6;

  // new state
  reg signed [NEXT_W-1:0] w1_s7;
  reg signed [NEXT_W-1:0] w2_s7;
  reg [Q_W-1:0] n1_s8;
  reg [Q_W-1:0] n2_s8;

  wire [HIGH_W-1:0] s11_high;
  wire [HIGH_W-1:0] s12_high;
  wire [HIGH_W-1:0] s22_high;
  wire [LOW_W:0] s11_low;
  wire [LOW_W:0] s12_low;
  wire [LOW_W:0] s22_low;
  wire signed [Q_W-1:0] q1_in;
  wire signed [Q_W-1:0] q2_in;
  wire signed [Q_W-1:0] q1_s7;
  wire signed [Q_W-1:0] q2_s7;
  wire [ITEM_W-1:0] item_last;
  wire [TOTAL_W-1:0] total;

  integer i;
  integer reader;
  integer set_index;

  // index of the leading one, 0 for zero
  function [LEAD_W-1:0] leading_one;
    input [TOTAL_W-1:0] value;
    integer b;
    begin
      leading_one = {LEAD_W{1'b0}};
      for (b = 0; b < TOTAL_W; b = b + 1) begin
        if (value[b]) begin
          leading_one = b[LEAD_W-1:0];
        end
      end
    end
  endfunction

  function [Q_W-1:0] saturate;
    input [NEXT_W-1:0] value;
    reg signed [NEXT_W-1:0] v;
    begin
      v = value;
      if (v < Q_MIN) begin
        saturate = Q_MIN[Q_W-1:0];
      end else if (v > Q_MAX) begin
        saturate = Q_MAX[Q_W-1:0];
      end else begin
        saturate = v[Q_W-1:0];
      end
    end
  endfunction

  // sat((q + 2^(F-1)) >>> F, -16, 15)
  function [COEF_W-1:0] coefficient;
    input [Q_W-1:0] q;
    // verilator lint_off UNUSEDSIGNAL
    reg signed [Q_W:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    reg signed [PUBLISH_W-1:0] whole;
    begin
      rounded = $signed({q[Q_W-1], q}) + $signed({{(Q_W + 1 - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}});
      whole = rounded[Q_W:FRAC];
      if (whole < -16) begin
        coefficient = {1'b1, {(COEF_W - 1) {1'b0}}};
      end else if (whole > 15) begin
        coefficient = {1'b0, {(COEF_W - 1) {1'b1}}};
      end else begin
        coefficient = whole[COEF_W-1:0];
      end
    end
  endfunction

  // item sequencer, reader 0's sets first
  assign item_last = ITEMS - 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q   <= 1'b0;
      item_q      <= {ITEM_W{1'b0}};
      asked_q     <= 1'b0;
      asked_item_q <= {ITEM_W{1'b0}};
      mu_q        <= {LMS_MU_W{1'b0}};
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= reading_q && (item_q == item_last);
      asked_q     <= reading_q;
      asked_item_q <= item_q;
      if (start) begin
        reading_q <= 1'b1;
        item_q    <= {ITEM_W{1'b0}};
        mu_q      <= start_mu;
      end else if (reading_q) begin
        item_q <= item_q + 1'b1;
        if (item_q == item_last) begin
          reading_q <= 1'b0;
        end
      end
    end
  end

  // the sums of an item arrive a cycle after it is asked for
  assign sums_reader = asked_item_q[ITEM_W-1];
  assign read_set    = item_q[SET_W-1:0];
  assign read_done   = read_done_q;
  assign q1_in       = q1_q[asked_item_q];
  assign q2_in       = q2_q[asked_item_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
      done_q  <= 1'b0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], asked_q};
      done_q  <= valid_q[STAGES-1] && (item_s[STAGES-1] == item_last);
    end
  end

  assign done = done_q;

  // item, state and empty-set flag along the pipeline
  always @(posedge clk) begin
    if (asked_q) begin
      item_s[0] <= asked_item_q;
      q1_s[0]   <= q1_in;
      q2_s[0]   <= q2_in;
    end
    for (i = 1; i < STAGES; i = i + 1) begin
      if (valid_q[i-1]) begin
        item_s[i] <= item_s[i-1];
        q1_s[i]   <= q1_s[i-1];
        q2_s[i]   <= q2_s[i-1];
      end
    end
  end

  always @(posedge clk) begin
    for (i = 2; i < STAGES; i = i + 1) begin
      if (valid_q[i-1]) begin
        idle_s[i] <= idle_s[i-1];
      end
    end
    if (valid_q[0]) begin
      idle_s[1] <= (total == {TOTAL_W{1'b0}});
    end
  end

  // sums of the item
  always @(posedge clk) begin
    if (asked_q) begin
      r1_s0  <= read_r1;
      r2_s0  <= read_r2;
      s11_s0 <= read_s11;
      s12_s0 <= read_s12;
      s22_s0 <= read_s22;
    end
  end

  // split products and the curvature T
  assign total    = {1'b0, s11_s0} + {1'b0, s22_s0};
  assign s11_high = {1'b0, s11_s0[SUM_SQUARE_W-1:LOW_W]};
  assign s12_high = s12_s0[SUM_W-1:LOW_W];
  assign s22_high = {1'b0, s22_s0[SUM_SQUARE_W-1:LOW_W]};
  assign s11_low  = {1'b0, s11_s0[LOW_W-1:0]};
  assign s12_low  = {1'b0, s12_s0[LOW_W-1:0]};
  assign s22_low  = {1'b0, s22_s0[LOW_W-1:0]};

  always @(posedge clk) begin
    if (valid_q[0]) begin
      r1_s1      <= r1_s0;
      r2_s1      <= r2_s0;
      total_s1   <= total;
      low11_s1   <= $signed(s11_low) * $signed(q1_s[0]);
      high11_s1  <= $signed(s11_high) * $signed(q1_s[0]);
      low12a_s1  <= $signed(s12_low) * $signed(q2_s[0]);
      high12a_s1 <= $signed(s12_high) * $signed(q2_s[0]);
      low12b_s1  <= $signed(s12_low) * $signed(q1_s[0]);
      high12b_s1 <= $signed(s12_high) * $signed(q1_s[0]);
      low22_s1   <= $signed(s22_low) * $signed(q2_s[0]);
      high22_s1  <= $signed(s22_high) * $signed(q2_s[0]);
    end
  end

  // The halves are summed apart and joined a stage later, so that no stage
  // carries across the full width of S q.
  always @(posedge clk) begin
    if (valid_q[1]) begin
      r1_s2    <= r1_s1;
      r2_s2    <= r2_s1;
      lead_s2  <= leading_one(total_s1);
      high1_s2 <= $signed({high11_s1[HIGH_PRODUCT_W-1], high11_s1}) + $signed({high12a_s1[HIGH_PRODUCT_W-1], high12a_s1});
      low1_s2  <= $signed({low11_s1[LOW_PRODUCT_W-1], low11_s1}) + $signed({low12a_s1[LOW_PRODUCT_W-1], low12a_s1});
      high2_s2 <= $signed({high12b_s1[HIGH_PRODUCT_W-1], high12b_s1}) + $signed({high22_s1[HIGH_PRODUCT_W-1], high22_s1});
      low2_s2  <= $signed({low12b_s1[LOW_PRODUCT_W-1], low12b_s1}) + $signed({low22_s1[LOW_PRODUCT_W-1], low22_s1});
    end
  end

  // S q for both coefficients, s = L + MU
  always @(posedge clk) begin
    if (valid_q[2]) begin
      r1_s3    <= r1_s2;
      r2_s3    <= r2_s2;
      step_s3  <= {1'b0, lead_s2} + {{(STEP_W - LMS_MU_W) {1'b0}}, mu_q};
      pair1_s3 <= $signed({high1_s2, {LOW_W{1'b0}}}) +
          $signed({{(PAIR_W - LOW_PAIR_W) {low1_s2[LOW_PAIR_W-1]}}, low1_s2});
      pair2_s3 <= $signed({high2_s2, {LOW_W{1'b0}}}) +
          $signed({{(PAIR_W - LOW_PAIR_W) {low2_s2[LOW_PAIR_W-1]}}, low2_s2});
    end
  end

  // t_i = (r_i << (4 + F)) - S q
  always @(posedge clk) begin
    if (valid_q[3]) begin
      step_s4 <= step_s3;
      t1_s4 <= $signed({{(ERROR_W - SHIFTED_W) {r1_s3[SUM_W-1]}}, r1_s3, {(4 + FRAC) {1'b0}}}) -
          $signed({pair1_s3[PAIR_W-1], pair1_s3});
      t2_s4 <= $signed({{(ERROR_W - SHIFTED_W) {r2_s3[SUM_W-1]}}, r2_s3, {(4 + FRAC) {1'b0}}}) -
          $signed({pair2_s3[PAIR_W-1], pair2_s3});
    end
  end

  // The rounding (t + 2^(s-1)) >>> s is done as (t >>> s) plus bit s-1 of t.
  // The shift runs first, on t with a zero below it, so that bit 0 of the
  // shifted value is the rounding bit (zero for s = 0) and the last stage
  // only increments.
  always @(posedge clk) begin
    if (valid_q[4]) begin
      v1_s5 <= $signed({t1_s4, 1'b0}) >>> step_s4;
      v2_s5 <= $signed({t2_s4, 1'b0}) >>> step_s4;
    end
    if (valid_q[5]) begin
      d1_s6 <= $signed({v1_s5[ROUNDED_W-1], v1_s5[ROUNDED_W-1:1]}) +
          $signed({{(ROUNDED_W - 1) {1'b0}}, v1_s5[0]});
      d2_s6 <= $signed({v2_s5[ROUNDED_W-1], v2_s5[ROUNDED_W-1:1]}) +
          $signed({{(ROUNDED_W - 1) {1'b0}}, v2_s5[0]});
    end
  end

  assign q1_s7 = q1_s[6];
  assign q2_s7 = q2_s[6];

  // q' = sat(q + d), or q where T is zero
  always @(posedge clk) begin
    if (valid_q[6]) begin
      w1_s7 <= $signed({d1_s6[ROUNDED_W-1], d1_s6}) + $signed({{(NEXT_W - Q_W) {q1_s7[Q_W-1]}}, q1_s7});
      w2_s7 <= $signed({d2_s6[ROUNDED_W-1], d2_s6}) + $signed({{(NEXT_W - Q_W) {q2_s7[Q_W-1]}}, q2_s7});
    end
    if (valid_q[7]) begin
      n1_s8 <= idle_s[7] ? q1_s[7] : saturate(w1_s7);
      n2_s8 <= idle_s[7] ? q2_s[7] : saturate(w2_s7);
    end
  end

  // state: computed, committed on a landing, seeded by a control event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      published_q <= {(READERS * NP_W) {1'b0}};
      for (i = 0; i < ITEMS; i = i + 1) begin
        q1_q[i]    <= {Q_W{1'b0}};
        q2_q[i]    <= {Q_W{1'b0}};
        next1_q[i] <= {Q_W{1'b0}};
        next2_q[i] <= {Q_W{1'b0}};
      end
    end else begin
      if (valid_q[8]) begin
        next1_q[item_s[8]] <= n1_s8;
        next2_q[item_s[8]] <= n2_s8;
        published_q[item_s[8]*2*COEF_W+:COEF_W] <= coefficient(n1_s8);
        published_q[item_s[8]*2*COEF_W+COEF_W+:COEF_W] <= coefficient(n2_s8);
      end
      for (reader = 0; reader < READERS; reader = reader + 1) begin
        for (set_index = 0; set_index < NP_SETS; set_index = set_index + 1) begin
          if (commit && commit_readers[reader]) begin
            q1_q[reader*NP_SETS+set_index] <= next1_q[reader*NP_SETS+set_index];
            q2_q[reader*NP_SETS+set_index] <= next2_q[reader*NP_SETS+set_index];
          end
          if (seed && seed_readers[reader]) begin
            q1_q[reader*NP_SETS+set_index] <=
                {seed_predictors[reader*NP_W+set_index*2*COEF_W+:COEF_W], {FRAC{1'b0}}};
            q2_q[reader*NP_SETS+set_index] <=
                {seed_predictors[reader*NP_W+set_index*2*COEF_W+COEF_W+:COEF_W], {FRAC{1'b0}}};
          end
        end
      end
    end
  end

  assign published = published_q;

endmodule

`default_nettype wire
