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
  localparam LLRS_W = LANES * LLR_W;
  localparam SHIFT_CMD_W = LLRS_W + CODE_SHIFT_W + 1;
  localparam CHECK_W = CODE_DEG_W + 4;
  localparam WRITE_W = CODE_DEG_W + 1;
  localparam SYND_W = 6;
  localparam WTAG_W = 2;
  localparam CRC_IN_W = LANES + 1;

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

  // memory ports and configuration
  wire post_re;
  wire [BLOCK_W-1:0] post_raddr;
  wire post_load;
  wire [BLOCK_W-1:0] post_waddr;
  wire sign_re;
  wire [CODE_CIRC_W-1:0] sign_raddr;
  wire [CODE_CIRC_W-1:0] sign_waddr;
  wire mag_re;
  wire [MAG_ADDR_W-1:0] mag_addr;
  wire [MAG_WORD_W-1:0] mag_rdata;
  wire [OFFSET_W-1:0] offset;

  // channels between the units
  wire seq_shift_valid;
  wire seq_shift_stop;
  wire [SHIFT_CMD_W-1:0] seq_shift_data;
  wire shf_post_valid;
  wire shf_post_stop;
  wire shf_post_stop_cnu;
  wire shf_post_stop_lseq;
  wire [POSTS_W-1:0] shf_post_data;
  wire shf_hard_valid;
  wire shf_hard_stop;
  wire [LANES-1:0] shf_hard_data;
  wire shf_sign_valid;
  wire shf_sign_stop;
  wire [LANES-1:0] shf_sign_data;
  wire seq_check_valid;
  wire seq_check_stop;
  wire [CHECK_W-1:0] seq_check_data;
  wire seq_load_valid;
  wire seq_load_stop;
  wire seq_load_data;
  wire seq_write_valid;
  wire seq_write_stop;
  wire [WRITE_W-1:0] seq_write_data;
  wire cnu_qsign_valid;
  wire cnu_qsign_stop;
  wire [LANES-1:0] cnu_qsign_data;
  wire cnu_state_valid;
  wire cnu_state_stop;
  wire [MAG_WORD_W-1:0] cnu_state_data;
  wire cnu_post_valid;
  wire cnu_post_stop;
  wire [POSTS_W-1:0] cnu_post_data;
  wire cnu_flip_valid;
  wire cnu_flip_stop;
  wire [LANES-1:0] cnu_flip_data;
  wire seq_synd_valid;
  wire seq_synd_stop;
  wire [SYND_W-1:0] seq_synd_data;
  wire seq_wtag_valid;
  wire seq_wtag_stop;
  wire [WTAG_W-1:0] seq_wtag_data;
  wire seq_crc_valid;
  wire seq_crc_stop;
  wire [CRC_IN_W-1:0] seq_crc_data;
  wire syn_verdict_valid;
  wire syn_verdict_stop;
  wire syn_verdict_data;
  wire syn_sweep_valid;
  wire syn_sweep_stop;
  wire [UNSAT_W-1:0] syn_sweep_data;
  wire syn_crc_valid;
  wire syn_crc_stop;
  wire syn_crc_data;

  // the posterior goes to the check node array and the unload alike
  assign shf_post_stop = shf_post_stop_cnu || shf_post_stop_lseq;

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
      .sign_re(sign_re),
      .sign_raddr(sign_raddr),
      .seq_shift_valid(seq_shift_valid),
      .seq_shift_stop(seq_shift_stop),
      .seq_shift_data(seq_shift_data),
      .shf_post_valid(shf_post_valid),
      .shf_post_stop(shf_post_stop_lseq),
      .shf_post_data(shf_post_data),
      .post_load(post_load),
      .post_waddr(post_waddr),
      .sign_waddr(sign_waddr),
      .mag_re(mag_re),
      .mag_addr(mag_addr),
      .offset(offset),
      .seq_check_valid(seq_check_valid),
      .seq_check_stop(seq_check_stop),
      .seq_check_data(seq_check_data),
      .seq_load_valid(seq_load_valid),
      .seq_load_stop(seq_load_stop),
      .seq_load_data(seq_load_data),
      .seq_write_valid(seq_write_valid),
      .seq_write_stop(seq_write_stop),
      .seq_write_data(seq_write_data),
      .seq_synd_valid(seq_synd_valid),
      .seq_synd_stop(seq_synd_stop),
      .seq_synd_data(seq_synd_data),
      .seq_wtag_valid(seq_wtag_valid),
      .seq_wtag_stop(seq_wtag_stop),
      .seq_wtag_data(seq_wtag_data),
      .syn_verdict_valid(syn_verdict_valid),
      .syn_verdict_stop(syn_verdict_stop),
      .syn_verdict_data(syn_verdict_data),
      .syn_sweep_valid(syn_sweep_valid),
      .syn_sweep_stop(syn_sweep_stop),
      .syn_sweep_data(syn_sweep_data),
      .seq_crc_valid(seq_crc_valid),
      .seq_crc_stop(seq_crc_stop),
      .seq_crc_data(seq_crc_data),
      .syn_crc_valid(syn_crc_valid),
      .syn_crc_stop(syn_crc_stop),
      .syn_crc_data(syn_crc_data)
  );

  // posterior and check memories, shifter
  mt_shf u_shf (
      .clk(clk),
      .rst_n(rst_n),
      .post_re(post_re),
      .post_raddr(post_raddr),
      .post_load(post_load),
      .post_waddr(post_waddr),
      .seq_shift_valid(seq_shift_valid),
      .seq_shift_stop(seq_shift_stop),
      .seq_shift_data(seq_shift_data),
      .cnu_post_valid(cnu_post_valid),
      .cnu_post_stop(cnu_post_stop),
      .cnu_post_data(cnu_post_data),
      .shf_post_valid(shf_post_valid),
      .shf_post_stop(shf_post_stop),
      .shf_post_data(shf_post_data),
      .shf_hard_valid(shf_hard_valid),
      .shf_hard_stop(shf_hard_stop),
      .shf_hard_data(shf_hard_data),
      .sign_re(sign_re),
      .sign_raddr(sign_raddr),
      .sign_waddr(sign_waddr),
      .cnu_qsign_valid(cnu_qsign_valid),
      .cnu_qsign_stop(cnu_qsign_stop),
      .cnu_qsign_data(cnu_qsign_data),
      .shf_sign_valid(shf_sign_valid),
      .shf_sign_stop(shf_sign_stop),
      .shf_sign_data(shf_sign_data),
      .mag_re(mag_re),
      .mag_addr(mag_addr),
      .cnu_state_valid(cnu_state_valid),
      .cnu_state_stop(cnu_state_stop),
      .cnu_state_data(cnu_state_data),
      .mag_rdata(mag_rdata)
  );

  // check node array
  mt_cnu u_cnu (
      .clk(clk),
      .rst_n(rst_n),
      .offset(offset),
      .seq_check_valid(seq_check_valid),
      .seq_check_stop(seq_check_stop),
      .seq_check_data(seq_check_data),
      .shf_post_valid(shf_post_valid),
      .shf_post_stop(shf_post_stop_cnu),
      .shf_post_data(shf_post_data),
      .shf_sign_valid(shf_sign_valid),
      .shf_sign_stop(shf_sign_stop),
      .shf_sign_data(shf_sign_data),
      .cnu_qsign_valid(cnu_qsign_valid),
      .cnu_qsign_stop(cnu_qsign_stop),
      .cnu_qsign_data(cnu_qsign_data),
      .seq_load_valid(seq_load_valid),
      .seq_load_stop(seq_load_stop),
      .seq_load_data(seq_load_data),
      .mag_rdata(mag_rdata),
      .cnu_state_valid(cnu_state_valid),
      .cnu_state_stop(cnu_state_stop),
      .cnu_state_data(cnu_state_data),
      .seq_write_valid(seq_write_valid),
      .seq_write_stop(seq_write_stop),
      .seq_write_data(seq_write_data),
      .cnu_post_valid(cnu_post_valid),
      .cnu_post_stop(cnu_post_stop),
      .cnu_post_data(cnu_post_data),
      .cnu_flip_valid(cnu_flip_valid),
      .cnu_flip_stop(cnu_flip_stop),
      .cnu_flip_data(cnu_flip_data)
  );

  // parity, convergence and crc
  mt_synd u_synd (
      .clk(clk),
      .rst_n(rst_n),
      .seq_synd_valid(seq_synd_valid),
      .seq_synd_stop(seq_synd_stop),
      .seq_synd_data(seq_synd_data),
      .shf_hard_valid(shf_hard_valid),
      .shf_hard_stop(shf_hard_stop),
      .shf_hard_data(shf_hard_data),
      .seq_wtag_valid(seq_wtag_valid),
      .seq_wtag_stop(seq_wtag_stop),
      .seq_wtag_data(seq_wtag_data),
      .cnu_flip_valid(cnu_flip_valid),
      .cnu_flip_stop(cnu_flip_stop),
      .cnu_flip_data(cnu_flip_data),
      .syn_verdict_valid(syn_verdict_valid),
      .syn_verdict_stop(syn_verdict_stop),
      .syn_verdict_data(syn_verdict_data),
      .syn_sweep_valid(syn_sweep_valid),
      .syn_sweep_stop(syn_sweep_stop),
      .syn_sweep_data(syn_sweep_data),
      .seq_crc_valid(seq_crc_valid),
      .seq_crc_stop(seq_crc_stop),
      .seq_crc_data(seq_crc_data),
      .syn_crc_valid(syn_crc_valid),
      .syn_crc_stop(syn_crc_stop),
      .syn_crc_data(syn_crc_data)
  );

endmodule

`default_nettype wire
