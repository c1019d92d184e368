`default_nettype none

module mt_oec_sums #(
    parameter WORDS = 264
) (
    clk,
    rst_n,
    clear,
    col_read,
    col_read_word,
    col_write,
    col_write_word,
    col_delta,
    rbd_read,
    rbd_read_word,
    read_data,
    written
);

  `include "mt_params.vh"

  localparam WORD_W = $clog2(WORDS);
  localparam SUMS_W = 2 * OEC_BEAT_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire col_read;
  input wire [WORD_W-1:0] col_read_word;
  input wire col_write;
  input wire [WORD_W-1:0] col_write_word;
  input wire [SUMS_W-1:0] col_delta;
  input wire rbd_read;
  input wire [WORD_W-1:0] rbd_read_word;
  output wire [SUMS_W-1:0] read_data;
  output wire [WORDS-1:0] written;

  localparam SPAN = 1 << WORD_W;

  reg [WORDS-1:0] written_q;
  reg read_written_q;

  wire read_enable;
  wire [WORD_W-1:0] read_word;
  wire [SUMS_W-1:0] ram_rdata;
  wire [SUMS_W-1:0] write_data;
  wire [SPAN-1:0] written_span;
  integer word;

  // A rebuild reads only a frozen context, which collects nothing, so the two
  // readers never meet. The rebuild still takes the port first.
  assign read_enable = rbd_read || col_read;
  assign read_word   = rbd_read ? rbd_read_word : col_read_word;

  // A word that was not written since the open reads as zero, which stands in
  // for clearing the memory.
  assign written_span = {{(SPAN - WORDS) {1'b0}}, written_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_written_q <= 1'b0;
    end else if (read_enable) begin
      read_written_q <= written_span[read_word];
    end
  end

  assign read_data  = read_written_q ? ram_rdata : {SUMS_W{1'b0}};

  // read-modify-write, the read issued the cycle before
  assign write_data = read_data ^ col_delta;

  // A write on the edge of an open still reaches the memory, but its flag
  // stays clear, so the new group never sees it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {WORDS{1'b0}};
    end else if (clear) begin
      written_q <= {WORDS{1'b0}};
    end else if (col_write) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        if (col_write_word == word[WORD_W-1:0]) begin
          written_q[word] <= 1'b1;
        end
      end
    end
  end

  assign written = written_q;

  // sums A (low half) and B (high half)
  mt_ram_1r1w #(
      .WIDTH(SUMS_W),
      .DEPTH(WORDS)
  ) u_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_word),
      .rdata(ram_rdata),
      .we   (col_write),
      .waddr(col_write_word),
      .wdata(write_data)
  );

endmodule

`default_nettype wire
