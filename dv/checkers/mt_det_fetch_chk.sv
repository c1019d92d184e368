`default_nettype none

module mt_det_fetch_chk (
    clk,
    rst_n,
    issue_info,
    issue_lookup
);

  parameter int INFO_W = 11;

  input wire clk;
  input wire rst_n;
  input wire [INFO_W-1:0] issue_info;
  input wire [INFO_W-1:0] issue_lookup;

  // the access looked up ahead is always the one of the current count
  a_lookahead :
  assert property (@(posedge clk) disable iff (!rst_n) issue_info == issue_lookup)
  else $error("%m: access %h looked up ahead, the count gives %h", issue_info, issue_lookup);

endmodule

`default_nettype wire
