`default_nettype none

module ICGx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);

  logic enable_latched;

  // open while CLK is low
  always_latch begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end

  // no procedural step between CLK and GCLK
  assign GCLK = CLK & enable_latched;

endmodule

`default_nettype wire
