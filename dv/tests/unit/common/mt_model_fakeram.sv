`default_nettype none

module mt_model_fakeram #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  wire                      clk,
    input  wire                      ce_in,
    input  wire                      we_in,
    input  wire  [$clog2(DEPTH)-1:0] addr_in,
    input  wire  [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // output holds while the macro is idle and is undefined after a write
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      $error("%m: unknown control ce_in=%b we_in=%b addr_in=%h", ce_in, we_in, addr_in);
      rd_out <= 'x;
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

`default_nettype wire
