`default_nettype none

module tb_mt_out #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    sch_cpl_valid,
    sch_cpl_stop,
    sch_cpl_data,
    reg_qab_valid,
    reg_qab_stop,
    reg_qab_data,
    sch_kill_out_valid,
    sch_kill_out_stop,
    sch_kill_out_data,
    sch_live_valid,
    sch_live_seq,
    out_rel_valid,
    out_rel_stop,
    out_rel_data,
    out_rec_valid,
    out_rec_stop,
    out_rec_data,
    out_hrd_req_valid,
    out_hrd_req_stop,
    out_hrd_req_data,
    sbf_hrd_rsp_valid,
    sbf_hrd_rsp_stop,
    sbf_hrd_rsp_data,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    reg_member_map,
    out_col_valid,
    out_col_stop,
    out_col_data,
    oec_rcp_valid,
    oec_rcp_stop,
    oec_rcp_data,
    oec_rbt_valid,
    oec_rbt_stop,
    oec_rbt_data,
    out_rdone,
    reg_rkill_valid,
    reg_rkill_tag,
    reg_okill_valid,
    reg_okill_tag,
    cfg_lms,
    lms_place_free,
    out_lms_places
);

  `include "mt_params.vh"

  input wire clk;
  input wire rst_n;
  input wire sch_cpl_valid;
  output wire sch_cpl_stop;
  input wire [CPL_W-1:0] sch_cpl_data;
  input wire reg_qab_valid;
  output wire reg_qab_stop;
  input wire [QAB_W-1:0] reg_qab_data;
  input wire sch_kill_out_valid;
  output wire sch_kill_out_stop;
  input wire [KILL_W-1:0] sch_kill_out_data;
  input wire sch_live_valid;
  input wire [SEQ_W-1:0] sch_live_seq;
  output wire out_rel_valid;
  input wire out_rel_stop;
  output wire [REL_W-1:0] out_rel_data;
  output wire out_rec_valid;
  input wire out_rec_stop;
  output wire [REC_W-1:0] out_rec_data;
  output wire out_hrd_req_valid;
  input wire out_hrd_req_stop;
  output wire [HD_REQ_W-1:0] out_hrd_req_data;
  input wire sbf_hrd_rsp_valid;
  output wire sbf_hrd_rsp_stop;
  input wire [HD_WORD_W-1:0] sbf_hrd_rsp_data;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [127:0] m_axis_tdata;
  output wire [15:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [OUT_TUSER_W-1:0] m_axis_tuser;
  input wire [NUM_SLOTS * MB_W-1:0] reg_member_map;
  output wire out_col_valid;
  input wire out_col_stop;
  output wire [COL_W-1:0] out_col_data;
  input wire oec_rcp_valid;
  output wire oec_rcp_stop;
  input wire [RCP_W-1:0] oec_rcp_data;
  input wire oec_rbt_valid;
  output wire oec_rbt_stop;
  input wire [RBT_W-1:0] oec_rbt_data;
  output wire out_rdone;
  input wire reg_rkill_valid;
  input wire [TAG_W-1:0] reg_rkill_tag;
  input wire reg_okill_valid;
  input wire [TAG_W-1:0] reg_okill_tag;
  input wire [LCF_W-1:0] cfg_lms;
  input wire lms_place_free;
  output wire [LMS_PLACES_W-1:0] out_lms_places;

  mt_out #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .sch_cpl_valid(sch_cpl_valid),
      .sch_cpl_stop(sch_cpl_stop),
      .sch_cpl_data(sch_cpl_data),
      .reg_qab_valid(reg_qab_valid),
      .reg_qab_stop(reg_qab_stop),
      .reg_qab_data(reg_qab_data),
      .sch_kill_out_valid(sch_kill_out_valid),
      .sch_kill_out_stop(sch_kill_out_stop),
      .sch_kill_out_data(sch_kill_out_data),
      .sch_live_valid(sch_live_valid),
      .sch_live_seq(sch_live_seq),
      .out_rel_valid(out_rel_valid),
      .out_rel_stop(out_rel_stop),
      .out_rel_data(out_rel_data),
      .out_rec_valid(out_rec_valid),
      .out_rec_stop(out_rec_stop),
      .out_rec_data(out_rec_data),
      .out_hrd_req_valid(out_hrd_req_valid),
      .out_hrd_req_stop(out_hrd_req_stop),
      .out_hrd_req_data(out_hrd_req_data),
      .sbf_hrd_rsp_valid(sbf_hrd_rsp_valid),
      .sbf_hrd_rsp_stop(sbf_hrd_rsp_stop),
      .sbf_hrd_rsp_data(sbf_hrd_rsp_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .reg_member_map(reg_member_map),
      .out_col_valid(out_col_valid),
      .out_col_stop(out_col_stop),
      .out_col_data(out_col_data),
      .oec_rcp_valid(oec_rcp_valid),
      .oec_rcp_stop(oec_rcp_stop),
      .oec_rcp_data(oec_rcp_data),
      .oec_rbt_valid(oec_rbt_valid),
      .oec_rbt_stop(oec_rbt_stop),
      .oec_rbt_data(oec_rbt_data),
      .out_rdone(out_rdone),
      .reg_rkill_valid(reg_rkill_valid),
      .reg_rkill_tag(reg_rkill_tag),
      .reg_okill_valid(reg_okill_valid),
      .reg_okill_tag(reg_okill_tag),
      .cfg_lms(cfg_lms),
      .lms_place_free(lms_place_free),
      .out_lms_places(out_lms_places)
  );

  mt_chan_chk #(
      .WIDTH(CPL_W)
  ) u_chk_sch_cpl (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sch_cpl_valid),
      .stop (sch_cpl_stop),
      .data (sch_cpl_data)
  );

  mt_chan_chk #(
      .WIDTH(QAB_W)
  ) u_chk_reg_qab (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(reg_qab_valid),
      .stop (reg_qab_stop),
      .data (reg_qab_data)
  );

  mt_chan_chk #(
      .WIDTH(KILL_W)
  ) u_chk_sch_kill_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sch_kill_out_valid),
      .stop (sch_kill_out_stop),
      .data (sch_kill_out_data)
  );

  mt_chan_chk #(
      .WIDTH(REL_W)
  ) u_chk_out_rel (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_rel_valid),
      .stop (out_rel_stop),
      .data (out_rel_data)
  );

  mt_chan_chk #(
      .WIDTH(REC_W)
  ) u_chk_out_rec (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_rec_valid),
      .stop (out_rec_stop),
      .data (out_rec_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_REQ_W)
  ) u_chk_out_hrd_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_hrd_req_valid),
      .stop (out_hrd_req_stop),
      .data (out_hrd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_WORD_W)
  ) u_chk_sbf_hrd_rsp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_hrd_rsp_valid),
      .stop (sbf_hrd_rsp_stop),
      .data (sbf_hrd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(COL_W)
  ) u_chk_out_col (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_col_valid),
      .stop (out_col_stop),
      .data (out_col_data)
  );

  mt_chan_chk #(
      .WIDTH(RCP_W)
  ) u_chk_oec_rcp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(oec_rcp_valid),
      .stop (oec_rcp_stop),
      .data (oec_rcp_data)
  );

  mt_chan_chk #(
      .WIDTH(RBT_W)
  ) u_chk_oec_rbt (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(oec_rbt_valid),
      .stop (oec_rbt_stop),
      .data (oec_rbt_data)
  );

  mt_chan_chk #(
      .WIDTH(128 + 1 + OUT_TUSER_W)
  ) u_chk_m_axis (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .stop (!m_axis_tready),
      .data ({m_axis_tdata, m_axis_tlast, m_axis_tuser})
  );

endmodule

`default_nettype wire
