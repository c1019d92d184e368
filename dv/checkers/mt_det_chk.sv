`default_nettype none

module mt_det_chk (
    clk,
    rst_n,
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
    det_lwr_data,
    subwindow_done,
    writer_busy,
    pass_param,
    engine_clocks_on,
    engine_clock_en,
    engine_empty,
    detector_idle,
    idle_next,
    engine_input_valid
);

  `include "mt_params.vh"

  localparam int PASS_LIMIT = 2560;
  localparam int COUNT_W = 13;

  input wire clk;
  input wire rst_n;
  input wire sch_dgo_valid;
  input wire sch_dgo_stop;
  input wire [DGO_W-1:0] sch_dgo_data;
  input wire det_ddone_valid;
  input wire det_ddone_stop;
  input wire [DDONE_W-1:0] det_ddone_data;
  input wire sch_kill_det_valid;
  input wire sch_kill_det_stop;
  input wire [KILL_W-1:0] sch_kill_det_data;
  input wire det_srd_req_valid;
  input wire det_srd_req_stop;
  input wire [BA_REQ_W-1:0] det_srd_req_data;
  input wire sbf_srd_rsp_valid;
  input wire sbf_srd_rsp_stop;
  input wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  input wire det_lrd_req_valid;
  input wire det_lrd_req_stop;
  input wire [BA_REQ_W-1:0] det_lrd_req_data;
  input wire sbf_dlrd_rsp_valid;
  input wire sbf_dlrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_dlrd_rsp_data;
  input wire det_lwr_valid;
  input wire det_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] det_lwr_data;
  input wire [NUM_ENGINES-1:0] subwindow_done;
  input wire writer_busy;
  input wire [DET_PARAM_W-1:0] pass_param;
  input wire engine_clocks_on;
  input wire [NUM_ENGINES-1:0] engine_clock_en;
  input wire [NUM_ENGINES-1:0] engine_empty;
  input wire detector_idle;
  input wire idle_next;
  input wire [NUM_ENGINES-1:0] engine_input_valid;

  logic go_transfer;
  logic done_transfer;
  logic lrd_transfer;
  logic lwr_transfer;
  logic srd_transfer;
  logic busy_q;
  logic [SLOT_W-1:0] slot_q;
  logic first_pass_q;
  logic [COUNT_W-1:0] cycles_q;
  logic [COUNT_W-1:0] llr_accesses_q;
  logic [BLOCKS-1:0] written_q[NUM_BANKS];
  logic [BLOCKS-1:0] read_q[NUM_BANKS];
  logic all_written;
  logic all_read;
  logic lrd_seen;
  logic [DET_PARAM_W-1:0] go_param_q;
  logic [COUNT_W-1:0] sample_open_q;
  logic [COUNT_W-1:0] llr_open_q;
  logic out_of_reset_q;
  logic idle_next_q;
  logic clocks_on_q;
  logic go_transfer_q;

  assign go_transfer   = sch_dgo_valid && !sch_dgo_stop;
  assign done_transfer = det_ddone_valid && !det_ddone_stop;
  assign srd_transfer  = det_srd_req_valid && !det_srd_req_stop;
  assign lrd_transfer  = det_lrd_req_valid && !det_lrd_req_stop;
  assign lwr_transfer  = det_lwr_valid && !det_lwr_stop;

  // channel rules
  mt_chan_chk #(
      .WIDTH(DGO_W)
  ) u_go_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sch_dgo_valid),
      .stop (sch_dgo_stop),
      .data (sch_dgo_data)
  );

  mt_chan_chk #(
      .WIDTH(DDONE_W)
  ) u_done_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(det_ddone_valid),
      .stop (det_ddone_stop),
      .data (det_ddone_data)
  );

  mt_chan_chk #(
      .WIDTH(KILL_W)
  ) u_kill_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sch_kill_det_valid),
      .stop (sch_kill_det_stop),
      .data (sch_kill_det_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_REQ_W)
  ) u_srd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(det_srd_req_valid),
      .stop (det_srd_req_stop),
      .data (det_srd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(SMP_BANKS_W),
      .DATA_KNOWN(1'b0)
  ) u_srd_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_srd_rsp_valid),
      .stop (sbf_srd_rsp_stop),
      .data (sbf_srd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_REQ_W)
  ) u_lrd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(det_lrd_req_valid),
      .stop (det_lrd_req_stop),
      .data (det_lrd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(LLR_BANKS_W),
      .DATA_KNOWN(1'b0)
  ) u_lrd_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_dlrd_rsp_valid),
      .stop (sbf_dlrd_rsp_stop),
      .data (sbf_dlrd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_LLR_WR_W)
  ) u_lwr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(det_lwr_valid),
      .stop (det_lwr_stop),
      .data (det_lwr_data)
  );

  // responses and kills are never stopped
  a_response_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !sbf_srd_rsp_stop && !sbf_dlrd_rsp_stop)
  else $error("%m: a response channel was stopped");

  a_kill_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !sch_kill_det_stop)
  else $error("%m: the kill channel was stopped");

  // pass bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      slot_q <= '0;
      first_pass_q <= 1'b0;
      cycles_q <= '0;
      llr_accesses_q <= '0;
    end else begin
      if (go_transfer) begin
        llr_accesses_q <= '0;
      end else begin
        llr_accesses_q <= llr_accesses_q + COUNT_W'(lrd_transfer) + COUNT_W'(lwr_transfer);
      end
      if (go_transfer) begin
        busy_q <= 1'b1;
        slot_q <= sch_dgo_data[DGO_SLOT_LSB+:SLOT_W];
        first_pass_q <= sch_dgo_data[DGO_PASS_LSB+:PASS_W] == PASS_W'(1);
        cycles_q <= '0;
      end else if (busy_q && cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
      if (done_transfer) begin
        busy_q <= 1'b0;
      end
    end
  end

  a_one_go_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) go_transfer |-> !busy_q)
  else $error("%m: go accepted while a pass is open");

  a_done_needs_go :
  assert property (@(posedge clk) disable iff (!rst_n) done_transfer |-> busy_q)
  else $error("%m: done without a go");

  a_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_transfer |-> det_ddone_data[DDONE_SLOT_LSB+:SLOT_W] == slot_q)
  else
    $error(
        "%m: done for slot %0d, pass held slot %0d", det_ddone_data[DDONE_SLOT_LSB+:SLOT_W], slot_q
    );

  // The pass runs with the parameters of its own go, reader mode and reader 1's
  // fields included, from the go to the done.
  always_ff @(posedge clk) begin
    if (go_transfer) begin
      go_param_q <= sch_dgo_data[DGO_PARAM_LSB+:DET_PARAM_W];
    end
  end

  a_pass_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q |-> pass_param[PS_MODE_LSB+:MODE_W] == go_param_q[PS_MODE_LSB+:MODE_W])
  else
    $error(
        "%m: pass runs in mode %0d, its go carried mode %0d",
        pass_param[PS_MODE_LSB+:MODE_W],
        go_param_q[PS_MODE_LSB+:MODE_W]
    );

  a_pass_parameters :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> pass_param == go_param_q)
  else $error("%m: pass parameters differ from those of its go");

  // every read is answered once, and all of them before the done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_open_q <= '0;
      llr_open_q <= '0;
    end else begin
      sample_open_q <= sample_open_q + COUNT_W'(srd_transfer) - COUNT_W'(sbf_srd_rsp_valid);
      llr_open_q <= llr_open_q + COUNT_W'(lrd_transfer) - COUNT_W'(sbf_dlrd_rsp_valid);
    end
  end

  a_sample_response_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      sbf_srd_rsp_valid |-> sample_open_q != '0 || srd_transfer)
  else $error("%m: sample response without a request");

  a_llr_response_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      sbf_dlrd_rsp_valid |-> llr_open_q != '0 || lrd_transfer)
  else $error("%m: LLR response without a request");

  a_reads_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_transfer |-> sample_open_q == '0 && llr_open_q == '0)
  else $error("%m: done with %0d sample and %0d LLR reads open", sample_open_q, llr_open_q);

  a_pass_length :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> int'(cycles_q) < PASS_LIMIT)
  else $error("%m: pass longer than %0d cycles", PASS_LIMIT);

  // a quarter of the LLR array's cycles at most, reads and writes together
  a_llr_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_transfer && !det_ddone_data[DDONE_KILLED_LSB] |-> 4 * int'(llr_accesses_q) <= int'(cycles_q))
  else $error("%m: %0d LLR accesses in a pass of %0d cycles", llr_accesses_q, cycles_q);

  a_requests_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (det_srd_req_valid || det_lrd_req_valid || det_lwr_valid) |-> busy_q)
  else $error("%m: memory request outside a pass");

  a_request_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (srd_transfer && det_srd_req_data[BA_SLOT_LSB+:SLOT_W] == slot_q) || !srd_transfer)
  else $error("%m: sample read of another slot");

  a_llr_request_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lrd_transfer && det_lrd_req_data[BA_SLOT_LSB+:SLOT_W] != slot_q) &&
      !(lwr_transfer && det_lwr_data[BA_SLOT_LSB+:SLOT_W] != slot_q))
  else $error("%m: LLR access to another slot");

  // engines in lockstep, and the write holding register free when loaded
  a_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) subwindow_done == '0 || subwindow_done == '1)
  else $error("%m: engines out of step (%b)", subwindow_done);

  a_holding_free :
  assert property (@(posedge clk) disable iff (!rst_n) subwindow_done[0] |-> !writer_busy)
  else $error("%m: sub-window finished while the previous one is still being written");

  // Every LLR location is read as a-priori before it is overwritten in the
  // pass, and written exactly once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        written_q[bank] <= '0;
        read_q[bank] <= '0;
      end
    end else if (go_transfer) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        written_q[bank] <= '0;
        read_q[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        automatic int block_w = int'(det_lwr_data[BA_BLOCKS_LSB+bank*BLOCK_W+:BLOCK_W]);
        automatic int block_r = int'(det_lrd_req_data[BA_BLOCKS_LSB+bank*BLOCK_W+:BLOCK_W]);
        if (lwr_transfer && det_lwr_data[BA_EN_LSB+bank]) begin
          if (block_w >= BLOCKS) begin
            $error("%m: LLR write to block %0d", block_w);
          end else begin
            if (written_q[bank][block_w]) begin
              $error("%m: LLR bank %0d block %0d written twice in a pass", bank, block_w);
            end
            written_q[bank][block_w] <= 1'b1;
          end
        end
        if (lrd_transfer && det_lrd_req_data[BA_EN_LSB+bank]) begin
          if (block_r >= BLOCKS) begin
            $error("%m: LLR read of block %0d", block_r);
          end else begin
            if (written_q[bank][block_r]) begin
              $error("%m: a-priori read of bank %0d block %0d after it was overwritten", bank,
                     block_r);
            end
            read_q[bank][block_r] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    all_written = 1'b1;
    all_read = 1'b1;
    lrd_seen = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (written_q[bank] != '1) begin
        all_written = 1'b0;
      end
      if (read_q[bank] != '1) begin
        all_read = 1'b0;
      end
      if (read_q[bank] != '0) begin
        lrd_seen = 1'b1;
      end
    end
  end

  a_pass_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_transfer && !det_ddone_data[DDONE_KILLED_LSB] |-> all_written)
  else $error("%m: pass finished without writing every LLR location");

  // pass 1 has no a-priori values, every later pass reads all of them
  a_apriori_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_transfer && !det_ddone_data[DDONE_KILLED_LSB] |-> (first_pass_q ? !lrd_seen : all_read))
  else $error("%m: a-priori reads do not match the pass number");

  c_killed_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_transfer && det_ddone_data[DDONE_KILLED_LSB]);

  // Engine clock gates. An enable in a cycle opens or closes the gate of its
  // engine at the edge that ends the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      idle_next_q <= 1'b0;
      clocks_on_q <= 1'b0;
      go_transfer_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      idle_next_q <= idle_next;
      clocks_on_q <= engine_clocks_on;
      go_transfer_q <= go_transfer;
    end
  end

  a_idle_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> detector_idle == idle_next_q)
  else $error("%m: detector idle %b, one cycle after idle_next %b", detector_idle, idle_next_q);

  // the engines' empty_next leaves their inputs out, which holds only because
  // an input is issued in the run state alone
  a_issue_not_idle_next :
  assert property (@(posedge clk) disable iff (!rst_n) (|engine_input_valid) |-> !idle_next)
  else $error("%m: engine input issued with the sequencer idle after the edge");

  a_gate_open_after_go :
  assert property (@(posedge clk) disable iff (!rst_n) go_transfer_q |-> engine_clock_en == '1)
  else $error("%m: gates %b closed at the first edge after the go", ~engine_clock_en);

  // from the go until the detector is idle again and the engine has drained,
  // also after a kill
  a_gate_open_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine_clock_en | ({NUM_ENGINES{detector_idle}} & engine_empty)) == '1)
  else
    $error(
        "%m: gates %b closed, detector idle %b, engines empty %b",
        ~engine_clock_en,
        detector_idle,
        engine_empty
    );

  a_gate_closed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && !clocks_on_q && detector_idle |-> (engine_clock_en & engine_empty) == '0)
  else
    $error(
        "%m: gates %b open with the detector idle and the engines empty",
        engine_clock_en & engine_empty
    );

  // the first gated edge loads the pass parameters before any input arrives
  a_input_after_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_input_valid != '0 |-> !go_transfer && !go_transfer_q)
  else $error("%m: engine input valid less than two edges after the go");

endmodule

`default_nettype wire
