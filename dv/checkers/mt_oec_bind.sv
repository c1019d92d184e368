bind mt_oec mt_oec_chk #(
    .WORDS(WORDS)
) u_oec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .out_col_valid(out_col_valid),
    .out_col_stop(out_col_stop),
    .out_col_data(out_col_data),
    .oec_rcp_valid(oec_rcp_valid),
    .oec_rcp_stop(oec_rcp_stop),
    .oec_rcp_data(oec_rcp_data),
    .oec_rbt_valid(oec_rbt_valid),
    .oec_rbt_stop(oec_rbt_stop),
    .oec_rbt_data(oec_rbt_data),
    .reg_open_valid(reg_open_valid),
    .reg_open_data(reg_open_data),
    .frozen(frozen),
    .col_read({
      collect_beat && col_ctx == 2'd3,
      collect_beat && col_ctx == 2'd2,
      collect_beat && col_ctx == 2'd1,
      collect_beat && col_ctx == 2'd0
    }),
    .col_read_word(a_word_q),
    .col_write({w_valid_q && w_ctx_q == 2'd3, w_valid_q && w_ctx_q == 2'd2, w_valid_q && w_ctx_q == 2'd1, w_valid_q && w_ctx_q == 2'd0}),
    .col_write_word(w_word_q),
    .written0(written[0]),
    .written1(written[1]),
    .written2(written[2]),
    .written3(written[3]),
    .ctx_state(oec_ctx_state),
    .busy(oec_rbd_busy),
    .member_drop(oec_member_drop),
    .group_broken(oec_group_broken)
);

bind mt_oec_rbd mt_oec_rbd_chk #(
    .WORDS(WORDS)
) u_rbd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(reg_rbc_valid),
    .cmd_data(reg_rbc_data),
    .kill_valid(reg_rkill_valid),
    .kill_tag(reg_rkill_tag),
    .rdone(out_rdone),
    .busy(busy_q),
    .freeze(freeze_q),
    .read(rbd_read),
    .hand_valid(rcp_in_valid),
    .hand_stop(rcp_in_stop),
    .rcp_valid(oec_rcp_valid),
    .rcp_stop(oec_rcp_stop),
    .rcp_data(oec_rcp_data),
    .rbt_valid(oec_rbt_valid),
    .rbt_stop(oec_rbt_stop),
    .rbt_data(oec_rbt_data)
);
