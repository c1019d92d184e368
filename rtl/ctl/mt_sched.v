`default_nettype none

module mt_sched #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    sch_grant_valid,
    sch_grant_stop,
    sch_grant_data,
    sbf_sev_valid,
    sbf_sev_stop,
    sbf_sev_data,
    sch_lkp_valid,
    sch_lkp_stop,
    sch_lkp_data,
    reg_cmd_valid,
    reg_cmd_stop,
    reg_cmd_data,
    rec_rjob_valid,
    rec_rjob_stop,
    rec_rjob_data,
    sch_dgo_valid,
    sch_dgo_stop,
    sch_dgo_data,
    det_ddone_valid,
    det_ddone_stop,
    det_ddone_data,
    sch_cgo_valid,
    sch_cgo_stop,
    sch_cgo_data,
    dec_cdone_valid,
    dec_cdone_stop,
    dec_cdone_data,
    sch_kill_sbf_valid,
    sch_kill_sbf_stop,
    sch_kill_sbf_data,
    sch_kill_det_valid,
    sch_kill_det_stop,
    sch_kill_det_data,
    sch_kill_dec_valid,
    sch_kill_dec_stop,
    sch_kill_dec_data,
    sch_kill_out_valid,
    sch_kill_out_stop,
    sch_kill_out_data,
    sch_cpl_valid,
    sch_cpl_stop,
    sch_cpl_data,
    out_rel_valid,
    out_rel_stop,
    out_rel_data,
    sch_lms_go_valid,
    sch_lms_go_stop,
    sch_lms_go_data,
    lms_done_valid,
    lms_done_stop,
    lms_done_data,
    sch_busy_map,
    sch_held_map,
    sch_live_valid,
    sch_live_seq
);

  `include "mt_params.vh"
  `include "mt_sched_states.vh"

  input wire clk;
  input wire rst_n;

  output wire sch_grant_valid;
  input wire sch_grant_stop;
  output wire [GRANT_W-1:0] sch_grant_data;

  input wire sbf_sev_valid;
  output wire sbf_sev_stop;
  input wire [SEV_W-1:0] sbf_sev_data;

  output wire sch_lkp_valid;
  input wire sch_lkp_stop;
  output wire [LKP_W-1:0] sch_lkp_data;

  input wire reg_cmd_valid;
  output wire reg_cmd_stop;
  input wire [CMD_W-1:0] reg_cmd_data;

  input wire rec_rjob_valid;
  output wire rec_rjob_stop;
  input wire [RJ_W-1:0] rec_rjob_data;

  output wire sch_dgo_valid;
  input wire sch_dgo_stop;
  output wire [DGO_W-1:0] sch_dgo_data;

  input wire det_ddone_valid;
  output wire det_ddone_stop;
  // the killed flag is not needed, every answer for a killed slot aborts it
  // verilator lint_off UNUSEDSIGNAL
  input wire [DDONE_W-1:0] det_ddone_data;
  // verilator lint_on UNUSEDSIGNAL

  output wire sch_cgo_valid;
  input wire sch_cgo_stop;
  output wire [CGO_W-1:0] sch_cgo_data;

  input wire dec_cdone_valid;
  output wire dec_cdone_stop;
  // verilator lint_off UNUSEDSIGNAL
  input wire [CDONE_W-1:0] dec_cdone_data;
  // verilator lint_on UNUSEDSIGNAL

  output wire sch_kill_sbf_valid;
  input wire sch_kill_sbf_stop;
  output wire [KILL_W-1:0] sch_kill_sbf_data;
  output wire sch_kill_det_valid;
  input wire sch_kill_det_stop;
  output wire [KILL_W-1:0] sch_kill_det_data;
  output wire sch_kill_dec_valid;
  input wire sch_kill_dec_stop;
  output wire [KILL_W-1:0] sch_kill_dec_data;
  output wire sch_kill_out_valid;
  input wire sch_kill_out_stop;
  output wire [KILL_W-1:0] sch_kill_out_data;

  output wire sch_cpl_valid;
  input wire sch_cpl_stop;
  output wire [CPL_W-1:0] sch_cpl_data;

  input wire out_rel_valid;
  output wire out_rel_stop;
  input wire [REL_W-1:0] out_rel_data;

  output wire sch_lms_go_valid;
  input wire sch_lms_go_stop;
  output wire [LGO_W-1:0] sch_lms_go_data;

  input wire lms_done_valid;
  output wire lms_done_stop;
  input wire [LDN_W-1:0] lms_done_data;

  output reg [NUM_SLOTS_MAX-1:0] sch_busy_map;
  output reg [NUM_SLOTS_MAX-1:0] sch_held_map;
  output reg sch_live_valid;
  output reg [SEQ_W-1:0] sch_live_seq;

  localparam SLOT_INDEX_W = NUM_SLOTS > 2 ? $clog2(NUM_SLOTS) : 1;

  integer i;
  integer j;
  genvar s;

  // slot table outputs
  wire [SLOT_STATE_W-1:0] slot_state[0:NUM_SLOTS-1];
  wire [TAG_W-1:0] slot_tag[0:NUM_SLOTS-1];
  wire [SEQ_W-1:0] slot_seq[0:NUM_SLOTS-1];
  wire [PSET_W-1:0] slot_pset[0:NUM_SLOTS-1];
  wire [EWIN_W-1:0] slot_ewin[0:NUM_SLOTS-1];
  wire [LMS_SHADOW_VERSION_W-1:0] slot_version[0:NUM_SLOTS-1];
  wire [CODE_SEL_W-1:0] slot_code[0:NUM_SLOTS-1];
  wire [NUM_SLOTS-1:0] slot_recovery;
  wire [NUM_SLOTS-1:0] slot_bound;
  wire [NUM_SLOTS-1:0] slot_killed;
  wire [NUM_SLOTS-1:0] slot_in_order;
  wire [NUM_SLOTS-1:0] slot_hold;
  wire [PASS_W-1:0] slot_pass[0:NUM_SLOTS-1];
  wire [ITER_W-1:0] slot_iters[0:NUM_SLOTS-1];
  wire [STATUS_W-1:0] slot_status[0:NUM_SLOTS-1];
  wire [UNSAT_W-1:0] slot_unsat[0:NUM_SLOTS-1];
  wire [NUM_SLOTS-1:0] slot_cpl_pend;
  wire [KILL_UNITS-1:0] slot_kill_pend[0:NUM_SLOTS-1];
  // kills in flight are watched by the slot-table checker
  // verilator lint_off UNUSEDSIGNAL
  wire [KILL_UNITS-1:0] slot_kill_flight[0:NUM_SLOTS-1];
  // verilator lint_on UNUSEDSIGNAL

  // per-slot events
  reg [NUM_SLOTS-1:0] ev_grant;
  reg [NUM_SLOTS-1:0] ev_start;
  reg [NUM_SLOTS-1:0] ev_filled;
  reg [NUM_SLOTS-1:0] ev_job;
  reg [NUM_SLOTS-1:0] ev_unknown;
  reg [NUM_SLOTS-1:0] ev_abort;
  reg [NUM_SLOTS-1:0] ev_release;
  reg [NUM_SLOTS-1:0] ev_rjob;
  wire [NUM_SLOTS-1:0] ev_dgo;
  reg [NUM_SLOTS-1:0] ev_ddone;
  wire [NUM_SLOTS-1:0] ev_cgo;
  reg [NUM_SLOTS-1:0] ev_cdone;
  reg [NUM_SLOTS-1:0] ev_cpl_sent;
  reg [NUM_SLOTS-1:0] ev_rel;
  reg [NUM_SLOTS-1:0] ev_lms_done;
  reg [KILL_UNITS-1:0] ev_kill_sent[0:NUM_SLOTS-1];
  reg [KILL_UNITS-1:0] ev_kill_xfer[0:NUM_SLOTS-1];

  // sequence age, a before b, over a window of half the number space
  function older;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] diff;
    begin
      diff  = a - b;
      older = diff[SEQ_W-1];
    end
  endfunction

  // sector events
  wire sev_kind = sbf_sev_data[SEV_KIND_LSB];
  wire [SLOT_W-1:0] sev_slot = sbf_sev_data[SEV_SLOT_LSB+:SLOT_W];
  wire [TAG_W-1:0] sev_tag = sbf_sev_data[SEV_TAG_LSB+:TAG_W];
  wire sev_len_ok = sbf_sev_data[SEV_LEN_OK_LSB];
  wire [PSET_W-1:0] sev_pset = sbf_sev_data[SEV_PSET_LSB+:PSET_W];
  wire [LMS_SHADOW_VERSION_W-1:0] sev_version =
      sbf_sev_data[SEV_VERSION_LSB+:LMS_SHADOW_VERSION_W];
  wire lkp_in_stop;
  // Every event waits while the lookup buffer is full, so the stop never depends on
  // the event's own kind bit and no path crosses the unit border. A filled event can
  // wait a few cycles behind a stalled lookup, which mt_reg always drains.
  assign sbf_sev_stop = lkp_in_stop;
  wire sev_take = sbf_sev_valid && !sbf_sev_stop;

  mt_eb #(
      .WIDTH(LKP_W)
  ) u_lkp_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sev_take && sev_kind == SEV_KIND_START),
      .in_stop(lkp_in_stop),
      .in_data({sev_slot, sev_tag}),
      .out_valid(sch_lkp_valid),
      .out_stop(sch_lkp_stop),
      .out_data(sch_lkp_data)
  );

  // commands, recovery jobs, answers and releases take one cycle each, so
  // they never stop
  assign reg_cmd_stop   = 1'b0;
  assign rec_rjob_stop  = 1'b0;
  assign det_ddone_stop = 1'b0;
  assign dec_cdone_stop = 1'b0;
  assign out_rel_stop   = 1'b0;
  assign lms_done_stop  = 1'b0;

  wire [1:0] cmd_kind = reg_cmd_data[CMD_KIND_LSB+:2];
  wire [TAG_W-1:0] cmd_tag = reg_cmd_data[CMD_TAG_LSB+:TAG_W];
  wire [SLOT_W-1:0] cmd_slot = reg_cmd_data[CMD_SLOT_LSB+:SLOT_W];
  wire cmd_in_order = reg_cmd_data[CMD_IN_ORDER_LSB];
  wire cmd_hold = reg_cmd_data[CMD_HOLD_LSB];
  wire [CODE_SEL_W-1:0] cmd_code = reg_cmd_data[CMD_CODE_LSB+:CODE_SEL_W];
  wire cmd_job = reg_cmd_valid && cmd_kind == CMD_JOB;
  wire [SLOT_W-1:0] rjob_slot = rec_rjob_data[RJ_SLOT_LSB+:SLOT_W];
  wire [SLOT_W-1:0] ddone_slot = det_ddone_data[DDONE_SLOT_LSB+:SLOT_W];
  wire [SLOT_W-1:0] cdone_slot = dec_cdone_data[CDONE_SLOT_LSB+:SLOT_W];
  wire [SLOT_W-1:0] rel_slot = out_rel_data[REL_SLOT_LSB+:SLOT_W];
  wire rel_train = out_rel_data[REL_TRAIN_LSB];
  wire rel_aborted = out_rel_data[REL_ABORTED_LSB];
  wire [SLOT_W-1:0] done_slot = lms_done_data[SLOT_W-1:0];

  reg [SEQ_W-1:0] seq_next_q;

  // grant
  reg grant_out_q;
  reg [SLOT_W-1:0] grant_held_q;
  reg [SLOT_W-1:0] grant_slot;
  reg grant_any;
  wire grant_in_stop;
  always @* begin
    grant_any  = 1'b0;
    grant_slot = {SLOT_W{1'b0}};
    for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (slot_state[i] == SS_FREE) begin
        grant_any  = 1'b1;
        grant_slot = i[SLOT_W-1:0];
      end
    end
  end
  wire grant_push = grant_any && !grant_out_q && !grant_in_stop;

  mt_eb #(
      .WIDTH(GRANT_W)
  ) u_grant_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant_any && !grant_out_q),
      .in_stop(grant_in_stop),
      .in_data(grant_slot),
      .out_valid(sch_grant_valid),
      .out_stop(sch_grant_stop),
      .out_data(sch_grant_data)
  );

  // detector and decoder dispatch
  wire [NUM_SLOTS*SLOT_STATE_W-1:0] slot_state_bus;
  wire [NUM_SLOTS*SEQ_W-1:0] slot_seq_bus;
  wire [NUM_SLOTS*PSET_W-1:0] slot_pset_bus;
  wire [NUM_SLOTS*EWIN_W-1:0] slot_ewin_bus;
  wire [NUM_SLOTS*PASS_W-1:0] slot_pass_bus;
  wire [NUM_SLOTS*ITER_W-1:0] slot_iters_bus;
  wire [NUM_SLOTS*CODE_SEL_W-1:0] slot_code_bus;
  wire dec_final;
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_bus
      assign slot_state_bus[s*SLOT_STATE_W+:SLOT_STATE_W] = slot_state[s];
      assign slot_seq_bus[s*SEQ_W+:SEQ_W] = slot_seq[s];
      assign slot_pset_bus[s*PSET_W+:PSET_W] = slot_pset[s];
      assign slot_ewin_bus[s*EWIN_W+:EWIN_W] = slot_ewin[s];
      assign slot_pass_bus[s*PASS_W+:PASS_W] = slot_pass[s];
      assign slot_iters_bus[s*ITER_W+:ITER_W] = slot_iters[s];
      assign slot_code_bus[s*CODE_SEL_W+:CODE_SEL_W] = slot_code[s];
    end
  endgenerate

  mt_sched_go #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_go (
      .clk(clk),
      .rst_n(rst_n),
      .slot_state_bus(slot_state_bus),
      .slot_killed(slot_killed),
      .slot_seq_bus(slot_seq_bus),
      .slot_pset_bus(slot_pset_bus),
      .slot_ewin_bus(slot_ewin_bus),
      .slot_pass_bus(slot_pass_bus),
      .slot_iters_bus(slot_iters_bus),
      .slot_code_bus(slot_code_bus),
      .det_ddone_valid(det_ddone_valid),
      .dec_cdone_valid(dec_cdone_valid),
      .sch_dgo_valid(sch_dgo_valid),
      .sch_dgo_stop(sch_dgo_stop),
      .sch_dgo_data(sch_dgo_data),
      .sch_cgo_valid(sch_cgo_valid),
      .sch_cgo_stop(sch_cgo_stop),
      .sch_cgo_data(sch_cgo_data),
      .ev_dgo(ev_dgo),
      .ev_cgo(ev_cgo),
      .cgo_final(dec_final)
  );


  // completion
  reg cpl_any;
  reg [SLOT_W-1:0] cpl_slot;
  always @* begin
    cpl_any  = 1'b0;
    cpl_slot = {SLOT_W{1'b0}};
    for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (slot_cpl_pend[i]) begin
        cpl_any  = 1'b1;
        cpl_slot = i[SLOT_W-1:0];
      end
    end
  end

  wire cpl_in_stop;
  wire cpl_push = cpl_any && !cpl_in_stop;
  wire [SLOT_INDEX_W-1:0] cpl_index = cpl_slot[SLOT_INDEX_W-1:0];
  wire [STATUS_W-1:0] cpl_status = cpl_index < NUM_SLOTS ? slot_status[cpl_index] :
      {STATUS_W{1'b0}};
  wire cpl_has_data = cpl_status == ST_GOOD || cpl_status == ST_FAILED ||
      cpl_status == ST_MISCORRECTED;

  reg [CPL_W-1:0] cpl_data;
  always @* begin
    cpl_data = {CPL_W{1'b0}};
    cpl_data[CPL_SLOT_LSB+:SLOT_W] = cpl_slot;
    cpl_data[CPL_STATUS_LSB+:STATUS_W] = cpl_status;
    cpl_data[CPL_DATA_LSB] = cpl_has_data;
    if (cpl_index < NUM_SLOTS) begin
      cpl_data[CPL_TAG_LSB+:TAG_W] = slot_tag[cpl_index];
      cpl_data[CPL_SEQ_LSB+:SEQ_W] = slot_seq[cpl_index];
      cpl_data[CPL_PASSES_LSB+:PASS_W] = slot_pass[cpl_index];
      cpl_data[CPL_ITERS_LSB+:ITER_W] = slot_iters[cpl_index];
      cpl_data[CPL_IN_ORDER_LSB] = slot_in_order[cpl_index];
      cpl_data[CPL_HELD_LSB] = slot_hold[cpl_index];
      cpl_data[CPL_VERSION_LSB+:LMS_SHADOW_VERSION_W] = slot_version[cpl_index];
      cpl_data[CPL_NORMAL_LSB] = !slot_recovery[cpl_index];
      cpl_data[CPL_MODE_LSB+:MODE_W] = slot_pset[cpl_index][PS_MODE_LSB+:MODE_W];
      cpl_data[CPL_CODE_LSB+:CODE_SEL_W] = slot_code[cpl_index];
      if (cpl_status == ST_FAILED) begin
        cpl_data[CPL_UNSAT_LSB+:UNSAT_W] = slot_unsat[cpl_index];
      end

      // A recovery job is ordered at the output by the time it completes, so
      // it takes the number that the next bound sector will get.
      if (slot_recovery[cpl_index]) begin
        cpl_data[CPL_SEQ_LSB+:SEQ_W] = seq_next_q;
      end
    end
  end

  // A completion is offered only while its buffer has room, because a lower
  // slot can finish, and an offered one turn ABORTED, under a stop.
  mt_eb #(
      .WIDTH(CPL_W)
  ) u_cpl_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_push),
      .in_stop(cpl_in_stop),
      .in_data(cpl_data),
      .out_valid(sch_cpl_valid),
      .out_stop(sch_cpl_stop),
      .out_data(sch_cpl_data)
  );

  // kills, one buffer per unit
  reg [KILL_UNITS-1:0] kill_any;
  reg [SLOT_W-1:0] kill_slot[0:KILL_UNITS-1];
  wire [KILL_UNITS-1:0] kill_in_stop;
  wire [KILL_UNITS-1:0] kill_out_valid;
  wire [KILL_UNITS-1:0] kill_out_stop;
  wire [KILL_W-1:0] kill_out_data[0:KILL_UNITS-1];
  integer u;

  always @* begin
    for (u = 0; u < KILL_UNITS; u = u + 1) begin
      kill_any[u]  = 1'b0;
      kill_slot[u] = {SLOT_W{1'b0}};
      for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
        if (slot_kill_pend[i][u]) begin
          kill_any[u]  = 1'b1;
          kill_slot[u] = i[SLOT_W-1:0];
        end
      end
    end
  end

  // A kill is offered only while its buffer has room, because a lower slot
  // can become pending under a stop and change the choice.
  genvar k;
  generate
    for (k = 0; k < KILL_UNITS; k = k + 1) begin : g_kill
      mt_eb #(
          .WIDTH(KILL_W)
      ) u_kill_eb (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(kill_any[k] && !kill_in_stop[k]),
          .in_stop(kill_in_stop[k]),
          .in_data(kill_slot[k]),
          .out_valid(kill_out_valid[k]),
          .out_stop(kill_out_stop[k]),
          .out_data(kill_out_data[k])
      );
    end
  endgenerate

  assign sch_kill_sbf_valid = kill_out_valid[KILL_SBF];
  assign sch_kill_sbf_data = kill_out_data[KILL_SBF];
  assign sch_kill_det_valid = kill_out_valid[KILL_DET];
  assign sch_kill_det_data = kill_out_data[KILL_DET];
  assign sch_kill_dec_valid = kill_out_valid[KILL_DEC];
  assign sch_kill_dec_data = kill_out_data[KILL_DEC];
  assign sch_kill_out_valid = kill_out_valid[KILL_OUT];
  assign sch_kill_out_data = kill_out_data[KILL_OUT];
  assign kill_out_stop[KILL_SBF] = sch_kill_sbf_stop;
  assign kill_out_stop[KILL_DET] = sch_kill_det_stop;
  assign kill_out_stop[KILL_DEC] = sch_kill_dec_stop;
  assign kill_out_stop[KILL_OUT] = sch_kill_out_stop;

  // event decode
  always @* begin
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      ev_grant[i] = grant_push && grant_slot == i[SLOT_W-1:0];
      ev_start[i] = sev_take && sev_kind == SEV_KIND_START && sev_slot == i[SLOT_W-1:0];
      ev_filled[i] = sev_take && sev_kind == SEV_KIND_FILLED && sev_slot == i[SLOT_W-1:0];
      ev_job[i] = cmd_job && cmd_slot == i[SLOT_W-1:0];
      ev_unknown[i] = reg_cmd_valid && cmd_kind == CMD_UNKNOWN && cmd_slot == i[SLOT_W-1:0];
      ev_release[i] = reg_cmd_valid && cmd_kind == CMD_RELEASE && cmd_slot == i[SLOT_W-1:0];
      ev_rjob[i] = rec_rjob_valid && rjob_slot == i[SLOT_W-1:0];
      ev_abort[i] = reg_cmd_valid && cmd_kind == CMD_ABORT && slot_bound[i] &&
          slot_tag[i] == cmd_tag && !slot_killed[i] && slot_state[i] != SS_FREE &&
          slot_state[i] != SS_HELD && slot_state[i] != SS_TRAIN;
      ev_ddone[i] = det_ddone_valid && ddone_slot == i[SLOT_W-1:0];
      ev_cdone[i] = dec_cdone_valid && cdone_slot == i[SLOT_W-1:0];
      ev_cpl_sent[i] = cpl_push && cpl_slot == i[SLOT_W-1:0];
      ev_rel[i] = out_rel_valid && rel_slot == i[SLOT_W-1:0];
      ev_lms_done[i] = lms_done_valid && done_slot == i[SLOT_W-1:0];
      for (u = 0; u < KILL_UNITS; u = u + 1) begin
        ev_kill_sent[i][u] = kill_any[u] && !kill_in_stop[u] && kill_slot[u] == i[SLOT_W-1:0];
        ev_kill_xfer[i][u] = kill_out_valid[u] && !kill_out_stop[u] && kill_out_data[u] == i[SLOT_W-1:0];
      end
    end
  end

  // slot table
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_slot
      mt_sched_slot u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .ev_grant(ev_grant[s]),
          .ev_start(ev_start[s]),
          .start_tag(sev_tag),
          .start_pset(sev_pset),
          .start_version(sev_version),
          .ev_filled(ev_filled[s]),
          .filled_len_ok(sev_len_ok),
          .ev_job(ev_job[s]),
          .job_seq(seq_next_q),
          .job_in_order(cmd_in_order),
          .job_hold(cmd_hold),
          .job_code(cmd_code),
          .ev_unknown(ev_unknown[s]),
          .ev_abort(ev_abort[s]),
          .ev_release(ev_release[s]),
          .ev_rjob(ev_rjob[s]),
          .rjob_tag(rec_rjob_data[RJ_TAG_LSB+:TAG_W]),
          .rjob_ewin(rec_rjob_data[RJ_EWIN_LSB+:EWIN_W]),
          .rjob_pset(rec_rjob_data[RJ_PSET_LSB+:PSET_W]),
          .ev_dgo(ev_dgo[s]),
          .ev_ddone(ev_ddone[s]),
          .ev_cgo(ev_cgo[s]),
          .cgo_final(dec_final),
          .ev_cdone(ev_cdone[s]),
          .cdone_converged(dec_cdone_data[CDONE_CONVERGED_LSB]),
          .cdone_iters(dec_cdone_data[CDONE_ITERS_LSB+:ITER_W]),
          .cdone_unsat(dec_cdone_data[CDONE_UNSAT_LSB+:UNSAT_W]),
          .cdone_crc_ok(dec_cdone_data[CDONE_CRC_OK_LSB]),
          .ev_cpl_sent(ev_cpl_sent[s]),
          .ev_rel(ev_rel[s]),
          .rel_train(rel_train),
          .rel_aborted(rel_aborted),
          .ev_lms_done(ev_lms_done[s]),
          .ev_kill_sent(ev_kill_sent[s]),
          .ev_kill_xfer(ev_kill_xfer[s]),
          .state(slot_state[s]),
          .tag(slot_tag[s]),
          .seq(slot_seq[s]),
          .pset(slot_pset[s]),
          .ewin(slot_ewin[s]),
          .version(slot_version[s]),
          .code(slot_code[s]),
          .recovery(slot_recovery[s]),
          .bound(slot_bound[s]),
          .killed(slot_killed[s]),
          .in_order(slot_in_order[s]),
          .hold(slot_hold[s]),
          .pass(slot_pass[s]),
          .iters(slot_iters[s]),
          .status(slot_status[s]),
          .unsat(slot_unsat[s]),
          .cpl_pend(slot_cpl_pend[s]),
          .kill_pend(slot_kill_pend[s]),
          .kill_flight(slot_kill_flight[s])
      );
    end
  endgenerate

  // training gos in release order
  // A release that trains is queued with its fields at once, so the gos keep
  // the packet order. The head waits until its slot has entered training,
  // because a kill to mt_out can still be in flight at the release.
  localparam TRAIN_FIELDS_W = READERS + LMS_MU_W + LMS_EPOCH_W;
  localparam TRAIN_ENTRY_W = SLOT_W + TRAIN_FIELDS_W;
  localparam TRAIN_COUNT_W = $clog2(NUM_SLOTS + 1);

  reg [NUM_SLOTS*TRAIN_ENTRY_W-1:0] train_queue_q;
  reg [TRAIN_COUNT_W-1:0] train_count_q;

  wire train_push = out_rel_valid && rel_train;
  wire [TRAIN_ENTRY_W-1:0] train_entry = {
    out_rel_data[REL_EPOCH_LSB+:LMS_EPOCH_W],
    out_rel_data[REL_MU_LSB+:LMS_MU_W],
    out_rel_data[REL_READERS_LSB+:READERS],
    rel_slot
  };
  wire [TRAIN_ENTRY_W-1:0] train_head = train_queue_q[TRAIN_ENTRY_W-1:0];
  wire [SLOT_W-1:0] go_slot = train_head[SLOT_W-1:0];

  // head slot's state, targets and code
  reg go_training;
  reg [TARGET_W-1:0] go_taps0;
  reg [TARGET_W-1:0] go_taps1;
  reg [CODE_SEL_W-1:0] go_code;
  always @* begin
    go_training = 1'b0;
    go_taps0 = {TARGET_W{1'b0}};
    go_taps1 = {TARGET_W{1'b0}};
    go_code = CODE_SEL_A;
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      if (go_slot == i[SLOT_W-1:0]) begin
        go_training = slot_state[i] == SS_TRAIN;
        go_taps0 = slot_pset[i][PS_TAPS_LSB+:TARGET_W];
        go_taps1 = slot_pset[i][PS_TAPS1_LSB+:TARGET_W];
        go_code = slot_code[i];
      end
    end
  end

  wire go_ready = train_count_q != {TRAIN_COUNT_W{1'b0}} && go_training;
  wire go_in_stop;
  wire go_pop = go_ready && !go_in_stop;
  wire [TRAIN_COUNT_W-1:0] train_tail = go_pop ? train_count_q - 1'b1 : train_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_queue_q <= {(NUM_SLOTS * TRAIN_ENTRY_W) {1'b0}};
      train_count_q <= {TRAIN_COUNT_W{1'b0}};
    end else begin
      if (go_pop) begin
        train_queue_q <= train_queue_q >> TRAIN_ENTRY_W;
      end
      if (train_push) begin
        for (i = 0; i < NUM_SLOTS; i = i + 1) begin
          if (train_tail == i[TRAIN_COUNT_W-1:0]) begin
            train_queue_q[i*TRAIN_ENTRY_W+:TRAIN_ENTRY_W] <= train_entry;
          end
        end
      end
      train_count_q <= train_tail + {{(TRAIN_COUNT_W - 1) {1'b0}}, train_push};
    end
  end

  reg [LGO_W-1:0] go_data;
  always @* begin
    go_data = {LGO_W{1'b0}};
    go_data[LGO_SLOT_LSB+:SLOT_W] = go_slot;
    go_data[LGO_READERS_LSB+:READERS] = train_head[SLOT_W+:READERS];
    go_data[LGO_MU_LSB+:LMS_MU_W] = train_head[SLOT_W+READERS+:LMS_MU_W];
    go_data[LGO_EPOCH_LSB+:LMS_EPOCH_W] = train_head[SLOT_W+READERS+LMS_MU_W+:LMS_EPOCH_W];
    go_data[LGO_TAPS0_LSB+:TARGET_W] = go_taps0;
    go_data[LGO_TAPS1_LSB+:TARGET_W] = go_taps1;
    go_data[LGO_CODE_LSB+:CODE_SEL_W] = go_code;
  end

  mt_eb #(
      .WIDTH(LGO_W)
  ) u_lms_go_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(go_ready),
      .in_stop(go_in_stop),
      .in_data(go_data),
      .out_valid(sch_lms_go_valid),
      .out_stop(sch_lms_go_stop),
      .out_data(sch_lms_go_data)
  );

  // oldest bound sector whose packet has not left, recovery jobs aside
  reg [NUM_SLOTS-1:0] live;
  reg [NUM_SLOTS-1:0] live_oldest;
  reg live_any;
  reg [SEQ_W-1:0] live_seq;
  always @* begin
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      live[i] = slot_bound[i] && !slot_recovery[i] && slot_state[i] != SS_FREE &&
          slot_state[i] != SS_HELD && slot_state[i] != SS_TRAIN;
    end
    live_any = |live;
    live_seq = {SEQ_W{1'b0}};
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      live_oldest[i] = live[i];
      for (j = 0; j < NUM_SLOTS; j = j + 1) begin
        if (j != i && live[j] && older(slot_seq[j], slot_seq[i])) begin
          live_oldest[i] = 1'b0;
        end
      end
      if (live_oldest[i]) begin
        live_seq = slot_seq[i];
      end
    end
  end

  // sequence numbers, grant bookkeeping and status buses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q <= {SEQ_W{1'b0}};
      grant_out_q <= 1'b0;
      grant_held_q <= {SLOT_W{1'b0}};
      sch_busy_map <= {NUM_SLOTS_MAX{1'b0}};
      sch_held_map <= {NUM_SLOTS_MAX{1'b0}};
      sch_live_valid <= 1'b0;
      sch_live_seq <= {SEQ_W{1'b0}};
    end else begin
      if (cmd_job) begin
        seq_next_q <= seq_next_q + 1'b1;
      end
      if (grant_push) begin
        grant_out_q  <= 1'b1;
        grant_held_q <= grant_slot;
      end else if (|ev_start) begin
        grant_out_q <= 1'b0;
      end

      // a granted slot holds no sector until its start
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        sch_busy_map[i] <= slot_state[i] != SS_FREE && !(grant_out_q && grant_held_q == i[SLOT_W-1:0]);
        sch_held_map[i] <= slot_state[i] == SS_HELD;
      end
      sch_live_valid <= live_any;
      sch_live_seq   <= live_seq;
    end
  end

endmodule

`default_nettype wire
