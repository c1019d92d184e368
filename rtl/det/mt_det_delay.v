`default_nettype none

module mt_det_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  reg [WIDTH-1:0] stage_q[0:DEPTH-1];
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        stage_q[index] <= {WIDTH{1'b0}};
      end
    end else begin
      stage_q[0] <= in_data;
      for (index = 1; index < DEPTH; index = index + 1) begin
        stage_q[index] <= stage_q[index-1];
      end
    end
  end

  assign out_data = stage_q[DEPTH-1];

endmodule

`default_nettype wire
