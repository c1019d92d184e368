`default_nettype none

module mt_chan_chk #(
    parameter int WIDTH = 8,
    parameter bit DATA_KNOWN = 1'b1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             valid,
    input wire             stop,
    input wire [WIDTH-1:0] data
);

  // handshake known
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, stop}))
  else $error("%m: valid or stop unknown (valid=%b stop=%b)", valid, stop);

  // retry holds valid and data
  a_retry_holds_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid && stop |=> valid)
  else $error("%m: valid dropped during retry");

  a_retry_holds_data :
  assert property (@(posedge clk) disable iff (!rst_n) valid && stop |=> $stable(data))
  else $error("%m: data changed during retry");

  // Data that is allowed to carry unknown bits (a word read after a write, say)
  // needs DATA_KNOWN set to zero on that channel.
  if (DATA_KNOWN) begin : g_data_known
    a_data_known :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
    else $error("%m: unknown data in a valid cycle");
  end

  c_transfer :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !stop);

  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) valid && stop);

endmodule

`default_nettype wire
