`default_nettype none

module mt_det (
    clk,
    rst_n,
    engine_clocks_on,
    sch_dgo_valid,
    sch_dgo_stop,
    sch_dgo_data,
    det_ddone_valid,
    det_ddone_stop,
    det_ddone_data,
    sch_kill_det_valid,
    sch_kill_det_stop,
    sch_kill_det_data,
    det_srd_req_valid,
    det_srd_req_stop,
    det_srd_req_data,
    sbf_srd_rsp_valid,
    sbf_srd_rsp_stop,
    sbf_srd_rsp_data,
    det_lrd_req_valid,
    det_lrd_req_stop,
    det_lrd_req_data,
    sbf_dlrd_rsp_valid,
    sbf_dlrd_rsp_stop,
    sbf_dlrd_rsp_data,
    det_lwr_valid,
    det_lwr_stop,
    det_lwr_data
);

  `include "mt_params.vh"

  localparam BRANCHES = 32;
  localparam STATES = 16;
  localparam IDEAL_W = 10;
  localparam SETS2 = 8;
  localparam READER_IDEAL0_W = BRANCHES * IDEAL_W;
  localparam READER_IDEAL1_W = STATES * IDEAL_W;
  localparam READER_IDEAL2_W = SETS2 * IDEAL_W;
  localparam READER_COEF_W = NP_SETS * COEF_W;
  localparam SUB_BITS = 64;
  localparam SLOT_LLR_W = SUB_BITS * LLR_W;
  localparam SLOT_INDEX_W = 2;
  localparam POSITION_W = 6;
  localparam PERIOD_W = 6;
  localparam ACCESS_W = 8;
  localparam SUBWINDOW_W = 6;
  localparam DRAIN_W = 5;
  localparam [PERIOD_W-1:0] LAST_PERIOD = 6'd37;
  localparam [PERIOD_W-1:0] LAST_FORWARD = 6'd36;
  localparam [PERIOD_W-1:0] LAST_WARMUP = 6'd35;
  localparam [PERIOD_W-1:0] FIRST_BACKWARD = 6'd2;
  localparam [POSITION_W-1:0] LAST_POSITION = 6'd63;
  localparam [SUBWINDOW_W-1:0] SUBWINDOWS = 6'd36;
  localparam [ACCESS_W-1:0] START_ACCESSES = 8'd12;
  localparam [ACCESS_W-1:0] ALL_ACCESSES = 8'd156;
  localparam [PASS_W-1:0] FIRST_PASS = 3'd1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_FINISH = 3'd2;
  localparam [2:0] ST_ABORT = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire engine_clocks_on;
  input wire sch_dgo_valid;
  output wire sch_dgo_stop;
  // The erasure windows on the go are applied to the sample words by the
  // recovery unit, so the detector leaves them unread.
  // verilator lint_off UNUSEDSIGNAL
  input wire [DGO_W-1:0] sch_dgo_data;
  // verilator lint_on UNUSEDSIGNAL
  output wire det_ddone_valid;
  input wire det_ddone_stop;
  output wire [DDONE_W-1:0] det_ddone_data;
  input wire sch_kill_det_valid;
  output wire sch_kill_det_stop;
  input wire [KILL_W-1:0] sch_kill_det_data;
  output wire det_srd_req_valid;
  input wire det_srd_req_stop;
  output wire [BA_REQ_W-1:0] det_srd_req_data;
  input wire sbf_srd_rsp_valid;
  output wire sbf_srd_rsp_stop;
  input wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  output wire det_lrd_req_valid;
  input wire det_lrd_req_stop;
  output wire [BA_REQ_W-1:0] det_lrd_req_data;
  input wire sbf_dlrd_rsp_valid;
  output wire sbf_dlrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_dlrd_rsp_data;
  output wire det_lwr_valid;
  input wire det_lwr_stop;
  output wire [BA_LLR_WR_W-1:0] det_lwr_data;

  reg [2:0] state_q;
  reg [SLOT_W-1:0] slot_q;
  reg killed_q;
  reg zero_apriori_q;
  reg [DET_PARAM_W-1:0] param_q;
  reg [PERIOD_W-1:0] period_q;
  reg [POSITION_W-1:0] cycle_q;
  reg [PERIOD_W-1:0] started_q;
  reg [DRAIN_W-1:0] drain_q;

  reg [READERS*READER_IDEAL0_W-1:0] ideal0_q;
  reg [READERS*READER_IDEAL1_W-1:0] ideal1_q;
  reg [READERS*READER_IDEAL2_W-1:0] ideal2_q;

  wire go_accept;
  wire kill_go;
  wire kill_held;
  wire holding;
  wire running;
  wire issue;
  wire first;
  wire [ACCESS_W-1:0] needed;
  wire period_ready;
  wire pass_issued;
  wire writes_landed;

  wire [READERS*TARGET_W-1:0] targets;
  wire [READERS*NP_W-1:0] predictors;
  wire [READERS*READER_COEF_W-1:0] coef_1;
  wire [READERS*READER_COEF_W-1:0] coef_2;
  wire [READERS*SHIFT_W-1:0] dshift;
  wire [MODE_W-1:0] mode;
  wire [SHIFT_W-1:0] ashift;
  wire [OSHIFT_W-1:0] oshift;

  wire srd_valid;
  wire srd_stop;
  wire [BA_REQ_W-1:0] srd_data;
  wire lrd_valid;
  wire lrd_stop;
  wire [BA_REQ_W-1:0] lrd_data;
  wire lwr_valid;
  wire lwr_stop;
  wire [BA_LLR_WR_W-1:0] lwr_data;
  wire done_valid;
  wire done_stop;
  wire [DDONE_W-1:0] done_data;

  wire [NUM_ENGINES-1:0] fill_sample_valid;
  wire fill_sample_history;
  wire [SLOT_INDEX_W-1:0] fill_sample_slot;
  wire fill_sample_half;
  wire [NUM_ENGINES*SMP_WORD_W-1:0] fill_sample_words;
  wire [NUM_ENGINES-1:0] fill_llr_valid;
  wire [SLOT_INDEX_W-1:0] fill_llr_slot;
  wire fill_llr_half;
  wire [NUM_ENGINES*LLR_WORD_W-1:0] fill_llr_words;
  wire [ACCESS_W-1:0] fetched;
  wire fetch_idle;

  wire detector_idle;
  wire idle_next;
  // the enables and empty flags are probed by the testbenches only
  // verilator lint_off UNUSEDSIGNAL
  wire [NUM_ENGINES-1:0] engine_clock_en;
  wire [NUM_ENGINES-1:0] engine_empty;
  // verilator lint_on UNUSEDSIGNAL
  wire [NUM_ENGINES-1:0] engine_empty_next;

  wire [NUM_ENGINES*SLOT_LLR_W-1:0] llr_words;
  wire [NUM_ENGINES-1:0] subwindow_done;
  wire writer_busy;
  wire [SUBWINDOW_W-1:0] written;

  wire forward_valid;
  wire warmup_valid;
  wire backward_valid;
  wire forward_init_all;
  wire forward_init_first;
  wire backward_edge;
  wire edge_capture;
  wire history_copy;
  wire [SLOT_INDEX_W-1:0] forward_slot;
  wire [SLOT_INDEX_W-1:0] warmup_slot;
  wire [SLOT_INDEX_W-1:0] backward_slot;
  wire [POSITION_W-1:0] reverse_position;

  // target sums per branch, for the current and the two older noise terms
  function [IDEAL_W-1:0] ideal_sum;
    input [TAPS-1:0] bits;
    input [TAPS*TAP_W-1:0] taps;
    input integer count;
    integer i;
    reg [IDEAL_W-1:0] tap;
    begin
      ideal_sum = {IDEAL_W{1'b0}};
      for (i = 0; i < TAPS; i = i + 1) begin
        tap = {{(IDEAL_W - TAP_W) {taps[i*TAP_W+TAP_W-1]}}, taps[i*TAP_W+:TAP_W]};
        if (i < count) begin
          ideal_sum = bits[i] ? ideal_sum - tap : ideal_sum + tap;
        end
      end
    end
  endfunction

  // go, kill and done
  assign sch_dgo_stop = (state_q != ST_IDLE) || det_ddone_valid;
  assign sch_kill_det_stop = 1'b0;
  assign sbf_srd_rsp_stop = 1'b0;
  assign sbf_dlrd_rsp_stop = 1'b0;

  assign go_accept = sch_dgo_valid && !sch_dgo_stop;
  assign kill_go = go_accept && sch_kill_det_valid &&
      (sch_kill_det_data == sch_dgo_data[DGO_SLOT_LSB+:SLOT_W]);
  assign holding = (state_q == ST_RUN) || (state_q == ST_FINISH) || (state_q == ST_ABORT) ||
      (state_q == ST_DONE);
  assign kill_held = holding && sch_kill_det_valid && (sch_kill_det_data == slot_q);
  assign running = state_q == ST_RUN;

  // a period starts once its sub-windows are loaded and the previous writes have left
  assign first = cycle_q == {POSITION_W{1'b0}};
  assign needed = (period_q == {PERIOD_W{1'b0}}) ? START_ACCESSES :
      (period_q >= LAST_FORWARD) ? ALL_ACCESSES :
      {period_q, 2'b00} + START_ACCESSES + 8'd4;
  assign period_ready = (fetched >= needed) && !writer_busy;
  assign issue = running && !kill_held && (!first || period_ready);
  assign pass_issued = issue && (period_q == LAST_PERIOD) && (cycle_q == LAST_POSITION);
  assign writes_landed = !writer_busy && !det_lwr_valid;

  // sequencer idle now and after the coming edge
  assign detector_idle = state_q == ST_IDLE;
  assign idle_next = (detector_idle && !go_accept) || ((state_q == ST_DONE) && !done_stop) ||
      (state_q > ST_DONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      slot_q <= {SLOT_W{1'b0}};
      killed_q <= 1'b0;
      zero_apriori_q <= 1'b0;
      period_q <= {PERIOD_W{1'b0}};
      cycle_q <= {POSITION_W{1'b0}};
      started_q <= {PERIOD_W{1'b0}};
      drain_q <= {DRAIN_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (go_accept) begin
            slot_q <= sch_dgo_data[DGO_SLOT_LSB+:SLOT_W];
            zero_apriori_q <= sch_dgo_data[DGO_PASS_LSB+:PASS_W] == FIRST_PASS;
            killed_q <= kill_go;
            period_q <= {PERIOD_W{1'b0}};
            cycle_q <= {POSITION_W{1'b0}};
            started_q <= {PERIOD_W{1'b0}};
            drain_q <= {DRAIN_W{1'b1}};
            state_q <= kill_go ? ST_ABORT : ST_RUN;
          end
        end
        ST_RUN: begin
          if (kill_held) begin
            killed_q <= 1'b1;
            drain_q  <= {DRAIN_W{1'b1}};
            state_q  <= ST_ABORT;
          end else if (issue) begin
            cycle_q <= cycle_q + 1'b1;
            if (first) begin
              started_q <= started_q + 1'b1;
            end
            if (cycle_q == LAST_POSITION) begin
              period_q <= period_q + 1'b1;
            end
            if (pass_issued) begin
              state_q <= ST_FINISH;
            end
          end
        end
        ST_FINISH: begin
          if (kill_held) begin
            killed_q <= 1'b1;
            drain_q  <= {DRAIN_W{1'b1}};
            state_q  <= ST_ABORT;
          end else if ((written == SUBWINDOWS) && writes_landed) begin
            state_q <= ST_DONE;
          end
        end
        ST_ABORT: begin
          if (drain_q != {DRAIN_W{1'b0}}) begin
            drain_q <= drain_q - 1'b1;
          end else if (fetch_idle && !det_lwr_valid) begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (kill_held) begin
            killed_q <= 1'b1;
          end
          if (!done_stop) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // The done is offered only when its buffer can take it, so a kill that
  // arrives in the same cycle can still mark it.
  assign done_valid = (state_q == ST_DONE) && !done_stop;
  assign done_data  = {killed_q || kill_held, slot_q};

  // parameters of the pass
  always @(posedge clk) begin
    if (go_accept) begin
      param_q <= sch_dgo_data[DGO_PARAM_LSB+:DET_PARAM_W];
    end
  end

  // target sums and predictors of each reader
  assign targets = {param_q[PS_TAPS1_LSB+:TARGET_W], param_q[PS_TAPS_LSB+:TARGET_W]};
  assign predictors = {param_q[PS_NP1_LSB+:NP_W], param_q[PS_NP_LSB+:NP_W]};
  assign dshift = {param_q[PS_DSHIFT1_LSB+:SHIFT_W], param_q[PS_DSHIFT_LSB+:SHIFT_W]};
  assign mode = param_q[PS_MODE_LSB+:MODE_W];

  genvar r;
  genvar b;
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_reader
      wire [TARGET_W-1:0] reader_taps;
      wire [NP_W-1:0] reader_predictors;

      assign reader_taps = targets[r*TARGET_W+:TARGET_W];
      assign reader_predictors = predictors[r*NP_W+:NP_W];

      for (b = 0; b < BRANCHES; b = b + 1) begin : g_ideal0
        localparam [TAPS-1:0] BITS = b;
        always @(posedge clk) begin
          ideal0_q[r*READER_IDEAL0_W+b*IDEAL_W+:IDEAL_W] <= ideal_sum(BITS, reader_taps, 5);
        end
      end

      for (b = 0; b < STATES; b = b + 1) begin : g_ideal1
        localparam [TAPS-1:0] BITS = b;
        always @(posedge clk) begin
          ideal1_q[r*READER_IDEAL1_W+b*IDEAL_W+:IDEAL_W] <= ideal_sum(BITS, reader_taps, 4);
        end
      end

      for (b = 0; b < SETS2; b = b + 1) begin : g_ideal2
        localparam [TAPS-1:0] BITS = b;
        always @(posedge clk) begin
          ideal2_q[r*READER_IDEAL2_W+b*IDEAL_W+:IDEAL_W] <= ideal_sum(BITS, reader_taps, 3);
        end
      end

      for (b = 0; b < NP_SETS; b = b + 1) begin : g_coef
        assign coef_1[r*READER_COEF_W+b*COEF_W+:COEF_W] = reader_predictors[2*COEF_W*b+:COEF_W];
        assign coef_2[r*READER_COEF_W+b*COEF_W+:COEF_W] =
            reader_predictors[2*COEF_W*b+COEF_W+:COEF_W];
      end
    end
  endgenerate

  assign ashift = param_q[PS_ASHIFT_LSB+:SHIFT_W];
  assign oshift = param_q[PS_OSHIFT_LSB+:OSHIFT_W];

  // Period p runs the forward recursion over sub-window p - 1, the warm-up over
  // sub-window p (the right edge in period 0) and the backward recursion over
  // sub-window p - 2. Sub-window j sits in buffer slot j mod 4.
  assign forward_valid = issue && (period_q <= LAST_FORWARD);
  assign warmup_valid = issue && (period_q <= LAST_WARMUP);
  assign backward_valid = issue && (period_q >= FIRST_BACKWARD);
  assign forward_init_all = issue && first && (period_q == 6'd0);
  assign forward_init_first = issue && first && (period_q == 6'd1);
  assign edge_capture = forward_init_first;
  assign backward_edge = period_q == LAST_PERIOD;
  assign history_copy = issue && first && (period_q <= LAST_WARMUP);
  assign forward_slot = period_q[SLOT_INDEX_W-1:0] - 1'b1;
  assign warmup_slot = (period_q == 6'd0) ? 2'd2 : period_q[SLOT_INDEX_W-1:0];
  assign backward_slot = period_q[SLOT_INDEX_W-1:0] - 2'd2;
  assign reverse_position = ~cycle_q;

  // sub-window loads
  mt_det_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .start(go_accept),
      .active(running && !kill_held),
      .slot(slot_q),
      .zero_apriori(zero_apriori_q),
      .periods_started(started_q),
      .sample_req_valid(srd_valid),
      .sample_req_stop(srd_stop),
      .sample_req_data(srd_data),
      .llr_req_valid(lrd_valid),
      .llr_req_stop(lrd_stop),
      .llr_req_data(lrd_data),
      .sample_rsp_valid(sbf_srd_rsp_valid),
      .sample_rsp_data(sbf_srd_rsp_data),
      .llr_rsp_valid(sbf_dlrd_rsp_valid),
      .llr_rsp_data(sbf_dlrd_rsp_data),
      .fill_sample_valid(fill_sample_valid),
      .fill_sample_history(fill_sample_history),
      .fill_sample_slot(fill_sample_slot),
      .fill_sample_half(fill_sample_half),
      .fill_sample_words(fill_sample_words),
      .fill_llr_valid(fill_llr_valid),
      .fill_llr_slot(fill_llr_slot),
      .fill_llr_half(fill_llr_half),
      .fill_llr_words(fill_llr_words),
      .fetched(fetched),
      .idle(fetch_idle)
  );

  // Engines, each behind its own clock gate. The gate opens at the edge after
  // the go and closes once the detector is idle and the engine has drained,
  // also after a kill. The enables reset to one, so that every engine register
  // sees clock edges during reset. The enable of each engine is kept, because
  // synthesis would otherwise merge them and place one far from its gate.
  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : g_engine
      (* keep *) reg clock_en_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          clock_en_q <= 1'b1;
        end else begin
          clock_en_q <= go_accept || engine_clocks_on || !(idle_next && engine_empty_next[e]);
        end
      end

      assign engine_clock_en[e] = clock_en_q;

      mt_det_engine u_engine (
          .clk(clk),
          .rst_n(rst_n),
          .clock_en(clock_en_q),
          .first_engine(e == 0),
          .last_engine(e == NUM_ENGINES - 1),
          .fill_sample_valid(fill_sample_valid[e]),
          .fill_sample_history(fill_sample_history),
          .fill_sample_slot(fill_sample_slot),
          .fill_sample_half(fill_sample_half),
          .fill_sample_word(fill_sample_words[e*SMP_WORD_W+:SMP_WORD_W]),
          .fill_llr_valid(fill_llr_valid[e]),
          .fill_llr_slot(fill_llr_slot),
          .fill_llr_half(fill_llr_half),
          .fill_llr_word(fill_llr_words[e*LLR_WORD_W+:LLR_WORD_W]),
          .history_copy(history_copy),
          .history_slot(period_q[SLOT_INDEX_W-1:0]),
          .forward_valid(forward_valid),
          .forward_init_all(forward_init_all),
          .forward_init_first(forward_init_first),
          .forward_slot(forward_slot),
          .forward_position(cycle_q),
          .warmup_valid(warmup_valid),
          .warmup_slot(warmup_slot),
          .backward_valid(backward_valid),
          .backward_slot(backward_slot),
          .reverse_position(reverse_position),
          .period_first(first),
          .backward_edge(backward_edge),
          .edge_capture(edge_capture),
          .alpha_bank(forward_slot[0]),
          .ideal_0(ideal0_q),
          .ideal_1(ideal1_q),
          .ideal_2(ideal2_q),
          .coef_1(coef_1),
          .coef_2(coef_2),
          .dshift(dshift),
          .ashift(ashift),
          .oshift(oshift),
          .oscale(param_q[PS_OSCALE_LSB+:OSCALE_W]),
          .mode(mode),
          .llr_words(llr_words[e*SLOT_LLR_W+:SLOT_LLR_W]),
          .subwindow_done(subwindow_done[e]),
          .empty(engine_empty[e]),
          .empty_next(engine_empty_next[e])
      );
    end
  endgenerate

  // channel LLR writes from the lockstep engines, whose done pulses agree
  mt_det_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .start(go_accept),
      .abort(state_q == ST_ABORT),
      .slot(slot_q),
      .load(&subwindow_done),
      .llr_words(llr_words),
      .req_valid(lwr_valid),
      .req_stop(lwr_stop),
      .req_data(lwr_data),
      .busy(writer_busy),
      .written(written)
  );

  // Output buffers. The request buffers load eagerly, because the request
  // valid comes from the kill and from the fetch's bank and block arithmetic.
  mt_eb #(
      .WIDTH(BA_REQ_W),
      .EAGER_LOAD(1)
  ) u_srd_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(srd_valid),
      .in_stop(srd_stop),
      .in_data(srd_data),
      .out_valid(det_srd_req_valid),
      .out_stop(det_srd_req_stop),
      .out_data(det_srd_req_data)
  );

  mt_eb #(
      .WIDTH(BA_REQ_W),
      .EAGER_LOAD(1)
  ) u_lrd_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lrd_valid),
      .in_stop(lrd_stop),
      .in_data(lrd_data),
      .out_valid(det_lrd_req_valid),
      .out_stop(det_lrd_req_stop),
      .out_data(det_lrd_req_data)
  );

  mt_eb #(
      .WIDTH(BA_LLR_WR_W)
  ) u_lwr_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lwr_valid),
      .in_stop(lwr_stop),
      .in_data(lwr_data),
      .out_valid(det_lwr_valid),
      .out_stop(det_lwr_stop),
      .out_data(det_lwr_data)
  );

  mt_eb #(
      .WIDTH(DDONE_W)
  ) u_done_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_valid),
      .in_stop(done_stop),
      .in_data(done_data),
      .out_valid(det_ddone_valid),
      .out_stop(det_ddone_stop),
      .out_data(det_ddone_data)
  );

endmodule

`default_nettype wire
