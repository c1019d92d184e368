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
  wire lkp_job;
  wire lkp_unknown;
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
      .write_push(write_push),
      .write_abort(write_abort),
      .write_release(write_release),
      .write_recover(write_recover),
      .write_unreserve(write_unreserve),
      .recover_ewin({EWIN_W{1'b0}}),
      .recover_pset({PSET_W{1'b0}}),
      .push_reject(push_reject),
      .release_reject(release_reject),
      .recover_reject(recover_reject),
      .abort_unknown(abort_unknown),
      .lkp_job(lkp_job),
      .lkp_unknown(lkp_unknown),
      .job_count(job_count),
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      access_kind_q <= '0;
      access_tag_q <= '0;
      access_new_tag_q <= '0;
      lkp_retry_q <= 1'b0;
      lkp_data_q <= '0;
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
      if (sch_lkp_valid) begin
        assume (lkp_slot < NUM_SLOTS && slot_state_q[lkp_slot] == SLOT_FREE);
      end
      if (rec_take) begin
        assume (!rec_slotted || rec_slot < NUM_SLOTS && slot_state_q[rec_slot] == SLOT_BOUND &&
                rec_tag == slot_tag_q[rec_slot] && !(rcmd_xfer && rcmd_slot == rec_slot));
      end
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

  // Lemmas that tie the checker's counts for the watched tag to the unit's
  // own state, so that the properties become inductive.
  logic [4:0] rtl_queued;
  logic [4:0] rtl_aborted;
  logic [2:0] rtl_bound;
  logic [2:0] rtl_held;
  always @(*) begin
    rtl_queued = '0;
    rtl_aborted = '0;
    rtl_bound = '0;
    rtl_held = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (u_tags.queue_used_q[i] && u_tags.queue_tag_q[i] == watch_tag) begin
        if (u_tags.queue_aborted_q[i]) begin
          rtl_aborted = rtl_aborted + 1'b1;
        end else begin
          rtl_queued = rtl_queued + 1'b1;
        end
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
    end
  end

  always @(*) begin
    if (rst_n) begin
      l_queued : assert (rtl_queued == 5'(u_chk.queued_q[0]));
      l_aborted : assert (rtl_aborted == 5'(u_chk.aborted_q[0]));
      l_bound : assert (rtl_bound == 3'(u_chk.bound_q[0]));
      l_held : assert (rtl_held == 3'(u_chk.held_q[0]));
      l_reserved : assert (u_tags.reserved_q[watch_tag] == u_chk.reserved_q[0]);
      l_single : assert (3'(u_chk.queued_q[0]) + 3'(u_chk.bound_q[0]) + 3'(u_chk.held_q[0]) <=
                         3'd1);
      l_skid : assert (!u_tags.u_qab_eb.skid_valid_q || u_tags.u_qab_eb.main_valid_q);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lemma
    always @(*) begin
      if (rst_n && slot_state_q[s] == SLOT_BOUND) begin
        l_slot_bound : assert (u_tags.bound_q[s] && u_tags.bound_tag_q[s] == slot_tag_q[s]);
      end
    end
  end

  // reachability
  always @(*) begin
    if (rst_n) begin
      c_job : cover (lkp_job && lkp_tag == watch_tag);
      c_slotless : cover (reg_qab_valid && !reg_qab_stop && reg_qab_data == watch_tag);
      c_recover : cover (rcmd_xfer && rcmd_tag == watch_tag);
      c_held : cover (rec_keep_held && rec_tag == watch_tag);
    end
  end

  // properties of the tag bookkeeping, for one tag chosen freely
  mt_reg_tags_chk #(
      .WATCH_ONE(1'b1)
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
      .lkp_valid(sch_lkp_valid),
      .lkp_stop(sch_lkp_stop),
      .lkp_tag(lkp_tag),
      .lkp_job(lkp_job),
      .lkp_unknown(lkp_unknown),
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
