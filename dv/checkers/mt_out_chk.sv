`default_nettype none

module mt_out_chk #(
    parameter int NUM_SLOTS = 6,
    parameter bit CHECK_TAGS = 1'b1
) (
    input wire clk,
    input wire rst_n,

    input wire cpl_valid,
    input wire [57:0] cpl_data,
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
    input wire [45:0] rec_data,
    input wire m_valid,
    input wire m_ready,
    input wire m_last,
    input wire [35:0] m_user,

    input wire [127:0] m_data,

    // outer code channels
    input wire [NUM_SLOTS*22-1:0] member_map,
    input wire col_valid,
    input wire col_stop,
    input wire [152:0] col_data,
    input wire rcp_take,
    input wire [12:0] rcp_data,
    input wire rbt_valid,
    input wire rbt_stop,
    input wire rbt_last,
    input wire rkill_valid,
    input wire [7:0] rkill_tag,
    input wire rdone,
    input wire okill_valid,
    input wire [7:0] okill_tag,

    // engine decisions
    input wire start_slot,
    input wire start_qab,
    input wire start_rebuilt,
    input wire [2:0] start_index,
    input wire engine_idle,
    input wire engine_send,
    input wire m_hold
);

  `include "mt_params.vh"

  // A packet starts at most this many cycles after the engine is idle with an
  // eligible entry or a queued slotless abort, as proved at three slots.
  localparam int START_BOUND = 2;
  localparam int TAG_DEPTH = 8;
  localparam int SENT_DEPTH = 4;
  // cycles after an ABORT's pulse in which an arriving completion of its tag
  // must still leave as aborted
  localparam int OKILL_HOLD = 5;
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
  wire [CODE_SEL_W-1:0] beat_code = m_user[OU_CODE_LSB+:CODE_SEL_W];

  wire qab_xfer = qab_valid && !qab_stop;
  wire rel_xfer = rel_valid && !rel_stop;
  wire rec_xfer = rec_valid && !rec_stop;
  wire rec_slotless = rec_slot == SLOT_NONE;
  wire last_xfer = m_valid && m_ready && m_last;
  wire beat_xfer = m_valid && m_ready;
  wire col_xfer = col_valid && !col_stop;
  wire rbt_xfer = rbt_valid && !rbt_stop;
  wire beat_status_only = m_user[OU_STATUS_ONLY_LSB];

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
  logic [CODE_SEL_W-1:0] sent_code_q[SENT_DEPTH];
  logic [1:0] sent_head_q;
  logic [1:0] sent_tail_q;
  logic [2:0] sent_count_q;

  // slotless completions queued and not started
  logic [3:0] qab_waiting_q;
  logic [TAG_W-1:0] qab_tag_q[TAG_DEPTH];
  logic [TAG_DEPTH-1:0] qab_rebuilt_q;
  logic [TAG_DEPTH-1:0] qab_only_q;
  logic [STATUS_W-1:0] qab_status_q[TAG_DEPTH];
  logic [CODE_SEL_W-1:0] qab_code_q[TAG_DEPTH];
  logic [2:0] qab_head_q;
  logic [2:0] qab_tail_q;

  // packets ended whose record has not left, and the packet on the stream
  logic [2:0] packets_q;
  logic packet_killed_q;

  logic [2:0] wait_q;


  // the packet on the stream: rebuilt, its beats, the kill it must answer
  logic packet_rebuilt_q;
  logic packet_only_q;
  logic [STATUS_W-1:0] packet_status_q;
  logic [TAG_W-1:0] packet_tag_q;
  logic [8:0] packet_beats_q;
  logic [CODE_SEL_W-1:0] packet_code_q;
  logic [8:0] packet_last_beat_q;
  logic packet_collect_q;
  logic [15:0] packet_group_q;
  logic [5:0] packet_index_q;
  logic packet_cut_due_q;

  // a rebuild between its start and its done pulse
  logic rbd_pending_q;
  logic rbd_left_q;
  logic [TAG_W-1:0] rbd_tag_q;
  logic rbd_owed_q;
  logic rbt_last_seen_q;

  // collection beats owed to the channel
  localparam int COL_DEPTH = 4;
  logic [152:0] col_expect_q[COL_DEPTH];
  logic [1:0] col_head_q;
  logic [1:0] col_tail_q;
  logic [2:0] col_count_q;
  logic col_open_q;
  logic hold_ok_q;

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
  wire start_valid = start_index < NUM_SLOTS;
  wire [TAG_W-1:0] start_tag = start_qab ? qab_tag_q[qab_head_q] : start_valid ? tag_q[start_index] : '0;
  logic [CODE_SEL_W-1:0] code_q[NUM_SLOTS];
  wire [CODE_SEL_W-1:0] start_code = start_qab ? qab_code_q[qab_head_q] : start_valid ? code_q[start_index] : '0;
  wire slq_push = qab_xfer || rcp_take;
  wire [TAG_W-1:0] rcp_tag = rcp_data[RCP_TAG_LSB+:TAG_W];

  // A kill of a rebuilt tag binds the output from its pulse until the done
  // pulse of that rebuild. A kill of a tag whose packet has already left, up
  // to 8 cycles after its done pulse and its record, may be dropped.
  logic kill_q;
  logic [TAG_W-1:0] kill_tag_q;
  logic left_q;
  logic [TAG_W-1:0] left_tag_q;
  logic left_record_q;
  logic [3:0] left_count_q;
  wire left_window = left_q && (left_record_q || left_count_q != '0);
  wire kill_live = rkill_valid && !(left_window && rkill_tag == left_tag_q);
  wire kill_on_start = kill_live && rkill_tag == start_tag || kill_q && kill_tag_q == start_tag;
  wire start_killed = start_slot && start_valid && (killed_q[start_index] || kill_early[start_index]) ||
      start_rebuilt && kill_on_start;
  // a rebuild already held back by the one before is not a late start
  wire waiting = engine_idle && (|eligible || qab_waiting_q != '0) && !start &&
      !(qab_rebuilt_q[qab_head_q] && rbd_pending_q && !rdone && qab_waiting_q != '0 && !(|eligible));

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
        sent_code_q[e] <= '0;
      end
      sent_killed_q <= '0;
      sent_head_q <= '0;
      sent_tail_q <= '0;
      sent_count_q <= '0;
      for (int e = 0; e < TAG_DEPTH; e++) begin
        qab_tag_q[e] <= '0;
        qab_status_q[e] <= '0;
        qab_code_q[e] <= '0;
      end
      qab_rebuilt_q <= '0;
      qab_only_q <= '0;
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
        sent_code_q[sent_tail_q] <= start_code;
        sent_tail_q <= sent_tail_q + 1'b1;
      end
      if (rec_xfer) begin
        sent_head_q <= sent_head_q + 1'b1;
      end
      sent_count_q <= sent_count_q + start - rec_xfer;

      if (qab_xfer && CHECK_TAGS) begin
        qab_tag_q[qab_tail_q] <= qab_tag;
      end
      if (rcp_take && CHECK_TAGS) begin
        qab_tag_q[qab_tail_q] <= rcp_tag;
      end
      if (slq_push) begin
        qab_rebuilt_q[qab_tail_q] <= rcp_take;
        qab_only_q[qab_tail_q] <= qab_xfer || rcp_data[RCP_STATUS_ONLY_LSB];
        qab_status_q[qab_tail_q] <= qab_xfer ? ST_ABORTED : rcp_data[RCP_STATUS_LSB+:STATUS_W];
        qab_code_q[qab_tail_q] <= qab_xfer ? CODE_SEL_A : rcp_data[RCP_CODE_LSB+:CODE_SEL_W];
        qab_tail_q <= qab_tail_q + 1'b1;
      end
      if (start_qab) begin
        qab_head_q <= qab_head_q + 1'b1;
      end
      qab_waiting_q <= qab_waiting_q + slq_push - start_qab;

      packets_q <= packets_q + last_xfer - rec_xfer;
      if (start) begin
        packet_killed_q <= start_killed;
      end
      wait_q <= waiting ? wait_q + 1'b1 : '0;
    end
  end

  // outer code: the member entry of a slot, the packet on the stream, the
  // collection beats it owes and the rebuild between start and done
  logic [STATUS_W-1:0] status_q[NUM_SLOTS];
  wire [21:0] start_member = start_valid ? member_map[start_index*22+:22] : '0;
  wire start_collect = start_slot && start_valid && start_member[MB_MEMBER_LSB] &&
      status_q[start_index] == ST_GOOD && !start_killed;
  wire packet_cut_beat = beat_status == ST_ABORTED && !beat_status_only;
  wire col_push = beat_xfer && packet_collect_q;
  logic [152:0] col_push_beat;
  always_comb begin
    col_push_beat = '0;
    col_push_beat[COL_DATA_LSB+:128] = m_data;
    col_push_beat[COL_FIRST_LSB] = packet_beats_q == '0;
    col_push_beat[COL_LAST_LSB] = m_last;
    col_push_beat[COL_CUT_LSB] = m_last && packet_cut_beat;
    col_push_beat[COL_GROUP_LSB+:OEC_GROUP_W] = packet_group_q[OEC_GROUP_W-1:0];
    col_push_beat[COL_INDEX_LSB+:OEC_INDEX_W] = packet_index_q;
    col_push_beat[COL_CODE_LSB+:CODE_SEL_W] = packet_code_q;
  end
  wire kill_hits_packet = kill_live && rkill_tag == packet_tag_q && packet_rebuilt_q && engine_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        status_q[s] <= '0;
        code_q[s] <= '0;
      end
      kill_q <= 1'b0;
      kill_tag_q <= '0;
      left_q <= 1'b0;
      left_tag_q <= '0;
      left_record_q <= 1'b0;
      left_count_q <= '0;
      packet_rebuilt_q <= 1'b0;
      packet_only_q <= 1'b0;
      packet_status_q <= '0;
      packet_tag_q <= '0;
      packet_beats_q <= '0;
      packet_code_q <= '0;
      packet_last_beat_q <= 9'(OUT_BEATS - 1);
      packet_collect_q <= 1'b0;
      packet_group_q <= '0;
      packet_index_q <= '0;
      packet_cut_due_q <= 1'b0;
      rbd_pending_q <= 1'b0;
      rbd_left_q <= 1'b0;
      rbd_tag_q <= '0;
      rbd_owed_q <= 1'b0;
      rbt_last_seen_q <= 1'b0;
      for (int e = 0; e < COL_DEPTH; e++) begin
        col_expect_q[e] <= '0;
      end
      col_head_q <= '0;
      col_tail_q <= '0;
      col_count_q <= '0;
      col_open_q <= 1'b0;
      hold_ok_q <= 1'b0;
    end else begin
      if (cpl_valid && cpl_slot < NUM_SLOTS) begin
        status_q[cpl_slot] <= cpl_data[CPL_STATUS_LSB+:STATUS_W];
        code_q[cpl_slot] <= cpl_data[CPL_CODE_LSB+:CODE_SEL_W];
      end

      // kills
      if (kill_live) begin
        kill_q <= 1'b1;
        kill_tag_q <= rkill_tag;
      end else if (rdone && kill_tag_q == rbd_tag_q) begin
        kill_q <= 1'b0;
      end
      if (last_xfer && packet_rebuilt_q) begin
        left_q <= 1'b1;
        left_tag_q <= packet_tag_q;
        left_record_q <= 1'b1;
      end else if (rec_xfer && rec_tag == left_tag_q) begin
        left_record_q <= 1'b0;
      end
      if (left_record_q || rbd_pending_q) begin
        left_count_q <= 4'd8;
      end else if (left_count_q != '0) begin
        left_count_q <= left_count_q - 1'b1;
      end
      if (rcp_take) begin
        left_q <= 1'b0;
      end

      // packet
      if (beat_xfer) begin
        packet_beats_q <= packet_beats_q + 1'b1;
      end
      if (kill_hits_packet) begin
        packet_cut_due_q <= 1'b1;
      end
      if (last_xfer) begin
        packet_collect_q <= 1'b0;
      end
      if (last_xfer && packet_rebuilt_q) begin
        rbd_left_q <= 1'b1;
      end
      if (start) begin
        packet_rebuilt_q <= start_rebuilt;
        packet_only_q <= start_qab && qab_only_q[qab_head_q];
        packet_status_q <= start_qab ? qab_status_q[qab_head_q] : status_q[start_index];
        packet_tag_q <= start_tag;
        packet_beats_q <= '0;
        packet_code_q <= start_code;
        packet_last_beat_q <= start_code == CODE_SEL_B ? 9'(OUT_BEATS_B - 1) : 9'(OUT_BEATS - 1);
        packet_collect_q <= start_collect;
        packet_group_q <= {1'b0, start_member[MB_GROUP_LSB+:OEC_GROUP_W]};
        packet_index_q <= start_member[MB_INDEX_LSB+:OEC_INDEX_W];
        packet_cut_due_q <= 1'b0;
      end

      // rebuild
      if (rbt_xfer && rbt_last) begin
        rbt_last_seen_q <= 1'b1;
      end
      if (rdone) begin
        rbd_pending_q <= 1'b0;
        rbd_left_q <= 1'b0;
        rbt_last_seen_q <= rbt_xfer && rbt_last;
      end
      if (start_rebuilt) begin
        rbd_pending_q <= 1'b1;
        rbd_tag_q <= start_tag;
        rbd_owed_q <= !qab_only_q[qab_head_q];
      end

      // collection
      if (col_push) begin
        col_expect_q[col_tail_q] <= col_push_beat;
        col_tail_q <= col_tail_q + 1'b1;
      end
      if (col_xfer) begin
        col_head_q <= col_head_q + 1'b1;
        col_open_q <= !col_data[COL_LAST_LSB];
      end
      col_count_q <= col_count_q + col_push - col_xfer;
      hold_ok_q <= col_stop;
    end
  end

  // every collected beat reaches the channel in order, and every beat there
  // was collected
  a_col_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    !col_xfer || col_count_q != '0 && col_data == col_expect_q[col_head_q]);
  a_col_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) col_count_q <= 3'd2);
  a_col_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !col_xfer || col_data[COL_FIRST_LSB] == !col_open_q);
  a_col_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(col_xfer && col_data[COL_CUT_LSB]) || col_data[COL_LAST_LSB] && !col_data[COL_FIRST_LSB]);
  a_col_collected_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_xfer && packet_collect_q) || !beat_status_only &&
      (beat_status == ST_GOOD || m_last && beat_status == ST_ABORTED));
  a_col_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(col_push && m_last && !packet_cut_beat) || packet_beats_q == packet_last_beat_q);

  // collection holds the stream only after the channel has stopped
  a_hold_only_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !m_hold || hold_ok_q);

  // Every beat of a packet carries the code of its completion, or code A in
  // the packet of a job aborted in the queue. A data packet that is not cut
  // has 264 beats, or 258 in code B, and TLAST on its last beat only.
  a_code :
  assert property (@(posedge clk) disable iff (!rst_n) !m_valid || beat_code == packet_code_q);
  a_data_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_xfer && !beat_status_only && !packet_cut_beat) || m_last == (packet_beats_q == packet_last_beat_q));
  a_rec_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rec_xfer || rec_data[REC_CODE_LSB+:CODE_SEL_W] == sent_code_q[sent_head_q]);

  // a rebuilt packet: 264 or 258 beats of its status, a status-only beat, or cut
  a_rebuilt_sideband :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(m_valid && packet_rebuilt_q) || m_user[OU_TAG_LSB+:TAG_W] == packet_tag_q &&
      m_user[OU_PASSES_LSB+:PASS_W] == '0 && m_user[OU_ITERS_LSB+:ITER_W] == '0 &&
      m_user[OU_UNSAT_LSB+:UNSAT_W] == '0);
  a_rebuilt_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(m_valid && packet_rebuilt_q) || beat_status == ST_ABORTED ||
      beat_status == packet_status_q && !beat_status_only &&
      (packet_status_q == ST_RECOVERED || packet_status_q == ST_RECOVERY_MISMATCH));
  a_rebuilt_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(last_xfer && packet_rebuilt_q) ||
      beat_status_only && packet_beats_q == '0 && beat_status == ST_ABORTED ||
      !beat_status_only && packet_beats_q == packet_last_beat_q && beat_status != ST_ABORTED ||
      !beat_status_only && packet_beats_q != '0 && beat_status == ST_ABORTED);
  a_rebuilt_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(m_valid && packet_rebuilt_q && packet_only_q) || beat_status_only && m_last);
  a_rebuilt_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !start_rebuilt || !rbd_pending_q || rdone);

  // one done pulse per rebuilt completion, after its packet and its beats
  a_rdone_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rdone || rbd_pending_q && rbd_left_q);
  a_rdone_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !(rdone && rbd_owed_q) || rbt_last_seen_q);

  // A kill binds until the rebuild's done pulse, so a later start leaves as
  // aborted (a_killed_beat), and a packet whose last beat has not been
  // loaded ends aborted.
  a_kill_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(last_xfer && packet_rebuilt_q && packet_cut_due_q) || beat_status == ST_ABORTED);

  // ABORT pulses and the tags they keep
  logic [OKILL_HOLD-1:0] okill_seen_q;
  logic [TAG_W-1:0] okill_seen_tag_q[OKILL_HOLD];
  logic [NUM_SLOTS-1:0] okilled_q;
  logic [TAG_DEPTH-1:0] qab_okilled_q;
  logic packet_okilled_q;

  function automatic logic okill_hit(input logic [TAG_W-1:0] tag);
    okill_hit = okill_valid && okill_tag == tag;
    for (int k = 0; k < OKILL_HOLD; k++) begin
      if (okill_seen_q[k] && okill_seen_tag_q[k] == tag) begin
        okill_hit = 1'b1;
      end
    end
  endfunction

  wire start_okilled = okill_valid && okill_tag == start_tag ||
      (start_qab ? qab_okilled_q[qab_head_q] : start_valid && okilled_q[start_index]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      okill_seen_q <= '0;
      for (int k = 0; k < OKILL_HOLD; k++) begin
        okill_seen_tag_q[k] <= '0;
      end
      okilled_q <= '0;
      qab_okilled_q <= '0;
      packet_okilled_q <= 1'b0;
    end else begin
      okill_seen_q <= {okill_seen_q[OKILL_HOLD-2:0], okill_valid};
      okill_seen_tag_q[0] <= okill_tag;
      for (int k = 1; k < OKILL_HOLD; k++) begin
        okill_seen_tag_q[k] <= okill_seen_tag_q[k-1];
      end

      // a pulse reaches the waiting entries of its tag
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (CHECK_TAGS && okill_valid && waiting_q[s] && tag_q[s] == okill_tag) begin
          okilled_q[s] <= 1'b1;
        end
        if (start_slot && start_index == s) begin
          okilled_q[s] <= 1'b0;
        end
        if (cpl_valid && cpl_slot == s) begin
          okilled_q[s] <= okill_hit(cpl_tag);
        end
      end
      for (int e = 0; e < TAG_DEPTH; e++) begin
        if (CHECK_TAGS && okill_valid && qab_tag_q[e] == okill_tag) begin
          qab_okilled_q[e] <= 1'b1;
        end
      end
      if (slq_push) begin
        qab_okilled_q[qab_tail_q] <= okill_hit(qab_xfer ? qab_tag : rcp_tag);
      end

      if (start) begin
        packet_okilled_q <= start_okilled;
      end
    end
  end

  // A completion that arrives while its tag's ABORT is live or kept leaves as
  // one status-only ABORTED beat.
  a_okill_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(m_valid && packet_okilled_q) || beat_status == ST_ABORTED && beat_status_only && m_last);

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

module mt_out_lms_chk #(
    parameter int NUM_SLOTS = 6
) (
    input wire clk,
    input wire rst_n,

    input wire cpl_valid,
    input wire [57:0] cpl_data,
    input wire start_slot,
    input wire start_qab,
    input wire [2:0] start_index,
    input wire m_valid,
    input wire m_ready,
    input wire m_last,
    input wire [35:0] m_user,
    input wire rec_valid,
    input wire rec_stop,
    input wire [45:0] rec_data,
    input wire rel_valid,
    input wire rel_stop,
    input wire [25:0] rel_data,

    input wire [20:0] cfg_lms,
    input wire place_free,
    input wire [1:0] places,
    input wire train
);

  `include "mt_params.vh"

  localparam int DEPTH = 4;

  function automatic logic [READERS-1:0] mode_readers(input logic [MODE_W-1:0] mode);
    case (mode)
      MODE_READER1: return 2'b10;
      MODE_JOINT: return 2'b11;
      default: return 2'b01;
    endcase
  endfunction

  // shadow fields by slot, and those of the packet on the stream
  logic [NUM_SLOTS-1:0] normal_q;
  logic [MODE_W-1:0] mode_q[NUM_SLOTS];
  logic [LMS_SHADOW_VERSION_W-1:0] version_q[NUM_SLOTS];
  logic packet_normal_q;
  logic packet_slotted_q;
  logic [SLOT_W-1:0] packet_slot_q;
  logic [MODE_W-1:0] packet_mode_q;
  logic [LMS_SHADOW_VERSION_W-1:0] packet_version_q;
  logic [LMS_PLACES_W:0] places_q;

  wire last_xfer = m_valid && m_ready && m_last;
  wire last_good = m_user[OU_STATUS_LSB+:STATUS_W] == ST_GOOD && !m_user[OU_STATUS_ONLY_LSB];
  wire [READERS-1:0] readers = mode_readers(packet_mode_q) & cfg_lms[LCF_EN_LSB+:READERS];
  wire decide = last_xfer && last_good && packet_normal_q && |readers && places_q < LMS_PLACES;
  wire [SLOT_W-1:0] cpl_slot = cpl_data[CPL_SLOT_LSB+:SLOT_W];

  // decisions of packets whose record or release has not left, in packet order
  logic rec_train_q[DEPTH];
  logic [LMS_SHADOW_VERSION_W-1:0] rec_version_q[DEPTH];
  logic [SLOT_W-1:0] rel_slot_q[DEPTH];
  logic rel_train_q[DEPTH];
  logic [READERS-1:0] rel_readers_q[DEPTH];
  logic [LMS_MU_W-1:0] rel_mu_q[DEPTH];
  logic [LMS_EPOCH_W-1:0] rel_epoch_q[DEPTH];
  logic [1:0] rec_head_q, rec_tail_q, rel_head_q, rel_tail_q;
  logic [2:0] rec_count_q, rel_count_q;

  wire rec_xfer = rec_valid && !rec_stop;
  wire rel_xfer = rel_valid && !rel_stop;
  wire rel_push = last_xfer && packet_slotted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      normal_q <= '0;
      packet_normal_q <= 1'b0;
      packet_slotted_q <= 1'b0;
      packet_slot_q <= '0;
      packet_mode_q <= '0;
      packet_version_q <= '0;
      places_q <= '0;
      rec_head_q <= '0;
      rec_tail_q <= '0;
      rel_head_q <= '0;
      rel_tail_q <= '0;
      rec_count_q <= '0;
      rel_count_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        mode_q[s] <= '0;
        version_q[s] <= '0;
      end
    end else begin
      if (cpl_valid && cpl_slot < NUM_SLOTS) begin
        normal_q[cpl_slot] <= cpl_data[CPL_NORMAL_LSB];
        mode_q[cpl_slot] <= cpl_data[CPL_MODE_LSB+:MODE_W];
        version_q[cpl_slot] <= cpl_data[CPL_VERSION_LSB+:LMS_SHADOW_VERSION_W];
      end
      if (start_slot && start_index < NUM_SLOTS) begin
        packet_normal_q <= normal_q[start_index];
        packet_slotted_q <= 1'b1;
        packet_slot_q <= start_index;
        packet_mode_q <= mode_q[start_index];
        packet_version_q <= version_q[start_index];
      end
      if (start_qab) begin
        packet_normal_q <= 1'b0;
        packet_slotted_q <= 1'b0;
        packet_mode_q <= '0;
        packet_version_q <= '0;
      end
      places_q <= places_q + decide - place_free;
      if (last_xfer) begin
        rec_train_q[rec_tail_q] <= decide;
        rec_version_q[rec_tail_q] <= packet_version_q;
        rec_tail_q <= rec_tail_q + 1'b1;
      end
      if (rec_xfer) begin
        rec_head_q <= rec_head_q + 1'b1;
      end
      rec_count_q <= rec_count_q + last_xfer - rec_xfer;
      if (rel_push) begin
        rel_slot_q[rel_tail_q] <= packet_slot_q;
        rel_train_q[rel_tail_q] <= decide;
        rel_readers_q[rel_tail_q] <= readers;
        rel_mu_q[rel_tail_q] <= cfg_lms[LCF_MU_LSB+:LMS_MU_W];
        rel_epoch_q[rel_tail_q] <= cfg_lms[LCF_EPOCH_LSB+:LMS_EPOCH_W];
        rel_tail_q <= rel_tail_q + 1'b1;
      end
      if (rel_xfer) begin
        rel_head_q <= rel_head_q + 1'b1;
      end
      rel_count_q <= rel_count_q + rel_push - rel_xfer;
    end
  end

  wire rec_head_train = rec_train_q[rec_head_q];
  wire [LMS_SHADOW_VERSION_W-1:0] rec_head_version = rec_version_q[rec_head_q];
  wire [SLOT_W-1:0] rel_head_slot = rel_slot_q[rel_head_q];
  wire rel_head_train = rel_train_q[rel_head_q];
  wire [READERS-1:0] rel_head_readers = rel_readers_q[rel_head_q];
  wire [LMS_MU_W-1:0] rel_head_mu = rel_mu_q[rel_head_q];
  wire [LMS_EPOCH_W-1:0] rel_head_epoch = rel_epoch_q[rel_head_q];

  // the decision and the count of places taken
  a_train :
  assert property (@(posedge clk) disable iff (!rst_n) train == decide);
  a_places :
  assert property (@(posedge clk) disable iff (!rst_n) places == places_q[LMS_PLACES_W-1:0]);
  a_places_max :
  assert property (@(posedge clk) disable iff (!rst_n) places_q <= LMS_PLACES);
  a_free_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !place_free || places_q != '0);

  // record and release of every packet carry its decision
  a_rec_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_xfer || rec_count_q != '0);
  a_rec_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rec_xfer || rec_data[REC_TRAINED_LSB] == rec_head_train &&
    rec_data[REC_VERSION_LSB+:LMS_SHADOW_VERSION_W] == rec_head_version);
  a_rel_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !rel_xfer || rel_count_q != '0);
  a_rel_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rel_xfer || rel_data[REL_SLOT_LSB+:SLOT_W] == rel_head_slot && rel_data[REL_TRAIN_LSB] == rel_head_train &&
    (!rel_head_train || rel_data[REL_READERS_LSB+:READERS] == rel_head_readers &&
    rel_data[REL_MU_LSB+:LMS_MU_W] == rel_head_mu && rel_data[REL_EPOCH_LSB+:LMS_EPOCH_W] == rel_head_epoch));

endmodule

module mt_out_abort_chk (
    input wire clk,
    input wire rst_n,

    // the one tag whose packet is followed
    input wire [7:0] watch_tag,

    input wire cpl_valid,
    input wire [7:0] cpl_tag,
    input wire qab_valid,
    input wire qab_stop,
    input wire [7:0] qab_tag,
    input wire rcp_valid,
    input wire rcp_stop,
    input wire [7:0] rcp_tag,
    input wire rec_valid,
    input wire rec_stop,
    input wire [7:0] rec_tag,

    input wire okill_valid,
    input wire [7:0] okill_tag,
    input wire rkill_valid,
    input wire [7:0] rkill_tag,

    input wire m_valid,
    input wire m_ready,
    input wire m_last,
    input wire [35:0] m_user,
    input wire [127:0] m_data
);

  `include "mt_params.vh"

  wire [TAG_W-1:0] beat_tag = m_user[OU_TAG_LSB+:TAG_W];
  wire [STATUS_W-1:0] beat_status = m_user[OU_STATUS_LSB+:STATUS_W];
  wire beat_status_only = m_user[OU_STATUS_ONLY_LSB];

  // completions and beats of the watched tag
  wire cpl_watch = cpl_valid && cpl_tag == watch_tag;
  wire qab_watch = qab_valid && !qab_stop && qab_tag == watch_tag;
  wire rcp_watch = rcp_valid && !rcp_stop && rcp_tag == watch_tag;
  wire arrive = cpl_watch || qab_watch || rcp_watch;
  wire offer = m_valid && beat_tag == watch_tag;
  wire leave = offer && m_ready && m_last;
  wire recorded = rec_valid && !rec_stop && rec_tag == watch_tag;

  // in use from the completion to the record, waiting for the first beat,
  // and in progress from the first beat offered to the last beat taken
  logic in_use_q;
  logic pending_q;
  logic rebuilt_q;
  logic open_q;
  wire in_progress = open_q || offer;

  // a beat on offer that was not taken in the cycle before
  logic held_q;
  logic held_last_q;
  logic [35:0] held_user_q;
  logic [127:0] held_data_q;

  // An ABORT whose tag finds the packet in progress owes a cut beat, unless
  // the last beat is already on offer. One that finds it completed and not
  // offered owes a single status-only beat. The rebuild kill acts the same
  // on a rebuilt packet only, and a rebuilt completion that still waits is
  // left to it, as the register block sends both for the same ABORT.
  wire okill_watch = okill_valid && okill_tag == watch_tag;
  wire rkill_watch = rkill_valid && rkill_tag == watch_tag;
  wire waiting = pending_q && !offer;
  wire cut_hit = in_progress && !(m_valid && m_last) &&
      (okill_watch || rkill_watch && rebuilt_q);
  wire only_hit = okill_watch && (waiting && !rebuilt_q || cpl_watch || qab_watch) ||
      rkill_watch && (waiting && rebuilt_q || rcp_watch);
  logic due_q;
  logic only_q;

  // shape of the cut, for the covers
  logic offer_at_kill_q;
  logic held_at_kill_q;
  logic ready_since_q;
  logic rkill_only_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= 1'b0;
      pending_q <= 1'b0;
      rebuilt_q <= 1'b0;
      open_q <= 1'b0;
      held_q <= 1'b0;
      held_last_q <= 1'b0;
      held_user_q <= '0;
      held_data_q <= '0;
      due_q <= 1'b0;
      only_q <= 1'b0;
      offer_at_kill_q <= 1'b0;
      held_at_kill_q <= 1'b0;
      ready_since_q <= 1'b0;
      rkill_only_q <= 1'b0;
    end else begin
      held_q <= m_valid && !m_ready;
      held_last_q <= m_last;
      held_user_q <= m_user;
      held_data_q <= m_data;

      if (arrive) begin
        in_use_q <= 1'b1;
        pending_q <= 1'b1;
        rebuilt_q <= rcp_watch;
      end
      if (recorded) begin
        in_use_q <= 1'b0;
      end
      if (offer) begin
        pending_q <= 1'b0;
        open_q <= !leave;
      end

      if (cut_hit) begin
        due_q <= 1'b1;
        offer_at_kill_q <= m_valid;
        held_at_kill_q <= m_valid && !m_ready;
        ready_since_q <= m_ready;
        rkill_only_q <= !okill_watch;
      end else if (due_q) begin
        ready_since_q <= ready_since_q && m_ready;
      end
      if (only_hit) begin
        only_q <= 1'b1;
      end
      if (leave) begin
        due_q  <= 1'b0;
        only_q <= 1'b0;
      end
    end
  end

  // a beat on offer stays unchanged until it is taken
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !held_q || m_valid && m_last == held_last_q && m_user == held_user_q && m_data == held_data_q);

  // beats of the tag only between its completion and its last beat
  a_watch_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !offer || pending_q || open_q);

  // a record of the tag only while it is in use
  a_watch_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) !recorded || in_use_q);

  // after the kill, the beat that was on offer may still leave and the next
  // beat ends the packet with TLAST, TDATA zero and status ABORTED
  a_abort_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(due_q && m_valid && !held_q) || beat_tag == watch_tag && m_last && !beat_status_only &&
      beat_status == ST_ABORTED && m_data == '0);

  // a packet killed before its first beat leaves as one status-only ABORTED beat
  a_abort_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(only_q && offer) || m_last && beat_status_only && beat_status == ST_ABORTED && m_data == '0);

  c_cut_ready :
  cover property (@(posedge clk) disable iff (!rst_n)
    due_q && leave && offer_at_kill_q && ready_since_q && m_ready);
  c_cut_held :
  cover property (@(posedge clk) disable iff (!rst_n) due_q && leave && held_at_kill_q);
  c_kill_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    okill_watch && leave && !beat_status_only);
  c_kill_status_only :
  cover property (@(posedge clk) disable iff (!rst_n) only_q && leave && !rebuilt_q);
  c_rkill_cut :
  cover property (@(posedge clk) disable iff (!rst_n) due_q && leave && rebuilt_q && rkill_only_q);
  c_rkill_status_only :
  cover property (@(posedge clk) disable iff (!rst_n) only_q && leave && rebuilt_q);

endmodule

// The abort checker follows one tag, so simulation runs one copy for each.
module mt_out_abort_tags_chk (
    input wire clk,
    input wire rst_n,

    input wire cpl_valid,
    input wire [7:0] cpl_tag,
    input wire qab_valid,
    input wire qab_stop,
    input wire [7:0] qab_tag,
    input wire rcp_valid,
    input wire rcp_stop,
    input wire [7:0] rcp_tag,
    input wire rec_valid,
    input wire rec_stop,
    input wire [7:0] rec_tag,

    input wire okill_valid,
    input wire [7:0] okill_tag,
    input wire rkill_valid,
    input wire [7:0] rkill_tag,

    input wire m_valid,
    input wire m_ready,
    input wire m_last,
    input wire [35:0] m_user,
    input wire [127:0] m_data
);

  `include "mt_params.vh"

  for (genvar t = 0; t < 2 ** TAG_W; t++) begin : g_tag
    mt_out_abort_chk u_abort_chk (
        .clk(clk),
        .rst_n(rst_n),
        .watch_tag(8'(t)),
        .cpl_valid(cpl_valid),
        .cpl_tag(cpl_tag),
        .qab_valid(qab_valid),
        .qab_stop(qab_stop),
        .qab_tag(qab_tag),
        .rcp_valid(rcp_valid),
        .rcp_stop(rcp_stop),
        .rcp_tag(rcp_tag),
        .rec_valid(rec_valid),
        .rec_stop(rec_stop),
        .rec_tag(rec_tag),
        .okill_valid(okill_valid),
        .okill_tag(okill_tag),
        .rkill_valid(rkill_valid),
        .rkill_tag(rkill_tag),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_last(m_last),
        .m_user(m_user),
        .m_data(m_data)
    );
  end

endmodule

`default_nettype wire
