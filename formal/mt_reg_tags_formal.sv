`default_nettype none

module mt_reg_tags_formal #(
    parameter int NUM_SLOTS = 3
) (
    input wire clk,
    input wire rst_n,

    // APB model: a setup phase names the write, its access phase follows
    input wire setup_valid,
    input wire [2:0] setup_kind,
    input wire [7:0] wr_tag,
    input wire [7:0] wr_new_tag,
    input wire wr_in_order,
    input wire wr_hold,
    input wire wr_code,

    input wire sbf_bind_valid,
    input wire [7:0] sbf_bind_data,
    input wire sch_lkp_valid,
    input wire [10:0] sch_lkp_data,
    input wire reg_cmd_stop,
    input wire reg_qab_stop,
    input wire reg_rcmd_stop,
    input wire rec_take,
    input wire [7:0] rec_tag,
    input wire [2:0] rec_slot,
    input wire rec_held,

    input wire [7:0] watch_tag
);

  `include "mt_params.vh"

  localparam logic [2:0] SETUP_PUSH = 3'd0;
  localparam logic [2:0] SETUP_ABORT = 3'd1;
  localparam logic [2:0] SETUP_RELEASE = 3'd2;
  localparam logic [2:0] SETUP_RECOVER = 3'd3;
  localparam logic [2:0] SETUP_UNRESERVE = 3'd4;

  // slot model of the scheduler
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_ASKED = 2'd1;
  localparam logic [1:0] SLOT_BOUND = 2'd2;
  localparam logic [1:0] SLOT_HELD = 2'd3;

  wire push_reject;
  wire release_reject;
  wire recover_reject;
  wire abort_unknown;
  wire bind_job;
  wire bind_unknown;
  wire sbf_bind_stop;
  wire lkp_job;
  wire [4:0] job_count;
  wire sch_lkp_stop;
  wire reg_cmd_valid;
  wire [CMD_W-1:0] reg_cmd_data;
  wire reg_qab_valid;
  wire [QAB_W-1:0] reg_qab_data;
  wire reg_rcmd_valid;
  wire [RC_W-1:0] reg_rcmd_data;
  wire rec_keep_held;

  // accesses: the write acts in the access phase when its setup phase was not rejected
  logic access_q;
  logic [2:0] access_kind_q;
  logic [7:0] access_tag_q;
  logic [7:0] access_new_tag_q;
  wire write_push = access_q && access_kind_q == SETUP_PUSH;
  wire write_abort = access_q && access_kind_q == SETUP_ABORT;
  wire write_release = access_q && access_kind_q == SETUP_RELEASE;
  wire write_recover = access_q && access_kind_q == SETUP_RECOVER;
  wire write_unreserve = access_q && access_kind_q == SETUP_UNRESERVE;
  wire setup_ok = setup_valid && !access_q && setup_kind <= SETUP_UNRESERVE &&
      !(setup_kind == SETUP_PUSH && push_reject) &&
      !(setup_kind == SETUP_RELEASE && release_reject) &&
      !(setup_kind == SETUP_RECOVER && recover_reject);

  mt_reg_tags #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_tag(wr_tag),
      .wr_new_tag(wr_new_tag),
      .wr_in_order(wr_in_order),
      .wr_hold(wr_hold),
      .wr_code(wr_code),
      .wr_membership({MB_W{1'b0}}),
      .write_push(write_push),
      .write_abort(write_abort),
      .abort_access(write_abort),
      .write_release(write_release),
      .write_recover(write_recover),
      .write_unreserve(write_unreserve),
      .recover_ewin({EWIN_W{1'b0}}),
      .recover_pset({PSET_W{1'b0}}),
      .push_reject(push_reject),
      .release_reject(release_reject),
      .recover_reject(recover_reject),
      .abort_unknown(abort_unknown),
      .tag_in_use(),
      .bind_job(bind_job),
      .bind_unknown(bind_unknown),
      .lkp_job(lkp_job),
      .lkp_membership(),
      .job_count(job_count),
      .sbf_bind_valid(sbf_bind_valid),
      .sbf_bind_stop(sbf_bind_stop),
      .sbf_bind_data(sbf_bind_data),
      .sch_lkp_valid(sch_lkp_valid),
      .sch_lkp_stop(sch_lkp_stop),
      .sch_lkp_data(sch_lkp_data),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_cmd_stop(reg_cmd_stop),
      .reg_cmd_data(reg_cmd_data),
      .reg_qab_valid(reg_qab_valid),
      .reg_qab_stop(reg_qab_stop),
      .reg_qab_data(reg_qab_data),
      .reg_rcmd_valid(reg_rcmd_valid),
      .reg_rcmd_stop(reg_rcmd_stop),
      .reg_rcmd_data(reg_rcmd_data),
      .rec_take(rec_take),
      .rec_tag(rec_tag),
      .rec_slot(rec_slot),
      .rec_held(rec_held),
      .rec_keep_held(rec_keep_held)
  );

  wire [7:0] lkp_tag = sch_lkp_data[LKP_TAG_LSB+:TAG_W];
  wire [2:0] lkp_slot = sch_lkp_data[LKP_SLOT_LSB+:SLOT_W];
  wire lkp_xfer = sch_lkp_valid && !sch_lkp_stop;
  wire cmd_xfer = reg_cmd_valid && !reg_cmd_stop;
  wire [1:0] cmd_kind = reg_cmd_data[CMD_KIND_LSB+:2];
  wire [7:0] cmd_tag = reg_cmd_data[CMD_TAG_LSB+:TAG_W];
  wire [2:0] cmd_slot = reg_cmd_data[CMD_SLOT_LSB+:SLOT_W];
  wire rcmd_xfer = reg_rcmd_valid && !reg_rcmd_stop;
  wire [2:0] rcmd_slot = reg_rcmd_data[RC_SLOT_LSB+:SLOT_W];
  wire [7:0] rcmd_tag = reg_rcmd_data[RC_TAG_LSB+:TAG_W];
  wire rec_slotted = rec_slot != '1;

  // reset in the first cycle
  logic started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  // the watched tag is fixed for the whole run
  logic [7:0] watch_tag_q;
  always @(posedge clk) watch_tag_q <= watch_tag;

  logic [1:0] slot_state_q[NUM_SLOTS];
  logic [7:0] slot_tag_q[NUM_SLOTS];
  logic lkp_retry_q;
  logic [10:0] lkp_data_q;
  logic bind_retry_q;
  logic [7:0] bind_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      access_kind_q <= '0;
      access_tag_q <= '0;
      access_new_tag_q <= '0;
      lkp_retry_q <= 1'b0;
      lkp_data_q <= '0;
      bind_retry_q <= 1'b0;
      bind_data_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_state_q[s] <= SLOT_FREE;
        slot_tag_q[s]   <= '0;
      end
    end else begin
      access_q <= setup_ok;
      access_kind_q <= setup_kind;
      access_tag_q <= wr_tag;
      access_new_tag_q <= wr_new_tag;
      lkp_retry_q <= sch_lkp_valid && sch_lkp_stop;
      lkp_data_q <= sch_lkp_data;
      bind_retry_q <= sbf_bind_valid && sbf_bind_stop;
      bind_data_q <= sbf_bind_data;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (lkp_xfer && lkp_slot == s) begin
          slot_state_q[s] <= SLOT_ASKED;
        end
        if (cmd_xfer && cmd_slot == s && cmd_kind == CMD_JOB) begin
          slot_state_q[s] <= SLOT_BOUND;
          slot_tag_q[s]   <= cmd_tag;
        end
        if (cmd_xfer && cmd_slot == s && cmd_kind == CMD_UNKNOWN) begin
          slot_state_q[s] <= SLOT_FREE;
        end
        if (cmd_xfer && cmd_slot == s && cmd_kind == CMD_RELEASE) begin
          slot_state_q[s] <= SLOT_FREE;
        end
        if (rcmd_xfer && rcmd_slot == s) begin
          slot_state_q[s] <= SLOT_BOUND;
          slot_tag_q[s]   <= rcmd_tag;
        end
        if (rec_take && rec_slot == s) begin
          slot_state_q[s] <= rec_held ? SLOT_HELD : SLOT_FREE;
        end
      end
    end
  end

  // environment: APB timing, and the channel rules of the scheduler and the
  // output unit
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (watch_tag == watch_tag_q);
    end
    if (rst_n) begin
      if (access_q) begin
        assume (wr_tag == access_tag_q && wr_new_tag == access_new_tag_q);
      end
      if (lkp_retry_q) begin
        assume (sch_lkp_valid && sch_lkp_data == lkp_data_q);
      end
      if (bind_retry_q) begin
        assume (sbf_bind_valid && sbf_bind_data == bind_data_q);
      end
      // mt_sched takes every command, and sends the lookup of a start beat
      // after its binding
      assume (!reg_cmd_stop);
      if (sch_lkp_valid) begin
        assume (lkp_slot < NUM_SLOTS && slot_state_q[lkp_slot] == SLOT_FREE);
        assume (u_chk.order_count_q != '0 && lkp_tag == u_chk.order_tag_q[0]);
      end
      if (rec_take) begin
        assume (!rec_slotted || rec_slot < NUM_SLOTS && slot_state_q[rec_slot] == SLOT_BOUND &&
                rec_tag == slot_tag_q[rec_slot] && !(rcmd_xfer && rcmd_slot == rec_slot));
      end
    end
  end

  // an access acts as its setup phase was told, because no other write acts
  // in between
  always @(*) begin
    if (rst_n) begin
      l_access : assert (!(write_push && push_reject) && !(write_release && release_reject) &&
                         !(write_recover && recover_reject));
    end
  end

  // commands reach slots in the state they expect
  always @(*) begin
    if (rst_n) begin
      if (cmd_xfer && (cmd_kind == CMD_JOB || cmd_kind == CMD_UNKNOWN)) begin
        a_answer_asked : assert (cmd_slot < NUM_SLOTS && slot_state_q[cmd_slot] == SLOT_ASKED);
      end
      if (cmd_xfer && cmd_kind == CMD_RELEASE) begin
        a_release_held : assert (cmd_slot < NUM_SLOTS && slot_state_q[cmd_slot] == SLOT_HELD);
      end
      if (rcmd_xfer) begin
        a_rcmd_held : assert (rcmd_slot < NUM_SLOTS && slot_state_q[rcmd_slot] == SLOT_HELD);
      end
    end
  end

  // command and recovery buffers
  wire cmd_main = u_tags.u_cmd_eb.main_valid_q;
  wire cmd_skid = u_tags.u_cmd_eb.skid_valid_q;
  wire [CMD_W-1:0] cmd_main_data = u_tags.u_cmd_eb.main_data_q;
  wire [CMD_W-1:0] cmd_skid_data = u_tags.u_cmd_eb.skid_data_q;
  wire rcmd_main = u_tags.u_rcmd_eb.main_valid_q;
  wire rcmd_skid = u_tags.u_rcmd_eb.skid_valid_q;
  wire [RC_W-1:0] rcmd_main_data = u_tags.u_rcmd_eb.main_data_q;
  wire [RC_W-1:0] rcmd_skid_data = u_tags.u_rcmd_eb.skid_data_q;

  // Lemmas that tie the checker's counts for the watched tag to the unit's
  // own state, so that the properties become inductive.
  logic [4:0] rtl_aborted;
  logic [2:0] rtl_bound;
  logic [2:0] rtl_held;
  logic rtl_killed;
  logic [2:0] rtl_waiting;
  logic rtl_waiting_killed;
  logic [1:0] rtl_abort_due;

  // the watched tag waits in at most one queue entry
  logic [QUEUE_DEPTH-1:0] watch_queued;
  logic watch_queued_twice;
  always @(*) begin
    watch_queued_twice = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      watch_queued[i] = u_tags.queue_used_q[i] && !u_tags.queue_aborted_q[i] &&
          u_tags.queue_tag_q[i] == watch_tag;
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = i + 1; j < QUEUE_DEPTH; j++) begin
        if (watch_queued[i] && watch_queued[j]) begin
          watch_queued_twice = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    rtl_aborted = '0;
    rtl_bound = '0;
    rtl_held = '0;
    rtl_killed = 1'b0;
    rtl_waiting = '0;
    rtl_waiting_killed = 1'b0;
    rtl_abort_due = '0;
    for (int i = 0; i < u_tags.BIND_DEPTH; i++) begin
      if (u_tags.bind_valid_q[i] && u_tags.bind_job_q[i] && u_tags.bind_tag_q[i] == watch_tag) begin
        rtl_waiting = rtl_waiting + 1'b1;
        rtl_waiting_killed = rtl_waiting_killed || u_tags.bind_killed_q[i];
      end
    end
    if (u_tags.abort_cmd_valid_q && u_tags.abort_cmd_tag_q == watch_tag) begin
      rtl_abort_due = rtl_abort_due + 1'b1;
    end
    if (cmd_main && cmd_main_data[CMD_KIND_LSB+:2] == CMD_ABORT &&
        cmd_main_data[CMD_TAG_LSB+:TAG_W] == watch_tag) begin
      rtl_abort_due = rtl_abort_due + 1'b1;
    end
    if (cmd_skid && cmd_skid_data[CMD_KIND_LSB+:2] == CMD_ABORT &&
        cmd_skid_data[CMD_TAG_LSB+:TAG_W] == watch_tag) begin
      rtl_abort_due = rtl_abort_due + 1'b1;
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (u_tags.queue_used_q[i] && u_tags.queue_aborted_q[i] &&
          u_tags.queue_tag_q[i] == watch_tag) begin
        rtl_aborted = rtl_aborted + 1'b1;
      end
    end
    if (u_tags.u_qab_eb.main_valid_q && u_tags.u_qab_eb.main_data_q == watch_tag) begin
      rtl_aborted = rtl_aborted + 1'b1;
    end
    if (u_tags.u_qab_eb.skid_valid_q && u_tags.u_qab_eb.skid_data_q == watch_tag) begin
      rtl_aborted = rtl_aborted + 1'b1;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (u_tags.bound_q[s] && u_tags.bound_tag_q[s] == watch_tag) begin
        rtl_bound = rtl_bound + 1'b1;
      end
      if (u_tags.held_q[s] && u_tags.held_tag_q[s] == watch_tag) begin
        rtl_held = rtl_held + 1'b1;
      end
      if (u_tags.bound_q[s] && u_tags.bound_tag_q[s] == watch_tag && u_tags.abort_sent_q[s]) begin
        rtl_killed = 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      l_queued : assert (u_chk.queued_q[0] == 2'(|watch_queued) && !watch_queued_twice);
      l_aborted : assert (rtl_aborted == 5'(u_chk.aborted_q[0]));
      l_bound : assert (rtl_bound == 3'(u_chk.bound_q[0]));
      l_held : assert (rtl_held == 3'(u_chk.held_q[0]));
      l_killed : assert (rtl_killed == u_chk.killed_q[0]);
      l_reserved : assert (u_tags.reserved_q[watch_tag] == u_chk.reserved_q[0]);
      l_waiting : assert (rtl_waiting == 3'(u_chk.waiting_q[0]) &&
                          rtl_waiting_killed == u_chk.waiting_killed_q[0]);
      l_abort_due : assert (rtl_abort_due == u_chk.abort_due_q[0]);
      l_abort_killed : assert (u_chk.abort_due_q[0] == '0 || (u_chk.bound_q[0] != '0 ?
                               u_chk.killed_q[0] : u_chk.waiting_q[0] == '0 &&
                               !u_chk.held_q[0]));
      l_single : assert (3'(u_chk.queued_q[0]) + 3'(u_chk.waiting_q[0]) + 3'(u_chk.bound_q[0]) +
                         3'(u_chk.held_q[0]) <= 3'd1);
      l_killed_job : assert ((u_tags.bind_killed_q & ~u_tags.bind_job_q) == '0);
      l_skid : assert (!u_tags.u_qab_eb.skid_valid_q || u_tags.u_qab_eb.main_valid_q);
      l_aborted_used : assert ((u_tags.queue_aborted_q & ~u_tags.queue_used_q) == '0);
      l_qab_lock : assert (!u_tags.qab_lock_q ||
                           u_tags.queue_aborted_q[u_tags.qab_lock_index_q]);
    end
  end

  // The checker's count of taken places is the queue's, and the tags waiting
  // in the queue differ, so a binding frees one place.
  logic [4:0] queue_taken;
  logic queue_tag_twice;
  always @(*) begin
    queue_taken = '0;
    queue_tag_twice = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_taken = queue_taken + 5'(u_tags.queue_used_q[i]);
      for (int j = i + 1; j < QUEUE_DEPTH; j++) begin
        if (u_tags.queue_used_q[i] && !u_tags.queue_aborted_q[i] && u_tags.queue_used_q[j] &&
            !u_tags.queue_aborted_q[j] && u_tags.queue_tag_q[i] == u_tags.queue_tag_q[j]) begin
          queue_tag_twice = 1'b1;
        end
      end
    end
    if (rst_n) begin
      l_places : assert (queue_taken == u_chk.places_q && !queue_tag_twice);
    end
  end

  function automatic logic is_answer(input logic [CMD_W-1:0] data, input int slot);
    return data[CMD_SLOT_LSB+:SLOT_W] == slot &&
        (data[CMD_KIND_LSB+:2] == CMD_JOB || data[CMD_KIND_LSB+:2] == CMD_UNKNOWN);
  endfunction

  function automatic logic is_release(input logic [CMD_W-1:0] data, input int slot);
    return data[CMD_SLOT_LSB+:SLOT_W] == slot && data[CMD_KIND_LSB+:2] == CMD_RELEASE;
  endfunction

  always @(*) begin
    if (rst_n) begin
      l_cmd_skid : assert (!cmd_skid || cmd_main);
      l_rcmd_skid : assert (!rcmd_skid || rcmd_main);
      l_cmd_main_slot : assert (!cmd_main || cmd_main_data[CMD_KIND_LSB+:2] == CMD_ABORT ||
                                cmd_main_data[CMD_SLOT_LSB+:SLOT_W] < NUM_SLOTS);
      l_cmd_skid_slot : assert (!cmd_skid || cmd_skid_data[CMD_KIND_LSB+:2] == CMD_ABORT ||
                                cmd_skid_data[CMD_SLOT_LSB+:SLOT_W] < NUM_SLOTS);
      l_rcmd_slot : assert ((!rcmd_main || rcmd_main_data[RC_SLOT_LSB+:SLOT_W] < NUM_SLOTS) &&
                            (!rcmd_skid || rcmd_skid_data[RC_SLOT_LSB+:SLOT_W] < NUM_SLOTS));
    end
  end

  // bound sectors fill the unit's buffer from its head, in the order the
  // checker keeps
  localparam int BIND_DEPTH = NUM_SLOTS + 2;
  for (genvar e = 0; e < BIND_DEPTH; e++) begin : g_order
    wire [2:0] place = 3'((int'(u_tags.bind_head_q) + e) % BIND_DEPTH);
    always @(*) begin
      if (rst_n) begin
        l_order_valid : assert (u_tags.bind_valid_q[place] == (e < int'(u_chk.order_count_q)));
        if (e < int'(u_chk.order_count_q)) begin
          l_order_tag : assert (u_tags.bind_tag_q[place] == u_chk.order_tag_q[e]);
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      l_order_ends : assert (u_tags.bind_head_q < BIND_DEPTH && u_tags.bind_tail_q ==
                             3'((int'(u_tags.bind_head_q) + int'(u_chk.order_count_q)) %
                             BIND_DEPTH) && u_chk.order_count_q <= BIND_DEPTH);
    end
  end

  // a tag bound at its start beat is neither queued, in a slot, held nor
  // bound to another start beat
  for (genvar e = 0; e < BIND_DEPTH; e++) begin : g_waiting_free
    wire waiting = u_tags.bind_valid_q[e] && u_tags.bind_job_q[e];
    wire [TAG_W-1:0] waiting_tag = u_tags.bind_tag_q[e];
    logic waiting_other;
    always @(*) begin
      waiting_other = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        waiting_other = waiting_other || u_tags.queue_used_q[i] && !u_tags.queue_aborted_q[i] &&
            u_tags.queue_tag_q[i] == waiting_tag;
      end
      for (int t = 0; t < NUM_SLOTS; t++) begin
        waiting_other = waiting_other || u_tags.bound_q[t] && u_tags.bound_tag_q[t] == waiting_tag ||
            u_tags.held_q[t] && u_tags.held_tag_q[t] == waiting_tag;
      end
      for (int f = 0; f < BIND_DEPTH; f++) begin
        waiting_other = waiting_other || f != e && u_tags.bind_valid_q[f] &&
            u_tags.bind_job_q[f] && u_tags.bind_tag_q[f] == waiting_tag;
      end
      if (rst_n) begin
        l_waiting_free : assert (!waiting || !waiting_other);
      end
    end
  end

  // no tag is bound to or held by two slots
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_unique
    for (genvar t = s + 1; t < NUM_SLOTS; t++) begin : g_other
      wire bound_both = u_tags.bound_q[s] && u_tags.bound_q[t] &&
          u_tags.bound_tag_q[s] == u_tags.bound_tag_q[t];
      wire held_both = u_tags.held_q[s] && u_tags.held_q[t] &&
          u_tags.held_tag_q[s] == u_tags.held_tag_q[t];
      wire held_bound = u_tags.held_q[s] && u_tags.bound_q[t] &&
          u_tags.held_tag_q[s] == u_tags.bound_tag_q[t];
      wire bound_held = u_tags.bound_q[s] && u_tags.held_q[t] &&
          u_tags.bound_tag_q[s] == u_tags.held_tag_q[t];
      always @(*) begin
        if (rst_n) begin
          l_tag_unique : assert (!bound_both && !held_both && !held_bound && !bound_held);
        end
      end
    end
  end

  // a tag waiting in the queue is neither bound nor held
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_free
    wire [TAG_W-1:0] bound_tag = u_tags.bound_tag_q[s];
    wire [TAG_W-1:0] held_tag = u_tags.held_tag_q[s];
    logic queued_bound;
    logic queued_held;
    always @(*) begin
      queued_bound = 1'b0;
      queued_held = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (u_tags.queue_used_q[i] && !u_tags.queue_aborted_q[i]) begin
          queued_bound = queued_bound || u_tags.bound_q[s] && u_tags.queue_tag_q[i] == bound_tag;
          queued_held = queued_held || u_tags.held_q[s] && u_tags.queue_tag_q[i] == held_tag;
        end
      end
      if (rst_n) begin
        l_queue_slot : assert (!queued_bound && !queued_held);
      end
    end
  end

  // The slot model's state, told from the unit's own: an answer waits in the
  // command buffer while a slot is asked, and a held slot is held, restarts
  // under a new tag or is being released.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lemma
    wire answer_main = cmd_main && is_answer(cmd_main_data, s);
    wire answer_skid = cmd_skid && is_answer(cmd_skid_data, s);
    wire release_main = cmd_main && is_release(cmd_main_data, s);
    wire release_skid = cmd_skid && is_release(cmd_skid_data, s);
    wire recover_main = rcmd_main && rcmd_main_data[RC_SLOT_LSB+:SLOT_W] == s;
    wire recover_skid = rcmd_skid && rcmd_skid_data[RC_SLOT_LSB+:SLOT_W] == s;
    wire asked = answer_main || answer_skid;
    wire releasing = release_main || release_skid;
    wire recovering = recover_main || recover_skid;
    wire [CMD_W-1:0] answer = answer_main ? cmd_main_data : cmd_skid_data;
    wire answer_job = answer[CMD_KIND_LSB+:2] == CMD_JOB;
    wire [RC_W-1:0] recover = recover_main ? rcmd_main_data : rcmd_skid_data;
    wire bound = u_tags.bound_q[s];
    wire held = u_tags.held_q[s];
    wire pending = u_tags.release_pend_q[s];
    always @(*) begin
      if (rst_n) begin
        l_slot_single : assert (!(answer_main && answer_skid) && !(release_main && release_skid) &&
                                !(recover_main && recover_skid));
        case (slot_state_q[s])
          SLOT_FREE: begin
            l_slot_free : assert (!asked && !releasing && !recovering && !bound && !held &&
                                  !pending);
          end
          SLOT_ASKED: begin
            l_slot_asked : assert (asked && !releasing && !recovering && !held && !pending &&
                                   bound == answer_job && (!answer_job ||
                                   u_tags.bound_tag_q[s] == answer[CMD_TAG_LSB+:TAG_W]));
          end
          SLOT_BOUND: begin
            l_slot_bound : assert (!asked && !releasing && !recovering && !held && !pending &&
                                   bound && u_tags.bound_tag_q[s] == slot_tag_q[s]);
          end
          default: begin
            l_slot_held : assert (!asked && 2'(held) + 2'(recovering) + 2'(pending) +
                                  2'(releasing) == 2'd1 && bound == recovering &&
                                  (!recovering || u_tags.bound_tag_q[s] ==
                                  recover[RC_TAG_LSB+:TAG_W]));
          end
        endcase
      end
    end
  end

  // life of the watched tag: released from its slot, or gone as a slotless abort
  logic watch_released_q;
  logic watch_slotless_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_released_q <= 1'b0;
      watch_slotless_q <= 1'b0;
    end else begin
      if (cmd_xfer && cmd_kind == CMD_RELEASE && cmd_tag == watch_tag) begin
        watch_released_q <= 1'b1;
      end
      if (reg_qab_valid && !reg_qab_stop && reg_qab_data == watch_tag) begin
        watch_slotless_q <= 1'b1;
      end
    end
  end

  // reachability
  always @(*) begin
    if (rst_n) begin
      c_reuse_released : cover (write_push && wr_tag == watch_tag && watch_released_q);
      c_reuse_slotless : cover (write_push && wr_tag == watch_tag && watch_slotless_q);
      c_job : cover (lkp_job && lkp_tag == watch_tag);
      c_bind_waiting : cover (bind_job && sbf_bind_data == watch_tag && sch_lkp_stop);
      c_abort_waiting : cover (lkp_job && lkp_tag == watch_tag && u_chk.waiting_killed_q[0]);
      c_abort_sent : cover (cmd_xfer && cmd_kind == CMD_ABORT && cmd_tag == watch_tag &&
                            u_chk.abort_due_q[0] != '0);
      c_slotless : cover (reg_qab_valid && !reg_qab_stop && reg_qab_data == watch_tag);
      c_recover : cover (rcmd_xfer && rcmd_tag == watch_tag);
      c_held : cover (rec_keep_held && rec_tag == watch_tag);
      c_abort_again : cover (write_abort && wr_tag == watch_tag && u_chk.killed_q[0]);
      c_qab_retry : cover (reg_qab_valid && reg_qab_stop);
      c_qab_in_retry : cover (u_tags.u_qab_eb.in_valid && u_tags.u_qab_eb.in_stop && write_abort);
    end
  end

  // properties of the tag bookkeeping, for one tag chosen freely
  mt_reg_tags_chk #(
      .WATCH_ONE (1'b1),
      .BIND_DEPTH(NUM_SLOTS + 2)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .wr_tag(wr_tag),
      .wr_new_tag(wr_new_tag),
      .write_push(write_push),
      .write_abort(write_abort),
      .write_release(write_release),
      .write_recover(write_recover),
      .write_unreserve(write_unreserve),
      .abort_unknown(abort_unknown),
      .push_reject(push_reject),
      .job_count(job_count),
      .bind_valid(sbf_bind_valid),
      .bind_stop(sbf_bind_stop),
      .bind_tag(sbf_bind_data),
      .bind_job(bind_job),
      .bind_unknown(bind_unknown),
      .lkp_valid(sch_lkp_valid),
      .lkp_stop(sch_lkp_stop),
      .lkp_tag(lkp_tag),
      .lkp_job(lkp_job),
      .cmd_valid(reg_cmd_valid),
      .cmd_stop(reg_cmd_stop),
      .cmd_kind(cmd_kind),
      .cmd_tag(cmd_tag),
      .qab_in_valid(u_tags.u_qab_eb.in_valid),
      .qab_in_stop(u_tags.u_qab_eb.in_stop),
      .qab_in_tag(u_tags.u_qab_eb.in_data),
      .qab_valid(reg_qab_valid),
      .qab_stop(reg_qab_stop),
      .qab_tag(reg_qab_data),
      .rec_take(rec_take),
      .rec_tag(rec_tag),
      .rec_slotted(rec_slotted),
      .rec_keep_held(rec_keep_held),
      .watch_tag(watch_tag)
  );

endmodule

`default_nettype wire
