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
    .pass_param(param_q),
    .engine_clocks_on(engine_clocks_on),
    .engine_clock_en(engine_clock_en),
    .engine_empty(engine_empty),
    .detector_idle(detector_idle),
    .idle_next(idle_next),
    .engine_input_valid(fill_sample_valid | fill_llr_valid |
        {NUM_ENGINES{forward_valid || warmup_valid || backward_valid || history_copy ||
        edge_capture}})
);

bind mt_det_fetch mt_det_fetch_chk #(
    .INFO_W(INFO_W)
) u_mt_det_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue_info(issue_info_q),
    .issue_lookup(access_info(issued_q))
);

bind mt_det_engine mt_det_engine_chk #(
    .ADDRESS_W(ALPHA_ADDRESS_W),
    .VALIDS(5 + ISSUE_VALIDS * ISSUE_LATENCY + 1 + 11 + 1),
    .STATIC_W($bits(
        {ideal_0, ideal_1, ideal_2, coef_1, coef_2, dshift, ashift, oshift, oscale, mode}
    )),
    .COPY_SOURCE_W($bits({coef_1_q, coef_2_q, dshift_q, oshift_q, oscale_q}))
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
        acs_forward_valid || acs_warmup_valid || acs_backward_valid),
    .clock_en(clock_en),
    .empty(empty),
    .empty_next(empty_next),
    .valids({
      history_copy_q,
      forward_valid_q,
      warmup_valid_q,
      backward_valid_q,
      edge_capture_q,
      issue_valid_q[0],
      issue_valid_q[1],
      issue_valid_q[2],
      issue_valid_q[3],
      issue_valid_q[4],
      issue_valid_q[5],
      issue_valid_q[6],
      issue_valid_q[7],
      valid_l0_q,
      u_llr.valid_q,
      done_q
    }),
    .inputs_valid(fill_sample_valid || fill_llr_valid || history_copy || forward_valid ||
        warmup_valid || backward_valid || edge_capture),
    .issue_inputs_valid(history_copy || forward_valid || warmup_valid || backward_valid ||
        edge_capture),
    .output_taken(subwindow_done),
    .static_inputs({
      ideal_0, ideal_1, ideal_2, coef_1, coef_2, dshift, ashift, oshift, oscale, mode
    }),
    .copy_sources({coef_1_q, coef_2_q, dshift_q, oshift_q, oscale_q})
);
