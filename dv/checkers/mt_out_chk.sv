`default_nettype none

module mt_out_chk #(
    parameter int NUM_SLOTS = 6,
    parameter bit CHECK_TAGS = 1'b1
) (
    input wire clk,
    input wire rst_n,

    input wire cpl_valid,
    input wire [45:0] cpl_data,
    input wire qab_valid,
    input wire qab_stop,
    input wire [7:0] qab_tag,
    input wire kill_valid,
    input wire [2:0] kill_slot,
    input wire live_valid,
    input wire [7:0] live_seq,
    input wire rel_valid,
    input wire rel_stop,
    input wire [2:0] rel_slot,
    input wire rec_valid,
    input wire rec_stop,
    input wire [35:0] rec_data,
    input wire m_valid,
    input wire m_ready,
    input wire m_last,
    input wire [35:0] m_user,

    // engine decisions
    input wire start_slot,
    input wire start_qab,
    input wire [2:0] start_index,
    input wire engine_idle
);

  `include "mt_params.vh"

  // A packet starts at most this many cycles after the engine is idle with an
  // eligible entry or a queued slotless abort, as proved at three slots.
  localparam int START_BOUND = 2;
  localparam int TAG_DEPTH = 8;
  localparam int SENT_DEPTH = 4;
  localparam logic [SLOT_W-1:0] SLOT_NONE = '1;

  // field views
  wire [SLOT_W-1:0] cpl_slot = cpl_data[CPL_SLOT_LSB+:SLOT_W];
  wire [TAG_W-1:0] cpl_tag = cpl_data[CPL_TAG_LSB+:TAG_W];
  wire [SEQ_W-1:0] cpl_seq = cpl_data[CPL_SEQ_LSB+:SEQ_W];
  wire cpl_in_order = cpl_data[CPL_IN_ORDER_LSB];
  wire [SLOT_W-1:0] rec_slot = rec_data[REC_SLOT_LSB+:SLOT_W];
  wire [TAG_W-1:0] rec_tag = rec_data[REC_TAG_LSB+:TAG_W];
  wire [STATUS_W-1:0] rec_status = rec_data[REC_STATUS_LSB+:STATUS_W];
  wire [STATUS_W-1:0] beat_status = m_user[OU_STATUS_LSB+:STATUS_W];

  wire qab_xfer = qab_valid && !qab_stop;
  wire rel_xfer = rel_valid && !rel_stop;
  wire rec_xfer = rec_valid && !rec_stop;
  wire rec_slotless = rec_slot == SLOT_NONE;
  wire last_xfer = m_valid && m_ready && m_last;

  function automatic logic older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // completions by slot: waiting to start, not released
  logic [NUM_SLOTS-1:0] waiting_q;
  logic [NUM_SLOTS-1:0] unreleased_q;
  logic [NUM_SLOTS-1:0] in_order_q;
  logic [NUM_SLOTS-1:0] killed_q;
  logic [SEQ_W-1:0] seq_q[NUM_SLOTS];
  logic [TAG_W-1:0] tag_q[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] eligible_q;

  // packets started and not recorded, in start order
  logic [SLOT_W-1:0] sent_slot_q[SENT_DEPTH];
  logic [SENT_DEPTH-1:0] sent_killed_q;
  logic [TAG_W-1:0] sent_tag_q[SENT_DEPTH];
  logic [1:0] sent_head_q;
  logic [1:0] sent_tail_q;
  logic [2:0] sent_count_q;

  // slotless aborts queued and not started
  logic [3:0] qab_waiting_q;
  logic [TAG_W-1:0] qab_tag_q[TAG_DEPTH];
  logic [2:0] qab_head_q;
  logic [2:0] qab_tail_q;

  // packets ended whose record has not left, and the packet on the stream
  logic [2:0] packets_q;
  logic packet_killed_q;

  logic [2:0] wait_q;

  // eligible as the order rules state it
  logic [NUM_SLOTS-1:0] eligible;
  logic [NUM_SLOTS-1:0] kill_early;
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      eligible[s] = waiting_q[s] && (!in_order_q[s] || live_valid && live_seq == seq_q[s]);
      kill_early[s] = kill_valid && kill_slot == s && (waiting_q[s] || cpl_valid && cpl_slot == s);
    end
  end

  wire start = start_slot || start_qab;
  wire waiting = engine_idle && (|eligible || qab_waiting_q != '0) && !start;
  wire start_valid = start_index < NUM_SLOTS;
  wire start_killed = start_slot && start_valid && (killed_q[start_index] || kill_early[start_index]);
  wire [TAG_W-1:0] start_tag = start_qab ? qab_tag_q[qab_head_q] : start_valid ? tag_q[start_index] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      unreleased_q <= '0;
      in_order_q <= '0;
      killed_q <= '0;
      eligible_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        seq_q[s] <= '0;
        tag_q[s] <= '0;
      end
      for (int e = 0; e < SENT_DEPTH; e++) begin
        sent_slot_q[e] <= '0;
        sent_tag_q[e]  <= '0;
      end
      sent_killed_q <= '0;
      sent_head_q <= '0;
      sent_tail_q <= '0;
      sent_count_q <= '0;
      for (int e = 0; e < TAG_DEPTH; e++) begin
        qab_tag_q[e] <= '0;
      end
      qab_waiting_q <= '0;
      qab_head_q <= '0;
      qab_tail_q <= '0;
      packets_q <= '0;
      packet_killed_q <= 1'b0;
      wait_q <= '0;
    end else begin
      eligible_q <= eligible;
      killed_q <= killed_q | kill_early;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (start_slot && start_index == s) begin
          waiting_q[s] <= 1'b0;
          killed_q[s]  <= 1'b0;
        end
        if (rel_xfer && rel_slot == s) begin
          unreleased_q[s] <= 1'b0;
        end
        if (cpl_valid && cpl_slot == s) begin
          waiting_q[s] <= 1'b1;
          unreleased_q[s] <= 1'b1;
          in_order_q[s] <= cpl_in_order;
          killed_q[s] <= kill_early[s];
          seq_q[s] <= cpl_seq;
          tag_q[s] <= CHECK_TAGS ? cpl_tag : '0;
        end
      end

      if (start) begin
        sent_slot_q[sent_tail_q] <= start_qab ? SLOT_NONE : start_index;
        sent_killed_q[sent_tail_q] <= start_killed;
        sent_tag_q[sent_tail_q] <= CHECK_TAGS ? start_tag : '0;
        sent_tail_q <= sent_tail_q + 1'b1;
      end
      if (rec_xfer) begin
        sent_head_q <= sent_head_q + 1'b1;
      end
      sent_count_q <= sent_count_q + start - rec_xfer;

      if (qab_xfer && CHECK_TAGS) begin
        qab_tag_q[qab_tail_q] <= qab_tag;
      end
      if (qab_xfer) begin
        qab_tail_q <= qab_tail_q + 1'b1;
      end
      if (start_qab) begin
        qab_head_q <= qab_head_q + 1'b1;
      end
      qab_waiting_q <= qab_waiting_q + qab_xfer - start_qab;

      packets_q <= packets_q + last_xfer - rec_xfer;
      if (start) begin
        packet_killed_q <= start_killed;
      end
      wait_q <= waiting ? wait_q + 1'b1 : '0;
    end
  end

  function automatic logic [NUM_SLOTS-1:0] older_than(input logic [SEQ_W-1:0] seq);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      older_than[s] = older(seq_q[s], seq);
    end
  endfunction

  // every completion comes to a slot whose last packet has been released
  a_cpl_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cpl_valid || cpl_slot < NUM_SLOTS && !waiting_q[cpl_slot] && !unreleased_q[cpl_slot]);

  // every packet starts once, for a waiting entry or a queued slotless abort
  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !start_slot || start_valid && waiting_q[start_index] && !start_qab);
  a_start_qab_once :
  assert property (@(posedge clk) disable iff (!rst_n) !start_qab || qab_waiting_q != '0);
  a_sent_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) !start || sent_count_q < SENT_DEPTH);

  // every started packet leaves with one record, in start order, and one release
  a_rec_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rec_xfer || sent_count_q != '0 && rec_slot == sent_slot_q[sent_head_q]);
  a_rel_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rel_xfer || rel_slot < NUM_SLOTS && unreleased_q[rel_slot] && !waiting_q[rel_slot]);
  a_rec_after_packet :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_xfer || packets_q != '0);
  a_rec_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rec_xfer && CHECK_TAGS) || rec_tag == sent_tag_q[sent_head_q]);

  // an entry killed before its packet starts leaves as aborted
  a_killed_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(m_valid && packet_killed_q) || beat_status == ST_ABORTED);
  a_killed_rec :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rec_xfer && sent_killed_q[sent_head_q]) || rec_status == ST_ABORTED);

  // in-order entries start in sequence order, and every start takes the
  // oldest entry that was eligible when it was picked
  a_in_order_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(start_slot && start_valid && in_order_q[start_index]) ||
      !(|(waiting_q & in_order_q & older_than(seq_q[start_index]))));
  a_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(start_slot && start_valid) || !(|(eligible_q & older_than(seq_q[start_index]))));

  a_start_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < START_BOUND);

endmodule

`default_nettype wire
