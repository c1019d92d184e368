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

  logic [WIDTH-1:0] mem[DEPTH];

  // read port, which samples the array ahead of a write on the same edge
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%m: unknown read control ren_in=%b raddr_in=%h", ren_in, raddr_in);
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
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
