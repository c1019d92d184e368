`default_nettype none

module mt_dec (
    clk,
    rst_n,
    sch_cgo_valid,
    sch_cgo_stop,
    sch_cgo_data,
    dec_cdone_valid,
    dec_cdone_stop,
    dec_cdone_data,
    sch_kill_dec_valid,
    sch_kill_dec_stop,
    sch_kill_dec_data,
    dec_lrd_req_valid,
    dec_lrd_req_stop,
    dec_lrd_req_data,
    sbf_clrd_rsp_valid,
    sbf_clrd_rsp_stop,
    sbf_clrd_rsp_data,
    dec_lwr_valid,
    dec_lwr_stop,
    dec_lwr_data,
    dec_hwr_valid,
    dec_hwr_stop,
    dec_hwr_data
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam POSTS_W = LANES * POST_W;
  localparam LANE_STATE_W = 2 * MAG_W + CODE_DEG_W + 1;
  localparam MAG_WORD_W = LANES * LANE_STATE_W;
  localparam MAG_ADDR_W = 4;

  input wire clk;
  input wire rst_n;
  input wire sch_cgo_valid;
  output wire sch_cgo_stop;
  input wire [CGO_W-1:0] sch_cgo_data;
  output wire dec_cdone_valid;
  input wire dec_cdone_stop;
  output wire [CDONE_W-1:0] dec_cdone_data;
  input wire sch_kill_dec_valid;
  output wire sch_kill_dec_stop;
  input wire [KILL_W-1:0] sch_kill_dec_data;
  output wire dec_lrd_req_valid;
  input wire dec_lrd_req_stop;
  output wire [BA_REQ_W-1:0] dec_lrd_req_data;
  input wire sbf_clrd_rsp_valid;
  output wire sbf_clrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  output wire dec_lwr_valid;
  input wire dec_lwr_stop;
  output wire [BA_LLR_WR_W-1:0] dec_lwr_data;
  output wire dec_hwr_valid;
  input wire dec_hwr_stop;
  output wire [HD_WR_W-1:0] dec_hwr_data;

  wire post_re;
  wire [BLOCK_W-1:0] post_raddr;
  wire post_we;
  wire post_wsel_load;
  wire [BLOCK_W-1:0] post_waddr;
  wire s1_load;
  wire [POSTS_W-1:0] load_data;
  wire [CODE_SHIFT_W-1:0] s1_shift;
  wire [POSTS_W-1:0] s3_post;
  wire sign_re;
  wire [CODE_CIRC_W-1:0] sign_raddr;
  wire sign_we;
  wire [CODE_CIRC_W-1:0] sign_waddr;
  wire mag_ce;
  wire mag_we;
  wire [MAG_ADDR_W-1:0] mag_addr;
  wire [OFFSET_W-1:0] offset;
  wire cnu_s3_valid;
  wire [CODE_DEG_W-1:0] s3_pos;
  wire s3_first;
  wire s3_last;
  wire s3_slot;
  wire s3_fresh;
  wire mag_load;
  wire mag_load_slot;
  wire mag_write_slot;
  wire w0_valid;
  wire [CODE_DEG_W-1:0] w0_pos;
  wire w0_slot;
  wire synd_start;
  wire synd_s3_valid;
  wire s3_sweep;
  wire s3_parity_set;
  wire synd_w2_valid;
  wire w2_parity_set;
  wire clear_valid;
  wire clear_parity_set;
  wire [1:0] unsat_any;
  wire [1:0] changed_any;
  wire [UNSAT_W-1:0] sweep_count;
  wire sweep_busy;
  wire crc_valid;
  wire [BLOCK_W-1:0] crc_block;
  wire [LANES-1:0] crc_hd;
  wire crc_done;
  wire crc_ok;

  wire [LANES-1:0] q_sign;
  wire [LANES-1:0] s3_sign;
  wire [MAG_WORD_W-1:0] mag_wdata;
  wire [MAG_WORD_W-1:0] mag_rdata;
  wire [POSTS_W-1:0] w2_post;
  wire [LANES-1:0] w2_flip;

  // control, scoreboard and channels
  mt_lseq u_lseq (
      .clk(clk),
      .rst_n(rst_n),
      .sch_cgo_valid(sch_cgo_valid),
      .sch_cgo_stop(sch_cgo_stop),
      .sch_cgo_data(sch_cgo_data),
      .dec_cdone_valid(dec_cdone_valid),
      .dec_cdone_stop(dec_cdone_stop),
      .dec_cdone_data(dec_cdone_data),
      .sch_kill_dec_valid(sch_kill_dec_valid),
      .sch_kill_dec_stop(sch_kill_dec_stop),
      .sch_kill_dec_data(sch_kill_dec_data),
      .dec_lrd_req_valid(dec_lrd_req_valid),
      .dec_lrd_req_stop(dec_lrd_req_stop),
      .dec_lrd_req_data(dec_lrd_req_data),
      .sbf_clrd_rsp_valid(sbf_clrd_rsp_valid),
      .sbf_clrd_rsp_stop(sbf_clrd_rsp_stop),
      .sbf_clrd_rsp_data(sbf_clrd_rsp_data),
      .dec_lwr_valid(dec_lwr_valid),
      .dec_lwr_stop(dec_lwr_stop),
      .dec_lwr_data(dec_lwr_data),
      .dec_hwr_valid(dec_hwr_valid),
      .dec_hwr_stop(dec_hwr_stop),
      .dec_hwr_data(dec_hwr_data),
      .post_re(post_re),
      .post_raddr(post_raddr),
      .post_we(post_we),
      .post_wsel_load(post_wsel_load),
      .post_waddr(post_waddr),
      .s1_load(s1_load),
      .load_data(load_data),
      .s1_shift(s1_shift),
      .s3_post(s3_post),
      .sign_re(sign_re),
      .sign_raddr(sign_raddr),
      .sign_we(sign_we),
      .sign_waddr(sign_waddr),
      .mag_ce(mag_ce),
      .mag_we(mag_we),
      .mag_addr(mag_addr),
      .offset(offset),
      .cnu_s3_valid(cnu_s3_valid),
      .s3_pos(s3_pos),
      .s3_first(s3_first),
      .s3_last(s3_last),
      .s3_slot(s3_slot),
      .s3_fresh(s3_fresh),
      .mag_load(mag_load),
      .mag_load_slot(mag_load_slot),
      .mag_write_slot(mag_write_slot),
      .w0_valid(w0_valid),
      .w0_pos(w0_pos),
      .w0_slot(w0_slot),
      .synd_start(synd_start),
      .synd_s3_valid(synd_s3_valid),
      .s3_sweep(s3_sweep),
      .s3_parity_set(s3_parity_set),
      .synd_w2_valid(synd_w2_valid),
      .w2_parity_set(w2_parity_set),
      .clear_valid(clear_valid),
      .clear_parity_set(clear_parity_set),
      .unsat_any(unsat_any),
      .changed_any(changed_any),
      .sweep_count(sweep_count),
      .sweep_busy(sweep_busy),
      .crc_valid(crc_valid),
      .crc_block(crc_block),
      .crc_hd(crc_hd),
      .crc_done(crc_done),
      .crc_ok(crc_ok)
  );

  // posterior and check memories, shifter
  mt_shf u_shf (
      .clk(clk),
      .post_re(post_re),
      .post_raddr(post_raddr),
      .post_we(post_we),
      .post_wsel_load(post_wsel_load),
      .post_waddr(post_waddr),
      .post_wdata(w2_post),
      .s1_load(s1_load),
      .load_data(load_data),
      .s1_shift(s1_shift),
      .s3_post(s3_post),
      .sign_re(sign_re),
      .sign_raddr(sign_raddr),
      .sign_we(sign_we),
      .sign_waddr(sign_waddr),
      .sign_wdata(q_sign),
      .s3_sign(s3_sign),
      .mag_ce(mag_ce),
      .mag_we(mag_we),
      .mag_addr(mag_addr),
      .mag_wdata(mag_wdata),
      .mag_rdata(mag_rdata)
  );

  // check node array
  mt_cnu u_cnu (
      .clk(clk),
      .rst_n(rst_n),
      .offset(offset),
      .s3_valid(cnu_s3_valid),
      .s3_pos(s3_pos),
      .s3_first(s3_first),
      .s3_last(s3_last),
      .s3_slot(s3_slot),
      .s3_fresh(s3_fresh),
      .s3_post(s3_post),
      .s3_sign(s3_sign),
      .q_sign(q_sign),
      .mag_load(mag_load),
      .mag_load_slot(mag_load_slot),
      .mag_rdata(mag_rdata),
      .mag_write_slot(mag_write_slot),
      .mag_wdata(mag_wdata),
      .w0_valid(w0_valid),
      .w0_pos(w0_pos),
      .w0_slot(w0_slot),
      .w2_post(w2_post),
      .w2_flip(w2_flip)
  );

  // parity, convergence and crc
  mt_synd u_synd (
      .clk(clk),
      .rst_n(rst_n),
      .start(synd_start),
      .s3_valid(synd_s3_valid),
      .s3_first(s3_first),
      .s3_last(s3_last),
      .s3_sweep(s3_sweep),
      .s3_parity_set(s3_parity_set),
      .s3_post(s3_post),
      .w2_valid(synd_w2_valid),
      .w2_parity_set(w2_parity_set),
      .w2_flip(w2_flip),
      .clear_valid(clear_valid),
      .clear_parity_set(clear_parity_set),
      .unsat_any(unsat_any),
      .changed_any(changed_any),
      .sweep_count(sweep_count),
      .sweep_busy(sweep_busy),
      .crc_valid(crc_valid),
      .crc_block(crc_block),
      .crc_hd(crc_hd),
      .crc_done(crc_done),
      .crc_ok(crc_ok)
  );

endmodule

`default_nettype wire
