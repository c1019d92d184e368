`default_nettype none

module mt_model_fakeregfile #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64
) (
    input  wire                      rclk,
    input  wire                      ren_in,
    input  wire  [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  wire                      wclk,
    input  wire                      wen_in,
    input  wire  [$clog2(DEPTH)-1:0] waddr_in,
    input  wire  [        WIDTH-1:0] wdata_in,
    input  wire  [        WIDTH-1:0] wmask_in
);

  localparam int WORDS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem       [DEPTH];
  logic             collision;

  // The platform promises read data only in the cycle after a read, and nothing
  // for a read of the word written on the same edge. Those cycles get X, or
  // fresh random bits under Verilator, which has no X.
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
  initial rdata_out = undefined_word();
`endif

  // The collision test samples the write port on the read edge, which holds
  // because the RAM wrapper drives rclk and wclk from one clock.
  assign collision = wen_in && (waddr_in == raddr_in);

  // read port
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%m: unknown read control ren_in=%b raddr_in=%h", ren_in, raddr_in);
      rdata_out <= undefined_word();
    end else if (ren_in && collision !== 1'b0) begin
      rdata_out <= undefined_word();
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= undefined_word();
    end
  end

  // write port
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%m: unknown write control wen_in=%b waddr_in=%h", wen_in, waddr_in);
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule

`default_nettype wire
