`default_nettype none

module mt_enc_chk #(
    parameter int DATA_W = 64,
    parameter int KEEP_W = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              s_axis_enc_tvalid,
    input wire              s_axis_enc_tready,
    input wire [DATA_W-1:0] s_axis_enc_tdata,
    input wire [KEEP_W-1:0] s_axis_enc_tkeep,
    input wire              s_axis_enc_tlast,
    input wire              m_axis_enc_tvalid,
    input wire              m_axis_enc_tready,
    input wire [DATA_W-1:0] m_axis_enc_tdata,
    input wire [KEEP_W-1:0] m_axis_enc_tkeep,
    input wire              m_axis_enc_tlast,
    input wire              enc_error,
    input wire [       1:0] full,
    input wire              write_buffer,
    input wire              read_buffer,
    input wire              write_valid,
    input wire [       9:0] write_addr,
    input wire              read_enable,
    input wire              frame_done,
    input wire              parity_busy,
    input wire              info_write,
    input wire [       2:0] fifo_count,
    input wire [       2:0] credit
);

  localparam int CODEWORD_BEATS = 576;
  localparam int FIFO_DEPTH = 4;
  localparam int CREDITS = 6;

  logic    [9:0] out_beat_q;
  logic    [1:0] reset_edges_q = 2'd0;
  realtime       edge_time;

  // stream rules on both ports
  mt_chan_chk #(
      .WIDTH(DATA_W + KEEP_W + 1),
      .DATA_KNOWN(1'b0)
  ) u_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axis_enc_tvalid),
      .stop (!s_axis_enc_tready),
      .data ({s_axis_enc_tlast, s_axis_enc_tkeep, s_axis_enc_tdata})
  );

  mt_chan_chk #(
      .WIDTH(DATA_W + KEEP_W + 1),
      .DATA_KNOWN(1'b1)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_enc_tvalid),
      .stop (!m_axis_enc_tready),
      .data ({m_axis_enc_tlast, m_axis_enc_tkeep, m_axis_enc_tdata})
  );

  // codeword framing on the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else if (m_axis_enc_tvalid && m_axis_enc_tready) begin
      a_last_position :
      assert (m_axis_enc_tlast == (out_beat_q == 10'(CODEWORD_BEATS - 1)))
      else $error("%m: TLAST %b on output beat %0d", m_axis_enc_tlast, out_beat_q);
      out_beat_q <= m_axis_enc_tlast ? '0 : out_beat_q + 10'd1;
    end
  end

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_enc_tvalid |-> &m_axis_enc_tkeep)
  else $error("%m: output TKEEP %h", m_axis_enc_tkeep);

  a_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(enc_error))
  else $error("%m: enc_error unknown");

  // Quiet in reset, from the third edge in reset on. Verilator may skip the
  // first edge of a reset that was already low when the clock started.
  always @(posedge clk) begin
    reset_edges_q <= (rst_n !== 1'b0) ? 2'd0 : reset_edges_q + {1'b0, reset_edges_q != 2'd2};
    if (rst_n === 1'b0 && reset_edges_q == 2'd2) begin
      a_reset_quiet :
      assert (s_axis_enc_tready === 1'b0 && m_axis_enc_tvalid === 1'b0 && enc_error === 1'b0)
      else
        $error(
            "%m: tready %b, tvalid %b or enc_error %b high in reset",
            s_axis_enc_tready,
            m_axis_enc_tvalid,
            enc_error
        );
    end
  end

  // buffer ownership
  a_write_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !full[write_buffer])
  else $error("%m: write to buffer %0d while it is full", write_buffer);

  a_read_full_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> full[read_buffer])
  else $error("%m: read of buffer %0d while it is not full", read_buffer);

  a_commit_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> !full[write_buffer])
  else $error("%m: codeword committed to a full buffer");

  // The parity of either code ends in the last word of the buffer.
  a_parity_end :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> write_valid && write_addr == 10'(CODEWORD_BEATS - 1))
  else $error("%m: codeword formed with the last write at word %0d", write_addr);

  a_write_sources_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(info_write && parity_busy))
  else $error("%m: information beat while the parity sequencer runs");

  // output fifo and credits
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 3'(FIFO_DEPTH))
  else $error("%m: %0d fifo entries", fifo_count);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= 3'(CREDITS))
  else $error("%m: %0d credits in use", credit);

  // Outputs must come straight from flops, so they may change only at a
  // rising clock edge or under reset.
  always @(posedge clk) edge_time = $realtime;

  always @(s_axis_enc_tready or m_axis_enc_tvalid or m_axis_enc_tdata or m_axis_enc_tlast or
           enc_error) begin
    if (rst_n === 1'b1 && $realtime != edge_time) begin
      $error("%m: an output changed between clock edges");
    end
  end

  c_both_full :
  cover property (@(posedge clk) disable iff (!rst_n) &full);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) enc_error);

  c_input_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_enc_tvalid && !s_axis_enc_tready);

endmodule

bind mt_enc mt_enc_chk #(
    .DATA_W(DATA_W),
    .KEEP_W(KEEP_W)
) u_mt_enc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_enc_tvalid(s_axis_enc_tvalid),
    .s_axis_enc_tready(s_axis_enc_tready),
    .s_axis_enc_tdata(s_axis_enc_tdata),
    .s_axis_enc_tkeep(s_axis_enc_tkeep),
    .s_axis_enc_tlast(s_axis_enc_tlast),
    .m_axis_enc_tvalid(m_axis_enc_tvalid),
    .m_axis_enc_tready(m_axis_enc_tready),
    .m_axis_enc_tdata(m_axis_enc_tdata),
    .m_axis_enc_tkeep(m_axis_enc_tkeep),
    .m_axis_enc_tlast(m_axis_enc_tlast),
    .enc_error(enc_error),
    .full(full_q),
    .write_buffer(write_buffer_q),
    .read_buffer(read_buffer_q),
    .write_valid(write_valid),
    .write_addr(write_addr),
    .read_enable(read_enable),
    .frame_done(frame_done),
    .parity_busy(u_acc.state_q == u_acc.ST_WRITE),
    .info_write(u_acc.s1_valid_q),
    .fifo_count(u_out.fifo_count_q),
    .credit(u_out.credit_q)
);

`default_nettype wire
