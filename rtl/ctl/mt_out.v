`default_nettype none

module mt_out #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    sch_cpl_valid,
    sch_cpl_stop,
    sch_cpl_data,
    reg_qab_valid,
    reg_qab_stop,
    reg_qab_data,
    sch_kill_out_valid,
    sch_kill_out_stop,
    sch_kill_out_data,
    sch_live_valid,
    sch_live_seq,
    out_rel_valid,
    out_rel_stop,
    out_rel_data,
    out_rec_valid,
    out_rec_stop,
    out_rec_data,
    out_hrd_req_valid,
    out_hrd_req_stop,
    out_hrd_req_data,
    sbf_hrd_rsp_valid,
    sbf_hrd_rsp_stop,
    sbf_hrd_rsp_data,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser
);

  `include "mt_params.vh"

  localparam QAB_DEPTH = 4;
  localparam QAB_INDEX_W = 2;
  localparam QAB_COUNT_W = 3;
  localparam HD_DEPTH = 4;
  localparam HD_INDEX_W = 2;
  localparam HD_COUNT_W = 3;
  localparam BEAT_W = 9;
  localparam BEAT_DATA_W = HD_WORD_W / 2;
  localparam KEEP_W = BEAT_DATA_W / 8;
  localparam [BLOCK_W-1:0] LAST_BLOCK = INFO_BLOCKS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = OUT_BEATS - 1;
  localparam SLOT_INDEX_W = NUM_SLOTS > 2 ? $clog2(NUM_SLOTS) : 1;

  // a record from the slotless abort queue carries this slot number
  localparam [SLOT_W-1:0] SLOT_NONE = {SLOT_W{1'b1}};

  // packet engine
  localparam ENG_W = 2;
  localparam [ENG_W-1:0] ENG_IDLE = 2'd0;
  localparam [ENG_W-1:0] ENG_SEND = 2'd1;
  localparam [ENG_W-1:0] ENG_LAST = 2'd2;

  input wire clk;
  input wire rst_n;

  input wire sch_cpl_valid;
  output wire sch_cpl_stop;
  input wire [CPL_W-1:0] sch_cpl_data;

  input wire reg_qab_valid;
  output wire reg_qab_stop;
  input wire [QAB_W-1:0] reg_qab_data;

  input wire sch_kill_out_valid;
  output wire sch_kill_out_stop;
  input wire [KILL_W-1:0] sch_kill_out_data;

  input wire sch_live_valid;
  input wire [SEQ_W-1:0] sch_live_seq;

  output wire out_rel_valid;
  input wire out_rel_stop;
  output wire [REL_W-1:0] out_rel_data;

  output wire out_rec_valid;
  input wire out_rec_stop;
  output wire [REC_W-1:0] out_rec_data;

  output wire out_hrd_req_valid;
  input wire out_hrd_req_stop;
  output wire [HD_REQ_W-1:0] out_hrd_req_data;

  input wire sbf_hrd_rsp_valid;
  output wire sbf_hrd_rsp_stop;
  input wire [HD_WORD_W-1:0] sbf_hrd_rsp_data;

  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [BEAT_DATA_W-1:0] m_axis_tdata;
  output wire [KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [OUT_TUSER_W-1:0] m_axis_tuser;

  integer i;
  integer j;

  function older;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] diff;
    begin
      diff  = a - b;
      older = diff[SEQ_W-1];
    end
  endfunction

  function [OUT_TUSER_W-1:0] sideband;
    input [TAG_W-1:0] tag;
    input [STATUS_W-1:0] status;
    input status_only;
    input [PASS_W-1:0] passes;
    input [ITER_W-1:0] iters;
    input [UNSAT_W-1:0] unsat;
    begin
      sideband = {OUT_TUSER_W{1'b0}};
      sideband[OU_TAG_LSB+:TAG_W] = tag;
      sideband[OU_STATUS_LSB+:STATUS_W] = status;
      sideband[OU_STATUS_ONLY_LSB] = status_only;
      sideband[OU_PASSES_LSB+:PASS_W] = passes;
      sideband[OU_ITERS_LSB+:ITER_W] = iters;
      sideband[OU_UNSAT_LSB+:UNSAT_W] = unsat;
    end
  endfunction

  // completion table, one entry per slot
  reg [NUM_SLOTS-1:0] ent_valid_q;
  reg [NUM_SLOTS-1:0] ent_active_q;
  reg [NUM_SLOTS-1:0] ent_killed_q;
  reg [NUM_SLOTS-1:0] ent_in_order_q;
  reg [NUM_SLOTS-1:0] ent_held_q;
  reg [NUM_SLOTS-1:0] ent_data_q;
  reg [TAG_W-1:0] ent_tag_q[0:NUM_SLOTS-1];
  reg [SEQ_W-1:0] ent_seq_q[0:NUM_SLOTS-1];
  reg [STATUS_W-1:0] ent_status_q[0:NUM_SLOTS-1];
  reg [PASS_W-1:0] ent_passes_q[0:NUM_SLOTS-1];
  reg [ITER_W-1:0] ent_iters_q[0:NUM_SLOTS-1];
  reg [UNSAT_W-1:0] ent_unsat_q[0:NUM_SLOTS-1];
  // slotless aborts that were queued before the entry arrived
  reg [QAB_COUNT_W-1:0] ent_qab_ahead_q[0:NUM_SLOTS-1];

  // slotless aborts
  reg [TAG_W-1:0] qab_tag_q[0:QAB_DEPTH-1];
  reg [QAB_INDEX_W-1:0] qab_head_q;
  reg [QAB_INDEX_W-1:0] qab_tail_q;
  reg [QAB_COUNT_W-1:0] qab_count_q;

  // packet engine
  reg [ENG_W-1:0] eng_q;
  reg [SLOT_W-1:0] cur_slot_q;
  reg cur_slotless_q;
  reg [TAG_W-1:0] cur_tag_q;
  reg [STATUS_W-1:0] cur_status_q;
  reg [PASS_W-1:0] cur_passes_q;
  reg [ITER_W-1:0] cur_iters_q;
  reg [UNSAT_W-1:0] cur_unsat_q;
  reg cur_held_q;
  reg cur_data_q;
  reg cur_cut_q;
  reg [BEAT_W-1:0] beat_q;
  reg [BLOCK_W-1:0] req_block_q;
  reg [HD_COUNT_W-1:0] pending_q;
  reg [STATUS_W-1:0] last_status_q;
  reg [UNSAT_W-1:0] last_unsat_q;

  // hard-decision words read ahead
  reg [HD_WORD_W-1:0] hd_q[0:HD_DEPTH-1];
  reg [HD_INDEX_W-1:0] hd_head_q;
  reg [HD_INDEX_W-1:0] hd_tail_q;
  reg [HD_COUNT_W-1:0] hd_count_q;

  // output register
  reg m_valid_q;
  reg [BEAT_DATA_W-1:0] m_data_q;
  reg m_last_q;
  reg [OUT_TUSER_W-1:0] m_user_q;

  assign m_axis_tvalid = m_valid_q;
  assign m_axis_tdata = m_data_q;
  assign m_axis_tkeep = {KEEP_W{1'b1}};
  assign m_axis_tlast = m_last_q;
  assign m_axis_tuser = m_user_q;

  // completions, kills and read data are always taken
  assign sch_cpl_stop = 1'b0;
  assign sch_kill_out_stop = 1'b0;
  assign sbf_hrd_rsp_stop = 1'b0;
  assign reg_qab_stop = qab_count_q == QAB_DEPTH;

  wire qab_push = reg_qab_valid && !reg_qab_stop;
  wire qab_empty = qab_count_q == {QAB_COUNT_W{1'b0}};
  wire [SLOT_W-1:0] cpl_slot = sch_cpl_data[CPL_SLOT_LSB+:SLOT_W];
  wire [SLOT_W-1:0] kill_slot = sch_kill_out_data;
  wire [SLOT_INDEX_W-1:0] cpl_index = cpl_slot[SLOT_INDEX_W-1:0];

  // next packet: the oldest eligible entry by sequence number, unless the
  // slotless abort at the head of its queue came first
  reg [NUM_SLOTS-1:0] eligible;
  reg [NUM_SLOTS-1:0] oldest;
  reg [NUM_SLOTS-1:0] before_qab;
  reg ahead;
  reg [SLOT_W-1:0] oldest_slot;
  always @* begin
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      eligible[i] = ent_valid_q[i] && !ent_active_q[i] &&
          (!ent_in_order_q[i] || sch_live_valid && ent_seq_q[i] == sch_live_seq);
      before_qab[i] = ent_qab_ahead_q[i] == {QAB_COUNT_W{1'b0}};
    end
    // no entry is oldest when the numbers lie more than half the space apart
    oldest_slot = {SLOT_W{1'b0}};
    for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (eligible[i]) begin
        oldest_slot = i[SLOT_W-1:0];
      end
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      oldest[i] = eligible[i];
      for (j = 0; j < NUM_SLOTS; j = j + 1) begin
        ahead = older(ent_seq_q[j], ent_seq_q[i]) || ent_seq_q[j] == ent_seq_q[i] && j < i;
        if (j != i && eligible[j] && ahead) begin
          oldest[i] = 1'b0;
        end
      end
      if (oldest[i]) begin
        oldest_slot = i[SLOT_W-1:0];
      end
    end
  end

  wire pick_qab_now = !qab_empty && !(|(eligible & before_qab));
  wire pick_any_now = !qab_empty || |eligible;

  reg pick_valid_q;
  reg pick_qab_q;
  reg [SLOT_W-1:0] pick_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_qab_q   <= 1'b0;
      pick_slot_q  <= {SLOT_W{1'b0}};
    end else begin
      pick_valid_q <= pick_any_now;
      pick_qab_q   <= pick_qab_now;
      pick_slot_q  <= oldest_slot;
    end
  end

  wire [SLOT_INDEX_W-1:0] pick_index = pick_slot_q[SLOT_INDEX_W-1:0];
  wire [SLOT_INDEX_W-1:0] cur_index = cur_slot_q[SLOT_INDEX_W-1:0];

  // entry of the pick, reads by slot index stop at the last slot
  reg pick_ready;
  reg pick_killed;
  reg [TAG_W-1:0] pick_tag;
  reg [STATUS_W-1:0] pick_status;
  reg [PASS_W-1:0] pick_passes;
  reg [ITER_W-1:0] pick_iters;
  reg [UNSAT_W-1:0] pick_unsat;
  reg pick_held;
  reg pick_data;
  always @* begin
    pick_ready = 1'b0;
    pick_killed = 1'b0;
    pick_tag = {TAG_W{1'b0}};
    pick_status = {STATUS_W{1'b0}};
    pick_passes = {PASS_W{1'b0}};
    pick_iters = {ITER_W{1'b0}};
    pick_unsat = {UNSAT_W{1'b0}};
    pick_held = 1'b0;
    pick_data = 1'b0;
    if (pick_index < NUM_SLOTS) begin
      pick_ready = ent_valid_q[pick_index] && !ent_active_q[pick_index];
      pick_killed = ent_killed_q[pick_index];
      pick_tag = ent_tag_q[pick_index];
      pick_status = ent_status_q[pick_index];
      pick_passes = ent_passes_q[pick_index];
      pick_iters = ent_iters_q[pick_index];
      pick_unsat = ent_unsat_q[pick_index];
      pick_held = ent_held_q[pick_index];
      pick_data = ent_data_q[pick_index];
    end
  end

  // The pick is a cycle old, so it is confirmed before the start.
  wire pick_ok = pick_valid_q && (pick_qab_q ? !qab_empty : pick_ready);
  wire start = eng_q == ENG_IDLE && pick_ok;
  wire start_qab = start && pick_qab_q;
  wire start_slot = start && !pick_qab_q;
  wire kill_hit_pick = sch_kill_out_valid && kill_slot == pick_slot_q;
  wire start_killed = pick_killed || kill_hit_pick;

  // kill: cut the packet in progress, or mark an entry that has not started
  wire kill_cur = sch_kill_out_valid && eng_q == ENG_SEND && !cur_slotless_q &&
      kill_slot == cur_slot_q;

  // beats
  wire out_free = !m_valid_q || m_axis_tready;
  wire hd_empty = hd_count_q == {HD_COUNT_W{1'b0}};
  wire [HD_WORD_W-1:0] hd_head = hd_q[hd_head_q];
  wire [BEAT_DATA_W-1:0] beat_half = beat_q[0] ? hd_head[HD_WORD_W-1:BEAT_DATA_W] :
      hd_head[BEAT_DATA_W-1:0];
  wire started_data = beat_q != {BEAT_W{1'b0}};
  wire send_status = eng_q == ENG_SEND && out_free && (!cur_data_q || cur_cut_q && !started_data);
  wire send_cut = eng_q == ENG_SEND && out_free && cur_data_q && cur_cut_q && started_data;
  wire send_data = eng_q == ENG_SEND && out_free && cur_data_q && !cur_cut_q && !hd_empty;
  wire send_last = send_data && beat_q == LAST_BEAT;
  wire hd_pop = send_data && beat_q[0];

  wire [STATUS_W-1:0] status_beat_status = cur_cut_q ? ST_ABORTED : cur_status_q;
  wire [UNSAT_W-1:0] status_beat_unsat = cur_cut_q ? {UNSAT_W{1'b0}} : cur_unsat_q;

  reg [OUT_TUSER_W-1:0] beat_user;
  always @* begin
    if (send_status) begin
      beat_user = sideband(cur_tag_q, status_beat_status, 1'b1, cur_passes_q, cur_iters_q,
                           status_beat_unsat);
    end else if (send_cut) begin
      beat_user = sideband(cur_tag_q, ST_ABORTED, 1'b0, cur_passes_q, cur_iters_q, cur_unsat_q);
    end else begin
      beat_user = sideband(cur_tag_q, cur_status_q, 1'b0, cur_passes_q, cur_iters_q, cur_unsat_q);
    end
  end

  wire load_beat = send_status || send_cut || send_data;
  wire load_last = send_status || send_cut || send_last;

  // reads ahead, only while the words fit in the buffer
  wire req_in_stop;
  wire [HD_COUNT_W:0] hd_claimed = hd_count_q + pending_q;
  wire req_want = eng_q == ENG_SEND && cur_data_q && !cur_cut_q && req_block_q <= LAST_BLOCK &&
      hd_claimed < HD_DEPTH;
  wire req_push = req_want && !req_in_stop;

  mt_eb #(
      .WIDTH(HD_REQ_W)
  ) u_req_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_want),
      .in_stop(req_in_stop),
      .in_data({req_block_q, cur_slot_q}),
      .out_valid(out_hrd_req_valid),
      .out_stop(out_hrd_req_stop),
      .out_data(out_hrd_req_data)
  );

  // a word that arrives after a cut is dropped
  wire hd_keep = sbf_hrd_rsp_valid && eng_q == ENG_SEND && !cur_cut_q;

  // finish: the last beat has left and every read has returned
  wire rec_in_stop;
  wire rel_in_stop;
  wire finish = eng_q == ENG_LAST && !m_valid_q && pending_q == {HD_COUNT_W{1'b0}} &&
      !rec_in_stop && !(rel_in_stop && !cur_slotless_q);

  reg [REC_W-1:0] rec_data;
  always @* begin
    rec_data = {REC_W{1'b0}};
    rec_data[REC_TAG_LSB+:TAG_W] = cur_tag_q;
    rec_data[REC_STATUS_LSB+:STATUS_W] = last_status_q;
    rec_data[REC_PASSES_LSB+:PASS_W] = cur_passes_q;
    rec_data[REC_ITERS_LSB+:ITER_W] = cur_iters_q;
    rec_data[REC_UNSAT_LSB+:UNSAT_W] = last_unsat_q;
    rec_data[REC_HELD_LSB] = cur_held_q;
    rec_data[REC_SLOT_LSB+:SLOT_W] = cur_slotless_q ? SLOT_NONE : cur_slot_q;
  end

  mt_eb #(
      .WIDTH(REC_W)
  ) u_rec_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish),
      .in_stop(rec_in_stop),
      .in_data(rec_data),
      .out_valid(out_rec_valid),
      .out_stop(out_rec_stop),
      .out_data(out_rec_data)
  );

  mt_eb #(
      .WIDTH(REL_W)
  ) u_rel_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish && !cur_slotless_q),
      .in_stop(rel_in_stop),
      .in_data(cur_slot_q),
      .out_valid(out_rel_valid),
      .out_stop(out_rel_stop),
      .out_data(out_rel_data)
  );

  // table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= {NUM_SLOTS{1'b0}};
      ent_active_q <= {NUM_SLOTS{1'b0}};
      ent_killed_q <= {NUM_SLOTS{1'b0}};
      ent_in_order_q <= {NUM_SLOTS{1'b0}};
      ent_held_q <= {NUM_SLOTS{1'b0}};
      ent_data_q <= {NUM_SLOTS{1'b0}};
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        ent_tag_q[i] <= {TAG_W{1'b0}};
        ent_seq_q[i] <= {SEQ_W{1'b0}};
        ent_status_q[i] <= {STATUS_W{1'b0}};
        ent_passes_q[i] <= {PASS_W{1'b0}};
        ent_iters_q[i] <= {ITER_W{1'b0}};
        ent_unsat_q[i] <= {UNSAT_W{1'b0}};
        ent_qab_ahead_q[i] <= {QAB_COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (start_qab && ent_qab_ahead_q[i] != {QAB_COUNT_W{1'b0}}) begin
          ent_qab_ahead_q[i] <= ent_qab_ahead_q[i] - 1'b1;
        end
        if (sch_kill_out_valid && kill_slot == i[SLOT_W-1:0] && ent_valid_q[i] &&
            !ent_active_q[i]) begin
          ent_killed_q[i] <= 1'b1;
        end
      end
      if (start_slot) begin
        ent_active_q[pick_index] <= 1'b1;
      end
      if (finish && !cur_slotless_q) begin
        ent_valid_q[cur_index]  <= 1'b0;
        ent_active_q[cur_index] <= 1'b0;
        ent_killed_q[cur_index] <= 1'b0;
      end
      if (sch_cpl_valid) begin
        ent_valid_q[cpl_index] <= 1'b1;
        ent_active_q[cpl_index] <= 1'b0;
        ent_killed_q[cpl_index] <= sch_kill_out_valid && kill_slot == cpl_slot;
        ent_tag_q[cpl_index] <= sch_cpl_data[CPL_TAG_LSB+:TAG_W];
        ent_seq_q[cpl_index] <= sch_cpl_data[CPL_SEQ_LSB+:SEQ_W];
        ent_status_q[cpl_index] <= sch_cpl_data[CPL_STATUS_LSB+:STATUS_W];
        ent_passes_q[cpl_index] <= sch_cpl_data[CPL_PASSES_LSB+:PASS_W];
        ent_iters_q[cpl_index] <= sch_cpl_data[CPL_ITERS_LSB+:ITER_W];
        ent_unsat_q[cpl_index] <= sch_cpl_data[CPL_UNSAT_LSB+:UNSAT_W];
        ent_in_order_q[cpl_index] <= sch_cpl_data[CPL_IN_ORDER_LSB];
        ent_held_q[cpl_index] <= sch_cpl_data[CPL_HELD_LSB];
        ent_data_q[cpl_index] <= sch_cpl_data[CPL_DATA_LSB];
        ent_qab_ahead_q[cpl_index] <= qab_count_q - {{(QAB_COUNT_W - 1) {1'b0}}, start_qab};
      end
    end
  end

  // slotless abort queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qab_head_q  <= {QAB_INDEX_W{1'b0}};
      qab_tail_q  <= {QAB_INDEX_W{1'b0}};
      qab_count_q <= {QAB_COUNT_W{1'b0}};
      for (i = 0; i < QAB_DEPTH; i = i + 1) begin
        qab_tag_q[i] <= {TAG_W{1'b0}};
      end
    end else begin
      if (qab_push) begin
        qab_tag_q[qab_tail_q] <= reg_qab_data;
        qab_tail_q <= qab_tail_q + 1'b1;
      end
      if (start_qab) begin
        qab_head_q <= qab_head_q + 1'b1;
      end
      qab_count_q <= qab_count_q + {{(QAB_COUNT_W - 1) {1'b0}}, qab_push} -
          {{(QAB_COUNT_W - 1) {1'b0}}, start_qab};
    end
  end

  // engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_q <= ENG_IDLE;
      cur_slot_q <= {SLOT_W{1'b0}};
      cur_slotless_q <= 1'b0;
      cur_tag_q <= {TAG_W{1'b0}};
      cur_status_q <= {STATUS_W{1'b0}};
      cur_passes_q <= {PASS_W{1'b0}};
      cur_iters_q <= {ITER_W{1'b0}};
      cur_unsat_q <= {UNSAT_W{1'b0}};
      cur_held_q <= 1'b0;
      cur_data_q <= 1'b0;
      cur_cut_q <= 1'b0;
      beat_q <= {BEAT_W{1'b0}};
      req_block_q <= {BLOCK_W{1'b0}};
      pending_q <= {HD_COUNT_W{1'b0}};
      last_status_q <= {STATUS_W{1'b0}};
      last_unsat_q <= {UNSAT_W{1'b0}};
    end else begin
      pending_q <= pending_q + {{(HD_COUNT_W - 1) {1'b0}}, req_push} -
          {{(HD_COUNT_W - 1) {1'b0}}, sbf_hrd_rsp_valid};

      if (start_qab) begin
        eng_q <= ENG_SEND;
        cur_slot_q <= {SLOT_W{1'b0}};
        cur_slotless_q <= 1'b1;
        cur_tag_q <= qab_tag_q[qab_head_q];
        cur_status_q <= ST_ABORTED;
        cur_passes_q <= {PASS_W{1'b0}};
        cur_iters_q <= {ITER_W{1'b0}};
        cur_unsat_q <= {UNSAT_W{1'b0}};
        cur_held_q <= 1'b0;
        cur_data_q <= 1'b0;
        cur_cut_q <= 1'b0;
      end
      if (start_slot) begin
        eng_q <= ENG_SEND;
        cur_slot_q <= pick_slot_q;
        cur_slotless_q <= 1'b0;
        cur_tag_q <= pick_tag;
        cur_status_q <= start_killed ? ST_ABORTED : pick_status;
        cur_passes_q <= pick_passes;
        cur_iters_q <= pick_iters;
        cur_unsat_q <= start_killed ? {UNSAT_W{1'b0}} : pick_unsat;
        cur_held_q <= pick_held;
        cur_data_q <= pick_data && !start_killed;
        cur_cut_q <= 1'b0;
      end
      if (start) begin
        beat_q <= {BEAT_W{1'b0}};
        req_block_q <= {BLOCK_W{1'b0}};
      end

      if (kill_cur) begin
        cur_cut_q <= 1'b1;
      end
      if (req_push) begin
        req_block_q <= req_block_q + 1'b1;
      end
      if (send_data) begin
        beat_q <= beat_q + 1'b1;
      end
      if (load_last) begin
        eng_q <= ENG_LAST;
        last_status_q <= beat_user[OU_STATUS_LSB+:STATUS_W];
        last_unsat_q <= beat_user[OU_UNSAT_LSB+:UNSAT_W];
      end
      if (finish) begin
        eng_q <= ENG_IDLE;
      end
    end
  end

  // read-ahead buffer, emptied at the end of every packet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_head_q  <= {HD_INDEX_W{1'b0}};
      hd_tail_q  <= {HD_INDEX_W{1'b0}};
      hd_count_q <= {HD_COUNT_W{1'b0}};
    end else if (finish) begin
      hd_head_q  <= {HD_INDEX_W{1'b0}};
      hd_tail_q  <= {HD_INDEX_W{1'b0}};
      hd_count_q <= {HD_COUNT_W{1'b0}};
    end else begin
      if (hd_keep) begin
        hd_tail_q <= hd_tail_q + 1'b1;
      end
      if (hd_pop) begin
        hd_head_q <= hd_head_q + 1'b1;
      end
      hd_count_q <= hd_count_q + {{(HD_COUNT_W - 1) {1'b0}}, hd_keep} -
          {{(HD_COUNT_W - 1) {1'b0}}, hd_pop};
    end
  end

  always @(posedge clk) begin
    if (hd_keep) begin
      hd_q[hd_tail_q] <= sbf_hrd_rsp_data;
    end
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
      m_last_q  <= 1'b0;
      m_user_q  <= {OUT_TUSER_W{1'b0}};
    end else if (load_beat) begin
      m_valid_q <= 1'b1;
      m_last_q  <= load_last;
      m_user_q  <= beat_user;
    end else if (m_axis_tready) begin
      m_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_beat) begin
      m_data_q <= send_data ? beat_half : {BEAT_DATA_W{1'b0}};
    end
  end

endmodule

`default_nettype wire
