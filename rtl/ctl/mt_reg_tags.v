`default_nettype none

module mt_reg_tags #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    wr_tag,
    wr_new_tag,
    wr_in_order,
    wr_hold,
    wr_code,
    wr_membership,
    write_push,
    write_abort,
    abort_access,
    write_release,
    write_recover,
    write_unreserve,
    recover_ewin,
    recover_pset,
    push_reject,
    release_reject,
    recover_reject,
    abort_unknown,
    tag_in_use,
    bind_job,
    bind_unknown,
    lkp_job,
    lkp_membership,
    job_count,
    sbf_bind_valid,
    sbf_bind_stop,
    sbf_bind_data,
    sch_lkp_valid,
    sch_lkp_stop,
    sch_lkp_data,
    reg_cmd_valid,
    reg_cmd_stop,
    reg_cmd_data,
    reg_qab_valid,
    reg_qab_stop,
    reg_qab_data,
    reg_rcmd_valid,
    reg_rcmd_stop,
    reg_rcmd_data,
    rec_take,
    rec_tag,
    rec_slot,
    rec_held,
    rec_keep_held
);

  `include "mt_params.vh"

  localparam QUEUE_INDEX_W = 4;
  localparam QUEUE_COUNT_W = 5;
  localparam NUM_TAGS = 256;
  localparam SLOT_INDEX_W = NUM_SLOTS > 2 ? $clog2(NUM_SLOTS) : 1;

  // Every start beat accepted but not yet looked up fits: two wait in the
  // input buffer of mt_sbuf, the others have a slot each. A full buffer would
  // delay binding past the accepted start beat.
  localparam BIND_DEPTH = NUM_SLOTS + 2;
  localparam BIND_PTR_W = $clog2(BIND_DEPTH);
  localparam [BIND_PTR_W-1:0] BIND_LAST = BIND_DEPTH - 1;

  // a record from the slotless abort queue carries this slot number
  localparam [SLOT_W-1:0] SLOT_NONE = {SLOT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire [TAG_W-1:0] wr_tag;
  input wire [TAG_W-1:0] wr_new_tag;
  input wire wr_in_order;
  input wire wr_hold;
  input wire [CODE_SEL_W-1:0] wr_code;
  input wire [MB_W-1:0] wr_membership;
  input wire write_push;
  input wire write_abort;
  input wire abort_access;
  input wire write_release;
  input wire write_recover;
  input wire write_unreserve;
  input wire [EWIN_W-1:0] recover_ewin;
  input wire [PSET_W-1:0] recover_pset;

  output wire push_reject;
  output wire release_reject;
  output wire recover_reject;
  output wire abort_unknown;
  output wire tag_in_use;
  output wire bind_job;
  output wire bind_unknown;
  output wire lkp_job;
  output wire [MB_W-1:0] lkp_membership;
  output reg [QUEUE_COUNT_W-1:0] job_count;

  input wire sbf_bind_valid;
  output wire sbf_bind_stop;
  input wire [TAG_W-1:0] sbf_bind_data;

  input wire sch_lkp_valid;
  output wire sch_lkp_stop;
  input wire [LKP_W-1:0] sch_lkp_data;

  output wire reg_cmd_valid;
  input wire reg_cmd_stop;
  output wire [CMD_W-1:0] reg_cmd_data;

  output wire reg_qab_valid;
  input wire reg_qab_stop;
  output wire [QAB_W-1:0] reg_qab_data;

  output wire reg_rcmd_valid;
  input wire reg_rcmd_stop;
  output wire [RC_W-1:0] reg_rcmd_data;

  input wire rec_take;
  input wire [TAG_W-1:0] rec_tag;
  input wire [SLOT_W-1:0] rec_slot;
  input wire rec_held;
  output wire rec_keep_held;

  integer i;

  // job queue
  reg [QUEUE_DEPTH-1:0] queue_used_q;
  reg [QUEUE_DEPTH-1:0] queue_aborted_q;
  reg [TAG_W-1:0] queue_tag_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_in_order_q;
  reg [QUEUE_DEPTH-1:0] queue_hold_q;
  reg [CODE_SEL_W-1:0] queue_code_q[0:QUEUE_DEPTH-1];
  reg [MB_W-1:0] queue_membership_q[0:QUEUE_DEPTH-1];

  // tag bookkeeping per slot, and reserved tags
  reg [NUM_SLOTS-1:0] bound_q;
  reg [TAG_W-1:0] bound_tag_q[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] abort_sent_q;
  reg [NUM_SLOTS-1:0] held_q;
  reg [TAG_W-1:0] held_tag_q[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] release_pend_q;
  reg [NUM_TAGS-1:0] reserved_q;

  // sectors bound at their start beat, waiting for the slot lookup
  reg [BIND_DEPTH-1:0] bind_valid_q;
  reg [BIND_DEPTH-1:0] bind_job_q;
  reg [BIND_DEPTH-1:0] bind_killed_q;
  reg [BIND_DEPTH-1:0] bind_in_order_q;
  reg [BIND_DEPTH-1:0] bind_hold_q;
  reg [TAG_W-1:0] bind_tag_q[0:BIND_DEPTH-1];
  reg [CODE_SEL_W-1:0] bind_code_q[0:BIND_DEPTH-1];
  reg [MB_W-1:0] bind_membership_q[0:BIND_DEPTH-1];
  reg [BIND_PTR_W-1:0] bind_head_q;
  reg [BIND_PTR_W-1:0] bind_tail_q;

  // abort command waiting for the command stream
  reg abort_cmd_valid_q;
  reg [TAG_W-1:0] abort_cmd_tag_q;

  // tag searches
  reg [QUEUE_DEPTH-1:0] wr_queue_hit;
  reg [QUEUE_DEPTH-1:0] new_queue_hit;
  reg [QUEUE_DEPTH-1:0] lkp_queue_hit;
  reg [NUM_SLOTS-1:0] wr_bound_hit;
  reg [NUM_SLOTS-1:0] wr_held_hit;
  reg [NUM_SLOTS-1:0] new_bound_hit;
  reg [NUM_SLOTS-1:0] new_held_hit;
  reg [BIND_DEPTH-1:0] wr_bind_hit;
  reg [BIND_DEPTH-1:0] new_bind_hit;
  wire [TAG_W-1:0] bind_tag = sbf_bind_data;
  wire [TAG_W-1:0] lkp_tag = sch_lkp_data[LKP_TAG_LSB+:TAG_W];
  wire [SLOT_W-1:0] lkp_slot = sch_lkp_data[LKP_SLOT_LSB+:SLOT_W];
  wire [SLOT_INDEX_W-1:0] lkp_index = lkp_slot[SLOT_INDEX_W-1:0];
  wire [SLOT_INDEX_W-1:0] rec_index = rec_slot[SLOT_INDEX_W-1:0];

  always @* begin
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      wr_queue_hit[i]  = queue_used_q[i] && !queue_aborted_q[i] && queue_tag_q[i] == wr_tag;
      new_queue_hit[i] = queue_used_q[i] && !queue_aborted_q[i] && queue_tag_q[i] == wr_new_tag;
      lkp_queue_hit[i] = queue_used_q[i] && !queue_aborted_q[i] && queue_tag_q[i] == bind_tag;
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      wr_bound_hit[i]  = bound_q[i] && bound_tag_q[i] == wr_tag;
      wr_held_hit[i]   = held_q[i] && held_tag_q[i] == wr_tag;
      new_bound_hit[i] = bound_q[i] && bound_tag_q[i] == wr_new_tag;
      new_held_hit[i]  = held_q[i] && held_tag_q[i] == wr_new_tag;
    end
    for (i = 0; i < BIND_DEPTH; i = i + 1) begin
      wr_bind_hit[i]  = bind_valid_q[i] && bind_job_q[i] && bind_tag_q[i] == wr_tag;
      new_bind_hit[i] = bind_valid_q[i] && bind_job_q[i] && bind_tag_q[i] == wr_new_tag;
    end
  end

  wire wr_queued = |wr_queue_hit;
  wire wr_bound = |wr_bound_hit;
  wire wr_held = |wr_held_hit;
  wire wr_waiting = |wr_bind_hit;
  wire wr_waiting_live = |(wr_bind_hit & ~bind_killed_q);
  wire wr_in_use = wr_queued || wr_bound || wr_held || wr_waiting || reserved_q[wr_tag];
  wire new_in_use = |new_queue_hit || |new_bound_hit || |new_held_hit || |new_bind_hit ||
      reserved_q[wr_new_tag];
  wire queue_full = &queue_used_q;
  assign tag_in_use = wr_in_use;

  // held slot of a RECOVER or RELEASE
  reg [SLOT_W-1:0] held_slot;
  always @* begin
    held_slot = {SLOT_W{1'b0}};
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      if (wr_held_hit[i]) begin
        held_slot = i[SLOT_W-1:0];
      end
    end
  end

  // The rejects are read in the setup phase, and a push, RELEASE or RECOVER
  // arrives here only once accepted. The recovery command is rejected while
  // its buffer is full, which never happens in the block, because mt_rec and
  // mt_sched take it every cycle.
  wire rcmd_in_stop;
  assign push_reject = wr_in_use || queue_full;
  assign release_reject = !wr_held;
  assign recover_reject = !wr_held || new_in_use || rcmd_in_stop;

  // write requests
  wire push_ok = write_push;
  wire abort_queued = write_abort && wr_queued;
  wire abort_held = write_abort && !wr_queued && wr_held;
  wire abort_bound = write_abort && !wr_queued && !wr_held && wr_bound;
  wire abort_waiting = write_abort && !wr_queued && !wr_held && !wr_bound && wr_waiting_live;
  wire release_ok = write_release;
  wire recover_ok = write_recover;

  // a reserved tag, or a bound one already aborted, has no job left to abort
  assign abort_unknown = write_abort && !wr_queued && !wr_held &&
      (!wr_bound && !wr_waiting_live || |(wr_bound_hit & abort_sent_q));

  // first free queue entry
  reg [QUEUE_INDEX_W-1:0] push_index;
  always @* begin
    push_index = {QUEUE_INDEX_W{1'b0}};
    for (i = QUEUE_DEPTH - 1; i >= 0; i = i - 1) begin
      if (!queue_used_q[i]) begin
        push_index = i[QUEUE_INDEX_W-1:0];
      end
    end
  end

  // first aborted entry, sent to the output as a slotless packet
  reg [QUEUE_INDEX_W-1:0] qab_index;
  wire qab_any = |queue_aborted_q;
  always @* begin
    qab_index = {QUEUE_INDEX_W{1'b0}};
    for (i = QUEUE_DEPTH - 1; i >= 0; i = i - 1) begin
      if (queue_aborted_q[i]) begin
        qab_index = i[QUEUE_INDEX_W-1:0];
      end
    end
  end

  // The entry on offer is held from the first cycle of a retry until it
  // transfers, because an ABORT of a lower place would change the choice.
  reg qab_lock_q;
  reg [QUEUE_INDEX_W-1:0] qab_lock_index_q;
  wire [QUEUE_INDEX_W-1:0] qab_offer = qab_lock_q ? qab_lock_index_q : qab_index;
  wire qab_in_stop;
  wire qab_push = qab_any && !qab_in_stop;

  // first slot with a release to send
  reg [SLOT_W-1:0] release_slot;
  wire release_any = |release_pend_q;
  always @* begin
    release_slot = {SLOT_W{1'b0}};
    for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (release_pend_q[i]) begin
        release_slot = i[SLOT_W-1:0];
      end
    end
  end
  wire [SLOT_INDEX_W-1:0] release_index = release_slot[SLOT_INDEX_W-1:0];

  // binding at the start beat
  // Every ABORT access stalls the binding and the slot lookup, also one that
  // the tag bookkeeping never sees, because telling them apart takes pwdata.
  wire bind_head_valid = bind_valid_q[bind_head_q];
  wire bind_full = bind_valid_q[bind_tail_q];
  wire bind_take = sbf_bind_valid && !sbf_bind_stop;
  wire bind_reserved = reserved_q[bind_tag];
  wire bind_unreserve = bind_take && bind_reserved;
  assign sbf_bind_stop = bind_full || abort_access;
  assign bind_job = bind_take && !bind_reserved && |lkp_queue_hit;
  assign bind_unknown = bind_take && !bind_reserved && !(|lkp_queue_hit);

  // command stream: pending abort, then releases, then lookup answers
  wire cmd_in_stop;
  wire cmd_send_abort = abort_cmd_valid_q && !cmd_in_stop;
  wire cmd_send_release = !abort_cmd_valid_q && release_any && !cmd_in_stop;
  wire lkp_take = sch_lkp_valid && !sch_lkp_stop;
  wire lkp_kill = lkp_job && bind_killed_q[bind_head_q];
  assign lkp_job = lkp_take && bind_job_q[bind_head_q];
  assign lkp_membership = bind_membership_q[bind_head_q];

  // The lookup takes the oldest bound sector, and its stop comes from own
  // state only, so no path runs from the lookup's valid to its stop.
  assign sch_lkp_stop = !bind_head_valid || abort_cmd_valid_q || release_any || cmd_in_stop ||
      abort_access;

  reg lkp_in_order;
  reg lkp_hold;
  reg [CODE_SEL_W-1:0] lkp_code;
  reg [MB_W-1:0] lkp_queue_membership;
  always @* begin
    lkp_in_order = 1'b0;
    lkp_hold = 1'b0;
    lkp_code = CODE_SEL_A;
    lkp_queue_membership = {MB_W{1'b0}};
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      if (lkp_queue_hit[i]) begin
        lkp_in_order = queue_in_order_q[i];
        lkp_hold = queue_hold_q[i];
        lkp_code = queue_code_q[i];
        lkp_queue_membership = queue_membership_q[i];
      end
    end
  end

  reg [CMD_W-1:0] cmd_data;
  always @* begin
    cmd_data = {CMD_W{1'b0}};
    if (abort_cmd_valid_q) begin
      cmd_data[CMD_KIND_LSB+:2] = CMD_ABORT;
      cmd_data[CMD_TAG_LSB+:TAG_W] = abort_cmd_tag_q;
    end else if (release_any) begin
      cmd_data[CMD_KIND_LSB+:2] = CMD_RELEASE;
      cmd_data[CMD_TAG_LSB+:TAG_W] = release_index < NUM_SLOTS ? held_tag_q[release_index] :
          {TAG_W{1'b0}};
      cmd_data[CMD_SLOT_LSB+:SLOT_W] = release_slot;
    end else begin
      cmd_data[CMD_KIND_LSB+:2] = bind_job_q[bind_head_q] ? CMD_JOB : CMD_UNKNOWN;
      cmd_data[CMD_TAG_LSB+:TAG_W] = lkp_tag;
      cmd_data[CMD_SLOT_LSB+:SLOT_W] = lkp_slot;
      cmd_data[CMD_IN_ORDER_LSB] = bind_in_order_q[bind_head_q];
      cmd_data[CMD_HOLD_LSB] = bind_hold_q[bind_head_q];
      cmd_data[CMD_CODE_LSB+:CODE_SEL_W] = bind_code_q[bind_head_q];
    end
  end

  mt_eb #(
      .WIDTH(CMD_W)
  ) u_cmd_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_send_abort || cmd_send_release || lkp_take),
      .in_stop(cmd_in_stop),
      .in_data(cmd_data),
      .out_valid(reg_cmd_valid),
      .out_stop(reg_cmd_stop),
      .out_data(reg_cmd_data)
  );

  mt_eb #(
      .WIDTH(QAB_W)
  ) u_qab_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(qab_any),
      .in_stop(qab_in_stop),
      .in_data(queue_tag_q[qab_offer]),
      .out_valid(reg_qab_valid),
      .out_stop(reg_qab_stop),
      .out_data(reg_qab_data)
  );

  // The held slot restarts under the new tag. The command reaches mt_sched
  // two cycles after the write, ahead of any abort of the new tag, which
  // needs another APB access and then the command stream.
  reg [RC_W-1:0] rcmd_data;
  always @* begin
    rcmd_data = {RC_W{1'b0}};
    rcmd_data[RC_SLOT_LSB+:SLOT_W] = held_slot;
    rcmd_data[RC_TAG_LSB+:TAG_W] = wr_new_tag;
    rcmd_data[RC_EWIN_LSB+:EWIN_W] = recover_ewin;
    rcmd_data[RC_PSET_LSB+:PSET_W] = recover_pset;
  end

  mt_eb #(
      .WIDTH(RC_W)
  ) u_rcmd_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(recover_ok),
      .in_stop(rcmd_in_stop),
      .in_data(rcmd_data),
      .out_valid(reg_rcmd_valid),
      .out_stop(reg_rcmd_stop),
      .out_data(reg_rcmd_data)
  );

  // A held record whose sector was aborted releases the slot at once, because
  // the abort met the last beat and the tag has already left.
  wire rec_slotted = rec_slot != SLOT_NONE;
  wire rec_abort_seen = rec_index < NUM_SLOTS ? rec_slotted && (abort_sent_q[rec_index] ||
      wr_bound_hit[rec_index] && write_abort) : 1'b0;
  wire rec_auto_release = rec_take && rec_slotted && rec_held && rec_abort_seen;
  assign rec_keep_held = rec_take && rec_slotted && rec_held && !rec_abort_seen;

  // queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_used_q <= {QUEUE_DEPTH{1'b0}};
      queue_aborted_q <= {QUEUE_DEPTH{1'b0}};
      queue_in_order_q <= {QUEUE_DEPTH{1'b0}};
      queue_hold_q <= {QUEUE_DEPTH{1'b0}};
      job_count <= {QUEUE_COUNT_W{1'b0}};
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        queue_tag_q[i] <= {TAG_W{1'b0}};
        queue_code_q[i] <= CODE_SEL_A;
        queue_membership_q[i] <= {MB_W{1'b0}};
      end
    end else begin
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        if (bind_job && lkp_queue_hit[i]) begin
          queue_used_q[i] <= 1'b0;
        end
        if (abort_queued && wr_queue_hit[i]) begin
          queue_aborted_q[i] <= 1'b1;
        end
      end
      if (qab_push) begin
        queue_used_q[qab_offer] <= 1'b0;
        queue_aborted_q[qab_offer] <= 1'b0;
      end
      if (push_ok) begin
        queue_used_q[push_index] <= 1'b1;
        queue_tag_q[push_index] <= wr_tag;
        queue_in_order_q[push_index] <= wr_in_order;
        queue_hold_q[push_index] <= wr_hold;
        queue_code_q[push_index] <= wr_code;
        queue_membership_q[push_index] <= wr_membership;
      end
      job_count <= job_count + {{(QUEUE_COUNT_W - 1) {1'b0}}, push_ok} -
          {{(QUEUE_COUNT_W - 1) {1'b0}}, bind_job} - {{(QUEUE_COUNT_W - 1) {1'b0}}, qab_push};
    end
  end

  // offered aborted entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qab_lock_q <= 1'b0;
      qab_lock_index_q <= {QUEUE_INDEX_W{1'b0}};
    end else if (qab_push) begin
      qab_lock_q <= 1'b0;
    end else if (qab_any && !qab_lock_q) begin
      qab_lock_q <= 1'b1;
      qab_lock_index_q <= qab_index;
    end
  end

  // bound sectors in order of their start beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_valid_q <= {BIND_DEPTH{1'b0}};
      bind_job_q <= {BIND_DEPTH{1'b0}};
      bind_killed_q <= {BIND_DEPTH{1'b0}};
      bind_in_order_q <= {BIND_DEPTH{1'b0}};
      bind_hold_q <= {BIND_DEPTH{1'b0}};
      bind_head_q <= {BIND_PTR_W{1'b0}};
      bind_tail_q <= {BIND_PTR_W{1'b0}};
      for (i = 0; i < BIND_DEPTH; i = i + 1) begin
        bind_tag_q[i] <= {TAG_W{1'b0}};
        bind_code_q[i] <= CODE_SEL_A;
        bind_membership_q[i] <= {MB_W{1'b0}};
      end
    end else begin
      for (i = 0; i < BIND_DEPTH; i = i + 1) begin
        if (abort_waiting && wr_bind_hit[i]) begin
          bind_killed_q[i] <= 1'b1;
        end
      end

      if (lkp_take) begin
        bind_valid_q[bind_head_q] <= 1'b0;
        bind_head_q <= bind_head_q == BIND_LAST ? {BIND_PTR_W{1'b0}} : bind_head_q + 1'b1;
      end

      if (bind_take) begin
        bind_valid_q[bind_tail_q] <= 1'b1;
        bind_job_q[bind_tail_q] <= bind_job;
        bind_killed_q[bind_tail_q] <= 1'b0;
        bind_in_order_q[bind_tail_q] <= lkp_in_order;
        bind_hold_q[bind_tail_q] <= lkp_hold;
        bind_tag_q[bind_tail_q] <= bind_tag;
        bind_code_q[bind_tail_q] <= lkp_code;
        bind_membership_q[bind_tail_q] <= lkp_queue_membership;
        bind_tail_q <= bind_tail_q == BIND_LAST ? {BIND_PTR_W{1'b0}} : bind_tail_q + 1'b1;
      end
    end
  end

  // tag bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= {NUM_SLOTS{1'b0}};
      abort_sent_q <= {NUM_SLOTS{1'b0}};
      held_q <= {NUM_SLOTS{1'b0}};
      release_pend_q <= {NUM_SLOTS{1'b0}};
      reserved_q <= {NUM_TAGS{1'b0}};
      abort_cmd_valid_q <= 1'b0;
      abort_cmd_tag_q <= {TAG_W{1'b0}};
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        bound_tag_q[i] <= {TAG_W{1'b0}};
        held_tag_q[i]  <= {TAG_W{1'b0}};
      end
    end else begin
      if (lkp_job) begin
        bound_q[lkp_index] <= 1'b1;
        bound_tag_q[lkp_index] <= lkp_tag;
        abort_sent_q[lkp_index] <= lkp_kill;
      end

      if (abort_queued) begin
        reserved_q[wr_tag] <= 1'b1;
      end
      if (bind_unreserve) begin
        reserved_q[bind_tag] <= 1'b0;
      end
      if (write_unreserve) begin
        reserved_q[wr_tag] <= 1'b0;
      end

      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (abort_bound && wr_bound_hit[i]) begin
          abort_sent_q[i] <= 1'b1;
        end
        if ((abort_held || release_ok) && wr_held_hit[i]) begin
          held_q[i] <= 1'b0;
          release_pend_q[i] <= 1'b1;
        end
        if (recover_ok && wr_held_hit[i]) begin
          held_q[i] <= 1'b0;
          bound_q[i] <= 1'b1;
          bound_tag_q[i] <= wr_new_tag;
          abort_sent_q[i] <= 1'b0;
        end
      end

      if (cmd_send_release) begin
        release_pend_q[release_index] <= 1'b0;
      end

      if (rec_take && rec_slotted) begin
        bound_q[rec_index] <= 1'b0;
        abort_sent_q[rec_index] <= 1'b0;
        held_tag_q[rec_index] <= rec_tag;
      end
      if (rec_keep_held) begin
        held_q[rec_index] <= 1'b1;
      end
      if (rec_auto_release) begin
        release_pend_q[rec_index] <= 1'b1;
      end

      if (cmd_send_abort) begin
        abort_cmd_valid_q <= 1'b0;
      end
      if (abort_bound && !(|(wr_bound_hit & abort_sent_q))) begin
        abort_cmd_valid_q <= 1'b1;
        abort_cmd_tag_q   <= wr_tag;
      end
      if (lkp_kill) begin
        abort_cmd_valid_q <= 1'b1;
        abort_cmd_tag_q   <= lkp_tag;
      end
    end
  end

endmodule

`default_nettype wire
