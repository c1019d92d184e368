`default_nettype none

module mt_det_engine_chk #(
    parameter int ADDRESS_W = 7
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 alpha_re,
    input wire [ADDRESS_W-1:0] alpha_raddr,
    input wire                 alpha_we,
    input wire [ADDRESS_W-1:0] alpha_waddr,
    input wire                 alpha_use
);

  // The register file gives no data for a read of the word written on the same
  // edge, and read data only in the cycle after a read.
  a_alpha_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      alpha_re && alpha_we |-> alpha_raddr != alpha_waddr)
  else $error("%m: alpha store read and write of address %0d in one cycle", alpha_raddr);

  a_alpha_read_use :
  assert property (@(posedge clk) disable iff (!rst_n) alpha_use |-> $past(alpha_re))
  else $error("%m: alpha read data used without a read in the cycle before");

endmodule

`default_nettype wire
