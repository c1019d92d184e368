`default_nettype none

module mt_eb #(
    parameter WIDTH = 8,
    parameter EAGER_LOAD = 0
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
  // With EAGER_LOAD a free entry takes the input data every cycle and the valid
  // only sets its flag, which keeps a late valid out of the enables of wide
  // data. A word held by a set flag never changes.
  generate
    if (EAGER_LOAD) begin : g_eager
      always @(posedge clk) begin
        if (main_free) begin
          main_data_q <= skid_valid_q ? skid_data_q : in_data;
        end
        if (!skid_valid_q) begin
          skid_data_q <= in_data;
        end
      end
    end else begin : g_on_valid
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
    end
  endgenerate

endmodule

`default_nettype wire
