`default_nettype none

module mt_ctl_chk #(
    parameter int NUM_SLOTS = 6,
    parameter int DET_PARAM_W = 1,
    parameter int EWIN_W = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [3:0] slot_state[NUM_SLOTS],
    input wire [7:0] slot_tag[NUM_SLOTS],
    input wire [NUM_SLOTS-1:0] slot_bound,
    input wire [NUM_SLOTS-1:0] slot_killed,
    input wire [NUM_SLOTS-1:0] slot_cpl_pend,
    input wire [3:0] slot_kill_pend[NUM_SLOTS],
    input wire [3:0] slot_kill_flight[NUM_SLOTS],

    input wire grant_valid,
    input wire grant_stop,
    input wire [2:0] grant_slot,
    input wire sev_valid,
    input wire sev_stop,
    input wire sev_kind,
    input wire [2:0] sev_slot,
    input wire [DET_PARAM_W-1:0] sev_param,
    input wire lkp_valid,
    input wire lkp_stop,
    input wire [2:0] lkp_slot,
    input wire cmd_valid,
    input wire cmd_stop,
    input wire [1:0] cmd_kind,
    input wire [2:0] cmd_slot,
    input wire [1:0] cmd_flags,
    input wire rjob_valid,
    input wire rjob_stop,
    input wire [2:0] rjob_slot,
    input wire [7:0] rjob_tag,
    input wire [DET_PARAM_W-1:0] rjob_param,
    input wire [EWIN_W-1:0] rjob_ewin,
    input wire dgo_valid,
    input wire dgo_stop,
    input wire [2:0] dgo_slot,
    input wire [DET_PARAM_W-1:0] dgo_param,
    input wire [EWIN_W-1:0] dgo_ewin,
    input wire ddone_valid,
    input wire ddone_stop,
    input wire [2:0] ddone_slot,
    input wire cgo_valid,
    input wire cgo_stop,
    input wire [2:0] cgo_slot,
    input wire cdone_valid,
    input wire cdone_stop,
    input wire [2:0] cdone_slot,
    input wire cpl_valid,
    input wire cpl_stop,
    input wire [2:0] cpl_slot,
    input wire rel_valid,
    input wire rel_stop,
    input wire [2:0] rel_slot,
    input wire rel_train
);

  // slot states, as in the scheduler
  localparam logic [3:0] SS_FREE = 4'd0;
  localparam logic [3:0] SS_FILLING = 4'd1;
  localparam logic [3:0] SS_WAIT_DET = 4'd2;
  localparam logic [3:0] SS_IN_DET = 4'd3;
  localparam logic [3:0] SS_WAIT_DEC = 4'd4;
  localparam logic [3:0] SS_IN_DEC = 4'd5;
  localparam logic [3:0] SS_DONE = 4'd6;
  localparam logic [3:0] SS_HELD = 4'd7;

  // command kinds
  localparam logic [1:0] CMD_JOB = 2'd0;
  localparam logic [1:0] CMD_UNKNOWN = 2'd1;
  localparam logic [1:0] CMD_ABORT = 2'd2;
  localparam logic [1:0] CMD_RELEASE = 2'd3;

  // Progress bounds in cycles, while the units answer and no abort arrives,
  // as proved on the slot table at three slots.
  localparam int GRANT_BOUND = 3;
  localparam int GO_BOUND = 4;
  localparam int CPL_BOUND = 3;

  // A release that neither trains nor meets a kill of its slot frees or
  // holds the slot on its own edge, and a freed slot is granted to a waiting
  // sample buffer within this many cycles of that edge.
  localparam int REL_GRANT_BOUND = 2;

  // slot number 7 marks a slotless record
  initial begin
    a_slots_fit :
    assert (NUM_SLOTS < 8)
    else $error("%m: NUM_SLOTS %0d leaves no slot number for slotless records", NUM_SLOTS);
  end

  wire grant_xfer = grant_valid && !grant_stop;
  wire filled_xfer = sev_valid && !sev_stop && sev_kind;
  wire dgo_xfer = dgo_valid && !dgo_stop;
  wire ddone_xfer = ddone_valid && !ddone_stop;
  wire cgo_xfer = cgo_valid && !cgo_stop;
  wire cdone_xfer = cdone_valid && !cdone_stop;
  wire cpl_xfer = cpl_valid && !cpl_stop;
  wire rel_xfer = rel_valid && !rel_stop;
  wire start_xfer = sev_valid && !sev_stop && !sev_kind;
  wire lkp_xfer = lkp_valid && !lkp_stop;
  wire cmd_xfer = cmd_valid && !cmd_stop;
  wire answer_xfer = cmd_xfer && (cmd_kind == CMD_JOB || cmd_kind == CMD_UNKNOWN);
  wire abort_xfer = cmd_xfer && cmd_kind == CMD_ABORT;
  wire rjob_xfer = rjob_valid && !rjob_stop;

  // a tag is in use in a slot that is bound and not free, held included
  function automatic logic tag_in_use(input logic [7:0] tag, input int skip);
    tag_in_use = 1'b0;
    for (int t = 0; t < NUM_SLOTS; t++) begin
      if (t != skip && slot_bound[t] && slot_state[t] != SS_FREE && slot_tag[t] == tag) begin
        tag_in_use = 1'b1;
      end
    end
  endfunction

  // jobs started (a START or a recovery job taken by a held slot) and not
  // yet completed, and those discarded as unknown
  logic [NUM_SLOTS-1:0] sbf_started;
  logic [NUM_SLOTS-1:0] lkp_open;
  logic [NUM_SLOTS-1:0] job_open;
  logic [NUM_SLOTS-1:0] job_discarded;
  logic [NUM_SLOTS-1:0] rjob_accept;
  logic [NUM_SLOTS-1:0] slot_free;
  logic [NUM_SLOTS-1:0] wait_det;
  logic [NUM_SLOTS-1:0] wait_dec;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rjob_accept[s] = rjob_xfer && int'(rjob_slot) == s && slot_state[s] == SS_HELD &&
          !(cmd_xfer && cmd_kind == CMD_RELEASE && int'(cmd_slot) == s);
      slot_free[s] = slot_state[s] == SS_FREE;
      wait_det[s] = slot_state[s] == SS_WAIT_DET && !slot_killed[s];
      wait_dec[s] = slot_state[s] == SS_WAIT_DEC && !slot_killed[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbf_started <= '0;
      lkp_open <= '0;
      job_open <= '0;
      job_discarded <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (start_xfer && int'(sev_slot) == s) begin
          sbf_started[s] <= 1'b1;
          job_open[s] <= 1'b1;
          job_discarded[s] <= 1'b0;
        end
        if (filled_xfer && int'(sev_slot) == s) sbf_started[s] <= 1'b0;
        if (lkp_xfer && int'(lkp_slot) == s) lkp_open[s] <= 1'b1;
        if (answer_xfer && int'(cmd_slot) == s) begin
          lkp_open[s] <= 1'b0;
          if (cmd_kind == CMD_UNKNOWN) job_discarded[s] <= 1'b1;
        end
        if (rjob_accept[s]) begin
          job_open[s] <= 1'b1;
          job_discarded[s] <= 1'b0;
        end
        if (cpl_xfer && int'(cpl_slot) == s) job_open[s] <= 1'b0;
      end
    end
  end

  // The shadow of a slot is the set of its START or of its recovery job, and
  // every detector go carries it whatever the active sets hold by then.
  logic [DET_PARAM_W-1:0] shadow_param[NUM_SLOTS];
  logic [EWIN_W-1:0] shadow_ewin[NUM_SLOTS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (start_xfer && int'(sev_slot) == s) begin
        shadow_param[s] <= sev_param;
        shadow_ewin[s]  <= '0;
      end
      if (rjob_accept[s]) begin
        shadow_param[s] <= rjob_param;
        shadow_ewin[s]  <= rjob_ewin;
      end
    end
  end

  a_go_carries_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      dgo_xfer && int'(dgo_slot) < NUM_SLOTS |->
      dgo_param == shadow_param[dgo_slot] && dgo_ewin == shadow_ewin[dgo_slot])
  else $error("%m: detector go of slot %0d differs from the slot's shadow", dgo_slot);

  // tokens held by each unit, counted at the channel transfers
  logic [NUM_SLOTS-1:0] sbf_token;
  logic [NUM_SLOTS-1:0] det_token;
  logic [NUM_SLOTS-1:0] dec_token;
  logic [NUM_SLOTS-1:0] out_token;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbf_token <= '0;
      det_token <= '0;
      dec_token <= '0;
      out_token <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (grant_xfer && int'(grant_slot) == s) sbf_token[s] <= 1'b1;
        if (filled_xfer && int'(sev_slot) == s) sbf_token[s] <= 1'b0;
        if (dgo_xfer && int'(dgo_slot) == s) det_token[s] <= 1'b1;
        if (ddone_xfer && int'(ddone_slot) == s) det_token[s] <= 1'b0;
        if (cgo_xfer && int'(cgo_slot) == s) dec_token[s] <= 1'b1;
        if (cdone_xfer && int'(cdone_slot) == s) dec_token[s] <= 1'b0;
        if (cpl_xfer && int'(cpl_slot) == s) out_token[s] <= 1'b1;
        if (rel_xfer && int'(rel_slot) == s) out_token[s] <= 1'b0;
      end
    end
  end

  // cycles with work waiting, the unit free and its channel open, without a go
  int grant_wait;
  int det_wait;
  int dec_wait;
  int cpl_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_wait <= 0;
      det_wait   <= 0;
      dec_wait   <= 0;
      cpl_wait   <= 0;
    end else begin
      grant_wait <= |slot_free && sbf_token == sbf_started && !grant_stop && !grant_xfer ?
          grant_wait + 1 : 0;
      det_wait <= |wait_det && det_token == '0 && !dgo_stop && !dgo_xfer && !abort_xfer ?
          det_wait + 1 : 0;
      dec_wait <= |wait_dec && dec_token == '0 && !cgo_stop && !cgo_xfer && !abort_xfer ?
          dec_wait + 1 : 0;
      cpl_wait <= |slot_cpl_pend && !cpl_stop && !cpl_xfer ? cpl_wait + 1 : 0;
    end
  end

  a_grant_progress :
  assert property (@(posedge clk) disable iff (!rst_n) grant_wait < GRANT_BOUND)
  else $error("%m: a free slot waited %0d cycles for a grant", grant_wait);

  a_det_progress :
  assert property (@(posedge clk) disable iff (!rst_n) det_wait < GO_BOUND)
  else $error("%m: a slot waited %0d cycles for a free detector", det_wait);

  a_dec_progress :
  assert property (@(posedge clk) disable iff (!rst_n) dec_wait < GO_BOUND)
  else $error("%m: a slot waited %0d cycles for a free decoder", dec_wait);

  a_cpl_progress :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_wait < CPL_BOUND)
  else $error("%m: a completion waited %0d cycles on an open channel", cpl_wait);

  // releases that free their slot, and the grant owed after them
  logic [NUM_SLOTS-1:0] rel_quiet;
  logic rel_pending;
  int rel_wait;

  wire buffer_waits = sbf_token == sbf_started && !grant_stop;
  wire rel_freed = |(rel_quiet & slot_free);
  wire rel_waiting = (rel_freed || rel_pending) && buffer_waits && !grant_xfer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_quiet <= '0;
      rel_pending <= 1'b0;
      rel_wait <= 0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        rel_quiet[s] <= rel_xfer && int'(rel_slot) == s && !rel_train && slot_kill_flight[s] == '0 &&
            slot_kill_pend[s] == '0;
      end
      rel_pending <= rel_waiting;
      rel_wait <= rel_waiting ? rel_wait + 1 : 0;
    end
  end

  a_rel_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rel_wait < REL_GRANT_BOUND)
  else $error("%m: a sample buffer waited %0d cycles for the slot of a release", rel_wait);

  // every start gets one completion, or its discard
  a_cpl_started :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_xfer |-> job_open[cpl_slot] && !job_discarded[cpl_slot])
  else $error("%m: completion of slot %0d without a started job", cpl_slot);

  // the register block answers lookups, with tags not in use
  a_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && (cmd_kind == CMD_JOB || cmd_kind == CMD_UNKNOWN) |->
      int'(cmd_slot) < NUM_SLOTS && lkp_open[cmd_slot])
  else $error("%m: lookup answer for slot %0d without a lookup", cmd_slot);

  wire job_tag_busy = int'(cmd_slot) < NUM_SLOTS && tag_in_use(slot_tag[cmd_slot], int'(cmd_slot));
  wire rjob_tag_busy = tag_in_use(rjob_tag, NUM_SLOTS);

  a_job_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_kind == CMD_JOB |-> !job_tag_busy)
  else $error("%m: job for slot %0d with a tag in use", cmd_slot);

  // only a job answer carries the in-order and hold flags
  a_cmd_flags_job_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_kind != CMD_JOB |-> cmd_flags == 2'b00)
  else $error("%m: command of kind %0d with flags %b", cmd_kind, cmd_flags);

  a_job_rjob_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_kind == CMD_JOB && rjob_valid |-> rjob_tag != slot_tag[cmd_slot])
  else $error("%m: a job answer and a recovery job with tag %0d", rjob_tag);

  // a recovery job reaches a held slot, with a tag not in use
  a_rjob_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rjob_xfer |-> int'(rjob_slot) < NUM_SLOTS && slot_state[rjob_slot] == SS_HELD)
  else $error("%m: recovery job for slot %0d that is not held", rjob_slot);

  a_rjob_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) rjob_xfer |-> !rjob_tag_busy)
  else $error("%m: recovery job with tag %0d in use", rjob_tag);

  // each go and each completion is answered once
  a_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_xfer |-> int'(grant_slot) < NUM_SLOTS && !sbf_token[grant_slot])
  else $error("%m: slot %0d granted while sbuf holds it", grant_slot);

  a_filled_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    filled_xfer |-> int'(sev_slot) < NUM_SLOTS && sbf_token[sev_slot])
  else $error("%m: filled event for slot %0d that sbuf does not hold", sev_slot);

  a_dgo_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    dgo_xfer |-> int'(dgo_slot) < NUM_SLOTS && !det_token[dgo_slot] && det_token == '0)
  else $error("%m: detector go for slot %0d while the detector is busy", dgo_slot);

  a_ddone_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    ddone_xfer |-> int'(ddone_slot) < NUM_SLOTS && det_token[ddone_slot])
  else $error("%m: detector done for slot %0d without a go", ddone_slot);

  a_cgo_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cgo_xfer |-> int'(cgo_slot) < NUM_SLOTS && !dec_token[cgo_slot] && dec_token == '0)
  else $error("%m: decoder go for slot %0d while the decoder is busy", cgo_slot);

  a_cdone_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    cdone_xfer |-> int'(cdone_slot) < NUM_SLOTS && dec_token[cdone_slot])
  else $error("%m: decoder done for slot %0d without a go", cdone_slot);

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_xfer |-> int'(cpl_slot) < NUM_SLOTS && !out_token[cpl_slot])
  else $error("%m: second completion for slot %0d", cpl_slot);

  a_rel_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_xfer |-> int'(rel_slot) < NUM_SLOTS && out_token[rel_slot])
  else $error("%m: release of slot %0d without a completion", rel_slot);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    wire [3:0] owners = {sbf_token[s], det_token[s], dec_token[s], out_token[s]};

    // one owner, and the one the slot table names
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(owners) <= 1)
    else $error("%m: slot %0d held by several units (%b)", s, owners);

    a_sbf_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      sbf_token[s] |-> slot_state[s] == SS_FILLING)
    else $error("%m: sbuf holds slot %0d in state %0d", s, slot_state[s]);

    a_det_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      det_token[s] |-> slot_state[s] == SS_IN_DET)
    else $error("%m: detector holds slot %0d in state %0d", s, slot_state[s]);

    a_dec_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      dec_token[s] |-> slot_state[s] == SS_IN_DEC)
    else $error("%m: decoder holds slot %0d in state %0d", s, slot_state[s]);

    a_out_owner :
    assert property (@(posedge clk) disable iff (!rst_n) out_token[s] |-> slot_state[s] == SS_DONE)
    else $error("%m: output holds slot %0d in state %0d", s, slot_state[s]);

    // free or held only after every unit answered and every kill left
    a_free_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_state[s] == SS_FREE || slot_state[s] == SS_HELD |->
        owners == '0 && slot_kill_pend[s] == '0 && slot_kill_flight[s] == '0)
    else
      $error(
          "%m: slot %0d free or held with owners %b, kills pending %b, in flight %b",
          s,
          owners,
          slot_kill_pend[s],
          slot_kill_flight[s]
      );

    a_rel_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
      rel_quiet[s] |-> slot_state[s] == SS_FREE || slot_state[s] == SS_HELD)
    else $error("%m: slot %0d in state %0d after a release that frees it", s, slot_state[s]);

    // a slot is free only once its job completed or was discarded
    a_free_resolved :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_state[s] == SS_FREE |-> !job_open[s] || job_discarded[s])
    else $error("%m: slot %0d free with a job that never completed", s);

    a_held_completed :
    assert property (@(posedge clk) disable iff (!rst_n) slot_state[s] == SS_HELD |-> !job_open[s])
    else $error("%m: slot %0d held before its completion", s);

    // tags of bound slots are unique
    for (genvar t = s + 1; t < NUM_SLOTS; t++) begin : g_pair
      a_tag_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
        slot_bound[s] && slot_bound[t] && slot_state[s] != SS_FREE &&
        slot_state[t] != SS_FREE |-> slot_tag[s] != slot_tag[t])
      else $error("%m: slots %0d and %0d both bound to tag %0d", s, t, slot_tag[s]);
    end

    c_held :
    cover property (@(posedge clk) disable iff (!rst_n) slot_state[s] == SS_HELD);

    c_recovery :
    cover property (@(posedge clk) disable iff (!rst_n) rjob_accept[s]);
  end

endmodule

`default_nettype wire
