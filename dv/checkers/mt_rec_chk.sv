`default_nettype none

module mt_rec_chk (
    clk,
    rst_n,
    reg_rcmd_valid,
    reg_rcmd_stop,
    reg_rcmd_data,
    rec_rjob_valid,
    rec_rjob_stop,
    rec_rjob_data,
    sch_dgo_valid,
    sch_dgo_stop,
    sch_dgo_data,
    rec_dgo_valid,
    rec_dgo_stop,
    rec_dgo_data,
    det_srd_req_valid,
    det_srd_req_stop,
    det_srd_req_data,
    rec_srd_req_valid,
    rec_srd_req_stop,
    rec_srd_req_data,
    sbf_srd_rsp_valid,
    sbf_srd_rsp_stop,
    sbf_srd_rsp_data,
    rec_srd_rsp_valid,
    rec_srd_rsp_stop,
    rec_srd_rsp_data,
    write_ptr,
    read_ptr,
    epoch,
    head_epoch
);

  parameter int PENDING_DEPTH = 8;

  `include "mt_params.vh"

  localparam int PTR_W = $clog2(PENDING_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire reg_rcmd_valid;
  input wire reg_rcmd_stop;
  input wire [RC_W-1:0] reg_rcmd_data;
  input wire rec_rjob_valid;
  input wire rec_rjob_stop;
  input wire [RJ_W-1:0] rec_rjob_data;
  input wire sch_dgo_valid;
  input wire sch_dgo_stop;
  input wire [DGO_W-1:0] sch_dgo_data;
  input wire rec_dgo_valid;
  input wire rec_dgo_stop;
  input wire [DGO_W-1:0] rec_dgo_data;
  input wire det_srd_req_valid;
  input wire det_srd_req_stop;
  input wire [BA_REQ_W-1:0] det_srd_req_data;
  input wire rec_srd_req_valid;
  input wire rec_srd_req_stop;
  input wire [BA_REQ_W-1:0] rec_srd_req_data;
  input wire sbf_srd_rsp_valid;
  input wire sbf_srd_rsp_stop;
  input wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  input wire rec_srd_rsp_valid;
  input wire rec_srd_rsp_stop;
  input wire [SMP_BANKS_W-1:0] rec_srd_rsp_data;
  input wire [PTR_W-1:0] write_ptr;
  input wire [PTR_W-1:0] read_ptr;
  input wire epoch;
  input wire head_epoch;

  logic                 go_taken;
  logic                 request_taken;
  logic                 response_taken;
  logic                 go_seen_q;
  logic    [SLOT_W-1:0] go_slot_q;
  bit                   pending_epochs       [$];
  logic    [       1:0] reset_edges_q = 2'd0;
  int                   pending_size;
  realtime              edge_time;

  assign go_taken = rec_dgo_valid && !rec_dgo_stop;
  assign request_taken = det_srd_req_valid && !det_srd_req_stop;
  assign response_taken = sbf_srd_rsp_valid && !sbf_srd_rsp_stop;

  // channel rules
  mt_chan_chk #(
      .WIDTH(RC_W)
  ) u_rcmd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(reg_rcmd_valid),
      .stop (reg_rcmd_stop),
      .data (reg_rcmd_data)
  );

  mt_chan_chk #(
      .WIDTH(RJ_W)
  ) u_rjob_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rec_rjob_valid),
      .stop (rec_rjob_stop),
      .data (rec_rjob_data)
  );

  mt_chan_chk #(
      .WIDTH(DGO_W)
  ) u_sch_dgo_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sch_dgo_valid),
      .stop (sch_dgo_stop),
      .data (sch_dgo_data)
  );

  mt_chan_chk #(
      .WIDTH(DGO_W)
  ) u_rec_dgo_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rec_dgo_valid),
      .stop (rec_dgo_stop),
      .data (rec_dgo_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_REQ_W)
  ) u_det_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(det_srd_req_valid),
      .stop (det_srd_req_stop),
      .data (det_srd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_REQ_W)
  ) u_rec_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rec_srd_req_valid),
      .stop (rec_srd_req_stop),
      .data (rec_srd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(SMP_BANKS_W)
  ) u_sbf_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_srd_rsp_valid),
      .stop (sbf_srd_rsp_stop),
      .data (sbf_srd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(SMP_BANKS_W)
  ) u_rec_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rec_srd_rsp_valid),
      .stop (rec_srd_rsp_stop),
      .data (rec_srd_rsp_data)
  );

  // the detector takes every response it asked for
  a_response_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) rec_srd_rsp_valid |-> !rec_srd_rsp_stop)
  else $error("%m: detector stopped a sample response");

  // added latency: one cycle for requests, two for responses
  a_request_latency :
  assert property (@(posedge clk) disable iff (!rst_n) request_taken |=> rec_srd_req_valid)
  else $error("%m: request not offered a cycle after it was taken");

  a_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) response_taken |=> ##1 rec_srd_rsp_valid)
  else $error("%m: response not offered two cycles after it was taken");

  // The detector must name the slot of the go it accepted last, since the
  // windows of that go are applied to the request.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_seen_q <= 1'b0;
      go_slot_q <= '0;
    end else if (go_taken) begin
      go_seen_q <= 1'b1;
      go_slot_q <= rec_dgo_data[DGO_SLOT_LSB+:SLOT_W];
    end
  end

  a_request_after_go :
  assert property (@(posedge clk) disable iff (!rst_n) det_srd_req_valid |-> go_seen_q)
  else $error("%m: sample request before any go");

  a_request_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_srd_req_valid && go_seen_q |-> det_srd_req_data[BA_SLOT_LSB+:SLOT_W] == go_slot_q)
  else
    $error(
        "%m: request for slot %0d while slot %0d runs",
        det_srd_req_data[BA_SLOT_LSB+:SLOT_W],
        go_slot_q
    );

  // The epochs of the pending requests shadow the fifo. Window sets
  // alternate at every go, so a go must not overwrite the set that a pending
  // request still refers to.
  assign pending_size = pending_epochs.size();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_epochs.delete();
    end else begin
      a_pending_pointers :
      assert (PTR_W'(write_ptr - read_ptr) == PTR_W'(pending_size))
      else $error("%m: pointers %0d and %0d for %0d pending", write_ptr, read_ptr, pending_size);

      if (response_taken) begin
        a_pending_no_underflow :
        assert (pending_size != 0)
        else $error("%m: sample response without a pending request");
        a_head_epoch :
        assert (pending_size == 0 || head_epoch == pending_epochs[0])
        else $error("%m: response read window set %0d", head_epoch);
        if (pending_size != 0) begin
          void'(pending_epochs.pop_front());
        end
      end

      if (go_taken) begin
        foreach (pending_epochs[index]) begin
          a_window_set_free :
          assert (pending_epochs[index] == epoch)
          else $error("%m: go taken while a request of the pass before last is pending");
        end
      end

      if (request_taken) begin
        a_pending_no_overflow :
        assert (pending_size < PENDING_DEPTH || response_taken)
        else $error("%m: sample request taken with %0d pending", pending_size);
        pending_epochs.push_back(epoch);
      end
    end
  end

  // The recovery job carries the command's windows and set unchanged, and
  // every window of a command names at least one reader.
  logic [RC_W-1:0] rcmd_queue[$];
  logic [SMP_BANKS_W-1:0] response_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcmd_queue.delete();
    end else begin
      if (rec_rjob_valid && !rec_rjob_stop) begin
        a_rjob_after_command :
        assert (rcmd_queue.size() != 0)
        else $error("%m: recovery job without a command");
        if (rcmd_queue.size() != 0) begin
          a_rjob_fields :
          assert (rec_rjob_data[RJ_SLOT_LSB+:SLOT_W] == rcmd_queue[0][RC_SLOT_LSB+:SLOT_W] &&
              rec_rjob_data[RJ_TAG_LSB+:TAG_W] == rcmd_queue[0][RC_TAG_LSB+:TAG_W] &&
              rec_rjob_data[RJ_EWIN_LSB+:EWIN_W] == rcmd_queue[0][RC_EWIN_LSB+:EWIN_W] &&
              rec_rjob_data[RJ_PSET_LSB+:PSET_W] == rcmd_queue[0][RC_PSET_LSB+:PSET_W])
          else $error("%m: recovery job differs from its command");
          void'(rcmd_queue.pop_front());
        end
      end
      if (reg_rcmd_valid && !reg_rcmd_stop) begin
        for (int window = 0; window < 2; window++) begin
          a_window_readers :
          assert (reg_rcmd_data[RC_EWIN_LSB+window*EW_ONE_W+EW_READERS_LSB+:READERS] != '0)
          else $error("%m: window %0d of a recovery command erases no reader", window);
        end
        rcmd_queue.push_back(reg_rcmd_data);
      end
    end
  end

  // Gating passes every sample of both readers and only ever sets flags.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_queue.delete();
    end else begin
      if (rec_srd_rsp_valid && !rec_srd_rsp_stop && response_queue.size() != 0) begin
        for (int lane = 0; lane < NUM_BANKS * READERS * GROUP_LANES; lane++) begin
          a_gated_sample :
          assert (rec_srd_rsp_data[lane*SAMPLE_ERASED_W+:SAMPLE_W] ==
              response_queue[0][lane*SAMPLE_ERASED_W+:SAMPLE_W] &&
              (rec_srd_rsp_data[lane*SAMPLE_ERASED_W+SAMPLE_W] ||
               !response_queue[0][lane*SAMPLE_ERASED_W+SAMPLE_W]))
          else $error("%m: lane %0d of a sample response changed or lost its flag", lane);
        end
        void'(response_queue.pop_front());
      end
      if (response_taken) begin
        response_queue.push_back(sbf_srd_rsp_data);
      end
    end
  end

  // Quiet in reset, from the third edge in reset on. Verilator may skip the
  // first edge of a reset that was already low when the clock started.
  always @(posedge clk) begin
    reset_edges_q <= (rst_n !== 1'b0) ? 2'd0 : reset_edges_q + {1'b0, reset_edges_q != 2'd2};
    if (rst_n === 1'b0 && reset_edges_q == 2'd2) begin
      a_reset_quiet :
      assert (rec_rjob_valid === 1'b0 && rec_dgo_valid === 1'b0 && rec_srd_req_valid === 1'b0 &&
          rec_srd_rsp_valid === 1'b0 && reg_rcmd_stop === 1'b0 && sch_dgo_stop === 1'b0 &&
          det_srd_req_stop === 1'b0 && sbf_srd_rsp_stop === 1'b0)
      else $error("%m: valid or stop high in reset");
    end
  end

  // outputs and stops come from flops
  always @(posedge clk) edge_time = $realtime;

  always @(rec_rjob_valid or rec_rjob_data or rec_dgo_valid or rec_dgo_data or rec_srd_req_valid or
           rec_srd_req_data or rec_srd_rsp_valid or rec_srd_rsp_data or reg_rcmd_stop or
           sch_dgo_stop or det_srd_req_stop or sbf_srd_rsp_stop) begin
    if (rst_n === 1'b1 && $realtime != edge_time) begin
      $error("%m: an output changed between clock edges");
    end
  end

  c_go_waits_on_words :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_dgo_valid && rec_dgo_stop && sbf_srd_rsp_valid);

  c_go_with_pending :
  cover property (@(posedge clk) disable iff (!rst_n) go_taken && pending_size != 0);

  c_pending_full :
  cover property (@(posedge clk) disable iff (!rst_n) pending_size >= PENDING_DEPTH - 2);

endmodule

bind mt_rec mt_rec_chk #(
    .PENDING_DEPTH(PENDING_DEPTH)
) u_mt_rec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_rcmd_valid(reg_rcmd_valid),
    .reg_rcmd_stop(reg_rcmd_stop),
    .reg_rcmd_data(reg_rcmd_data),
    .rec_rjob_valid(rec_rjob_valid),
    .rec_rjob_stop(rec_rjob_stop),
    .rec_rjob_data(rec_rjob_data),
    .sch_dgo_valid(sch_dgo_valid),
    .sch_dgo_stop(sch_dgo_stop),
    .sch_dgo_data(sch_dgo_data),
    .rec_dgo_valid(rec_dgo_valid),
    .rec_dgo_stop(rec_dgo_stop),
    .rec_dgo_data(rec_dgo_data),
    .det_srd_req_valid(det_srd_req_valid),
    .det_srd_req_stop(det_srd_req_stop),
    .det_srd_req_data(det_srd_req_data),
    .rec_srd_req_valid(rec_srd_req_valid),
    .rec_srd_req_stop(rec_srd_req_stop),
    .rec_srd_req_data(rec_srd_req_data),
    .sbf_srd_rsp_valid(sbf_srd_rsp_valid),
    .sbf_srd_rsp_stop(sbf_srd_rsp_stop),
    .sbf_srd_rsp_data(sbf_srd_rsp_data),
    .rec_srd_rsp_valid(rec_srd_rsp_valid),
    .rec_srd_rsp_stop(rec_srd_rsp_stop),
    .rec_srd_rsp_data(rec_srd_rsp_data),
    .write_ptr(write_ptr_q),
    .read_ptr(read_ptr_q),
    .epoch(epoch_q),
    .head_epoch(head[PENDING_EPOCH_LSB])
);

`default_nettype wire
