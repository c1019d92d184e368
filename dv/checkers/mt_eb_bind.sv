bind mt_eb mt_eb_chk #(
    .WIDTH(WIDTH)
) u_mt_eb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_stop(in_stop),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_stop(out_stop),
    .out_data(out_data)
);
