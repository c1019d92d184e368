`default_nettype none

module mt_enc_out #(
    parameter DATA_W  = 64,
    parameter KEEP_W  = 8,
    parameter INDEX_W = 10,
    parameter TAG_W   = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               codeword_ready,
    output wire               read_enable,
    output wire [INDEX_W-1:0] read_addr,
    output wire               read_last,
    input  wire [ DATA_W-1:0] read_data,
    input  wire [  TAG_W-1:0] read_tag,
    output wire               m_axis_enc_tvalid,
    input  wire               m_axis_enc_tready,
    output wire [ DATA_W-1:0] m_axis_enc_tdata,
    output wire [ KEEP_W-1:0] m_axis_enc_tkeep,
    output wire               m_axis_enc_tlast,
    output wire [  TAG_W-1:0] port_tag
);

  localparam BEAT_W = TAG_W + DATA_W + 1;
  localparam [INDEX_W-1:0] LAST_INDEX = 10'd575;

  // Beats in flight are bounded by credits, so the fifo never overflows.
  // Six covers the five-cycle loop from a read to its transfer.
  localparam FIFO_DEPTH = 4;
  localparam FIFO_PTR_W = 2;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] CREDITS = 3'd6;

  reg  [   INDEX_W-1:0] index_q;
  reg  [   COUNT_W-1:0] credit_q;
  reg                   data_valid_q;
  reg                   data_last_q;
  reg                   return_valid_q;
  reg                   return_last_q;
  reg  [    DATA_W-1:0] return_data_q;
  reg  [     TAG_W-1:0] data_tag_q;
  reg  [     TAG_W-1:0] return_tag_q;

  // fifo
  reg  [    BEAT_W-1:0] fifo_q         [0:FIFO_DEPTH-1];
  reg  [FIFO_PTR_W-1:0] write_ptr_q;
  reg  [FIFO_PTR_W-1:0] read_ptr_q;
  reg  [   COUNT_W-1:0] fifo_count_q;

  wire                  issue;
  wire                  fifo_push;
  wire                  fifo_valid;
  wire                  fifo_pop;
  wire                  eb_stop;
  wire                  port_transfer;
  wire [    BEAT_W-1:0] port_beat;

  assign issue = codeword_ready && (credit_q != CREDITS);
  assign read_enable = issue;
  assign read_addr = index_q;
  assign read_last = (index_q == LAST_INDEX);

  assign fifo_push = return_valid_q;
  assign fifo_valid = (fifo_count_q != {COUNT_W{1'b0}});
  assign fifo_pop = fifo_valid && !eb_stop;
  assign port_transfer = m_axis_enc_tvalid && m_axis_enc_tready;

  assign m_axis_enc_tkeep = {KEEP_W{1'b1}};
  assign m_axis_enc_tdata = port_beat[DATA_W-1:0];
  // The port data register has no reset, so tlast is gated to stay known
  // while tvalid is low.
  assign m_axis_enc_tlast = m_axis_enc_tvalid && port_beat[DATA_W];
  assign port_tag = port_beat[DATA_W+1+:TAG_W];

  // read sequencing and credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q        <= {INDEX_W{1'b0}};
      credit_q       <= {COUNT_W{1'b0}};
      data_valid_q   <= 1'b0;
      data_last_q    <= 1'b0;
      return_valid_q <= 1'b0;
      return_last_q  <= 1'b0;
    end else begin
      if (issue) begin
        index_q <= read_last ? {INDEX_W{1'b0}} : index_q + 1'b1;
      end
      case ({
        issue, port_transfer
      })
        2'b10:   credit_q <= credit_q + 1'b1;
        2'b01:   credit_q <= credit_q - 1'b1;
        default: credit_q <= credit_q;
      endcase
      data_valid_q   <= issue;
      data_last_q    <= issue && read_last;
      return_valid_q <= data_valid_q;
      return_last_q  <= data_last_q;
    end
  end

  // ram output register, with the codeword tag alongside
  always @(posedge clk) begin
    if (issue) begin
      data_tag_q <= read_tag;
    end
    if (data_valid_q) begin
      return_data_q <= read_data;
      return_tag_q  <= data_tag_q;
    end
  end

  // fifo pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= {FIFO_PTR_W{1'b0}};
      read_ptr_q   <= {FIFO_PTR_W{1'b0}};
      fifo_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      case ({
        fifo_push, fifo_pop
      })
        2'b10:   fifo_count_q <= fifo_count_q + 1'b1;
        2'b01:   fifo_count_q <= fifo_count_q - 1'b1;
        default: fifo_count_q <= fifo_count_q;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[write_ptr_q] <= {return_tag_q, return_last_q, return_data_q};
    end
  end

  // port register
  mt_eb #(
      .WIDTH(BEAT_W)
  ) u_port_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_valid),
      .in_stop(eb_stop),
      .in_data(fifo_q[read_ptr_q]),
      .out_valid(m_axis_enc_tvalid),
      .out_stop(!m_axis_enc_tready),
      .out_data(port_beat)
  );

endmodule

`default_nettype wire
