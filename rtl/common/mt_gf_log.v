`default_nettype none

// GF(2^8) logarithm and antilogarithm by table, alpha = 0x02
module mt_gf_log (
    log_in,
    log_out,
    exp_in,
    exp_out
);

  localparam SYM_W = 8;

  input wire [SYM_W-1:0] log_in;
  output wire [SYM_W-1:0] log_out;
  input wire [SYM_W-1:0] exp_in;
  output wire [SYM_W-1:0] exp_out;

  `include "mt_gf_tables.vh"

  assign log_out = gf_log(log_in);
  assign exp_out = gf_exp(exp_in);

endmodule

`default_nettype wire
