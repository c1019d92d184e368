`default_nettype none

module mt_clk_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef MT_USE_MACROS
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  reg en_latched;

  // transparent while clk is low, so the enable settles before the edge
  always @(clk or en or test_en) begin
    if (!clk) begin
      en_latched <= en | test_en;
    end
  end

  assign gclk = clk & en_latched;
`endif

endmodule

`default_nettype wire
