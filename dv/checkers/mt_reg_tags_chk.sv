`default_nettype none

module mt_reg_tags_chk #(
    // 0 follows every tag, 1 only watch_tag (for the formal proof)
    parameter bit WATCH_ONE = 1'b0,
    // capacity of the unit's buffer of bound sectors
    parameter int BIND_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [7:0] wr_tag,
    input wire [7:0] wr_new_tag,
    input wire write_push,
    input wire write_abort,
    input wire write_release,
    input wire write_recover,
    input wire write_unreserve,
    input wire abort_unknown,
    input wire push_reject,
    input wire [4:0] job_count,
    input wire bind_valid,
    input wire bind_stop,
    input wire [7:0] bind_tag,
    input wire bind_job,
    input wire bind_unknown,
    input wire lkp_valid,
    input wire lkp_stop,
    input wire [7:0] lkp_tag,
    input wire lkp_job,
    input wire cmd_valid,
    input wire cmd_stop,
    input wire [1:0] cmd_kind,
    input wire [7:0] cmd_tag,
    input wire qab_in_valid,
    input wire qab_in_stop,
    input wire [7:0] qab_in_tag,
    input wire qab_valid,
    input wire qab_stop,
    input wire [7:0] qab_tag,
    input wire rec_take,
    input wire [7:0] rec_tag,
    input wire rec_slotted,
    input wire rec_keep_held,
    input wire [7:0] watch_tag
);

  localparam int TRACKED = WATCH_ONE ? 1 : 256;

  localparam logic [1:0] CMD_ABORT = 2'd2;

  // Life of every tag, counted from the writes, the bindings, the lookups,
  // the slotless aborts and the records: pushed and waiting in the queue,
  // aborted in the queue and not yet sent as a slotless abort, reserved after
  // that abort, bound at its start beat and waiting for a slot, bound to a
  // slot (a job answer or a RECOVER) and not yet recorded, held.
  // A tag whose reservation has ended is free again while its slotless abort
  // still waits, so a second push of it is accepted.
  logic [1:0] queued_q[TRACKED];
  // A tag can be pushed and aborted again once its reservation ends, while
  // its earlier slotless aborts still wait, so up to 18 copies are counted.
  logic [4:0] aborted_q[TRACKED];
  logic [1:0] waiting_q[TRACKED];
  logic [1:0] bound_q[TRACKED];
  logic [TRACKED-1:0] reserved_q;
  logic [TRACKED-1:0] held_q;
  // bound and aborted since the binding, so the kill is on its way
  logic [TRACKED-1:0] killed_q;
  logic [TRACKED-1:0] waiting_killed_q;
  // abort commands owed to a slot of the tag
  logic [1:0] abort_due_q[TRACKED];

  // Taken queue places: a push takes one, and the binding of a queued job or
  // the queued-abort channel taking an aborted job's tag frees it.
  logic [4:0] places_q;

  // last cycle of the queued-abort channel, at its buffer's input and output
  logic qab_in_retry_q;
  logic [7:0] qab_in_tag_q;
  logic qab_retry_q;
  logic [7:0] qab_tag_q;

  // tags of the bound sectors in order of their start beats
  logic [7:0] order_tag_q[BIND_DEPTH];
  logic [$clog2(BIND_DEPTH+1)-1:0] order_count_q;

  function automatic int index(input logic [7:0] tag);
    return WATCH_ONE ? 0 : int'(tag);
  endfunction

  function automatic logic follows(input logic [7:0] tag);
    return !WATCH_ONE || tag == watch_tag;
  endfunction

  function automatic logic in_use(input logic [7:0] tag);
    return follows(tag) && (queued_q[index(tag)] != '0 || bound_q[index(tag)] != '0 ||
        waiting_q[index(tag)] != '0 || reserved_q[index(tag)] || held_q[index(tag)]);
  endfunction

  wire lkp_xfer = lkp_valid && !lkp_stop;
  wire qab_xfer = qab_valid && !qab_stop;
  wire qab_take = qab_in_valid && !qab_in_stop;
  wire bind_xfer = bind_valid && !bind_stop;
  wire cmd_abort = cmd_valid && !cmd_stop && cmd_kind == CMD_ABORT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
      for (int e = 0; e < BIND_DEPTH; e++) begin
        order_tag_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < BIND_DEPTH; e++) begin
        automatic int from = lkp_xfer ? e + 1 : e;
        automatic int fill = int'(order_count_q) - int'(lkp_xfer);
        if (bind_xfer && e == fill) begin
          order_tag_q[e] <= bind_tag;
        end else if (from < BIND_DEPTH) begin
          order_tag_q[e] <= order_tag_q[from];
        end
      end
      order_count_q <= order_count_q + bind_xfer - lkp_xfer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      places_q <= '0;
      qab_in_retry_q <= 1'b0;
      qab_in_tag_q <= '0;
      qab_retry_q <= 1'b0;
      qab_tag_q <= '0;
    end else begin
      places_q <= places_q + 5'(write_push) - 5'(bind_job) - 5'(qab_take);
      qab_in_retry_q <= qab_in_valid && qab_in_stop;
      qab_in_tag_q <= qab_in_tag;
      qab_retry_q <= qab_valid && qab_stop;
      qab_tag_q <= qab_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TRACKED; t++) begin
        queued_q[t]  <= '0;
        aborted_q[t] <= '0;
        waiting_q[t] <= '0;
        bound_q[t]   <= '0;
        abort_due_q[t] <= '0;
      end
      reserved_q <= '0;
      held_q <= '0;
      killed_q <= '0;
      waiting_killed_q <= '0;
    end else begin
      for (int t = 0; t < TRACKED; t++) begin
        automatic logic [7:0] tag = WATCH_ONE ? watch_tag : 8'(t);
        automatic logic abort_queued = write_abort && wr_tag == tag && queued_q[t] != '0;
        automatic logic abort_held = write_abort && wr_tag == tag && queued_q[t] == '0 &&
            held_q[t];
        automatic logic abort_bound = write_abort && wr_tag == tag && queued_q[t] == '0 &&
            !held_q[t] && bound_q[t] != '0 && !killed_q[t];
        automatic logic abort_waiting = write_abort && wr_tag == tag && queued_q[t] == '0 &&
            !held_q[t] && bound_q[t] == '0 && waiting_q[t] != '0 && !waiting_killed_q[t];
        automatic logic job_here = lkp_job && lkp_tag == tag;
        automatic logic kill_here = job_here && waiting_killed_q[t];
        automatic logic pop = bind_job && bind_tag == tag || abort_queued;
        queued_q[t] <= queued_q[t] + (write_push && wr_tag == tag) - pop;
        aborted_q[t] <= aborted_q[t] + abort_queued - (qab_xfer && qab_tag == tag);
        waiting_q[t] <= waiting_q[t] + (bind_job && bind_tag == tag) - job_here;
        bound_q[t] <= bound_q[t] + job_here +
            (write_recover && wr_new_tag == tag) - (rec_take && rec_slotted && rec_tag == tag);
        abort_due_q[t] <= abort_due_q[t] + abort_bound + kill_here - (cmd_abort && cmd_tag == tag);
        if (abort_queued) begin
          reserved_q[t] <= 1'b1;
        end
        if (bind_xfer && bind_tag == tag || write_unreserve && wr_tag == tag) begin
          reserved_q[t] <= 1'b0;
        end
        if (abort_waiting) begin
          waiting_killed_q[t] <= 1'b1;
        end
        if (job_here) begin
          waiting_killed_q[t] <= 1'b0;
        end
        if (abort_held || (write_release || write_recover) && wr_tag == tag) begin
          held_q[t] <= 1'b0;
        end
        if (rec_keep_held && rec_tag == tag) begin
          held_q[t] <= 1'b1;
        end
        if (abort_bound) begin
          killed_q[t] <= 1'b1;
        end
        if (job_here && !waiting_killed_q[t] || write_recover && wr_new_tag == tag ||
            rec_take && rec_slotted && rec_tag == tag) begin
          killed_q[t] <= 1'b0;
        end
        if (kill_here) begin
          killed_q[t] <= 1'b1;
        end
      end
    end
  end

  // no tag is accepted while it is queued, in a slot, held or reserved
  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) !write_push || !in_use(wr_tag));
  a_recover_free :
  assert property (@(posedge clk) disable iff (!rst_n) !write_recover || !in_use(wr_new_tag));
  a_recover_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(write_recover || write_release) || !follows(wr_tag) || held_q[index(wr_tag)]);

  // every accepted tag leaves the queue once, bound to a slot or as a
  // slotless abort, and every binding is recorded once
  a_bind_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(bind_job && follows(bind_tag)) || queued_q[index(bind_tag)] == 2'd1);
  a_unknown_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(bind_unknown && follows(bind_tag)) || queued_q[index(bind_tag)] == '0);
  a_bind_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(bind_job || bind_unknown) || bind_xfer && !reserved_q[index(bind_tag)] || !follows(bind_tag));
  a_job_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lkp_job && follows(lkp_tag)) || waiting_q[index(lkp_tag)] == 2'd1);

  // a slot lookup takes the oldest bound sector, with its tag
  a_lookup_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lkp_xfer || order_count_q != '0 && lkp_tag == order_tag_q[0]);
  a_job_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) !lkp_job || lkp_xfer);

  // an aborted binding owes exactly one abort command to its slot
  a_abort_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cmd_abort && follows(cmd_tag)) || abort_due_q[index(cmd_tag)] == 2'd1);
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < TRACKED; t++) begin
        a_abort_single : assert (abort_due_q[t] <= 2'd1);
      end
    end
  end
  a_qab_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(qab_xfer && follows(qab_tag)) || aborted_q[index(qab_tag)] != '0);
  a_rec_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rec_take && rec_slotted && follows(rec_tag)) || bound_q[index(rec_tag)] == 2'd1);

  // STATUS counts every taken queue place, and a push of a free tag is
  // rejected exactly when STATUS shows 16
  a_job_count :
  assert property (@(posedge clk) disable iff (!rst_n) job_count == places_q);
  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    !follows(wr_tag) || in_use(wr_tag) || push_reject == (job_count == 5'd16));

  // The queued-abort channel holds valid and data in retry, at its buffer's
  // input and at its output. The rule is written on registered values because
  // the formal front end takes a property of one expression only.
  a_qab_in_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
    !qab_in_retry_q || qab_in_valid && qab_in_tag == qab_in_tag_q);
  a_qab_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
    !qab_retry_q || qab_valid && qab_tag == qab_tag_q);

  // an ABORT finds a job to end only in the queue, in a slot not yet
  // aborted, or held
  a_abort_unknown :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(write_abort && follows(wr_tag)) || abort_unknown == (queued_q[index(wr_tag)] == '0 &&
    !held_q[index(wr_tag)] && (bound_q[index(wr_tag)] == '0 ? waiting_q[index(wr_tag)] == '0 ||
    waiting_killed_q[index(wr_tag)] : killed_q[index(wr_tag)])));

endmodule

`default_nettype wire
