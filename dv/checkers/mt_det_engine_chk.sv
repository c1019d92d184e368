`default_nettype none

module mt_det_engine_chk (
    clk,
    rst_n,
    alpha_re,
    alpha_raddr,
    alpha_we,
    alpha_waddr,
    alpha_use,
    mode,
    reader_enable,
    metric_busy
);

  `include "mt_params.vh"

  parameter int ADDRESS_W = 7;

  input wire clk;
  input wire rst_n;
  input wire alpha_re;
  input wire [ADDRESS_W-1:0] alpha_raddr;
  input wire alpha_we;
  input wire [ADDRESS_W-1:0] alpha_waddr;
  input wire alpha_use;
  input wire [MODE_W-1:0] mode;
  input wire [READERS-1:0] reader_enable;
  input wire metric_busy;

  logic [READERS-1:0] expected_enable;

  // The register file gives no data for a read of the word written on the same
  // edge, and read data only in the cycle after a read.
  a_alpha_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      alpha_re && alpha_we |-> alpha_raddr != alpha_waddr)
  else $error("%m: alpha store read and write of address %0d in one cycle", alpha_raddr);

  a_alpha_read_use :
  assert property (@(posedge clk) disable iff (!rst_n) alpha_use |-> $past(alpha_re))
  else $error("%m: alpha read data used without a read in the cycle before");

  // Branch metrics in flight take the readers of the pass mode, and mode 3
  // acts as reader 0 alone.
  assign expected_enable = (mode == MODE_READER1) ? 2'b10 : (mode == MODE_JOINT) ? 2'b11 : 2'b01;

  a_mode_readers :
  assert property (@(posedge clk) disable iff (!rst_n)
      metric_busy |-> reader_enable == expected_enable)
  else $error("%m: readers %b in the branch metric, mode %0d", reader_enable, mode);

  a_mode_steady :
  assert property (@(posedge clk) disable iff (!rst_n) metric_busy |-> $stable(mode))
  else $error("%m: mode changed while branch metrics were in flight");

endmodule

`default_nettype wire
