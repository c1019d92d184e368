`default_nettype none

module mt_sbuf_queue #(
    parameter WIDTH = 8,
    parameter DEPTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             first_valid,
    input  wire [WIDTH-1:0] first_data,
    input  wire             second_valid,
    input  wire [WIDTH-1:0] second_data,
    output wire             room,
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data,
    input  wire             out_pop
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] ROOM_LIMIT = DEPTH - 2;

  reg     [  WIDTH-1:0] entries     [0:DEPTH-1];
  reg     [  PTR_W-1:0] write_ptr_q;
  reg     [  PTR_W-1:0] read_ptr_q;
  reg     [COUNT_W-1:0] count_q;

  wire    [  PTR_W-1:0] second_ptr;
  wire                  pop;
  wire    [COUNT_W-1:0] push_count;
  integer               index;

  // room for two pushes, so a caller never has to count its own pushes
  assign room = count_q <= ROOM_LIMIT;
  assign out_valid = count_q != {COUNT_W{1'b0}};
  assign out_data = entries[read_ptr_q];

  assign second_ptr = write_ptr_q + 1'b1;
  assign pop = out_pop && out_valid;
  assign push_count = {{(COUNT_W - 1) {1'b0}}, first_valid} +
      {{(COUNT_W - 1) {1'b0}}, first_valid && second_valid};

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q  <= {PTR_W{1'b0}};
      count_q     <= {COUNT_W{1'b0}};
    end else begin
      write_ptr_q <= write_ptr_q + push_count[PTR_W-1:0];
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + push_count - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // entry storage
  always @(posedge clk) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (first_valid && (write_ptr_q == index[PTR_W-1:0])) begin
        entries[index] <= first_data;
      end else if (first_valid && second_valid && (second_ptr == index[PTR_W-1:0])) begin
        entries[index] <= second_data;
      end
    end
  end

endmodule

`default_nettype wire
