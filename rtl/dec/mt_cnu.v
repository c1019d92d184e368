`default_nettype none

module mt_cnu (
    clk,
    rst_n,
    offset,
    s3_valid,
    s3_pos,
    s3_first,
    s3_last,
    s3_slot,
    s3_fresh,
    s3_post,
    s3_sign,
    q_sign,
    mag_load,
    mag_load_slot,
    mag_rdata,
    mag_write_slot,
    mag_wdata,
    w0_valid,
    w0_pos,
    w0_slot,
    w2_post,
    w2_flip
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam POSTS_W = LANES * POST_W;
  localparam LANE_STATE_W = 2 * MAG_W + CODE_DEG_W + 1;
  localparam MAG_WORD_W = LANES * LANE_STATE_W;
  localparam MIN1_LSB = 0;
  localparam MIN2_LSB = MAG_W;
  localparam INDEX_LSB = 2 * MAG_W;
  localparam PARITY_LSB = 2 * MAG_W + CODE_DEG_W;
  localparam QBUF_W = POSTS_W + LANES;
  localparam QBUF_DEPTH = 2 * CODE_MAX_DEG;
  localparam QBUF_ADDR_W = 7;
  localparam DIFF_W = POST_W + 1;
  localparam [QBUF_ADDR_W-1:0] QBUF_HALF = CODE_MAX_DEG[QBUF_ADDR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [OFFSET_W-1:0] offset;
  input wire s3_valid;
  input wire [CODE_DEG_W-1:0] s3_pos;
  input wire s3_first;
  input wire s3_last;
  input wire s3_slot;
  input wire s3_fresh;
  input wire [POSTS_W-1:0] s3_post;
  input wire [LANES-1:0] s3_sign;
  output wire [LANES-1:0] q_sign;
  input wire mag_load;
  input wire mag_load_slot;
  input wire [MAG_WORD_W-1:0] mag_rdata;
  input wire mag_write_slot;
  output wire [MAG_WORD_W-1:0] mag_wdata;
  input wire w0_valid;
  input wire [CODE_DEG_W-1:0] w0_pos;
  input wire w0_slot;
  output wire [POSTS_W-1:0] w2_post;
  output wire [LANES-1:0] w2_flip;

  // saturate a 9-bit difference to the posterior range
  function [POST_W-1:0] sat_post;
    input signed [DIFF_W-1:0] value;
    begin
      if (value > POST_MAX) begin
        sat_post = POST_MAX;
      end else if (value < -POST_MAX) begin
        sat_post = -POST_MAX;
      end else begin
        sat_post = value[POST_W-1:0];
      end
    end
  endfunction

  // check message of one lane rebuilt from its compressed state
  function signed [DIFF_W-1:0] message;
    input [LANE_STATE_W-1:0] state;
    input [CODE_DEG_W-1:0] position;
    input sign;
    input [OFFSET_W-1:0] offset_value;
    reg [MAG_W-1:0] magnitude;
    reg [MAG_W-1:0] reduced;
    begin
      if (position == state[INDEX_LSB+:CODE_DEG_W]) begin
        magnitude = state[MIN2_LSB+:MAG_W];
      end else begin
        magnitude = state[MIN1_LSB+:MAG_W];
      end
      if (magnitude > {2'b00, offset_value}) begin
        reduced = magnitude - {2'b00, offset_value};
      end else begin
        reduced = {MAG_W{1'b0}};
      end
      if (state[PARITY_LSB] ^ sign) begin
        message = -$signed({{(DIFF_W - MAG_W) {1'b0}}, reduced});
      end else begin
        message = $signed({{(DIFF_W - MAG_W) {1'b0}}, reduced});
      end
    end
  endfunction

  reg [2*MAG_WORD_W-1:0] old_state_q;
  reg [MAG_WORD_W-1:0] run_state_q;
  reg [2*MAG_WORD_W-1:0] final_state_q;

  reg s4_valid_q;
  reg [CODE_DEG_W-1:0] s4_pos_q;
  reg s4_first_q;
  reg s4_last_q;
  reg s4_slot_q;
  reg [POSTS_W-1:0] s4_q_q;
  reg [LANES-1:0] s4_psign_q;
  reg [LANES-1:0] s4_qsign_q;

  reg [CODE_DEG_W-1:0] w1_pos_q;
  reg w1_slot_q;
  reg [POSTS_W-1:0] w2_post_q;
  reg [LANES-1:0] w2_flip_q;

  reg [POSTS_W-1:0] s3_q;
  reg [LANES-1:0] s3_psign;
  reg [LANES-1:0] s3_qsign;
  reg [MAG_WORD_W-1:0] s4_state;
  reg [POSTS_W-1:0] w1_post;
  reg [LANES-1:0] w1_flip;

  wire [QBUF_W-1:0] qbuf_rdata;
  wire [QBUF_ADDR_W-1:0] qbuf_waddr;
  wire [QBUF_ADDR_W-1:0] qbuf_raddr;
  wire [MAG_WORD_W-1:0] s3_old_state;
  wire [MAG_WORD_W-1:0] w1_final_state;

  integer lane;

  assign s3_old_state   = old_state_q[s3_slot*MAG_WORD_W+:MAG_WORD_W];
  assign w1_final_state = final_state_q[w1_slot_q*MAG_WORD_W+:MAG_WORD_W];

  // q = sat(p - r_old)
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      s3_psign[lane] = s3_post[lane*POST_W+POST_W-1];
      if (s3_fresh) begin
        s3_q[lane*POST_W+:POST_W] = s3_post[lane*POST_W+:POST_W];
      end else begin
        s3_q[lane*POST_W+:POST_W] = sat_post(
          $signed(
              {s3_post[lane*POST_W+POST_W-1], s3_post[lane*POST_W+:POST_W]}
          ) - message(
            s3_old_state[lane*LANE_STATE_W+:LANE_STATE_W], s3_pos, s3_sign[lane], offset)
        );
      end
      s3_qsign[lane] = s3_q[lane*POST_W+POST_W-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid;
    end
  end

  always @(posedge clk) begin
    s4_pos_q   <= s3_pos;
    s4_first_q <= s3_first;
    s4_last_q  <= s3_last;
    s4_slot_q  <= s3_slot;
    s4_q_q     <= s3_q;
    s4_psign_q <= s3_psign;
    s4_qsign_q <= s3_qsign;
  end

  assign q_sign = s4_qsign_q;

  // running minima
  always @(*) begin : min_update
    reg [LANE_STATE_W-1:0] base;
    reg [MAG_W-1:0] magnitude;
    reg [POST_W-1:0] value;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (s4_first_q) begin
        base = {1'b0, {CODE_DEG_W{1'b0}}, MAG_MAX[MAG_W-1:0], MAG_MAX[MAG_W-1:0]};
      end else begin
        base = run_state_q[lane*LANE_STATE_W+:LANE_STATE_W];
      end
      value = s4_q_q[lane*POST_W+:POST_W];
      if (value[POST_W-1]) begin
        value = -value;
      end
      if (value > MAG_MAX) begin
        magnitude = MAG_MAX[MAG_W-1:0];
      end else begin
        magnitude = value[MAG_W-1:0];
      end
      s4_state[lane*LANE_STATE_W+:LANE_STATE_W] = base;
      s4_state[lane*LANE_STATE_W+PARITY_LSB] = base[PARITY_LSB] ^ s4_qsign_q[lane];
      if (magnitude < base[MIN1_LSB+:MAG_W]) begin
        s4_state[lane*LANE_STATE_W+MIN2_LSB+:MAG_W] = base[MIN1_LSB+:MAG_W];
        s4_state[lane*LANE_STATE_W+MIN1_LSB+:MAG_W] = magnitude;
        s4_state[lane*LANE_STATE_W+INDEX_LSB+:CODE_DEG_W] = s4_pos_q;
      end else if (magnitude < base[MIN2_LSB+:MAG_W]) begin
        s4_state[lane*LANE_STATE_W+MIN2_LSB+:MAG_W] = magnitude;
      end
    end
  end

  always @(posedge clk) begin
    if (s4_valid_q) begin
      run_state_q <= s4_state;
      if (s4_last_q) begin
        final_state_q[s4_slot_q*MAG_WORD_W+:MAG_WORD_W] <= s4_state;
      end
    end
    if (mag_load) begin
      old_state_q[mag_load_slot*MAG_WORD_W+:MAG_WORD_W] <= mag_rdata;
    end
  end

  assign mag_wdata  = final_state_q[mag_write_slot*MAG_WORD_W+:MAG_WORD_W];

  // q buffer, one half per state slot
  assign qbuf_waddr = s4_slot_q ? QBUF_HALF + {1'b0, s4_pos_q} : {1'b0, s4_pos_q};
  assign qbuf_raddr = w0_slot ? QBUF_HALF + {1'b0, w0_pos} : {1'b0, w0_pos};

  mt_ram_1r1w #(
      .WIDTH(QBUF_W),
      .DEPTH(QBUF_DEPTH)
  ) u_qbuf (
      .clk(clk),
      .re(w0_valid),
      .raddr(qbuf_raddr),
      .rdata(qbuf_rdata),
      .we(s4_valid_q),
      .waddr(qbuf_waddr),
      .wdata({s4_psign_q, s4_q_q})
  );

  always @(posedge clk) begin
    w1_pos_q  <= w0_pos;
    w1_slot_q <= w0_slot;
  end

  // p_new = sat(q + r_new)
  always @(*) begin : write_update
    reg [POST_W-1:0] value;
    reg [POST_W-1:0] updated;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      value = qbuf_rdata[lane*POST_W+:POST_W];
      updated = sat_post(
        $signed(
            {value[POST_W-1], value}
        ) + message(
          w1_final_state[lane*LANE_STATE_W+:LANE_STATE_W], w1_pos_q, value[POST_W-1], offset)
      );
      w1_post[lane*POST_W+:POST_W] = updated;
      w1_flip[lane] = updated[POST_W-1] ^ qbuf_rdata[POSTS_W+lane];
    end
  end

  always @(posedge clk) begin
    w2_post_q <= w1_post;
    w2_flip_q <= w1_flip;
  end

  assign w2_post = w2_post_q;
  assign w2_flip = w2_flip_q;

endmodule

`default_nettype wire
