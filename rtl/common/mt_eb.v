`default_nettype none

module mt_eb #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_stop,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_stop,
    output wire [WIDTH-1:0] out_data
);

  reg              main_valid_q;
  reg  [WIDTH-1:0] main_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;

  wire             in_transfer;
  wire             main_free;

  // stop is the full flag of the second entry
  assign in_stop     = skid_valid_q;
  assign out_valid   = main_valid_q;
  assign out_data    = main_data_q;

  assign in_transfer = in_valid && !skid_valid_q;
  assign main_free   = !main_valid_q || !out_stop;

  // valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q <= skid_valid_q || in_transfer;
      skid_valid_q <= 1'b0;
    end else if (in_transfer) begin
      skid_valid_q <= 1'b1;
    end
  end

  // data registers
  always @(posedge clk) begin
    if (main_free) begin
      if (skid_valid_q) begin
        main_data_q <= skid_data_q;
      end else if (in_transfer) begin
        main_data_q <= in_data;
      end
    end else if (in_transfer) begin
      skid_data_q <= in_data;
    end
  end

endmodule

`default_nettype wire
