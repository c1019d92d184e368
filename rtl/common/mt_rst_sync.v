`default_nettype none

module mt_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out,
    output wire ready_out
);

  reg meta_q;
  reg sync_q;

  // The APB ready is a stage of its own after the last one, so that the first
  // stage feeds a single register and the ready output has its own driver.
  reg ready_q;

  assign rst_n_out = sync_q;
  assign ready_out = ready_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_q  <= 1'b0;
      sync_q  <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      meta_q  <= 1'b1;
      sync_q  <= meta_q;
      ready_q <= sync_q;
    end
  end

endmodule

`default_nettype wire
