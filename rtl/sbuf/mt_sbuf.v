`default_nettype none

module mt_sbuf (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tid,
    s_axis_tlast,
    cfg_pset_normal,
    cfg_lms_version,
    sch_grant_valid,
    sch_grant_stop,
    sch_grant_data,
    sbf_sev_valid,
    sbf_sev_stop,
    sbf_sev_data,
    sbf_bind_valid,
    sbf_bind_stop,
    sbf_bind_data,
    sch_kill_sbf_valid,
    sch_kill_sbf_stop,
    sch_kill_sbf_data,
    det_srd_req_valid,
    det_srd_req_stop,
    det_srd_req_data,
    sbf_srd_rsp_valid,
    sbf_srd_rsp_stop,
    sbf_srd_rsp_data,
    det_lrd_req_valid,
    det_lrd_req_stop,
    det_lrd_req_data,
    sbf_dlrd_rsp_valid,
    sbf_dlrd_rsp_stop,
    sbf_dlrd_rsp_data,
    det_lwr_valid,
    det_lwr_stop,
    det_lwr_data,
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
    dec_hwr_data,
    out_hrd_req_valid,
    out_hrd_req_stop,
    out_hrd_req_data,
    sbf_hrd_rsp_valid,
    sbf_hrd_rsp_stop,
    sbf_hrd_rsp_data,
    lms_smp_req_valid,
    lms_smp_req_stop,
    lms_smp_req_data,
    sbf_lsmp_rsp_valid,
    sbf_lsmp_rsp_stop,
    sbf_lsmp_rsp_data,
    lms_hd_req_valid,
    lms_hd_req_stop,
    lms_hd_req_data,
    sbf_lhd_rsp_valid,
    sbf_lhd_rsp_stop,
    sbf_lhd_rsp_data
);

  parameter NUM_SLOTS = 6;

  `include "mt_params.vh"

  localparam BEAT_SAMPLES = 8;
  localparam IN_DATA_W = READERS * BEAT_SAMPLES * SAMPLE_W;
  localparam IN_USER_W = 1 + READERS * BEAT_SAMPLES;

  input wire clk;
  input wire rst_n;

  // sample stream
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [IN_DATA_W-1:0] s_axis_tdata;
  input wire [IN_USER_W-1:0] s_axis_tuser;
  input wire [TAG_W-1:0] s_axis_tid;
  input wire s_axis_tlast;
  input wire [PSET_W-1:0] cfg_pset_normal;
  input wire [LMS_SHADOW_VERSION_W-1:0] cfg_lms_version;

  // scheduler
  input wire sch_grant_valid;
  output wire sch_grant_stop;
  input wire [GRANT_W-1:0] sch_grant_data;
  output wire sbf_sev_valid;
  input wire sbf_sev_stop;
  output wire [SEV_W-1:0] sbf_sev_data;
  output wire sbf_bind_valid;
  input wire sbf_bind_stop;
  output wire [TAG_W-1:0] sbf_bind_data;
  input wire sch_kill_sbf_valid;
  output wire sch_kill_sbf_stop;
  input wire [KILL_W-1:0] sch_kill_sbf_data;

  // detector
  input wire det_srd_req_valid;
  output wire det_srd_req_stop;
  input wire [BA_REQ_W-1:0] det_srd_req_data;
  output wire sbf_srd_rsp_valid;
  input wire sbf_srd_rsp_stop;
  output wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  input wire det_lrd_req_valid;
  output wire det_lrd_req_stop;
  input wire [BA_REQ_W-1:0] det_lrd_req_data;
  output wire sbf_dlrd_rsp_valid;
  input wire sbf_dlrd_rsp_stop;
  output wire [LLR_BANKS_W-1:0] sbf_dlrd_rsp_data;
  input wire det_lwr_valid;
  output wire det_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] det_lwr_data;

  // decoder
  input wire dec_lrd_req_valid;
  output wire dec_lrd_req_stop;
  input wire [BA_REQ_W-1:0] dec_lrd_req_data;
  output wire sbf_clrd_rsp_valid;
  input wire sbf_clrd_rsp_stop;
  output wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  input wire dec_lwr_valid;
  output wire dec_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] dec_lwr_data;
  input wire dec_hwr_valid;
  output wire dec_hwr_stop;
  input wire [HD_WR_W-1:0] dec_hwr_data;

  // delivery
  input wire out_hrd_req_valid;
  output wire out_hrd_req_stop;
  input wire [HD_REQ_W-1:0] out_hrd_req_data;
  output wire sbf_hrd_rsp_valid;
  input wire sbf_hrd_rsp_stop;
  output wire [HD_WORD_W-1:0] sbf_hrd_rsp_data;

  // predictor adaptation
  input wire lms_smp_req_valid;
  output wire lms_smp_req_stop;
  input wire [LSR_W-1:0] lms_smp_req_data;
  output wire sbf_lsmp_rsp_valid;
  input wire sbf_lsmp_rsp_stop;
  output wire [SMP_WORD_W-1:0] sbf_lsmp_rsp_data;
  input wire lms_hd_req_valid;
  output wire lms_hd_req_stop;
  input wire [HD_REQ_W-1:0] lms_hd_req_data;
  output wire sbf_lhd_rsp_valid;
  input wire sbf_lhd_rsp_stop;
  output wire [HD_WORD_W-1:0] sbf_lhd_rsp_data;

  wire            word_valid;
  wire [SW_W-1:0] word_data;
  wire            word_take;

  // input framing
  mt_sbuf_in u_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tid        (s_axis_tid),
      .s_axis_tlast      (s_axis_tlast),
      .cfg_pset_normal   (cfg_pset_normal),
      .cfg_lms_version   (cfg_lms_version),
      .sch_grant_valid   (sch_grant_valid),
      .sch_grant_stop    (sch_grant_stop),
      .sch_grant_data    (sch_grant_data),
      .sbf_sev_valid     (sbf_sev_valid),
      .sbf_sev_stop      (sbf_sev_stop),
      .sbf_sev_data      (sbf_sev_data),
      .sbf_bind_valid    (sbf_bind_valid),
      .sbf_bind_stop     (sbf_bind_stop),
      .sbf_bind_data     (sbf_bind_data),
      .sch_kill_sbf_valid(sch_kill_sbf_valid),
      .sch_kill_sbf_stop (sch_kill_sbf_stop),
      .sch_kill_sbf_data (sch_kill_sbf_data),
      .word_valid        (word_valid),
      .word_data         (word_data),
      .word_take         (word_take)
  );

  // sample array
  mt_sbuf_smp #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_smp (
      .clk              (clk),
      .rst_n            (rst_n),
      .det_srd_req_valid(det_srd_req_valid),
      .det_srd_req_stop (det_srd_req_stop),
      .det_srd_req_data (det_srd_req_data),
      .sbf_srd_rsp_valid(sbf_srd_rsp_valid),
      .sbf_srd_rsp_stop (sbf_srd_rsp_stop),
      .sbf_srd_rsp_data (sbf_srd_rsp_data),
      .lms_smp_req_valid (lms_smp_req_valid),
      .lms_smp_req_stop  (lms_smp_req_stop),
      .lms_smp_req_data  (lms_smp_req_data),
      .sbf_lsmp_rsp_valid(sbf_lsmp_rsp_valid),
      .sbf_lsmp_rsp_stop (sbf_lsmp_rsp_stop),
      .sbf_lsmp_rsp_data (sbf_lsmp_rsp_data),
      .word_valid       (word_valid),
      .word_data        (word_data),
      .word_take        (word_take)
  );

  // llr array
  mt_sbuf_llr #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_llr (
      .clk               (clk),
      .rst_n             (rst_n),
      .det_lrd_req_valid (det_lrd_req_valid),
      .det_lrd_req_stop  (det_lrd_req_stop),
      .det_lrd_req_data  (det_lrd_req_data),
      .sbf_dlrd_rsp_valid(sbf_dlrd_rsp_valid),
      .sbf_dlrd_rsp_stop (sbf_dlrd_rsp_stop),
      .sbf_dlrd_rsp_data (sbf_dlrd_rsp_data),
      .det_lwr_valid     (det_lwr_valid),
      .det_lwr_stop      (det_lwr_stop),
      .det_lwr_data      (det_lwr_data),
      .dec_lrd_req_valid (dec_lrd_req_valid),
      .dec_lrd_req_stop  (dec_lrd_req_stop),
      .dec_lrd_req_data  (dec_lrd_req_data),
      .sbf_clrd_rsp_valid(sbf_clrd_rsp_valid),
      .sbf_clrd_rsp_stop (sbf_clrd_rsp_stop),
      .sbf_clrd_rsp_data (sbf_clrd_rsp_data),
      .dec_lwr_valid     (dec_lwr_valid),
      .dec_lwr_stop      (dec_lwr_stop),
      .dec_lwr_data      (dec_lwr_data)
  );

  // hard-decision array
  mt_sbuf_hd #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_hd (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_hwr_valid    (dec_hwr_valid),
      .dec_hwr_stop     (dec_hwr_stop),
      .dec_hwr_data     (dec_hwr_data),
      .out_hrd_req_valid(out_hrd_req_valid),
      .out_hrd_req_stop (out_hrd_req_stop),
      .out_hrd_req_data (out_hrd_req_data),
      .sbf_hrd_rsp_valid(sbf_hrd_rsp_valid),
      .sbf_hrd_rsp_stop (sbf_hrd_rsp_stop),
      .sbf_hrd_rsp_data (sbf_hrd_rsp_data),
      .lms_hd_req_valid (lms_hd_req_valid),
      .lms_hd_req_stop  (lms_hd_req_stop),
      .lms_hd_req_data  (lms_hd_req_data),
      .sbf_lhd_rsp_valid(sbf_lhd_rsp_valid),
      .sbf_lhd_rsp_stop (sbf_lhd_rsp_stop),
      .sbf_lhd_rsp_data (sbf_lhd_rsp_data)
  );

endmodule

`default_nettype wire
