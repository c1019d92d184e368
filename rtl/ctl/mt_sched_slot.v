`default_nettype none

module mt_sched_slot (
    clk,
    rst_n,
    ev_grant,
    ev_start,
    start_tag,
    start_pset,
    start_version,
    ev_filled,
    filled_len_ok,
    ev_job,
    job_seq,
    job_in_order,
    job_hold,
    job_code,
    ev_unknown,
    ev_abort,
    ev_release,
    ev_rjob,
    rjob_tag,
    rjob_ewin,
    rjob_pset,
    ev_dgo,
    ev_ddone,
    ev_cgo,
    cgo_final,
    ev_cdone,
    cdone_converged,
    cdone_iters,
    cdone_unsat,
    cdone_crc_ok,
    ev_cpl_sent,
    ev_rel,
    rel_train,
    rel_aborted,
    ev_lms_done,
    ev_kill_sent,
    ev_kill_xfer,
    state,
    tag,
    seq,
    pset,
    ewin,
    version,
    code,
    recovery,
    bound,
    killed,
    in_order,
    hold,
    pass,
    iters,
    status,
    unsat,
    cpl_pend,
    kill_pend,
    kill_flight
);

  `include "mt_params.vh"
  `include "mt_sched_states.vh"

  input wire clk;
  input wire rst_n;

  input wire ev_grant;
  input wire ev_start;
  input wire [TAG_W-1:0] start_tag;
  input wire [PSET_W-1:0] start_pset;
  input wire [LMS_SHADOW_VERSION_W-1:0] start_version;
  input wire ev_filled;
  input wire filled_len_ok;
  input wire ev_job;
  input wire [SEQ_W-1:0] job_seq;
  input wire job_in_order;
  input wire job_hold;
  input wire [CODE_SEL_W-1:0] job_code;
  input wire ev_unknown;
  input wire ev_abort;
  input wire ev_release;
  input wire ev_rjob;
  input wire [TAG_W-1:0] rjob_tag;
  input wire [EWIN_W-1:0] rjob_ewin;
  input wire [PSET_W-1:0] rjob_pset;
  input wire ev_dgo;
  input wire ev_ddone;
  input wire ev_cgo;
  input wire cgo_final;
  input wire ev_cdone;
  input wire cdone_converged;
  input wire [ITER_W-1:0] cdone_iters;
  input wire [UNSAT_W-1:0] cdone_unsat;
  input wire cdone_crc_ok;
  input wire ev_cpl_sent;
  input wire ev_rel;
  input wire rel_train;
  input wire rel_aborted;
  input wire ev_lms_done;
  input wire [KILL_UNITS-1:0] ev_kill_sent;
  input wire [KILL_UNITS-1:0] ev_kill_xfer;

  output wire [SLOT_STATE_W-1:0] state;
  output wire [TAG_W-1:0] tag;
  output wire [SEQ_W-1:0] seq;
  output wire [PSET_W-1:0] pset;
  output wire [EWIN_W-1:0] ewin;
  output wire [LMS_SHADOW_VERSION_W-1:0] version;
  output wire [CODE_SEL_W-1:0] code;
  output wire recovery;
  output wire bound;
  output wire killed;
  output wire in_order;
  output wire hold;
  output wire [PASS_W-1:0] pass;
  output wire [ITER_W-1:0] iters;
  output wire [STATUS_W-1:0] status;
  output wire [UNSAT_W-1:0] unsat;
  output wire cpl_pend;
  output wire [KILL_UNITS-1:0] kill_pend;
  output wire [KILL_UNITS-1:0] kill_flight;

  reg [SLOT_STATE_W-1:0] state_q;
  reg [TAG_W-1:0] tag_q;
  reg [SEQ_W-1:0] seq_q;
  reg [PSET_W-1:0] pset_q;
  reg [EWIN_W-1:0] ewin_q;
  reg [LMS_SHADOW_VERSION_W-1:0] version_q;
  reg [CODE_SEL_W-1:0] code_q;
  reg recovery_q;
  reg answered_q;
  reg bound_q;
  reg discard_q;
  reg filled_q;
  reg len_ok_q;
  reg killed_q;
  reg kill_acted_q;
  reg in_order_q;
  reg hold_q;
  reg final_q;
  reg released_q;
  reg train_q;
  reg [PASS_W-1:0] pass_q;
  reg [ITER_W-1:0] iters_q;
  reg [STATUS_W-1:0] status_q;
  reg [UNSAT_W-1:0] unsat_q;
  reg cpl_pend_q;
  reg [KILL_UNITS-1:0] kill_pend_q;
  reg [KILL_UNITS-1:0] kill_flight_q;

  reg [SLOT_STATE_W-1:0] state_n;
  reg answered_n;
  reg bound_n;
  reg discard_n;
  reg filled_n;
  reg len_ok_n;
  reg killed_n;
  reg kill_acted_n;
  reg in_order_n;
  reg hold_n;
  reg [CODE_SEL_W-1:0] code_n;
  reg recovery_n;
  reg final_n;
  reg released_n;
  reg train_n;
  reg [PASS_W-1:0] pass_n;
  reg [ITER_W-1:0] iters_n;
  reg [STATUS_W-1:0] status_n;
  reg [UNSAT_W-1:0] unsat_n;
  reg cpl_pend_n;
  reg [KILL_UNITS-1:0] kill_pend_n;
  reg [KILL_UNITS-1:0] kill_flight_n;
  reg quiet_n;

  assign state = state_q;
  assign tag = tag_q;
  assign seq = seq_q;
  assign pset = pset_q;
  assign ewin = ewin_q;
  assign version = version_q;
  assign code = code_q;
  assign recovery = recovery_q;

  // a held slot restarts at pass 1 under the tag of its recovery job
  wire recover = ev_rjob && state_q == SS_HELD && !ev_release;
  assign bound = bound_q;
  assign killed = killed_q;
  assign in_order = in_order_q;
  assign hold = hold_q;
  assign pass = pass_q;
  assign iters = iters_q;
  assign status = status_q;
  assign unsat = unsat_q;
  assign cpl_pend = cpl_pend_q;
  assign kill_pend = kill_pend_q;
  assign kill_flight = kill_flight_q;

  // The events apply first and the kill action looks at the resulting state,
  // so an abort that meets a done in one cycle still leaves a single answer.
  always @* begin
    state_n = state_q;
    answered_n = answered_q;
    bound_n = bound_q;
    discard_n = discard_q;
    filled_n = filled_q;
    len_ok_n = len_ok_q;
    killed_n = killed_q || ev_abort;
    kill_acted_n = kill_acted_q;
    in_order_n = in_order_q;
    hold_n = hold_q;
    code_n = code_q;
    recovery_n = recovery_q;
    final_n = final_q;
    released_n = released_q;
    train_n = train_q;
    pass_n = pass_q;
    iters_n = iters_q;
    status_n = status_q;
    unsat_n = unsat_q;
    cpl_pend_n = cpl_pend_q;
    kill_pend_n = kill_pend_q & ~ev_kill_sent;
    kill_flight_n = (kill_flight_q | ev_kill_sent) & ~ev_kill_xfer;

    // answers cancel a kill that has not left yet
    if (ev_filled) begin
      kill_pend_n[KILL_SBF] = 1'b0;
    end
    if (ev_ddone) begin
      kill_pend_n[KILL_DET] = 1'b0;
    end
    if (ev_cdone) begin
      kill_pend_n[KILL_DEC] = 1'b0;
    end
    if (ev_rel) begin
      kill_pend_n[KILL_OUT] = 1'b0;
    end

    case (state_q)
      SS_FREE: begin
        killed_n = 1'b0;
        if (ev_grant) begin
          state_n = SS_FILLING;
          answered_n = 1'b0;
          bound_n = 1'b0;
          discard_n = 1'b0;
          filled_n = 1'b0;
          len_ok_n = 1'b0;
          kill_acted_n = 1'b0;
          in_order_n = 1'b0;
          hold_n = 1'b0;
          code_n = CODE_SEL_A;
          recovery_n = 1'b0;
          final_n = 1'b0;
          released_n = 1'b0;
          train_n = 1'b0;
          pass_n = {PASS_W{1'b0}};
          iters_n = {ITER_W{1'b0}};
          status_n = ST_GOOD;
          unsat_n = {UNSAT_W{1'b0}};
          cpl_pend_n = 1'b0;
        end
      end

      SS_FILLING: begin
        if (ev_job) begin
          answered_n = 1'b1;
          bound_n = 1'b1;
          in_order_n = job_in_order;
          hold_n = job_hold;
          code_n = job_code;
        end
        if (ev_unknown) begin
          answered_n = 1'b1;
          discard_n  = 1'b1;
          if (!filled_q && !ev_filled) begin
            kill_pend_n[KILL_SBF] = 1'b1;
          end
        end
        if (ev_filled) begin
          filled_n = 1'b1;
          len_ok_n = filled_len_ok;
        end
      end

      SS_WAIT_DET: begin
        if (ev_dgo) begin
          state_n = SS_IN_DET;
          pass_n  = pass_q + 1'b1;
        end
      end

      SS_IN_DET: begin
        if (ev_ddone) begin
          state_n = SS_WAIT_DEC;
        end
      end

      SS_WAIT_DEC: begin
        if (ev_cgo) begin
          state_n = SS_IN_DEC;
          final_n = cgo_final;
        end
      end

      SS_IN_DEC: begin
        if (ev_cdone) begin
          iters_n = iters_q + cdone_iters;
          if (killed_n) begin
            state_n = SS_WAIT_DET;
          end else if (cdone_converged) begin
            state_n = SS_DONE;
            cpl_pend_n = 1'b1;
            status_n = cdone_crc_ok ? ST_GOOD : ST_MISCORRECTED;
          end else if (final_q) begin
            state_n = SS_DONE;
            cpl_pend_n = 1'b1;
            status_n = ST_FAILED;
            unsat_n = cdone_unsat;
          end else begin
            state_n = SS_WAIT_DET;
          end
        end
      end

      SS_DONE: begin
        if (ev_cpl_sent) begin
          cpl_pend_n = 1'b0;
        end
        // The output may cut the packet before the abort command arrives, and
        // a cut sector is not held.
        if (ev_rel) begin
          released_n = 1'b1;
          train_n = rel_train;
          if (rel_aborted) begin
            hold_n = 1'b0;
          end
        end
        if (ev_release) begin
          hold_n = 1'b0;
        end
      end

      SS_HELD: begin
        if (ev_release) begin
          state_n = SS_FREE;
        end
        if (recover) begin
          state_n = SS_WAIT_DET;
          answered_n = 1'b1;
          bound_n = 1'b1;
          discard_n = 1'b0;
          filled_n = 1'b1;
          len_ok_n = 1'b1;
          killed_n = 1'b0;
          kill_acted_n = 1'b0;
          in_order_n = 1'b0;
          hold_n = 1'b1;
          // the code stays that of the held job
          recovery_n = 1'b1;
          final_n = 1'b0;
          released_n = 1'b0;
          train_n = 1'b0;
          pass_n = {PASS_W{1'b0}};
          iters_n = {ITER_W{1'b0}};
          status_n = ST_GOOD;
          unsat_n = {UNSAT_W{1'b0}};
          cpl_pend_n = 1'b0;
        end
      end

      // The packet has left and the slot has no tag, so an abort no longer
      // reaches it and only the done of mt_lms frees it.
      SS_TRAIN: begin
        killed_n = 1'b0;
        if (ev_lms_done) begin
          state_n = SS_FREE;
        end
      end

      default: begin
        state_n = SS_FREE;
      end
    endcase

    // a sector that has finished filling moves on
    if (state_n == SS_FILLING && filled_n && answered_n && !discard_n) begin
      if (killed_n) begin
        state_n = SS_WAIT_DET;
      end else if (len_ok_n) begin
        state_n = SS_WAIT_DET;
      end else begin
        state_n = SS_DONE;
        cpl_pend_n = 1'b1;
        status_n = ST_FORMAT_ERROR;
      end
    end

    // a killed slot that sched itself holds completes at once
    if (killed_n && (state_n == SS_WAIT_DET || state_n == SS_WAIT_DEC)) begin
      state_n = SS_DONE;
      cpl_pend_n = 1'b1;
      status_n = ST_ABORTED;
      unsat_n = {UNSAT_W{1'b0}};
      kill_acted_n = 1'b1;
    end

    // kill the unit that holds the slot, once
    if (killed_n && !kill_acted_n) begin
      case (state_n)
        SS_FILLING: begin
          if (bound_n && !filled_n) begin
            kill_pend_n[KILL_SBF] = 1'b1;
            kill_acted_n = 1'b1;
          end
        end
        SS_IN_DET: begin
          kill_pend_n[KILL_DET] = 1'b1;
          kill_acted_n = 1'b1;
        end
        SS_IN_DEC: begin
          kill_pend_n[KILL_DEC] = 1'b1;
          kill_acted_n = 1'b1;
        end
        SS_DONE: begin
          if (cpl_pend_n) begin
            status_n = ST_ABORTED;
            unsat_n  = {UNSAT_W{1'b0}};
          end else if (!released_n) begin
            kill_pend_n[KILL_OUT] = 1'b1;
          end
          kill_acted_n = 1'b1;
        end
        default: begin
          kill_acted_n = 1'b1;
        end
      endcase
    end

    // only a failed or miscorrected sector is held
    if (state_n == SS_DONE && status_n != ST_FAILED && status_n != ST_MISCORRECTED) begin
      hold_n = 1'b0;
    end

    // the slot is free only once no kill for it can still arrive
    quiet_n = kill_pend_n == {KILL_UNITS{1'b0}} && kill_flight_n == {KILL_UNITS{1'b0}};
    if (state_n == SS_FILLING && filled_n && discard_n && quiet_n) begin
      state_n = SS_FREE;
    end
    if (state_n == SS_DONE && released_n && quiet_n) begin
      if (train_n) begin
        state_n  = SS_TRAIN;
        bound_n  = 1'b0;
        killed_n = 1'b0;
      end else begin
        state_n = hold_n ? SS_HELD : SS_FREE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SS_FREE;
      answered_q <= 1'b0;
      bound_q <= 1'b0;
      discard_q <= 1'b0;
      filled_q <= 1'b0;
      len_ok_q <= 1'b0;
      killed_q <= 1'b0;
      kill_acted_q <= 1'b0;
      in_order_q <= 1'b0;
      hold_q <= 1'b0;
      code_q <= CODE_SEL_A;
      recovery_q <= 1'b0;
      final_q <= 1'b0;
      released_q <= 1'b0;
      train_q <= 1'b0;
      pass_q <= {PASS_W{1'b0}};
      iters_q <= {ITER_W{1'b0}};
      status_q <= ST_GOOD;
      unsat_q <= {UNSAT_W{1'b0}};
      cpl_pend_q <= 1'b0;
      kill_pend_q <= {KILL_UNITS{1'b0}};
      kill_flight_q <= {KILL_UNITS{1'b0}};
      tag_q <= {TAG_W{1'b0}};
      seq_q <= {SEQ_W{1'b0}};
      version_q <= {LMS_SHADOW_VERSION_W{1'b0}};
    end else begin
      state_q <= state_n;
      answered_q <= answered_n;
      bound_q <= bound_n;
      discard_q <= discard_n;
      filled_q <= filled_n;
      len_ok_q <= len_ok_n;
      killed_q <= killed_n;
      kill_acted_q <= kill_acted_n;
      in_order_q <= in_order_n;
      hold_q <= hold_n;
      code_q <= code_n;
      recovery_q <= recovery_n;
      final_q <= final_n;
      released_q <= released_n;
      train_q <= train_n;
      pass_q <= pass_n;
      iters_q <= iters_n;
      status_q <= status_n;
      unsat_q <= unsat_n;
      cpl_pend_q <= cpl_pend_n;
      kill_pend_q <= kill_pend_n;
      kill_flight_q <= kill_flight_n;
      if (ev_start) begin
        tag_q <= start_tag;
      end
      if (recover) begin
        tag_q <= rjob_tag;
      end
      if (ev_job || recover) begin
        seq_q <= job_seq;
      end
      if (ev_start) begin
        version_q <= start_version;
      end
      if (recover) begin
        version_q <= {LMS_SHADOW_VERSION_W{1'b0}};
      end
    end
  end

  // The parameter shadow and the windows are data, taken with the start or
  // the recovery job. Normal sectors carry no windows.
  always @(posedge clk) begin
    if (ev_start) begin
      pset_q <= start_pset;
      ewin_q <= {EWIN_W{1'b0}};
    end
    if (recover) begin
      pset_q <= rjob_pset;
      ewin_q <= rjob_ewin;
    end
  end

endmodule

`default_nettype wire
