bind mt_top mt_chan_chk #(
    .WIDTH(GRANT_W)
) u_chk_sch_grant (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_grant_valid),
    .stop (sch_grant_stop),
    .data (sch_grant_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(SEV_W)
) u_chk_sbf_sev (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sbf_sev_valid),
    .stop (sbf_sev_stop),
    .data (sbf_sev_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(TAG_W)
) u_chk_sbf_bind (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sbf_bind_valid),
    .stop (sbf_bind_stop),
    .data (sbf_bind_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(LKP_W)
) u_chk_sch_lkp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_lkp_valid),
    .stop (sch_lkp_stop),
    .data (sch_lkp_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(CMD_W)
) u_chk_reg_cmd (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(reg_cmd_valid),
    .stop (reg_cmd_stop),
    .data (reg_cmd_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(QAB_W)
) u_chk_reg_qab (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(reg_qab_valid),
    .stop (reg_qab_stop),
    .data (reg_qab_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(DGO_W)
) u_chk_sch_dgo (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_dgo_valid),
    .stop (sch_dgo_stop),
    .data (sch_dgo_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(DDONE_W)
) u_chk_det_ddone (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(det_ddone_valid),
    .stop (det_ddone_stop),
    .data (det_ddone_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(CGO_W)
) u_chk_sch_cgo (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_cgo_valid),
    .stop (sch_cgo_stop),
    .data (sch_cgo_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(CDONE_W)
) u_chk_dec_cdone (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(dec_cdone_valid),
    .stop (dec_cdone_stop),
    .data (dec_cdone_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(KILL_W)
) u_chk_sch_kill_sbf (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_kill_sbf_valid),
    .stop (sch_kill_sbf_stop),
    .data (sch_kill_sbf_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(KILL_W)
) u_chk_sch_kill_det (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_kill_det_valid),
    .stop (sch_kill_det_stop),
    .data (sch_kill_det_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(KILL_W)
) u_chk_sch_kill_dec (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_kill_dec_valid),
    .stop (sch_kill_dec_stop),
    .data (sch_kill_dec_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(KILL_W)
) u_chk_sch_kill_out (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_kill_out_valid),
    .stop (sch_kill_out_stop),
    .data (sch_kill_out_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(CPL_W)
) u_chk_sch_cpl (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_cpl_valid),
    .stop (sch_cpl_stop),
    .data (sch_cpl_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(REL_W)
) u_chk_out_rel (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(out_rel_valid),
    .stop (out_rel_stop),
    .data (out_rel_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(REC_W)
) u_chk_out_rec (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(out_rec_valid),
    .stop (out_rec_stop),
    .data (out_rec_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(BA_REQ_W)
) u_chk_det_srd_req (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(det_srd_req_valid),
    .stop (det_srd_req_stop),
    .data (det_srd_req_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(SMP_BANKS_W),
    .DATA_KNOWN(1'b0)
) u_chk_sbf_srd_rsp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sbf_srd_rsp_valid),
    .stop (sbf_srd_rsp_stop),
    .data (sbf_srd_rsp_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(BA_REQ_W)
) u_chk_det_lrd_req (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(det_lrd_req_valid),
    .stop (det_lrd_req_stop),
    .data (det_lrd_req_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(LLR_BANKS_W),
    .DATA_KNOWN(1'b0)
) u_chk_sbf_dlrd_rsp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sbf_dlrd_rsp_valid),
    .stop (sbf_dlrd_rsp_stop),
    .data (sbf_dlrd_rsp_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(BA_LLR_WR_W)
) u_chk_det_lwr (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(det_lwr_valid),
    .stop (det_lwr_stop),
    .data (det_lwr_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(BA_REQ_W)
) u_chk_dec_lrd_req (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(dec_lrd_req_valid),
    .stop (dec_lrd_req_stop),
    .data (dec_lrd_req_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(LLR_BANKS_W),
    .DATA_KNOWN(1'b0)
) u_chk_sbf_clrd_rsp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sbf_clrd_rsp_valid),
    .stop (sbf_clrd_rsp_stop),
    .data (sbf_clrd_rsp_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(BA_LLR_WR_W)
) u_chk_dec_lwr (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(dec_lwr_valid),
    .stop (dec_lwr_stop),
    .data (dec_lwr_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(HD_WR_W)
) u_chk_dec_hwr (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(dec_hwr_valid),
    .stop (dec_hwr_stop),
    .data (dec_hwr_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(HD_REQ_W)
) u_chk_out_hrd_req (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(out_hrd_req_valid),
    .stop (out_hrd_req_stop),
    .data (out_hrd_req_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(HD_WORD_W),
    .DATA_KNOWN(1'b0)
) u_chk_sbf_hrd_rsp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sbf_hrd_rsp_valid),
    .stop (sbf_hrd_rsp_stop),
    .data (sbf_hrd_rsp_data)
);

bind mt_sched mt_ctl_chk #(
    .NUM_SLOTS(NUM_SLOTS),
    .DET_PARAM_W(DET_PARAM_W),
    .EWIN_W(EWIN_W)
) u_ctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_state(slot_state),
    .slot_tag(slot_tag),
    .slot_bound(slot_bound),
    .slot_killed(slot_killed),
    .slot_cpl_pend(slot_cpl_pend),
    .slot_kill_pend(slot_kill_pend),
    .slot_kill_flight(slot_kill_flight),
    .grant_valid(sch_grant_valid),
    .grant_stop(sch_grant_stop),
    .grant_slot(sch_grant_data),
    .sev_valid(sbf_sev_valid),
    .sev_stop(sbf_sev_stop),
    .sev_kind(sbf_sev_data[SEV_KIND_LSB]),
    .sev_slot(sbf_sev_data[SEV_SLOT_LSB+:SLOT_W]),
    .sev_param(sbf_sev_data[SEV_PSET_LSB+:DET_PARAM_W]),
    .lkp_valid(sch_lkp_valid),
    .lkp_stop(sch_lkp_stop),
    .lkp_slot(sch_lkp_data[LKP_SLOT_LSB+:SLOT_W]),
    .cmd_valid(reg_cmd_valid),
    .cmd_stop(reg_cmd_stop),
    .cmd_kind(reg_cmd_data[CMD_KIND_LSB+:2]),
    .cmd_slot(reg_cmd_data[CMD_SLOT_LSB+:SLOT_W]),
    .cmd_flags({reg_cmd_data[CMD_HOLD_LSB], reg_cmd_data[CMD_IN_ORDER_LSB]}),
    .rjob_valid(rec_rjob_valid),
    .rjob_stop(rec_rjob_stop),
    .rjob_slot(rec_rjob_data[RJ_SLOT_LSB+:SLOT_W]),
    .rjob_tag(rec_rjob_data[RJ_TAG_LSB+:TAG_W]),
    .rjob_param(rec_rjob_data[RJ_PSET_LSB+:DET_PARAM_W]),
    .rjob_ewin(rec_rjob_data[RJ_EWIN_LSB+:EWIN_W]),
    .dgo_valid(sch_dgo_valid),
    .dgo_stop(sch_dgo_stop),
    .dgo_slot(sch_dgo_data[DGO_SLOT_LSB+:SLOT_W]),
    .dgo_param(sch_dgo_data[DGO_PARAM_LSB+:DET_PARAM_W]),
    .dgo_ewin(sch_dgo_data[DGO_EWIN_LSB+:EWIN_W]),
    .ddone_valid(det_ddone_valid),
    .ddone_stop(det_ddone_stop),
    .ddone_slot(det_ddone_data[DDONE_SLOT_LSB+:SLOT_W]),
    .cgo_valid(sch_cgo_valid),
    .cgo_stop(sch_cgo_stop),
    .cgo_slot(sch_cgo_data[CGO_SLOT_LSB+:SLOT_W]),
    .cdone_valid(dec_cdone_valid),
    .cdone_stop(dec_cdone_stop),
    .cdone_slot(dec_cdone_data[CDONE_SLOT_LSB+:SLOT_W]),
    .cpl_valid(sch_cpl_valid),
    .cpl_stop(sch_cpl_stop),
    .cpl_slot(sch_cpl_data[CPL_SLOT_LSB+:SLOT_W]),
    .rel_valid(out_rel_valid),
    .rel_stop(out_rel_stop),
    .rel_slot(out_rel_data[REL_SLOT_LSB+:SLOT_W]),
    .rel_train(out_rel_data[REL_TRAIN_LSB])
);

bind mt_out mt_out_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cpl_valid(sch_cpl_valid),
    .cpl_data(sch_cpl_data),
    .qab_valid(reg_qab_valid),
    .qab_stop(reg_qab_stop),
    .qab_tag(reg_qab_data),
    .kill_valid(sch_kill_out_valid),
    .kill_slot(sch_kill_out_data),
    .live_valid(sch_live_valid),
    .live_seq(sch_live_seq),
    .rel_valid(out_rel_valid),
    .rel_stop(out_rel_stop),
    .rel_slot(out_rel_data[REL_SLOT_LSB+:SLOT_W]),
    .rec_valid(out_rec_valid),
    .rec_stop(out_rec_stop),
    .rec_data(out_rec_data),
    .m_valid(m_axis_tvalid),
    .m_ready(m_axis_tready),
    .m_last(m_axis_tlast),
    .m_user(m_axis_tuser),
    .m_data(m_axis_tdata),
    .member_map(reg_member_map),
    .col_valid(out_col_valid),
    .col_stop(out_col_stop),
    .col_data(out_col_data),
    .rcp_take(rcp_take),
    .rcp_data(rcp_data),
    .rbt_valid(oec_rbt_valid),
    .rbt_stop(oec_rbt_stop),
    .rbt_last(oec_rbt_data[RBT_LAST_LSB]),
    .rkill_valid(reg_rkill_valid),
    .rkill_tag(reg_rkill_tag),
    .rdone(out_rdone),
    .okill_valid(reg_okill_valid),
    .okill_tag(reg_okill_tag),
    .start_slot(start_slot),
    .start_qab(start_qab),
    .start_rebuilt(start_qab && head_rebuilt),
    .start_index(pick_slot),
    .engine_idle(eng_q == ENG_IDLE),
    .engine_send(eng_q == ENG_SEND),
    .m_hold(m_hold)
);

bind mt_reg_tags mt_reg_tags_chk #(
    .BIND_DEPTH(BIND_DEPTH)
) u_tags_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_tag(wr_tag),
    .wr_new_tag(wr_new_tag),
    .write_push(write_push),
    .write_abort(write_abort),
    .write_release(write_release),
    .write_recover(write_recover),
    .write_unreserve(write_unreserve),
    .abort_unknown(abort_unknown),
    .push_reject(push_reject),
    .job_count(job_count),
    .bind_valid(sbf_bind_valid),
    .bind_stop(sbf_bind_stop),
    .bind_tag(sbf_bind_data),
    .bind_job(bind_job),
    .bind_unknown(bind_unknown),
    .lkp_valid(sch_lkp_valid),
    .lkp_stop(sch_lkp_stop),
    .lkp_tag(sch_lkp_data[LKP_TAG_LSB+:TAG_W]),
    .lkp_job(lkp_job),
    .cmd_valid(reg_cmd_valid),
    .cmd_stop(reg_cmd_stop),
    .cmd_kind(reg_cmd_data[CMD_KIND_LSB+:2]),
    .cmd_tag(reg_cmd_data[CMD_TAG_LSB+:TAG_W]),
    .qab_in_valid(u_qab_eb.in_valid),
    .qab_in_stop(u_qab_eb.in_stop),
    .qab_in_tag(u_qab_eb.in_data),
    .qab_valid(reg_qab_valid),
    .qab_stop(reg_qab_stop),
    .qab_tag(reg_qab_data),
    .rec_take(rec_take),
    .rec_tag(rec_tag),
    .rec_slotted(rec_slot != SLOT_NONE),
    .rec_keep_held(rec_keep_held),
    .watch_tag(8'd0)
);

bind mt_reg_oec mt_reg_oec_chk #(
    .NUM_SLOTS(NUM_SLOTS),
    .MB_W(MB_W),
    .OPN_W(OPN_W),
    .RBC_W(RBC_W),
    .EGR_W(EGR_W)
) u_oec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .pwdata(pwdata),
    .setup_write(setup_write),
    .write_abort(write_abort),
    .tag_in_use(tag_in_use),
    .abort_other(abort_other),
    .abort_unknown(abort_unknown),
    .lkp_job(lkp_job),
    .rec_take(rec_take),
    .rec_tag(rec_tag),
    .oec_rbd_busy(oec_rbd_busy),
    .reg_open_valid(reg_open_valid),
    .reg_open_data(reg_open_data),
    .reg_rbc_valid(reg_rbc_valid),
    .reg_rbc_data(reg_rbc_data),
    .reg_rkill_valid(reg_rkill_valid),
    .reg_rkill_tag(reg_rkill_tag),
    .cfg_enc_group(cfg_enc_group),
    .cfg_enc_group_write(cfg_enc_group_write),
    .reg_member_map(reg_member_map)
);

bind mt_top mt_chan_chk #(
    .WIDTH(COL_W)
) u_chk_out_col (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(out_col_valid),
    .stop (out_col_stop),
    .data (out_col_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(RCP_W)
) u_chk_oec_rcp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(oec_rcp_valid),
    .stop (oec_rcp_stop),
    .data (oec_rcp_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(RBT_W)
) u_chk_oec_rbt (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(oec_rbt_valid),
    .stop (oec_rbt_stop),
    .data (oec_rbt_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(RC_W)
) u_chk_reg_rcmd (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(reg_rcmd_valid),
    .stop (reg_rcmd_stop),
    .data (reg_rcmd_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(RJ_W)
) u_chk_rec_rjob (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(rec_rjob_valid),
    .stop (rec_rjob_stop),
    .data (rec_rjob_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(DGO_W)
) u_chk_rec_dgo (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(rec_dgo_valid),
    .stop (rec_dgo_stop),
    .data (rec_dgo_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(BA_REQ_W)
) u_chk_rec_srd_req (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(rec_srd_req_valid),
    .stop (rec_srd_req_stop),
    .data (rec_srd_req_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(SMP_BANKS_W),
    .DATA_KNOWN(1'b0)
) u_chk_rec_srd_rsp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(rec_srd_rsp_valid),
    .stop (rec_srd_rsp_stop),
    .data (rec_srd_rsp_data)
);

bind mt_out mt_out_lms_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_out_lms_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cpl_valid(sch_cpl_valid),
    .cpl_data(sch_cpl_data),
    .start_slot(start_slot),
    .start_qab(start_qab),
    .start_index(pick_slot),
    .m_valid(m_axis_tvalid),
    .m_ready(m_axis_tready),
    .m_last(m_axis_tlast),
    .m_user(m_axis_tuser),
    .rec_valid(out_rec_valid),
    .rec_stop(out_rec_stop),
    .rec_data(out_rec_data),
    .rel_valid(out_rel_valid),
    .rel_stop(out_rel_stop),
    .rel_data(out_rel_data),
    .cfg_lms(cfg_lms),
    .place_free(lms_place_free),
    .places(out_lms_places),
    .train(train)
);

bind mt_reg mt_reg_lms_chk u_lms_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pslverr(pslverr),
    .cfg_pset_normal(cfg_pset_normal),
    .cfg_lms(cfg_lms),
    .cfg_lms_version(cfg_lms_version),
    .lms_pub_valid(lms_pub_valid),
    .lms_pub_stop(lms_pub_stop),
    .lms_pub_data(lms_pub_data),
    .reg_lan_valid(reg_lan_valid),
    .reg_lan_stop(reg_lan_stop),
    .reg_lan_data(reg_lan_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(LGO_W)
) u_chk_sch_lms_go (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sch_lms_go_valid),
    .stop (sch_lms_go_stop),
    .data (sch_lms_go_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(LDN_W)
) u_chk_lms_done (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(lms_done_valid),
    .stop (lms_done_stop),
    .data (lms_done_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(LSR_W)
) u_chk_lms_smp_req (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(lms_smp_req_valid),
    .stop (lms_smp_req_stop),
    .data (lms_smp_req_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(SMP_WORD_W)
) u_chk_sbf_lsmp_rsp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sbf_lsmp_rsp_valid),
    .stop (sbf_lsmp_rsp_stop),
    .data (sbf_lsmp_rsp_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(HD_REQ_W)
) u_chk_lms_hd_req (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(lms_hd_req_valid),
    .stop (lms_hd_req_stop),
    .data (lms_hd_req_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(HD_WORD_W)
) u_chk_sbf_lhd_rsp (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(sbf_lhd_rsp_valid),
    .stop (sbf_lhd_rsp_stop),
    .data (sbf_lhd_rsp_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(LPB_W)
) u_chk_lms_pub (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(lms_pub_valid),
    .stop (lms_pub_stop),
    .data (lms_pub_data)
);

bind mt_top mt_chan_chk #(
    .WIDTH(LAN_W)
) u_chk_reg_lan (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(reg_lan_valid),
    .stop (reg_lan_stop),
    .data (reg_lan_data)
);

bind mt_sched mt_sched_abort_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_abort_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot_tag(slot_tag),
    .slot_killed(slot_killed),
    .ev_abort(ev_abort),
    .cmd_valid(reg_cmd_valid),
    .cmd_stop(reg_cmd_stop),
    .cmd_kind(reg_cmd_data[CMD_KIND_LSB+:2]),
    .cmd_tag(reg_cmd_data[CMD_TAG_LSB+:TAG_W]),
    .rel_valid(out_rel_valid),
    .rel_stop(out_rel_stop),
    .rel_slot(out_rel_data[REL_SLOT_LSB+:SLOT_W]),
    .rel_aborted(out_rel_data[REL_ABORTED_LSB])
);
