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

  localparam int WORDS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem[DEPTH];

  // The platform promises read data only in the cycle after a read. Every other
  // cycle gets X, or fresh random bits under Verilator, which has no X, so a
  // design that relies on held data fails in both simulators.
  function automatic logic [WIDTH-1:0] undefined_word();
`ifdef VERILATOR
    logic [WORDS*32-1:0] bits;
    for (int word = 0; word < WORDS; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return bits[WIDTH-1:0];
`else
    return 'x;
`endif
  endfunction

`ifdef VERILATOR
  initial rd_out = undefined_word();
`endif

  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      $error("%m: unknown control ce_in=%b we_in=%b addr_in=%h", ce_in, we_in, addr_in);
      rd_out <= undefined_word();
    end else if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      if (ce_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= undefined_word();
    end
  end

endmodule

`default_nettype wire
