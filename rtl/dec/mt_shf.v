`default_nettype none

module mt_shf (
    clk,
    rst_n,
    post_re,
    post_raddr,
    post_load,
    post_waddr,
    seq_shift_valid,
    seq_shift_stop,
    seq_shift_data,
    cnu_post_valid,
    cnu_post_stop,
    cnu_post_data,
    shf_post_valid,
    shf_post_stop,
    shf_post_data,
    shf_hard_valid,
    shf_hard_stop,
    shf_hard_data,
    sign_re,
    sign_raddr,
    sign_waddr,
    cnu_qsign_valid,
    cnu_qsign_stop,
    cnu_qsign_data,
    shf_sign_valid,
    shf_sign_stop,
    shf_sign_data,
    mag_re,
    mag_addr,
    cnu_state_valid,
    cnu_state_stop,
    cnu_state_data,
    mag_rdata
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam POSTS_W = LANES * POST_W;
  localparam LLRS_W = LANES * LLR_W;
  localparam LANE_STATE_W = 2 * MAG_W + CODE_DEG_W + 1;
  localparam MAG_WORD_W = LANES * LANE_STATE_W;
  localparam MAG_ADDR_W = 4;

  // shift command: channel llrs of a load, shift, load flag
  localparam SHIFT_WORD_LSB = 0;
  localparam SHIFT_AMOUNT_LSB = LLRS_W;
  localparam SHIFT_LOAD_LSB = LLRS_W + CODE_SHIFT_W;
  localparam SHIFT_CMD_W = LLRS_W + CODE_SHIFT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire post_re;
  input wire [BLOCK_W-1:0] post_raddr;
  input wire post_load;
  input wire [BLOCK_W-1:0] post_waddr;
  input wire seq_shift_valid;
  output wire seq_shift_stop;
  input wire [SHIFT_CMD_W-1:0] seq_shift_data;
  input wire cnu_post_valid;
  output wire cnu_post_stop;
  input wire [POSTS_W-1:0] cnu_post_data;
  output wire shf_post_valid;
  input wire shf_post_stop;
  output wire [POSTS_W-1:0] shf_post_data;
  output wire shf_hard_valid;
  input wire shf_hard_stop;
  output wire [LANES-1:0] shf_hard_data;
  input wire sign_re;
  input wire [CODE_CIRC_W-1:0] sign_raddr;
  input wire [CODE_CIRC_W-1:0] sign_waddr;
  input wire cnu_qsign_valid;
  output wire cnu_qsign_stop;
  input wire [LANES-1:0] cnu_qsign_data;
  output wire shf_sign_valid;
  input wire shf_sign_stop;
  output wire [LANES-1:0] shf_sign_data;
  input wire mag_re;
  input wire [MAG_ADDR_W-1:0] mag_addr;
  input wire cnu_state_valid;
  output wire cnu_state_stop;
  input wire [MAG_WORD_W-1:0] cnu_state_data;
  output wire [MAG_WORD_W-1:0] mag_rdata;

  localparam COARSE_W = 4;
  localparam FINE_W = 4;
  localparam COARSE_BITS = 16 * POST_W;

  wire [POSTS_W-1:0] post_rdata;
  wire post_we;
  wire [POSTS_W-1:0] post_write_word;
  reg [POSTS_W-1:0] load_word;
  wire [POSTS_W-1:0] stage1_in;
  wire [CODE_SHIFT_W-1:0] stage1_shift;
  wire [POSTS_W-1:0] stage1_rotated;
  wire [POSTS_W-1:0] stage2_rotated;
  wire [LANES-1:0] sign_rdata;
  reg [LANES-1:0] hard;

  // The consumers never stop these channels, so the buffers never fill and
  // their input stops are not read.
  // verilator lint_off UNUSEDSIGNAL
  wire post_in_stop;
  wire hard_in_stop;
  wire sign_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  reg s3_valid_q;
  reg [POSTS_W-1:0] s3_post_q;
  reg [FINE_W-1:0] s3_fine_q;
  reg s2_sign_valid_q;
  reg s3_sign_valid_q;
  reg [LANES-1:0] s3_sign_q;

  integer lane;

  // every consumer of the decoder's internal channels takes a word each cycle
  assign seq_shift_stop = 1'b0;
  assign cnu_post_stop = 1'b0;
  assign cnu_qsign_stop = 1'b0;
  assign cnu_state_stop = 1'b0;

  // posterior memory, loads from the shifter output and layer updates from the check node array
  assign post_we = post_load || cnu_post_valid;
  assign post_write_word = post_load ? shf_post_data : cnu_post_data;

  mt_ram_1r1w #(
      .WIDTH(POSTS_W),
      .DEPTH(BLOCKS)
  ) u_post (
      .clk(clk),
      .re(post_re),
      .raddr(post_raddr),
      .rdata(post_rdata),
      .we(post_we),
      .waddr(post_waddr),
      .wdata(post_write_word)
  );

  // channel llrs of a load, sign-extended
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      load_word[lane*POST_W+:POST_W] = {
        {(POST_W - LLR_W) {seq_shift_data[SHIFT_WORD_LSB+lane*LLR_W+LLR_W-1]}},
        seq_shift_data[SHIFT_WORD_LSB+lane*LLR_W+:LLR_W]
      };
    end
  end

  // coarse rotation by multiples of 16 lanes
  assign stage1_in = seq_shift_data[SHIFT_LOAD_LSB] ? load_word : post_rdata;
  assign stage1_shift = seq_shift_data[SHIFT_AMOUNT_LSB+:CODE_SHIFT_W];
  assign stage1_rotated = (stage1_in >> (stage1_shift[CODE_SHIFT_W-1-:COARSE_W] * COARSE_BITS)) |
      (stage1_in << (POSTS_W - stage1_shift[CODE_SHIFT_W-1-:COARSE_W] * COARSE_BITS));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= seq_shift_valid;
    end
  end

  always @(posedge clk) begin
    s3_post_q <= stage1_rotated;
    s3_fine_q <= stage1_shift[FINE_W-1:0];
  end

  // fine rotation by 0 to 15 lanes
  assign stage2_rotated = (s3_post_q >> (s3_fine_q * POST_W)) |
      (s3_post_q << (POSTS_W - s3_fine_q * POST_W));

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      hard[lane] = stage2_rotated[lane*POST_W+POST_W-1];
    end
  end

  mt_eb #(
      .WIDTH(POSTS_W)
  ) u_post_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s3_valid_q),
      .in_stop(post_in_stop),
      .in_data(stage2_rotated),
      .out_valid(shf_post_valid),
      .out_stop(shf_post_stop),
      .out_data(shf_post_data)
  );

  mt_eb #(
      .WIDTH(LANES)
  ) u_hard_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s3_valid_q),
      .in_stop(hard_in_stop),
      .in_data(hard),
      .out_valid(shf_hard_valid),
      .out_stop(shf_hard_stop),
      .out_data(shf_hard_data)
  );

  // check sign store by circulant
  mt_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(CODE_CIRCS_MAX)
  ) u_sign (
      .clk(clk),
      .re(sign_re),
      .raddr(sign_raddr),
      .rdata(sign_rdata),
      .we(cnu_qsign_valid),
      .waddr(sign_waddr),
      .wdata(cnu_qsign_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_sign_valid_q <= 1'b0;
      s3_sign_valid_q <= 1'b0;
    end else begin
      s2_sign_valid_q <= sign_re;
      s3_sign_valid_q <= s2_sign_valid_q;
    end
  end

  always @(posedge clk) begin
    s3_sign_q <= sign_rdata;
  end

  mt_eb #(
      .WIDTH(LANES)
  ) u_sign_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s3_sign_valid_q),
      .in_stop(sign_in_stop),
      .in_data(s3_sign_q),
      .out_valid(shf_sign_valid),
      .out_stop(shf_sign_stop),
      .out_data(shf_sign_data)
  );

  // check magnitude store by layer position, written when the finalized state arrives
  mt_ram_sp #(
      .WIDTH(MAG_WORD_W),
      .DEPTH(CODE_ROWS_MAX)
  ) u_mag (
      .clk(clk),
      .ce(mag_re || cnu_state_valid),
      .we(cnu_state_valid),
      .addr(mag_addr),
      .wdata(cnu_state_data),
      .rdata(mag_rdata)
  );

endmodule

`default_nettype wire
