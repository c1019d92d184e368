`default_nettype none

module mt_enc_grp_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       s_axis_enc_tvalid,
    input wire       s_axis_enc_tready,
    input wire       s_axis_enc_tlast,
    input wire       m_axis_enc_tvalid,
    input wire       m_axis_enc_tready,
    input wire       m_axis_enc_tlast,
    input wire [1:0] m_axis_enc_tuser,
    input wire       cfg_enc_group_write,
    input wire       seal,
    input wire       block,
    input wire       frame_done,
    input wire       commit_last_parity,
    input wire       payload_good,
    input wire       payload_code,
    input wire       enable,
    input wire       code,
    input wire       sealed_code,
    input wire       commit_code,
    input wire       frame_code,
    input wire       parity_valid,
    input wire       parity_ready,
    input wire       parity_two,
    input wire [5:0] parity_size,
    input wire       readout_start,
    input wire       readout_busy,
    input wire       read_issue,
    input wire       sum_read,
    input wire       sum_write,
    input wire [3:0] credit,
    input wire [3:0] fifo_count
);

  localparam int CREDITS = 8;
  localparam int SETTLE_CYCLES = 4;

  logic          awaiting_q;
  logic          first_beat_q;
  logic    [1:0] user_q;
  logic    [2:0] size_age_q;
  logic    [5:0] size_seen_q;
  logic    [1:0] parity_out_q;
  realtime       edge_time;

  // group sealed and its last parity codeword not yet formed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_q <= 1'b0;
    end else if (seal) begin
      awaiting_q <= 1'b1;
    end else if (frame_done && commit_last_parity) begin
      awaiting_q <= 1'b0;
    end
  end

  a_seal_on_input_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal |-> s_axis_enc_tvalid && s_axis_enc_tready && s_axis_enc_tlast)
  else $error("%m: group sealed without an input TLAST transfer");

  a_seal_once :
  assert property (@(posedge clk) disable iff (!rst_n) seal |-> !awaiting_q)
  else $error("%m: group sealed while another awaits its parity");

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) awaiting_q |-> !s_axis_enc_tready)
  else $error("%m: input ready while a group awaits its parity");

  a_held_at_seal :
  assert property (@(posedge clk) disable iff (!rst_n) seal |=> !s_axis_enc_tready)
  else $error("%m: input ready on the cycle after the G-th TLAST");

  a_block_matches :
  assert property (@(posedge clk) disable iff (!rst_n) block == awaiting_q)
  else $error("%m: input block %b, group awaiting %b", block, awaiting_q);

  a_parity_formed_once :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done && commit_last_parity |-> awaiting_q)
  else $error("%m: last parity codeword formed with no group awaiting it");

  // One code per group. A data payload takes the code in force and a
  // parity payload its group's code, whatever was written since the seal.
  a_data_code :
  assert property (@(posedge clk) disable iff (!rst_n) payload_good && !block |-> payload_code == code)
  else $error("%m: data payload of code %b while code %b is in force", payload_code, code);

  a_parity_code :
  assert property (@(posedge clk) disable iff (!rst_n) payload_good && block |-> payload_code == sealed_code)
  else $error("%m: parity payload of code %b in a group of code %b", payload_code, sealed_code);

  a_commit_code :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> commit_code == frame_code)
  else $error("%m: codeword of code %b tagged with code %b", frame_code, commit_code);

  // parity source
  a_parity_source_alone :
  assert property (@(posedge clk) disable iff (!rst_n) parity_valid |-> awaiting_q && !s_axis_enc_tready)
  else $error("%m: parity beat offered while the input is open");

  a_readout_after_seal :
  assert property (@(posedge clk) disable iff (!rst_n) readout_start |-> awaiting_q && !readout_busy)
  else $error("%m: readout started without a sealed group or over another");

  a_constants_settled :
  assert property (@(posedge clk) disable iff (!rst_n) readout_start |-> size_age_q == 3'(SETTLE_CYCLES))
  else $error("%m: readout started %0d cycles after the group size changed", size_age_q);

  // sums
  a_no_sum_write_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n) readout_busy |-> !sum_write && !sum_read)
  else $error("%m: sums added to while a parity payload is read out");

  a_read_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_issue && sum_read))
  else $error("%m: parity read and sum read in one cycle");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= 4'(CREDITS) && fifo_count <= credit)
  else $error("%m: %0d credits, %0d fifo entries", credit, fifo_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_age_q  <= 3'd0;
      size_seen_q <= 6'd0;
    end else begin
      size_seen_q <= parity_size;
      if (parity_size != size_seen_q) begin
        size_age_q <= 3'd0;
      end else if (size_age_q != 3'(SETTLE_CYCLES)) begin
        size_age_q <= size_age_q + 3'd1;
      end
    end
  end

  // sideband on the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_beat_q <= 1'b1;
      user_q       <= 2'b00;
      parity_out_q <= 2'd0;
    end else if (m_axis_enc_tvalid && m_axis_enc_tready) begin
      if (!first_beat_q) begin
        a_user_constant :
        assert (m_axis_enc_tuser == user_q)
        else
          $error("%m: sideband %b within a codeword that began with %b", m_axis_enc_tuser, user_q);
      end
      if (m_axis_enc_tlast && m_axis_enc_tuser[0]) begin
        parity_out_q <= m_axis_enc_tuser[1] ? 2'd0 : parity_out_q + 2'd1;
      end
      first_beat_q <= m_axis_enc_tlast;
      user_q       <= m_axis_enc_tuser;
    end
  end

  a_user_last_implies_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_enc_tvalid |-> !m_axis_enc_tuser[1] || m_axis_enc_tuser[0])
  else $error("%m: last-parity bit without the parity bit");

  a_user_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_enc_tuser))
  else $error("%m: sideband unknown");

  a_parity_codewords_per_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_enc_tvalid && m_axis_enc_tuser == 2'b01 |-> parity_out_q == 2'd0)
  else $error("%m: a third parity codeword in one group");

  // Outputs must come straight from flops, so the sideband may change only at
  // a rising clock edge or under reset.
  always @(posedge clk) edge_time = $realtime;

  always @(m_axis_enc_tuser) begin
    if (rst_n === 1'b1 && $realtime != edge_time) begin
      $error("%m: the sideband changed between clock edges");
    end
  end

  c_seal :
  cover property (@(posedge clk) disable iff (!rst_n) seal);

  c_two_parity :
  cover property (@(posedge clk) disable iff (!rst_n) readout_start && parity_two);

  c_write_while_held :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_enc_group_write && awaiting_q);

  c_code_change_while_held :
  cover property (@(posedge clk) disable iff (!rst_n) awaiting_q && code != sealed_code);

  c_code_b_group :
  cover property (@(posedge clk) disable iff (!rst_n) seal && enable && code);

  c_input_waits :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_enc_tvalid && awaiting_q);

  c_parity_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) parity_valid && !parity_ready);

endmodule

bind mt_enc mt_enc_grp_chk u_mt_enc_grp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_enc_tvalid(s_axis_enc_tvalid),
    .s_axis_enc_tready(s_axis_enc_tready),
    .s_axis_enc_tlast(s_axis_enc_tlast),
    .m_axis_enc_tvalid(m_axis_enc_tvalid),
    .m_axis_enc_tready(m_axis_enc_tready),
    .m_axis_enc_tlast(m_axis_enc_tlast),
    .m_axis_enc_tuser(m_axis_enc_tuser),
    .cfg_enc_group_write(cfg_enc_group_write),
    .seal(u_grp.seal),
    .block(u_grp.block_q),
    .frame_done(frame_done),
    .commit_last_parity(u_grp.tag_q[1]),
    .payload_good(u_grp.payload_good),
    .payload_code(u_grp.payload_code),
    .enable(u_grp.enable_q),
    .code(u_grp.code_q),
    .sealed_code(u_grp.sealed_code_q),
    .commit_code(u_grp.tag_q[TAG_CODE]),
    .frame_code(u_acc.code_q),
    .parity_valid(parity_valid),
    .parity_ready(parity_ready),
    .parity_two(parity_two),
    .parity_size(parity_size),
    .readout_start(readout_start),
    .readout_busy(u_sum.reading_q || u_sum.load_valid_q || u_sum.term_valid_q || u_sum.solve_valid_q),
    .read_issue(u_sum.issue),
    .sum_read(u_sum.add_valid_q),
    .sum_write(u_sum.write_valid_q),
    .credit(u_sum.credit_q),
    .fifo_count(u_sum.fifo_count_q)
);

`default_nettype wire
