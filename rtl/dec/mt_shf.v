`default_nettype none

module mt_shf (
    clk,
    post_re,
    post_raddr,
    post_we,
    post_wsel_load,
    post_waddr,
    post_wdata,
    s1_load,
    load_data,
    s1_shift,
    s3_post,
    sign_re,
    sign_raddr,
    sign_we,
    sign_waddr,
    sign_wdata,
    s3_sign,
    mag_ce,
    mag_we,
    mag_addr,
    mag_wdata,
    mag_rdata
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam POSTS_W = LANES * POST_W;
  localparam LANE_STATE_W = 2 * MAG_W + CODE_DEG_W + 1;
  localparam MAG_WORD_W = LANES * LANE_STATE_W;
  localparam MAG_ADDR_W = 4;

  input wire clk;
  input wire post_re;
  input wire [BLOCK_W-1:0] post_raddr;
  input wire post_we;
  input wire post_wsel_load;
  input wire [BLOCK_W-1:0] post_waddr;
  input wire [POSTS_W-1:0] post_wdata;
  input wire s1_load;
  input wire [POSTS_W-1:0] load_data;
  input wire [CODE_SHIFT_W-1:0] s1_shift;
  output wire [POSTS_W-1:0] s3_post;
  input wire sign_re;
  input wire [CODE_CIRC_W-1:0] sign_raddr;
  input wire sign_we;
  input wire [CODE_CIRC_W-1:0] sign_waddr;
  input wire [LANES-1:0] sign_wdata;
  output wire [LANES-1:0] s3_sign;
  input wire mag_ce;
  input wire mag_we;
  input wire [MAG_ADDR_W-1:0] mag_addr;
  input wire [MAG_WORD_W-1:0] mag_wdata;
  output wire [MAG_WORD_W-1:0] mag_rdata;

  localparam COARSE_W = 4;
  localparam FINE_W = 4;
  localparam COARSE_BITS = 16 * POST_W;

  wire [POSTS_W-1:0] post_rdata;
  wire [POSTS_W-1:0] post_write_word;
  wire [POSTS_W-1:0] stage1_in;
  wire [POSTS_W-1:0] stage1_rotated;
  wire [POSTS_W-1:0] stage2_rotated;
  wire [  LANES-1:0] sign_rdata;

  reg  [POSTS_W-1:0] s2_post_q;
  reg  [ FINE_W-1:0] s2_fine_q;
  reg  [POSTS_W-1:0] s3_post_q;
  reg  [  LANES-1:0] s2_sign_q;
  reg  [  LANES-1:0] s3_sign_q;

  // posterior memory
  assign post_write_word = post_wsel_load ? s3_post_q : post_wdata;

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

  // coarse rotation by multiples of 16 lanes
  assign stage1_in = s1_load ? load_data : post_rdata;
  assign stage1_rotated = (stage1_in >> (s1_shift[CODE_SHIFT_W-1-:COARSE_W] * COARSE_BITS)) |
      (stage1_in << (POSTS_W - s1_shift[CODE_SHIFT_W-1-:COARSE_W] * COARSE_BITS));

  always @(posedge clk) begin
    s2_post_q <= stage1_rotated;
    s2_fine_q <= s1_shift[FINE_W-1:0];
  end

  // fine rotation by 0 to 15 lanes
  assign stage2_rotated = (s2_post_q >> (s2_fine_q * POST_W)) |
      (s2_post_q << (POSTS_W - s2_fine_q * POST_W));

  always @(posedge clk) begin
    s3_post_q <= stage2_rotated;
  end

  assign s3_post = s3_post_q;

  // check sign store
  mt_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(CODE_CIRCS)
  ) u_sign (
      .clk(clk),
      .re(sign_re),
      .raddr(sign_raddr),
      .rdata(sign_rdata),
      .we(sign_we),
      .waddr(sign_waddr),
      .wdata(sign_wdata)
  );

  always @(posedge clk) begin
    s2_sign_q <= sign_rdata;
    s3_sign_q <= s2_sign_q;
  end

  assign s3_sign = s3_sign_q;

  // check magnitude store
  mt_ram_sp #(
      .WIDTH(MAG_WORD_W),
      .DEPTH(CODE_ROWS)
  ) u_mag (
      .clk(clk),
      .ce(mag_ce),
      .we(mag_we),
      .addr(mag_addr),
      .wdata(mag_wdata),
      .rdata(mag_rdata)
  );

endmodule

`default_nettype wire
