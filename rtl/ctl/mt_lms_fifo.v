`default_nettype none

module mt_lms_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 2,
    parameter PARTS = 1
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
  localparam PART_W = WIDTH / PARTS;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] head_data;
  output wire [COUNT_W-1:0] count;

  reg [PTR_W-1:0] write_q;
  reg [PTR_W-1:0] read_q;
  reg [COUNT_W-1:0] count_q;

  genvar part;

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

  // Wide words are kept in PARTS arrays of equal width, so that each array
  // stays under the size that synthesis accepts as a flop memory.
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      reg [PART_W-1:0] word_q[0:DEPTH-1];
      reg [PART_W-1:0] head;
      integer i;

      always @(posedge clk) begin
        if (push) begin
          word_q[write_q] <= push_data[part*PART_W+:PART_W];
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

      assign head_data[part*PART_W+:PART_W] = head;
    end
  endgenerate
  assign count = count_q;

endmodule

`default_nettype wire
