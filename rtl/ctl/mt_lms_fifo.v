`default_nettype none

module mt_lms_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 2
) (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head_data,
    count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] head_data;
  output wire [COUNT_W-1:0] count;

  reg [WIDTH-1:0] word_q[0:DEPTH-1];
  reg [PTR_W-1:0] write_q;
  reg [PTR_W-1:0] read_q;
  reg [COUNT_W-1:0] count_q;
  reg [WIDTH-1:0] head;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= {PTR_W{1'b0}};
      read_q  <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_q <= (write_q == LAST) ? {PTR_W{1'b0}} : write_q + 1'b1;
      end
      if (pop) begin
        read_q <= (read_q == LAST) ? {PTR_W{1'b0}} : read_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      word_q[write_q] <= push_data;
    end
  end

  // a pointer past the last word reads word 0, so no read is undefined
  always @(*) begin
    head = word_q[0];
    for (i = 1; i < DEPTH; i = i + 1) begin
      if (read_q == i[PTR_W-1:0]) begin
        head = word_q[i];
      end
    end
  end

  assign head_data = head;
  assign count = count_q;

endmodule

`default_nettype wire
