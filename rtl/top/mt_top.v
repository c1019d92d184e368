`default_nettype none

module mt_top #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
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
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tid,
    s_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    s_axis_enc_tvalid,
    s_axis_enc_tready,
    s_axis_enc_tdata,
    s_axis_enc_tkeep,
    s_axis_enc_tlast,
    m_axis_enc_tvalid,
    m_axis_enc_tready,
    m_axis_enc_tdata,
    m_axis_enc_tkeep,
    m_axis_enc_tlast,
    m_axis_enc_tuser
);

  `include "mt_params.vh"

  localparam BEAT_SAMPLES = 8;
  localparam IN_DATA_W = READERS * BEAT_SAMPLES * SAMPLE_W;
  localparam IN_USER_W = 1 + READERS * BEAT_SAMPLES;
  localparam OUT_DATA_W = 128;
  localparam OUT_KEEP_W = OUT_DATA_W / 8;
  localparam ENC_DATA_W = 64;
  localparam ENC_KEEP_W = ENC_DATA_W / 8;

  input wire clk;
  input wire rst_n;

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

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [IN_DATA_W-1:0] s_axis_tdata;
  input wire [IN_USER_W-1:0] s_axis_tuser;
  input wire [TAG_W-1:0] s_axis_tid;
  input wire s_axis_tlast;

  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [OUT_DATA_W-1:0] m_axis_tdata;
  output wire [OUT_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [OUT_TUSER_W-1:0] m_axis_tuser;

  input wire s_axis_enc_tvalid;
  output wire s_axis_enc_tready;
  input wire [ENC_DATA_W-1:0] s_axis_enc_tdata;
  input wire [ENC_KEEP_W-1:0] s_axis_enc_tkeep;
  input wire s_axis_enc_tlast;
  output wire m_axis_enc_tvalid;
  input wire m_axis_enc_tready;
  output wire [ENC_DATA_W-1:0] m_axis_enc_tdata;
  output wire [ENC_KEEP_W-1:0] m_axis_enc_tkeep;
  output wire m_axis_enc_tlast;
  output wire [ENC_TUSER_W-1:0] m_axis_enc_tuser;

  wire rst_n_sync;

  // channels
  wire sch_grant_valid;
  wire sch_grant_stop;
  wire [GRANT_W-1:0] sch_grant_data;
  wire sbf_sev_valid;
  wire sbf_sev_stop;
  wire [SEV_W-1:0] sbf_sev_data;
  wire sbf_bind_valid;
  wire sbf_bind_stop;
  wire [TAG_W-1:0] sbf_bind_data;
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
  wire rec_dgo_valid;
  wire rec_dgo_stop;
  wire [DGO_W-1:0] rec_dgo_data;
  wire det_ddone_valid;
  wire det_ddone_stop;
  wire [DDONE_W-1:0] det_ddone_data;
  wire sch_cgo_valid;
  wire sch_cgo_stop;
  wire [CGO_W-1:0] sch_cgo_data;
  wire dec_cdone_valid;
  wire dec_cdone_stop;
  wire [CDONE_W-1:0] dec_cdone_data;
  wire sch_kill_sbf_valid;
  wire sch_kill_sbf_stop;
  wire [KILL_W-1:0] sch_kill_sbf_data;
  wire sch_kill_det_valid;
  wire sch_kill_det_stop;
  wire [KILL_W-1:0] sch_kill_det_data;
  wire sch_kill_dec_valid;
  wire sch_kill_dec_stop;
  wire [KILL_W-1:0] sch_kill_dec_data;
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
  wire det_srd_req_valid;
  wire det_srd_req_stop;
  wire [BA_REQ_W-1:0] det_srd_req_data;
  wire sbf_srd_rsp_valid;
  wire sbf_srd_rsp_stop;
  wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  wire rec_srd_req_valid;
  wire rec_srd_req_stop;
  wire [BA_REQ_W-1:0] rec_srd_req_data;
  wire rec_srd_rsp_valid;
  wire rec_srd_rsp_stop;
  wire [SMP_BANKS_W-1:0] rec_srd_rsp_data;
  wire det_lrd_req_valid;
  wire det_lrd_req_stop;
  wire [BA_REQ_W-1:0] det_lrd_req_data;
  wire sbf_dlrd_rsp_valid;
  wire sbf_dlrd_rsp_stop;
  wire [LLR_BANKS_W-1:0] sbf_dlrd_rsp_data;
  wire det_lwr_valid;
  wire det_lwr_stop;
  wire [BA_LLR_WR_W-1:0] det_lwr_data;
  wire dec_lrd_req_valid;
  wire dec_lrd_req_stop;
  wire [BA_REQ_W-1:0] dec_lrd_req_data;
  wire sbf_clrd_rsp_valid;
  wire sbf_clrd_rsp_stop;
  wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  wire dec_lwr_valid;
  wire dec_lwr_stop;
  wire [BA_LLR_WR_W-1:0] dec_lwr_data;
  wire dec_hwr_valid;
  wire dec_hwr_stop;
  wire [HD_WR_W-1:0] dec_hwr_data;
  wire out_hrd_req_valid;
  wire out_hrd_req_stop;
  wire [HD_REQ_W-1:0] out_hrd_req_data;
  wire sbf_hrd_rsp_valid;
  wire sbf_hrd_rsp_stop;
  wire [HD_WORD_W-1:0] sbf_hrd_rsp_data;
  wire out_col_valid;
  wire out_col_stop;
  wire [COL_W-1:0] out_col_data;
  wire oec_rcp_valid;
  wire oec_rcp_stop;
  wire [RCP_W-1:0] oec_rcp_data;
  wire oec_rbt_valid;
  wire oec_rbt_stop;
  wire [RBT_W-1:0] oec_rbt_data;

  // outer erasure code commands, pulses and state
  wire reg_open_valid;
  wire [OPN_W-1:0] reg_open_data;
  wire reg_rbc_valid;
  wire [RBC_W-1:0] reg_rbc_data;
  wire reg_rkill_valid;
  wire [TAG_W-1:0] reg_rkill_tag;
  wire reg_okill_valid;
  wire [TAG_W-1:0] reg_okill_tag;
  wire out_rdone;
  wire [OEC_CONTEXTS*CST_W-1:0] oec_ctx_state;
  wire oec_rbd_busy;
  wire [OEC_CTX_W-1:0] oec_rbd_ctx;
  wire oec_member_drop;
  wire oec_group_broken;
  wire [NUM_SLOTS*MB_W-1:0] reg_member_map;

  // status and configuration buses
  wire [PSET_W-1:0] cfg_pset_normal;

  // noise-predictor adaptation
  wire [LCF_W-1:0] cfg_lms;
  wire [LMS_SHADOW_VERSION_W-1:0] cfg_lms_version;
  wire [LMS_PLACES_W-1:0] out_lms_places;
  wire lms_training;
  wire lms_place_free;
  wire sch_lms_go_valid;
  wire sch_lms_go_stop;
  wire [LGO_W-1:0] sch_lms_go_data;
  wire lms_done_valid;
  wire lms_done_stop;
  wire [LDN_W-1:0] lms_done_data;
  wire lms_smp_req_valid;
  wire lms_smp_req_stop;
  wire [LSR_W-1:0] lms_smp_req_data;
  wire sbf_lsmp_rsp_valid;
  wire sbf_lsmp_rsp_stop;
  wire [SMP_WORD_W-1:0] sbf_lsmp_rsp_data;
  wire lms_hd_req_valid;
  wire lms_hd_req_stop;
  wire [HD_REQ_W-1:0] lms_hd_req_data;
  wire sbf_lhd_rsp_valid;
  wire sbf_lhd_rsp_stop;
  wire [HD_WORD_W-1:0] sbf_lhd_rsp_data;
  wire lms_pub_valid;
  wire lms_pub_stop;
  wire [LPB_W-1:0] lms_pub_data;
  wire reg_lan_valid;
  wire reg_lan_stop;
  wire [LAN_W-1:0] reg_lan_data;
  wire cfg_engine_clocks_on;
  wire [EGR_W-1:0] cfg_enc_group;
  wire cfg_enc_group_write;
  wire [NUM_SLOTS_MAX-1:0] sch_busy_map;
  wire [NUM_SLOTS_MAX-1:0] sch_held_map;
  wire sch_live_valid;
  wire [SEQ_W-1:0] sch_live_seq;

  wire enc_error;

  // mt_reg's ready equals the copy that drives the port
  // verilator lint_off UNUSEDSIGNAL
  wire reg_pready;
  // verilator lint_on UNUSEDSIGNAL

  mt_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync),
      .ready_out(pready)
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
      .pready(reg_pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg_pset_normal(cfg_pset_normal),
      .cfg_engine_clocks_on(cfg_engine_clocks_on),
      .cfg_enc_group(cfg_enc_group),
      .cfg_enc_group_write(cfg_enc_group_write),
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
      .reg_member_map(reg_member_map),
      .reg_open_valid(reg_open_valid),
      .reg_open_data(reg_open_data),
      .reg_rbc_valid(reg_rbc_valid),
      .reg_rbc_data(reg_rbc_data),
      .reg_rkill_valid(reg_rkill_valid),
      .reg_rkill_tag(reg_rkill_tag),
      .reg_okill_valid(reg_okill_valid),
      .reg_okill_tag(reg_okill_tag),
      .oec_ctx_state(oec_ctx_state),
      .oec_rbd_busy(oec_rbd_busy),
      .oec_rbd_ctx(oec_rbd_ctx),
      .oec_member_drop(oec_member_drop),
      .oec_group_broken(oec_group_broken),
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

  mt_sbuf #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_sbuf (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tid(s_axis_tid),
      .s_axis_tlast(s_axis_tlast),
      .cfg_pset_normal(cfg_pset_normal),
      .cfg_lms_version(cfg_lms_version),
      .sch_grant_valid(sch_grant_valid),
      .sch_grant_stop(sch_grant_stop),
      .sch_grant_data(sch_grant_data),
      .sbf_sev_valid(sbf_sev_valid),
      .sbf_sev_stop(sbf_sev_stop),
      .sbf_sev_data(sbf_sev_data),
      .sbf_bind_valid(sbf_bind_valid),
      .sbf_bind_stop(sbf_bind_stop),
      .sbf_bind_data(sbf_bind_data),
      .sch_kill_sbf_valid(sch_kill_sbf_valid),
      .sch_kill_sbf_stop(sch_kill_sbf_stop),
      .sch_kill_sbf_data(sch_kill_sbf_data),
      .det_srd_req_valid(rec_srd_req_valid),
      .det_srd_req_stop(rec_srd_req_stop),
      .det_srd_req_data(rec_srd_req_data),
      .sbf_srd_rsp_valid(sbf_srd_rsp_valid),
      .sbf_srd_rsp_stop(sbf_srd_rsp_stop),
      .sbf_srd_rsp_data(sbf_srd_rsp_data),
      .det_lrd_req_valid(det_lrd_req_valid),
      .det_lrd_req_stop(det_lrd_req_stop),
      .det_lrd_req_data(det_lrd_req_data),
      .sbf_dlrd_rsp_valid(sbf_dlrd_rsp_valid),
      .sbf_dlrd_rsp_stop(sbf_dlrd_rsp_stop),
      .sbf_dlrd_rsp_data(sbf_dlrd_rsp_data),
      .det_lwr_valid(det_lwr_valid),
      .det_lwr_stop(det_lwr_stop),
      .det_lwr_data(det_lwr_data),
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
      .out_hrd_req_valid(out_hrd_req_valid),
      .out_hrd_req_stop(out_hrd_req_stop),
      .out_hrd_req_data(out_hrd_req_data),
      .sbf_hrd_rsp_valid(sbf_hrd_rsp_valid),
      .sbf_hrd_rsp_stop(sbf_hrd_rsp_stop),
      .sbf_hrd_rsp_data(sbf_hrd_rsp_data),
      .lms_smp_req_valid(lms_smp_req_valid),
      .lms_smp_req_stop(lms_smp_req_stop),
      .lms_smp_req_data(lms_smp_req_data),
      .sbf_lsmp_rsp_valid(sbf_lsmp_rsp_valid),
      .sbf_lsmp_rsp_stop(sbf_lsmp_rsp_stop),
      .sbf_lsmp_rsp_data(sbf_lsmp_rsp_data),
      .lms_hd_req_valid(lms_hd_req_valid),
      .lms_hd_req_stop(lms_hd_req_stop),
      .lms_hd_req_data(lms_hd_req_data),
      .sbf_lhd_rsp_valid(sbf_lhd_rsp_valid),
      .sbf_lhd_rsp_stop(sbf_lhd_rsp_stop),
      .sbf_lhd_rsp_data(sbf_lhd_rsp_data)
  );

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
      .det_srd_req_valid(det_srd_req_valid),
      .det_srd_req_stop(det_srd_req_stop),
      .det_srd_req_data(det_srd_req_data),
      .rec_srd_req_valid(rec_srd_req_valid),
      .rec_srd_req_stop(rec_srd_req_stop),
      .rec_srd_req_data(rec_srd_req_data),
      .sbf_srd_rsp_valid(sbf_srd_rsp_valid),
      .sbf_srd_rsp_stop(sbf_srd_rsp_stop),
      .sbf_srd_rsp_data(sbf_srd_rsp_data),
      .rec_srd_rsp_valid(rec_srd_rsp_valid),
      .rec_srd_rsp_stop(rec_srd_rsp_stop),
      .rec_srd_rsp_data(rec_srd_rsp_data)
  );

  mt_det u_det (
      .clk(clk),
      .rst_n(rst_n_sync),
      .engine_clocks_on(cfg_engine_clocks_on),
      .sch_dgo_valid(rec_dgo_valid),
      .sch_dgo_stop(rec_dgo_stop),
      .sch_dgo_data(rec_dgo_data),
      .det_ddone_valid(det_ddone_valid),
      .det_ddone_stop(det_ddone_stop),
      .det_ddone_data(det_ddone_data),
      .sch_kill_det_valid(sch_kill_det_valid),
      .sch_kill_det_stop(sch_kill_det_stop),
      .sch_kill_det_data(sch_kill_det_data),
      .det_srd_req_valid(det_srd_req_valid),
      .det_srd_req_stop(det_srd_req_stop),
      .det_srd_req_data(det_srd_req_data),
      .sbf_srd_rsp_valid(rec_srd_rsp_valid),
      .sbf_srd_rsp_stop(rec_srd_rsp_stop),
      .sbf_srd_rsp_data(rec_srd_rsp_data),
      .det_lrd_req_valid(det_lrd_req_valid),
      .det_lrd_req_stop(det_lrd_req_stop),
      .det_lrd_req_data(det_lrd_req_data),
      .sbf_dlrd_rsp_valid(sbf_dlrd_rsp_valid),
      .sbf_dlrd_rsp_stop(sbf_dlrd_rsp_stop),
      .sbf_dlrd_rsp_data(sbf_dlrd_rsp_data),
      .det_lwr_valid(det_lwr_valid),
      .det_lwr_stop(det_lwr_stop),
      .det_lwr_data(det_lwr_data)
  );

  mt_dec u_dec (
      .clk(clk),
      .rst_n(rst_n_sync),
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
      .dec_hwr_data(dec_hwr_data)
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
      .out_lms_places(out_lms_places),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser)
  );

  mt_lms u_lms (
      .clk(clk),
      .rst_n(rst_n_sync),
      .sch_lms_go_valid(sch_lms_go_valid),
      .sch_lms_go_stop(sch_lms_go_stop),
      .sch_lms_go_data(sch_lms_go_data),
      .lms_done_valid(lms_done_valid),
      .lms_done_stop(lms_done_stop),
      .lms_done_data(lms_done_data),
      .lms_place_free(lms_place_free),
      .lms_training(lms_training),
      .lms_smp_req_valid(lms_smp_req_valid),
      .lms_smp_req_stop(lms_smp_req_stop),
      .lms_smp_req_data(lms_smp_req_data),
      .sbf_lsmp_rsp_valid(sbf_lsmp_rsp_valid),
      .sbf_lsmp_rsp_stop(sbf_lsmp_rsp_stop),
      .sbf_lsmp_rsp_data(sbf_lsmp_rsp_data),
      .lms_hd_req_valid(lms_hd_req_valid),
      .lms_hd_req_stop(lms_hd_req_stop),
      .lms_hd_req_data(lms_hd_req_data),
      .sbf_lhd_rsp_valid(sbf_lhd_rsp_valid),
      .sbf_lhd_rsp_stop(sbf_lhd_rsp_stop),
      .sbf_lhd_rsp_data(sbf_lhd_rsp_data),
      .lms_pub_valid(lms_pub_valid),
      .lms_pub_stop(lms_pub_stop),
      .lms_pub_data(lms_pub_data),
      .reg_lan_valid(reg_lan_valid),
      .reg_lan_stop(reg_lan_stop),
      .reg_lan_data(reg_lan_data)
  );

  mt_oec u_oec (
      .clk(clk),
      .rst_n(rst_n_sync),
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
      .reg_open_valid(reg_open_valid),
      .reg_open_data(reg_open_data),
      .reg_rbc_valid(reg_rbc_valid),
      .reg_rbc_data(reg_rbc_data),
      .reg_rkill_valid(reg_rkill_valid),
      .reg_rkill_tag(reg_rkill_tag),
      .oec_ctx_state(oec_ctx_state),
      .oec_rbd_busy(oec_rbd_busy),
      .oec_rbd_ctx(oec_rbd_ctx),
      .oec_member_drop(oec_member_drop),
      .oec_group_broken(oec_group_broken)
  );

  mt_enc u_enc (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axis_enc_tvalid(s_axis_enc_tvalid),
      .s_axis_enc_tready(s_axis_enc_tready),
      .s_axis_enc_tdata(s_axis_enc_tdata),
      .s_axis_enc_tkeep(s_axis_enc_tkeep),
      .s_axis_enc_tlast(s_axis_enc_tlast),
      .m_axis_enc_tvalid(m_axis_enc_tvalid),
      .m_axis_enc_tready(m_axis_enc_tready),
      .m_axis_enc_tdata(m_axis_enc_tdata),
      .m_axis_enc_tkeep(m_axis_enc_tkeep),
      .m_axis_enc_tlast(m_axis_enc_tlast),
      .m_axis_enc_tuser(m_axis_enc_tuser),
      .cfg_enc_group(cfg_enc_group),
      .cfg_enc_group_write(cfg_enc_group_write),
      .enc_error(enc_error)
  );

endmodule

`default_nettype wire
