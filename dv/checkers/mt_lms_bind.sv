bind mt_lms mt_lms_chk u_lms_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .reg_lan_data(reg_lan_data),
    .queue_count(count_q),
    .commit(commit)
);

bind mt_lms_upd mt_lms_upd_chk #(
    .Q_W(Q_W)
) u_upd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .commit(commit),
    .commit_readers(commit_readers),
    .seed(seed),
    .seed_readers(seed_readers),
    .reading(reading_q),
    .state1({q1_q[15], q1_q[14], q1_q[13], q1_q[12], q1_q[11], q1_q[10], q1_q[9], q1_q[8], q1_q[7], q1_q[6], q1_q[5], q1_q[4], q1_q[3], q1_q[2], q1_q[1], q1_q[0]}),
    .state2({q2_q[15], q2_q[14], q2_q[13], q2_q[12], q2_q[11], q2_q[10], q2_q[9], q2_q[8], q2_q[7], q2_q[6], q2_q[5], q2_q[4], q2_q[3], q2_q[2], q2_q[1], q2_q[0]})
);
