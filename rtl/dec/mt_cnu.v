`default_nettype none

module mt_cnu (
    clk,
    rst_n,
    offset,
    seq_check_valid,
    seq_check_stop,
    seq_check_data,
    shf_post_valid,
    shf_post_stop,
    shf_post_data,
    shf_sign_valid,
    shf_sign_stop,
    shf_sign_data,
    cnu_qsign_valid,
    cnu_qsign_stop,
    cnu_qsign_data,
    seq_load_valid,
    seq_load_stop,
    seq_load_data,
    mag_rdata,
    cnu_state_valid,
    cnu_state_stop,
    cnu_state_data,
    seq_write_valid,
    seq_write_stop,
    seq_write_data,
    cnu_post_valid,
    cnu_post_stop,
    cnu_post_data,
    cnu_flip_valid,
    cnu_flip_stop,
    cnu_flip_data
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
  localparam QBUF_DEPTH = 2 * CODE_MAX_DEG_ALL;
  localparam QBUF_ADDR_W = 7;
  localparam DIFF_W = POST_W + 1;
  localparam [QBUF_ADDR_W-1:0] QBUF_HALF = CODE_MAX_DEG_ALL[QBUF_ADDR_W-1:0];

  // read tags: position, first, last, state slot, first iteration
  localparam CHECK_POS_LSB = 0;
  localparam CHECK_FIRST_LSB = CODE_DEG_W;
  localparam CHECK_LAST_LSB = CODE_DEG_W + 1;
  localparam CHECK_SLOT_LSB = CODE_DEG_W + 2;
  localparam CHECK_FRESH_LSB = CODE_DEG_W + 3;
  localparam CHECK_W = CODE_DEG_W + 4;

  // write command: position, state slot
  localparam WRITE_POS_LSB = 0;
  localparam WRITE_SLOT_LSB = CODE_DEG_W;
  localparam WRITE_W = CODE_DEG_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [OFFSET_W-1:0] offset;
  input wire seq_check_valid;
  output wire seq_check_stop;
  input wire [CHECK_W-1:0] seq_check_data;
  input wire shf_post_valid;
  output wire shf_post_stop;
  input wire [POSTS_W-1:0] shf_post_data;
  input wire shf_sign_valid;
  output wire shf_sign_stop;
  input wire [LANES-1:0] shf_sign_data;
  output wire cnu_qsign_valid;
  input wire cnu_qsign_stop;
  output wire [LANES-1:0] cnu_qsign_data;
  input wire seq_load_valid;
  output wire seq_load_stop;
  input wire seq_load_data;
  input wire [MAG_WORD_W-1:0] mag_rdata;
  output wire cnu_state_valid;
  input wire cnu_state_stop;
  output wire [MAG_WORD_W-1:0] cnu_state_data;
  input wire seq_write_valid;
  output wire seq_write_stop;
  input wire [WRITE_W-1:0] seq_write_data;
  output wire cnu_post_valid;
  input wire cnu_post_stop;
  output wire [POSTS_W-1:0] cnu_post_data;
  output wire cnu_flip_valid;
  input wire cnu_flip_stop;
  output wire [LANES-1:0] cnu_flip_data;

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

  reg s5_valid_q;
  reg [CODE_DEG_W-1:0] s5_pos_q;
  reg s5_first_q;
  reg s5_last_q;
  reg s5_slot_q;
  reg [POSTS_W-1:0] s5_q_q;
  reg [LANES-1:0] s5_psign_q;

  reg w2_valid_q;
  reg [CODE_DEG_W-1:0] w2_pos_q;
  reg w2_slot_q;

  reg [POSTS_W-1:0] s4_q;
  reg [LANES-1:0] s4_psign;
  reg [LANES-1:0] s4_qsign;
  reg [MAG_WORD_W-1:0] s5_state;
  reg [POSTS_W-1:0] w2_post;
  reg [LANES-1:0] w2_flip;

  wire s4_valid;
  wire [CODE_DEG_W-1:0] s4_pos;
  wire s4_slot;
  wire [LANES-1:0] s5_qsign;
  wire [QBUF_W-1:0] qbuf_rdata;
  wire [QBUF_ADDR_W-1:0] qbuf_waddr;
  wire [QBUF_ADDR_W-1:0] qbuf_raddr;
  wire [MAG_WORD_W-1:0] s4_old_state;
  wire [MAG_WORD_W-1:0] w2_final_state;

  // The consumers never stop these channels, so the buffers never fill and
  // their input stops are not read.
  // verilator lint_off UNUSEDSIGNAL
  wire qsign_in_stop;
  wire state_in_stop;
  wire post_in_stop;
  wire flip_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  integer lane;

  // every consumer of the decoder's internal channels takes a word each cycle
  assign seq_check_stop = 1'b0;
  assign shf_post_stop = 1'b0;
  assign shf_sign_stop = 1'b0;
  assign seq_load_stop = 1'b0;
  assign seq_write_stop = 1'b0;

  // a layer read joins its tags, its posterior and its check signs
  assign s4_valid = seq_check_valid && shf_post_valid && shf_sign_valid;
  assign s4_pos = seq_check_data[CHECK_POS_LSB+:CODE_DEG_W];
  assign s4_slot = seq_check_data[CHECK_SLOT_LSB];
  assign s4_old_state = old_state_q[s4_slot*MAG_WORD_W+:MAG_WORD_W];
  assign w2_final_state = final_state_q[w2_slot_q*MAG_WORD_W+:MAG_WORD_W];

  // q = sat(p - r_old)
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      s4_psign[lane] = shf_post_data[lane*POST_W+POST_W-1];
      if (seq_check_data[CHECK_FRESH_LSB]) begin
        s4_q[lane*POST_W+:POST_W] = shf_post_data[lane*POST_W+:POST_W];
      end else begin
        s4_q[lane*POST_W+:POST_W] = sat_post(
          $signed(
              {shf_post_data[lane*POST_W+POST_W-1], shf_post_data[lane*POST_W+:POST_W]}
          ) - message(
            s4_old_state[lane*LANE_STATE_W+:LANE_STATE_W], s4_pos, shf_sign_data[lane], offset)
        );
      end
      s4_qsign[lane] = s4_q[lane*POST_W+POST_W-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid;
    end
  end

  always @(posedge clk) begin
    s5_pos_q   <= s4_pos;
    s5_first_q <= seq_check_data[CHECK_FIRST_LSB];
    s5_last_q  <= seq_check_data[CHECK_LAST_LSB];
    s5_slot_q  <= s4_slot;
    s5_q_q     <= s4_q;
    s5_psign_q <= s4_psign;
  end

  // the q signs go to the check sign store, and the register is also the running parity input
  mt_eb #(
      .WIDTH(LANES)
  ) u_qsign_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s4_valid),
      .in_stop(qsign_in_stop),
      .in_data(s4_qsign),
      .out_valid(cnu_qsign_valid),
      .out_stop(cnu_qsign_stop),
      .out_data(cnu_qsign_data)
  );

  assign s5_qsign = cnu_qsign_data;

  // running minima
  always @(*) begin : min_update
    reg [LANE_STATE_W-1:0] base;
    reg [MAG_W-1:0] magnitude;
    reg [POST_W-1:0] value;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (s5_first_q) begin
        base = {1'b0, {CODE_DEG_W{1'b0}}, MAG_MAX[MAG_W-1:0], MAG_MAX[MAG_W-1:0]};
      end else begin
        base = run_state_q[lane*LANE_STATE_W+:LANE_STATE_W];
      end
      value = s5_q_q[lane*POST_W+:POST_W];
      if (value[POST_W-1]) begin
        value = -value;
      end
      if (value > MAG_MAX) begin
        magnitude = MAG_MAX[MAG_W-1:0];
      end else begin
        magnitude = value[MAG_W-1:0];
      end
      s5_state[lane*LANE_STATE_W+:LANE_STATE_W] = base;
      s5_state[lane*LANE_STATE_W+PARITY_LSB] = base[PARITY_LSB] ^ s5_qsign[lane];
      if (magnitude < base[MIN1_LSB+:MAG_W]) begin
        s5_state[lane*LANE_STATE_W+MIN2_LSB+:MAG_W] = base[MIN1_LSB+:MAG_W];
        s5_state[lane*LANE_STATE_W+MIN1_LSB+:MAG_W] = magnitude;
        s5_state[lane*LANE_STATE_W+INDEX_LSB+:CODE_DEG_W] = s5_pos_q;
      end else if (magnitude < base[MIN2_LSB+:MAG_W]) begin
        s5_state[lane*LANE_STATE_W+MIN2_LSB+:MAG_W] = magnitude;
      end
    end
  end

  always @(posedge clk) begin
    if (s5_valid_q) begin
      run_state_q <= s5_state;
      if (s5_last_q) begin
        final_state_q[s5_slot_q*MAG_WORD_W+:MAG_WORD_W] <= s5_state;
      end
    end
    if (seq_load_valid) begin
      old_state_q[seq_load_data*MAG_WORD_W+:MAG_WORD_W] <= mag_rdata;
    end
  end

  // finalized state to the check magnitude store
  mt_eb #(
      .WIDTH(MAG_WORD_W)
  ) u_state_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s5_valid_q && s5_last_q),
      .in_stop(state_in_stop),
      .in_data(s5_state),
      .out_valid(cnu_state_valid),
      .out_stop(cnu_state_stop),
      .out_data(cnu_state_data)
  );

  // q buffer, one half per state slot
  assign qbuf_waddr = s5_slot_q ? QBUF_HALF + {1'b0, s5_pos_q} : {1'b0, s5_pos_q};
  assign qbuf_raddr = seq_write_data[WRITE_SLOT_LSB] ?
      QBUF_HALF + {1'b0, seq_write_data[WRITE_POS_LSB+:CODE_DEG_W]} :
      {1'b0, seq_write_data[WRITE_POS_LSB+:CODE_DEG_W]};

  mt_ram_1r1w #(
      .WIDTH(QBUF_W),
      .DEPTH(QBUF_DEPTH)
  ) u_qbuf (
      .clk(clk),
      .re(seq_write_valid),
      .raddr(qbuf_raddr),
      .rdata(qbuf_rdata),
      .we(s5_valid_q),
      .waddr(qbuf_waddr),
      .wdata({s5_psign_q, s5_q_q})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_valid_q <= 1'b0;
    end else begin
      w2_valid_q <= seq_write_valid;
    end
  end

  always @(posedge clk) begin
    w2_pos_q  <= seq_write_data[WRITE_POS_LSB+:CODE_DEG_W];
    w2_slot_q <= seq_write_data[WRITE_SLOT_LSB];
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
          w2_final_state[lane*LANE_STATE_W+:LANE_STATE_W], w2_pos_q, value[POST_W-1], offset)
      );
      w2_post[lane*POST_W+:POST_W] = updated;
      w2_flip[lane] = updated[POST_W-1] ^ qbuf_rdata[POSTS_W+lane];
    end
  end

  // updated posterior to the shifter, flipped hard decisions to the syndrome
  mt_eb #(
      .WIDTH(POSTS_W)
  ) u_post_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w2_valid_q),
      .in_stop(post_in_stop),
      .in_data(w2_post),
      .out_valid(cnu_post_valid),
      .out_stop(cnu_post_stop),
      .out_data(cnu_post_data)
  );

  mt_eb #(
      .WIDTH(LANES)
  ) u_flip_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w2_valid_q),
      .in_stop(flip_in_stop),
      .in_data(w2_flip),
      .out_valid(cnu_flip_valid),
      .out_stop(cnu_flip_stop),
      .out_data(cnu_flip_data)
  );

endmodule

`default_nettype wire
