`default_nettype none

module mt_sched_formal #(
    parameter int NUM_SLOTS = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [3:0] slot_state[NUM_SLOTS],
    input wire [7:0] slot_tag[NUM_SLOTS],
    input wire [NUM_SLOTS-1:0] slot_bound,
    input wire [NUM_SLOTS-1:0] slot_killed,
    input wire [NUM_SLOTS-1:0] slot_cpl_pend,
    input wire [NUM_SLOTS-1:0] slot_recovery,
    input wire [3:0] slot_kill_pend[NUM_SLOTS],
    input wire [3:0] slot_kill_flight[NUM_SLOTS],

    input wire grant_valid,
    input wire grant_stop,
    input wire [2:0] grant_slot,
    input wire sev_valid,
    input wire sev_stop,
    input wire [13:0] sev_head,
    input wire lkp_valid,
    input wire lkp_stop,
    input wire [10:0] lkp_data,
    input wire cmd_valid,
    input wire cmd_stop,
    input wire [15:0] cmd_data,
    input wire rjob_valid,
    input wire rjob_stop,
    input wire [10:0] rjob_head,
    input wire dgo_valid,
    input wire dgo_stop,
    input wire [2:0] dgo_slot,
    input wire ddone_valid,
    input wire ddone_stop,
    input wire [2:0] ddone_slot,
    input wire cgo_valid,
    input wire cgo_stop,
    input wire [2:0] cgo_slot,
    input wire cgo_code,
    input wire cdone_valid,
    input wire cdone_stop,
    input wire [2:0] cdone_slot,
    input wire cpl_valid,
    input wire cpl_stop,
    input wire [2:0] cpl_slot,
    input wire cpl_code,
    input wire rel_valid,
    input wire rel_stop,
    input wire [2:0] rel_slot,
    input wire rel_train,
    input wire go_valid,
    input wire go_stop,
    input wire [2:0] go_slot,
    input wire go_code,
    input wire done_valid,
    input wire done_stop,
    input wire [2:0] done_slot
);

  localparam logic [3:0] SS_FREE = 4'd0;
  localparam logic [3:0] SS_FILLING = 4'd1;
  localparam logic [3:0] SS_WAIT_DET = 4'd2;
  localparam logic [3:0] SS_IN_DET = 4'd3;
  localparam logic [3:0] SS_WAIT_DEC = 4'd4;
  localparam logic [3:0] SS_IN_DEC = 4'd5;
  localparam logic [3:0] SS_DONE = 4'd6;
  localparam logic [3:0] SS_HELD = 4'd7;
  localparam logic [3:0] SS_TRAIN = 4'd8;

  localparam logic [1:0] CMD_JOB = 2'd0;
  localparam logic [1:0] CMD_UNKNOWN = 2'd1;
  localparam logic [1:0] CMD_ABORT = 2'd2;
  localparam logic [1:0] CMD_RELEASE = 2'd3;

  // Progress bounds in cycles, while the environment answers. An abort can
  // take a picked slot away, so the go bounds hold between aborts.
  localparam int GRANT_BOUND = 3;
  localparam int GO_BOUND = 4;
  localparam int CPL_BOUND = 3;

  // A release that neither trains nor meets a kill of its slot frees or
  // holds the slot on its own edge. A freed slot is granted to a waiting
  // sample buffer within this many cycles of that edge.
  localparam int REL_GRANT_BOUND = 2;
  localparam int COUNT_W = 3;

  // field views
  wire sev_filled = sev_head[0];
  wire [2:0] sev_slot = sev_head[3:1];
  wire [1:0] cmd_kind = cmd_data[1:0];
  wire [2:0] cmd_slot = cmd_data[12:10];
  wire cmd_code = cmd_data[15];
  wire [2:0] lkp_slot = lkp_data[10:8];
  wire [2:0] rjob_slot = rjob_head[2:0];
  wire [7:0] rjob_tag = rjob_head[10:3];

  wire grant_xfer = grant_valid && !grant_stop;
  wire sev_xfer = sev_valid && !sev_stop;
  wire start_xfer = sev_xfer && !sev_filled;
  wire filled_xfer = sev_xfer && sev_filled;
  wire lkp_xfer = lkp_valid && !lkp_stop;
  wire cmd_xfer = cmd_valid && !cmd_stop;
  wire answer_xfer = cmd_xfer && (cmd_kind == CMD_JOB || cmd_kind == CMD_UNKNOWN);
  wire abort_xfer = cmd_xfer && cmd_kind == CMD_ABORT;
  wire rjob_xfer = rjob_valid && !rjob_stop;
  wire dgo_xfer = dgo_valid && !dgo_stop;
  wire ddone_xfer = ddone_valid && !ddone_stop;
  wire cgo_xfer = cgo_valid && !cgo_stop;
  wire cdone_xfer = cdone_valid && !cdone_stop;
  wire cpl_xfer = cpl_valid && !cpl_stop;
  wire rel_xfer = rel_valid && !rel_stop;
  wire go_xfer = go_valid && !go_stop;
  wire done_xfer = done_valid && !done_stop;

  // reset in the first cycle
  logic started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // tokens of every unit, the sample buffer's grants and starts, lookups
  logic [NUM_SLOTS-1:0] sbf_token;
  logic [NUM_SLOTS-1:0] sbf_started;
  logic [NUM_SLOTS-1:0] det_token;
  logic [NUM_SLOTS-1:0] dec_token;
  logic [NUM_SLOTS-1:0] out_token;
  logic [NUM_SLOTS-1:0] lkp_open;

  // releases that train, the go to mt_lms sent, and the state a cycle ago
  logic [NUM_SLOTS-1:0] train_released;
  logic [NUM_SLOTS-1:0] lms_token;
  logic [NUM_SLOTS-1:0] was_training;
  logic [NUM_SLOTS-1:0] done_seen;

  // jobs started (START or an accepted recovery job) and not yet completed
  logic [NUM_SLOTS-1:0] job_open;
  logic [NUM_SLOTS-1:0] job_discarded;

  // code of the last job answer of each slot, which a recovery job keeps
  logic [NUM_SLOTS-1:0] job_code;

  // last-cycle channel state for the retry rule
  logic sev_retry_q;
  logic [13:0] sev_head_q;

  logic [COUNT_W-1:0] grant_wait_q;
  logic [COUNT_W-1:0] det_wait_q;
  logic [COUNT_W-1:0] dec_wait_q;
  logic [COUNT_W-1:0] cpl_wait_q;
  logic [NUM_SLOTS-1:0] rel_quiet_q;
  logic rel_pending_q;
  logic [COUNT_W-1:0] rel_wait_q;

  wire [NUM_SLOTS-1:0] rjob_accept;
  wire [NUM_SLOTS-1:0] slot_free;
  wire [NUM_SLOTS-1:0] wait_det;
  wire [NUM_SLOTS-1:0] wait_dec;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_view
    assign rjob_accept[s] = rjob_xfer && rjob_slot == s && slot_state[s] == SS_HELD &&
        !(cmd_xfer && cmd_kind == CMD_RELEASE && cmd_slot == s);
    assign slot_free[s] = slot_state[s] == SS_FREE;
    assign wait_det[s] = slot_state[s] == SS_WAIT_DET && !slot_killed[s];
    assign wait_dec[s] = slot_state[s] == SS_WAIT_DEC && !slot_killed[s];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbf_token <= '0;
      sbf_started <= '0;
      det_token <= '0;
      dec_token <= '0;
      out_token <= '0;
      lkp_open <= '0;
      train_released <= '0;
      lms_token <= '0;
      was_training <= '0;
      done_seen <= '0;
      job_open <= '0;
      job_discarded <= '0;
      job_code <= '0;
      sev_retry_q <= 1'b0;
      sev_head_q <= '0;
    end else begin
      sev_retry_q <= sev_valid && sev_stop;
      sev_head_q  <= sev_head;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (grant_xfer && grant_slot == s) begin
          sbf_token[s] <= 1'b1;
        end
        if (start_xfer && sev_slot == s) begin
          sbf_started[s] <= 1'b1;
          job_open[s] <= 1'b1;
          job_discarded[s] <= 1'b0;
        end
        if (filled_xfer && sev_slot == s) begin
          sbf_token[s]   <= 1'b0;
          sbf_started[s] <= 1'b0;
        end
        if (lkp_xfer && lkp_slot == s) begin
          lkp_open[s] <= 1'b1;
        end
        if (answer_xfer && cmd_slot == s) begin
          lkp_open[s] <= 1'b0;
          if (cmd_kind == CMD_UNKNOWN) begin
            job_discarded[s] <= 1'b1;
          end
          if (cmd_kind == CMD_JOB) begin
            job_code[s] <= cmd_code;
          end
        end
        if (rjob_accept[s]) begin
          job_open[s] <= 1'b1;
          job_discarded[s] <= 1'b0;
        end
        if (dgo_xfer && dgo_slot == s) begin
          det_token[s] <= 1'b1;
        end
        if (ddone_xfer && ddone_slot == s) begin
          det_token[s] <= 1'b0;
        end
        if (cgo_xfer && cgo_slot == s) begin
          dec_token[s] <= 1'b1;
        end
        if (cdone_xfer && cdone_slot == s) begin
          dec_token[s] <= 1'b0;
        end
        if (cpl_xfer && cpl_slot == s) begin
          out_token[s] <= 1'b1;
          job_open[s]  <= 1'b0;
        end
        if (rel_xfer && rel_slot == s) begin
          out_token[s] <= 1'b0;
          train_released[s] <= rel_train;
        end
        if (go_xfer && go_slot == s) begin
          lms_token[s] <= 1'b1;
          train_released[s] <= 1'b0;
        end
        if (done_xfer && done_slot == s) begin
          lms_token[s] <= 1'b0;
        end
        was_training[s] <= slot_state[s] == SS_TRAIN;
        done_seen[s] <= done_xfer && done_slot == s;
      end
    end
  end

  // a tag is in use in a slot that is bound and not free, held included
  function automatic logic tag_in_use(input logic [7:0] tag, input int skip);
    tag_in_use = 1'b0;
    for (int t = 0; t < NUM_SLOTS; t++) begin
      if (t != skip && slot_bound[t] && slot_state[t] != SS_FREE && slot_tag[t] == tag) begin
        tag_in_use = 1'b1;
      end
    end
  endfunction

  // environment: the channel rules of the sample buffer, the register block,
  // the recovery unit, the detector, the decoder and the output unit
  always @(*) begin
    if (rst_n) begin
      if (sev_retry_q) begin
        assume (sev_valid && sev_head == sev_head_q);
      end
      if (sev_valid && !sev_filled) begin
        assume (sev_slot < NUM_SLOTS && sbf_token[sev_slot] && !sbf_started[sev_slot]);
      end
      if (sev_valid && sev_filled) begin
        assume (sev_slot < NUM_SLOTS && sbf_started[sev_slot]);
      end
      if (cmd_valid && (cmd_kind == CMD_JOB || cmd_kind == CMD_UNKNOWN)) begin
        assume (cmd_slot < NUM_SLOTS && lkp_open[cmd_slot]);
      end
      if (cmd_valid && cmd_kind == CMD_JOB && cmd_slot < NUM_SLOTS) begin
        assume (!tag_in_use(slot_tag[cmd_slot], cmd_slot));
      end
      if (cmd_valid && cmd_kind == CMD_RELEASE) begin
        assume (cmd_slot < NUM_SLOTS);
      end
      if (rjob_valid) begin
        assume (rjob_slot < NUM_SLOTS && !tag_in_use(rjob_tag, NUM_SLOTS));
      end
      // a recovery job and a job answer never carry the same tag
      if (rjob_valid && cmd_valid && cmd_kind == CMD_JOB && cmd_slot < NUM_SLOTS) begin
        assume (rjob_tag != slot_tag[cmd_slot]);
      end
      if (ddone_valid) begin
        assume (ddone_slot < NUM_SLOTS && det_token[ddone_slot]);
      end
      if (cdone_valid) begin
        assume (cdone_slot < NUM_SLOTS && dec_token[cdone_slot]);
      end
      if (rel_valid) begin
        assume (rel_slot < NUM_SLOTS && out_token[rel_slot]);
      end
      if (done_valid) begin
        assume (done_slot < NUM_SLOTS && lms_token[done_slot]);
      end
    end
  end

  // cycles that a unit is free, the channel open and work waiting, without a go
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_wait_q <= '0;
      det_wait_q   <= '0;
      dec_wait_q   <= '0;
      cpl_wait_q   <= '0;
    end else begin
      grant_wait_q <= |slot_free && sbf_token == sbf_started && !grant_stop && !grant_xfer ?
          grant_wait_q + 1'b1 : '0;
      det_wait_q <= |wait_det && det_token == '0 && !dgo_stop && !dgo_xfer && !abort_xfer ?
          det_wait_q + 1'b1 : '0;
      dec_wait_q <= |wait_dec && dec_token == '0 && !cgo_stop && !cgo_xfer && !abort_xfer ?
          dec_wait_q + 1'b1 : '0;
      cpl_wait_q <= |slot_cpl_pend && !cpl_stop && !cpl_xfer ? cpl_wait_q + 1'b1 : '0;
    end
  end

  // cycles from the edge of a release that frees its slot, while the sample
  // buffer waits for a grant with the channel open, without a grant
  wire buffer_waits = sbf_token == sbf_started && !grant_stop;
  wire rel_freed = |(rel_quiet_q & slot_free);
  wire rel_waiting = (rel_freed || rel_pending_q) && buffer_waits && !grant_xfer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_quiet_q <= '0;
      rel_pending_q <= 1'b0;
      rel_wait_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        rel_quiet_q[s] <= rel_xfer && rel_slot == s && !rel_train && slot_kill_flight[s] == '0 &&
            slot_kill_pend[s] == '0;
      end
      rel_pending_q <= rel_waiting;
      rel_wait_q <= rel_waiting ? rel_wait_q + 1'b1 : '0;
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
`ifdef SCHED_GRANT
      a_rel_grant : assert (rel_wait_q < REL_GRANT_BOUND);
`endif
      // every go and every completion is answered before the next
      if (grant_xfer) begin
        a_grant_once : assert (grant_slot < NUM_SLOTS && !sbf_token[grant_slot]);
      end
      if (dgo_xfer) begin
        a_dgo_once : assert (dgo_slot < NUM_SLOTS && det_token == '0);
      end
      if (cgo_xfer) begin
        a_cgo_once : assert (cgo_slot < NUM_SLOTS && dec_token == '0);
      end
      if (go_xfer) begin
        a_go_once : assert (go_slot < NUM_SLOTS && train_released[go_slot] && !lms_token[go_slot]);
      end

      // every go and completion carries the code of the slot's job
      if (cgo_xfer && cgo_slot < NUM_SLOTS) begin
        a_cgo_code : assert (cgo_code == job_code[cgo_slot]);
      end
      if (cpl_xfer && cpl_slot < NUM_SLOTS) begin
        a_cpl_code : assert (cpl_code == job_code[cpl_slot]);
      end
      if (go_xfer && go_slot < NUM_SLOTS) begin
        a_go_code : assert (go_code == job_code[go_slot]);
      end
      if (cpl_xfer) begin
        a_cpl_once : assert (cpl_slot < NUM_SLOTS && !out_token[cpl_slot]);
        a_cpl_not_training : assert (slot_state[cpl_slot] != SS_TRAIN && !lms_token[cpl_slot]);
        // a completion only for a started job, and one only
        a_cpl_started : assert (job_open[cpl_slot] && !job_discarded[cpl_slot]);
      end

      // bounded progress
      a_grant_progress : assert (grant_wait_q < GRANT_BOUND);
      a_det_progress : assert (det_wait_q < GO_BOUND);
      a_dec_progress : assert (dec_wait_q < GO_BOUND);
      a_cpl_progress : assert (cpl_wait_q < CPL_BOUND);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    wire [4:0] owners = {lms_token[s], sbf_token[s], det_token[s], dec_token[s], out_token[s]};
    wire one_owner = owners == 5'b00000 || owners == 5'b00001 || owners == 5'b00010 ||
        owners == 5'b00100 || owners == 5'b01000 || owners == 5'b10000;

    always @(*) begin
      if (rst_n) begin
        // exactly one owner, the one the slot table names
        a_one_owner : assert (one_owner);
        a_sbf_owner : assert (!sbf_token[s] || slot_state[s] == SS_FILLING);
        a_det_owner : assert (!det_token[s] || slot_state[s] == SS_IN_DET);
        a_dec_owner : assert (!dec_token[s] || slot_state[s] == SS_IN_DEC);
        a_out_owner : assert (!out_token[s] || slot_state[s] == SS_DONE);
        a_lms_owner : assert (!lms_token[s] || slot_state[s] == SS_TRAIN);

        // free or held only after every unit answered and every kill left
        if (slot_state[s] == SS_FREE || slot_state[s] == SS_HELD) begin
          a_free_quiet :
          assert (owners == 5'b00000 && slot_kill_pend[s] == 4'b0000 &&
                  slot_kill_flight[s] == 4'b0000);
        end

        // Training follows a release that trains, holds no completion, no
        // kill and no killed bit, and ends only with a done for the slot.
        if (slot_state[s] == SS_TRAIN) begin
          a_train_released : assert (train_released[s] || lms_token[s]);
          a_train_quiet :
          assert (!slot_cpl_pend[s] && !slot_killed[s] && !slot_bound[s] &&
                  slot_kill_pend[s] == 4'b0000 && slot_kill_flight[s] == 4'b0000 && !job_open[s]);
        end
        if (was_training[s] && slot_state[s] != SS_TRAIN) begin
          a_train_left_on_done : assert (done_seen[s] && slot_state[s] == SS_FREE);
        end
`ifdef SCHED_GRANT
        if (rel_quiet_q[s]) begin
          a_rel_frees : assert (slot_state[s] == SS_FREE || slot_state[s] == SS_HELD);
        end
`endif
        if (train_released[s]) begin
          a_train_pending : assert (slot_state[s] == SS_DONE || slot_state[s] == SS_TRAIN);
        end

        // every start has its completion or its discard before the slot is free
        if (slot_state[s] == SS_FREE) begin
          a_free_resolved : assert (!job_open[s] || job_discarded[s]);
        end
        if (slot_state[s] == SS_HELD) begin
          a_held_completed : assert (!job_open[s]);
        end

      end
    end

    // no tag in two live slots
    for (genvar t = s + 1; t < NUM_SLOTS; t++) begin : g_pair
      always @(*) begin
        if (rst_n && slot_bound[s] && slot_bound[t] && slot_state[s] != SS_FREE &&
            slot_state[t] != SS_FREE) begin
          a_tag_unique : assert (slot_tag[s] != slot_tag[t]);
        end
      end
    end
  end

  // reachability
  always @(*) begin
    if (rst_n) begin
      c_held : cover (slot_state[0] == SS_HELD);
      c_recovery : cover (|rjob_accept);
      c_recovery_done : cover (slot_recovery[1] && cpl_xfer && cpl_slot == 1);
      c_recovery_code_b : cover (slot_recovery[1] && cpl_xfer && cpl_slot == 1 && cpl_code);
      c_all_busy : cover (slot_free == '0 && det_token != '0 && dec_token != '0);
      c_training : cover (lms_token[0] && slot_state[1] == SS_TRAIN);
      c_rel_grant : cover (rel_wait_q == 3'(REL_GRANT_BOUND - 1) && grant_xfer);
      c_train_abort : cover (slot_state[0] == SS_TRAIN && abort_xfer && cmd_data[9:2] == slot_tag[0]);
    end
  end

endmodule

bind mt_sched mt_sched_formal #(
    .NUM_SLOTS(NUM_SLOTS)
) u_formal (
    .clk(clk),
    .rst_n(rst_n),
    .slot_state(slot_state),
    .slot_tag(slot_tag),
    .slot_bound(slot_bound),
    .slot_killed(slot_killed),
    .slot_cpl_pend(slot_cpl_pend),
    .slot_recovery(slot_recovery),
    .slot_kill_pend(slot_kill_pend),
    .slot_kill_flight(slot_kill_flight),
    .grant_valid(sch_grant_valid),
    .grant_stop(sch_grant_stop),
    .grant_slot(sch_grant_data),
    .sev_valid(sbf_sev_valid),
    .sev_stop(sbf_sev_stop),
    .sev_head(sbf_sev_data[13:0]),
    .lkp_valid(sch_lkp_valid),
    .lkp_stop(sch_lkp_stop),
    .lkp_data(sch_lkp_data),
    .cmd_valid(reg_cmd_valid),
    .cmd_stop(reg_cmd_stop),
    .cmd_data(reg_cmd_data),
    .rjob_valid(rec_rjob_valid),
    .rjob_stop(rec_rjob_stop),
    .rjob_head(rec_rjob_data[10:0]),
    .dgo_valid(sch_dgo_valid),
    .dgo_stop(sch_dgo_stop),
    .dgo_slot(sch_dgo_data[2:0]),
    .ddone_valid(det_ddone_valid),
    .ddone_stop(det_ddone_stop),
    .ddone_slot(det_ddone_data[2:0]),
    .cgo_valid(sch_cgo_valid),
    .cgo_stop(sch_cgo_stop),
    .cgo_slot(sch_cgo_data[2:0]),
    .cgo_code(sch_cgo_data[CGO_CODE_LSB]),
    .cdone_valid(dec_cdone_valid),
    .cdone_stop(dec_cdone_stop),
    .cdone_slot(dec_cdone_data[2:0]),
    .cpl_valid(sch_cpl_valid),
    .cpl_stop(sch_cpl_stop),
    .cpl_slot(sch_cpl_data[2:0]),
    .cpl_code(sch_cpl_data[CPL_CODE_LSB]),
    .rel_valid(out_rel_valid),
    .rel_stop(out_rel_stop),
    .rel_slot(out_rel_data[2:0]),
    .rel_train(out_rel_data[3]),
    .go_valid(sch_lms_go_valid),
    .go_stop(sch_lms_go_stop),
    .go_slot(sch_lms_go_data[2:0]),
    .go_code(sch_lms_go_data[LGO_CODE_LSB]),
    .done_valid(lms_done_valid),
    .done_stop(lms_done_stop),
    .done_slot(lms_done_data)
);

`default_nettype wire
