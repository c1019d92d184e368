bind mt_det mt_det_chk u_mt_det_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_dgo_valid(sch_dgo_valid),
    .sch_dgo_stop(sch_dgo_stop),
    .sch_dgo_data(sch_dgo_data),
    .det_ddone_valid(det_ddone_valid),
    .det_ddone_stop(det_ddone_stop),
    .det_ddone_data(det_ddone_data),
    .sch_kill_det_valid(sch_kill_det_valid),
    .sch_kill_det_stop(sch_kill_det_stop),
    .sch_kill_det_data(sch_kill_det_data),
    .det_srd_req_valid(det_srd_req_valid),
    .det_srd_req_stop(det_srd_req_stop),
    .det_srd_req_data(det_srd_req_data),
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
    .subwindow_done(subwindow_done),
    .writer_busy(writer_busy),
    .pass_param(param_q)
);

bind mt_det_engine mt_det_engine_chk #(
    .ADDRESS_W(ALPHA_ADDRESS_W)
) u_mt_det_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alpha_re(acs_backward_valid),
    .alpha_raddr(alpha_read_address),
    .alpha_we(acs_forward_valid),
    .alpha_waddr(alpha_write_address),
    .alpha_use(valid_l0_q),
    .mode(mode),
    .reader_enable(reader_enable_q),
    .metric_busy(
        forward_valid_q || warmup_valid_q || backward_valid_q ||
        acs_forward_valid || acs_warmup_valid || acs_backward_valid)
);
