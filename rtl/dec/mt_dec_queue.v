`default_nettype none

module mt_dec_queue (
    clk,
    rst_n,
    in_valid,
    in_stop,
    in_data,
    out_valid,
    out_stop,
    out_data
);

  parameter WIDTH = 8;
  parameter STAGES = 2;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_stop;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_stop;
  output wire [WIDTH-1:0] out_data;

  wire [STAGES:0] link_valid;
  wire [STAGES:0] link_stop;
  wire [(STAGES+1)*WIDTH-1:0] link_data;

  assign link_valid[0] = in_valid;
  assign in_stop = link_stop[0];
  assign link_data[WIDTH-1:0] = in_data;
  assign out_valid = link_valid[STAGES];
  assign link_stop[STAGES] = out_stop;
  assign out_data = link_data[STAGES*WIDTH+:WIDTH];

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      mt_eb #(
          .WIDTH(WIDTH)
      ) u_eb (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(link_valid[stage]),
          .in_stop(link_stop[stage]),
          .in_data(link_data[stage*WIDTH+:WIDTH]),
          .out_valid(link_valid[stage+1]),
          .out_stop(link_stop[stage+1]),
          .out_data(link_data[(stage+1)*WIDTH+:WIDTH])
      );
    end
  endgenerate

endmodule

`default_nettype wire
