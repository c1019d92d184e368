`default_nettype none

module mt_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out,
    output wire ready_out
);

  reg meta_q;
  reg sync_q;

  // A copy of the last stage drives the APB ready alone, because the fan-out
  // of the synchronized reset made that output path miss the clock. The
  // attribute keeps synthesis from joining the two equal registers.
  (* keep *) reg ready_q;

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
      ready_q <= meta_q;
    end
  end

endmodule

`default_nettype wire
