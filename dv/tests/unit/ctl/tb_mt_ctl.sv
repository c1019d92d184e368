`default_nettype none

module tb_mt_ctl #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    rst_n_sync,
    rec_seen,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    enc_error,
    cfg_pset_normal,
    cfg_engine_clocks_on,
    reg_member_map,
    sch_busy_map,
    sch_held_map,
    sbf_sev_valid,
    sbf_sev_stop,
    sbf_sev_data,
    sbf_bind_valid,
    sbf_bind_stop,
    sbf_bind_data,
    det_ddone_valid,
    det_ddone_stop,
    det_ddone_data,
    dec_cdone_valid,
    dec_cdone_stop,
    dec_cdone_data,
    sbf_hrd_rsp_valid,
    sbf_hrd_rsp_stop,
    sbf_hrd_rsp_data,
    sch_grant_valid,
    sch_grant_stop,
    sch_grant_data,
    rec_dgo_valid,
    rec_dgo_stop,
    rec_dgo_data,
    sch_cgo_valid,
    sch_cgo_stop,
    sch_cgo_data,
    sch_kill_sbf_valid,
    sch_kill_sbf_stop,
    sch_kill_sbf_data,
    sch_kill_det_valid,
    sch_kill_det_stop,
    sch_kill_det_data,
    sch_kill_dec_valid,
    sch_kill_dec_stop,
    sch_kill_dec_data,
    out_hrd_req_valid,
    out_hrd_req_stop,
    out_hrd_req_data,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    cfg_lms,
    cfg_lms_version,
    out_lms_places,
    lms_training,
    lms_place_free,
    sch_lms_go_valid,
    sch_lms_go_stop,
    sch_lms_go_data,
    lms_done_valid,
    lms_done_stop,
    lms_done_data,
    lms_pub_valid,
    lms_pub_stop,
    lms_pub_data,
    reg_lan_valid,
    reg_lan_stop,
    reg_lan_data
);

  `include "mt_params.vh"

  input wire clk;
  input wire rst_n;
  output wire rst_n_sync;
  output wire rec_seen;
  input wire [11:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  input wire enc_error;
  output wire [PSET_W-1:0] cfg_pset_normal;
  output wire cfg_engine_clocks_on;
  output wire [NUM_SLOTS*MB_W-1:0] reg_member_map;
  output wire [NUM_SLOTS_MAX-1:0] sch_busy_map;
  output wire [NUM_SLOTS_MAX-1:0] sch_held_map;
  input wire sbf_sev_valid;
  output wire sbf_sev_stop;
  input wire [SEV_W-1:0] sbf_sev_data;
  input wire sbf_bind_valid;
  output wire sbf_bind_stop;
  input wire [TAG_W-1:0] sbf_bind_data;
  input wire det_ddone_valid;
  output wire det_ddone_stop;
  input wire [DDONE_W-1:0] det_ddone_data;
  input wire dec_cdone_valid;
  output wire dec_cdone_stop;
  input wire [CDONE_W-1:0] dec_cdone_data;
  input wire sbf_hrd_rsp_valid;
  output wire sbf_hrd_rsp_stop;
  input wire [HD_WORD_W-1:0] sbf_hrd_rsp_data;
  output wire sch_grant_valid;
  input wire sch_grant_stop;
  output wire [GRANT_W-1:0] sch_grant_data;
  output wire rec_dgo_valid;
  input wire rec_dgo_stop;
  output wire [DGO_W-1:0] rec_dgo_data;
  output wire sch_cgo_valid;
  input wire sch_cgo_stop;
  output wire [CGO_W-1:0] sch_cgo_data;
  output wire sch_kill_sbf_valid;
  input wire sch_kill_sbf_stop;
  output wire [KILL_W-1:0] sch_kill_sbf_data;
  output wire sch_kill_det_valid;
  input wire sch_kill_det_stop;
  output wire [KILL_W-1:0] sch_kill_det_data;
  output wire sch_kill_dec_valid;
  input wire sch_kill_dec_stop;
  output wire [KILL_W-1:0] sch_kill_dec_data;
  output wire out_hrd_req_valid;
  input wire out_hrd_req_stop;
  output wire [HD_REQ_W-1:0] out_hrd_req_data;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [127:0] m_axis_tdata;
  output wire [15:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [OUT_TUSER_W-1:0] m_axis_tuser;
  output wire [LCF_W-1:0] cfg_lms;
  output wire [LMS_SHADOW_VERSION_W-1:0] cfg_lms_version;
  output wire [LMS_PLACES_W-1:0] out_lms_places;
  input wire lms_training;
  input wire lms_place_free;
  output wire sch_lms_go_valid;
  input wire sch_lms_go_stop;
  output wire [LGO_W-1:0] sch_lms_go_data;
  input wire lms_done_valid;
  output wire lms_done_stop;
  input wire [LDN_W-1:0] lms_done_data;
  input wire lms_pub_valid;
  output wire lms_pub_stop;
  input wire [LPB_W-1:0] lms_pub_data;
  output wire reg_lan_valid;
  input wire reg_lan_stop;
  output wire [LAN_W-1:0] reg_lan_data;

  wire sch_live_valid;
  wire [SEQ_W-1:0] sch_live_seq;
  wire sch_lkp_valid;
  wire sch_lkp_stop;
  wire [LKP_W-1:0] sch_lkp_data;
  wire reg_cmd_valid;
  wire reg_cmd_stop;
  wire [CMD_W-1:0] reg_cmd_data;
  wire reg_qab_valid;
  wire reg_qab_stop;
  wire [QAB_W-1:0] reg_qab_data;
  wire reg_rcmd_valid;
  wire reg_rcmd_stop;
  wire [RC_W-1:0] reg_rcmd_data;
  wire rec_rjob_valid;
  wire rec_rjob_stop;
  wire [RJ_W-1:0] rec_rjob_data;
  wire sch_dgo_valid;
  wire sch_dgo_stop;
  wire [DGO_W-1:0] sch_dgo_data;
  wire rec_srd_req_valid;
  wire [BA_REQ_W-1:0] rec_srd_req_data;
  wire det_srd_req_stop;
  wire sbf_srd_rsp_stop;
  wire rec_srd_rsp_valid;
  wire [SMP_BANKS_W-1:0] rec_srd_rsp_data;
  wire sch_kill_out_valid;
  wire sch_kill_out_stop;
  wire [KILL_W-1:0] sch_kill_out_data;
  wire sch_cpl_valid;
  wire sch_cpl_stop;
  wire [CPL_W-1:0] sch_cpl_data;
  wire out_rel_valid;
  wire out_rel_stop;
  wire [REL_W-1:0] out_rel_data;
  wire out_rec_valid;
  wire out_rec_stop;
  wire [REC_W-1:0] out_rec_data;
  // the outer code has no traffic in this cluster
  wire out_col_valid;
  wire [COL_W-1:0] out_col_data;
  wire oec_rcp_stop;
  wire oec_rbt_stop;
  wire out_rdone;

  // the outer erasure code's unit is absent, so its contexts stay closed
  wire [EGR_W-1:0] cfg_enc_group;
  wire cfg_enc_group_write;
  wire reg_open_valid;
  wire [OPN_W-1:0] reg_open_data;
  wire reg_rbc_valid;
  wire [RBC_W-1:0] reg_rbc_data;
  wire reg_rkill_valid;
  wire [TAG_W-1:0] reg_rkill_tag;
  wire reg_okill_valid;
  wire [TAG_W-1:0] reg_okill_tag;

  // records reach mt_reg unstopped, so the valid marks the edge they are taken
  assign rec_seen = out_rec_valid;

  mt_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync),
      .ready_out()
  );

  mt_reg #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_reg (
      .clk(clk),
      .rst_n(rst_n_sync),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg_pset_normal(cfg_pset_normal),
      .cfg_engine_clocks_on(cfg_engine_clocks_on),
      .sbf_bind_valid(sbf_bind_valid),
      .sbf_bind_stop(sbf_bind_stop),
      .sbf_bind_data(sbf_bind_data),
      .sch_lkp_valid(sch_lkp_valid),
      .sch_lkp_stop(sch_lkp_stop),
      .sch_lkp_data(sch_lkp_data),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_cmd_stop(reg_cmd_stop),
      .reg_cmd_data(reg_cmd_data),
      .reg_qab_valid(reg_qab_valid),
      .reg_qab_stop(reg_qab_stop),
      .reg_qab_data(reg_qab_data),
      .reg_rcmd_valid(reg_rcmd_valid),
      .reg_rcmd_stop(reg_rcmd_stop),
      .reg_rcmd_data(reg_rcmd_data),
      .out_rec_valid(out_rec_valid),
      .out_rec_stop(out_rec_stop),
      .out_rec_data(out_rec_data),
      .sch_busy_map(sch_busy_map),
      .sch_held_map(sch_held_map),
      .enc_error(enc_error),
      .cfg_enc_group(cfg_enc_group),
      .cfg_enc_group_write(cfg_enc_group_write),
      .reg_member_map(reg_member_map),
      .reg_open_valid(reg_open_valid),
      .reg_open_data(reg_open_data),
      .reg_rbc_valid(reg_rbc_valid),
      .reg_rbc_data(reg_rbc_data),
      .reg_rkill_valid(reg_rkill_valid),
      .reg_rkill_tag(reg_rkill_tag),
      .reg_okill_valid(reg_okill_valid),
      .reg_okill_tag(reg_okill_tag),
      .oec_ctx_state({(OEC_CONTEXTS * CST_W) {1'b0}}),
      .oec_rbd_busy(1'b0),
      .oec_rbd_ctx({OEC_CTX_W{1'b0}}),
      .oec_member_drop(1'b0),
      .oec_group_broken(1'b0),
      .cfg_lms(cfg_lms),
      .cfg_lms_version(cfg_lms_version),
      .out_lms_places(out_lms_places),
      .lms_training(lms_training),
      .lms_pub_valid(lms_pub_valid),
      .lms_pub_stop(lms_pub_stop),
      .lms_pub_data(lms_pub_data),
      .reg_lan_valid(reg_lan_valid),
      .reg_lan_stop(reg_lan_stop),
      .reg_lan_data(reg_lan_data)
  );

  // the recovery unit without sample traffic: recovery jobs and detector goes
  mt_rec u_rec (
      .clk(clk),
      .rst_n(rst_n_sync),
      .reg_rcmd_valid(reg_rcmd_valid),
      .reg_rcmd_stop(reg_rcmd_stop),
      .reg_rcmd_data(reg_rcmd_data),
      .rec_rjob_valid(rec_rjob_valid),
      .rec_rjob_stop(rec_rjob_stop),
      .rec_rjob_data(rec_rjob_data),
      .sch_dgo_valid(sch_dgo_valid),
      .sch_dgo_stop(sch_dgo_stop),
      .sch_dgo_data(sch_dgo_data),
      .rec_dgo_valid(rec_dgo_valid),
      .rec_dgo_stop(rec_dgo_stop),
      .rec_dgo_data(rec_dgo_data),
      .det_srd_req_valid(1'b0),
      .det_srd_req_stop(det_srd_req_stop),
      .det_srd_req_data({BA_REQ_W{1'b0}}),
      .rec_srd_req_valid(rec_srd_req_valid),
      .rec_srd_req_stop(1'b0),
      .rec_srd_req_data(rec_srd_req_data),
      .sbf_srd_rsp_valid(1'b0),
      .sbf_srd_rsp_stop(sbf_srd_rsp_stop),
      .sbf_srd_rsp_data({SMP_BANKS_W{1'b0}}),
      .rec_srd_rsp_valid(rec_srd_rsp_valid),
      .rec_srd_rsp_stop(1'b0),
      .rec_srd_rsp_data(rec_srd_rsp_data)
  );

  mt_sched #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n_sync),
      .sch_grant_valid(sch_grant_valid),
      .sch_grant_stop(sch_grant_stop),
      .sch_grant_data(sch_grant_data),
      .sbf_sev_valid(sbf_sev_valid),
      .sbf_sev_stop(sbf_sev_stop),
      .sbf_sev_data(sbf_sev_data),
      .sch_lkp_valid(sch_lkp_valid),
      .sch_lkp_stop(sch_lkp_stop),
      .sch_lkp_data(sch_lkp_data),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_cmd_stop(reg_cmd_stop),
      .reg_cmd_data(reg_cmd_data),
      .rec_rjob_valid(rec_rjob_valid),
      .rec_rjob_stop(rec_rjob_stop),
      .rec_rjob_data(rec_rjob_data),
      .sch_dgo_valid(sch_dgo_valid),
      .sch_dgo_stop(sch_dgo_stop),
      .sch_dgo_data(sch_dgo_data),
      .det_ddone_valid(det_ddone_valid),
      .det_ddone_stop(det_ddone_stop),
      .det_ddone_data(det_ddone_data),
      .sch_cgo_valid(sch_cgo_valid),
      .sch_cgo_stop(sch_cgo_stop),
      .sch_cgo_data(sch_cgo_data),
      .dec_cdone_valid(dec_cdone_valid),
      .dec_cdone_stop(dec_cdone_stop),
      .dec_cdone_data(dec_cdone_data),
      .sch_kill_sbf_valid(sch_kill_sbf_valid),
      .sch_kill_sbf_stop(sch_kill_sbf_stop),
      .sch_kill_sbf_data(sch_kill_sbf_data),
      .sch_kill_det_valid(sch_kill_det_valid),
      .sch_kill_det_stop(sch_kill_det_stop),
      .sch_kill_det_data(sch_kill_det_data),
      .sch_kill_dec_valid(sch_kill_dec_valid),
      .sch_kill_dec_stop(sch_kill_dec_stop),
      .sch_kill_dec_data(sch_kill_dec_data),
      .sch_kill_out_valid(sch_kill_out_valid),
      .sch_kill_out_stop(sch_kill_out_stop),
      .sch_kill_out_data(sch_kill_out_data),
      .sch_cpl_valid(sch_cpl_valid),
      .sch_cpl_stop(sch_cpl_stop),
      .sch_cpl_data(sch_cpl_data),
      .out_rel_valid(out_rel_valid),
      .out_rel_stop(out_rel_stop),
      .out_rel_data(out_rel_data),
      .sch_busy_map(sch_busy_map),
      .sch_held_map(sch_held_map),
      .sch_live_valid(sch_live_valid),
      .sch_live_seq(sch_live_seq),
      .sch_lms_go_valid(sch_lms_go_valid),
      .sch_lms_go_stop(sch_lms_go_stop),
      .sch_lms_go_data(sch_lms_go_data),
      .lms_done_valid(lms_done_valid),
      .lms_done_stop(lms_done_stop),
      .lms_done_data(lms_done_data)
  );

  mt_out #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n_sync),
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
      .reg_member_map({(NUM_SLOTS * MB_W) {1'b0}}),
      .out_col_valid(out_col_valid),
      .out_col_stop(1'b0),
      .out_col_data(out_col_data),
      .oec_rcp_valid(1'b0),
      .oec_rcp_stop(oec_rcp_stop),
      .oec_rcp_data({RCP_W{1'b0}}),
      .oec_rbt_valid(1'b0),
      .oec_rbt_stop(oec_rbt_stop),
      .oec_rbt_data({RBT_W{1'b0}}),
      .out_rdone(out_rdone),
      .reg_rkill_valid(1'b0),
      .reg_rkill_tag({TAG_W{1'b0}}),
      .reg_okill_valid(reg_okill_valid),
      .reg_okill_tag(reg_okill_tag),
      .cfg_lms(cfg_lms),
      .lms_place_free(lms_place_free),
      .out_lms_places(out_lms_places)
  );

  mt_chan_chk #(
      .WIDTH(LGO_W)
  ) u_chk_sch_lms_go (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_lms_go_valid),
      .stop (sch_lms_go_stop),
      .data (sch_lms_go_data)
  );

  mt_chan_chk #(
      .WIDTH(LDN_W)
  ) u_chk_lms_done (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(lms_done_valid),
      .stop (lms_done_stop),
      .data (lms_done_data)
  );

  mt_chan_chk #(
      .WIDTH(LAN_W)
  ) u_chk_reg_lan (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(reg_lan_valid),
      .stop (reg_lan_stop),
      .data (reg_lan_data)
  );

  mt_chan_chk #(
      .WIDTH(TAG_W)
  ) u_chk_sbf_bind (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sbf_bind_valid),
      .stop (sbf_bind_stop),
      .data (sbf_bind_data)
  );

  mt_chan_chk #(
      .WIDTH(SEV_W)
  ) u_chk_sbf_sev (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sbf_sev_valid),
      .stop (sbf_sev_stop),
      .data (sbf_sev_data)
  );

  mt_chan_chk #(
      .WIDTH(DDONE_W)
  ) u_chk_det_ddone (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(det_ddone_valid),
      .stop (det_ddone_stop),
      .data (det_ddone_data)
  );

  mt_chan_chk #(
      .WIDTH(CDONE_W)
  ) u_chk_dec_cdone (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(dec_cdone_valid),
      .stop (dec_cdone_stop),
      .data (dec_cdone_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_WORD_W)
  ) u_chk_sbf_hrd_rsp (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sbf_hrd_rsp_valid),
      .stop (sbf_hrd_rsp_stop),
      .data (sbf_hrd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(GRANT_W)
  ) u_chk_sch_grant (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_grant_valid),
      .stop (sch_grant_stop),
      .data (sch_grant_data)
  );

  mt_chan_chk #(
      .WIDTH(DGO_W)
  ) u_chk_sch_dgo (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_dgo_valid),
      .stop (sch_dgo_stop),
      .data (sch_dgo_data)
  );

  mt_chan_chk #(
      .WIDTH(DGO_W)
  ) u_chk_rec_dgo (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(rec_dgo_valid),
      .stop (rec_dgo_stop),
      .data (rec_dgo_data)
  );

  mt_chan_chk #(
      .WIDTH(RC_W)
  ) u_chk_reg_rcmd (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(reg_rcmd_valid),
      .stop (reg_rcmd_stop),
      .data (reg_rcmd_data)
  );

  mt_chan_chk #(
      .WIDTH(RJ_W)
  ) u_chk_rec_rjob (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(rec_rjob_valid),
      .stop (rec_rjob_stop),
      .data (rec_rjob_data)
  );

  mt_chan_chk #(
      .WIDTH(CGO_W)
  ) u_chk_sch_cgo (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_cgo_valid),
      .stop (sch_cgo_stop),
      .data (sch_cgo_data)
  );

  mt_chan_chk #(
      .WIDTH(KILL_W)
  ) u_chk_sch_kill_sbf (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_kill_sbf_valid),
      .stop (sch_kill_sbf_stop),
      .data (sch_kill_sbf_data)
  );

  mt_chan_chk #(
      .WIDTH(KILL_W)
  ) u_chk_sch_kill_det (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_kill_det_valid),
      .stop (sch_kill_det_stop),
      .data (sch_kill_det_data)
  );

  mt_chan_chk #(
      .WIDTH(KILL_W)
  ) u_chk_sch_kill_dec (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_kill_dec_valid),
      .stop (sch_kill_dec_stop),
      .data (sch_kill_dec_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_REQ_W)
  ) u_chk_out_hrd_req (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(out_hrd_req_valid),
      .stop (out_hrd_req_stop),
      .data (out_hrd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(LKP_W)
  ) u_chk_sch_lkp (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_lkp_valid),
      .stop (sch_lkp_stop),
      .data (sch_lkp_data)
  );

  mt_chan_chk #(
      .WIDTH(CMD_W)
  ) u_chk_reg_cmd (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(reg_cmd_valid),
      .stop (reg_cmd_stop),
      .data (reg_cmd_data)
  );

  mt_chan_chk #(
      .WIDTH(QAB_W)
  ) u_chk_reg_qab (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(reg_qab_valid),
      .stop (reg_qab_stop),
      .data (reg_qab_data)
  );

  mt_chan_chk #(
      .WIDTH(KILL_W)
  ) u_chk_sch_kill_out (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_kill_out_valid),
      .stop (sch_kill_out_stop),
      .data (sch_kill_out_data)
  );

  mt_chan_chk #(
      .WIDTH(CPL_W)
  ) u_chk_sch_cpl (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(sch_cpl_valid),
      .stop (sch_cpl_stop),
      .data (sch_cpl_data)
  );

  mt_chan_chk #(
      .WIDTH(REL_W)
  ) u_chk_out_rel (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(out_rel_valid),
      .stop (out_rel_stop),
      .data (out_rel_data)
  );

  mt_chan_chk #(
      .WIDTH(REC_W)
  ) u_chk_out_rec (
      .clk  (clk),
      .rst_n(rst_n_sync),
      .valid(out_rec_valid),
      .stop (out_rec_stop),
      .data (out_rec_data)
  );

endmodule

`default_nettype wire
