`default_nettype none

module mt_lseq (
    clk,
    rst_n,
    sch_cgo_valid,
    sch_cgo_stop,
    sch_cgo_data,
    dec_cdone_valid,
    dec_cdone_stop,
    dec_cdone_data,
    sch_kill_dec_valid,
    sch_kill_dec_stop,
    sch_kill_dec_data,
    dec_lrd_req_valid,
    dec_lrd_req_stop,
    dec_lrd_req_data,
    sbf_clrd_rsp_valid,
    sbf_clrd_rsp_stop,
    sbf_clrd_rsp_data,
    dec_lwr_valid,
    dec_lwr_stop,
    dec_lwr_data,
    dec_hwr_valid,
    dec_hwr_stop,
    dec_hwr_data,
    post_re,
    post_raddr,
    sign_re,
    sign_raddr,
    seq_shift_valid,
    seq_shift_stop,
    seq_shift_data,
    shf_post_valid,
    shf_post_stop,
    shf_post_data,
    post_load,
    post_waddr,
    sign_waddr,
    mag_re,
    mag_addr,
    offset,
    seq_check_valid,
    seq_check_stop,
    seq_check_data,
    seq_load_valid,
    seq_load_stop,
    seq_load_data,
    seq_write_valid,
    seq_write_stop,
    seq_write_data,
    seq_synd_valid,
    seq_synd_stop,
    seq_synd_data,
    seq_wtag_valid,
    seq_wtag_stop,
    seq_wtag_data,
    syn_verdict_valid,
    syn_verdict_stop,
    syn_verdict_data,
    syn_sweep_valid,
    syn_sweep_stop,
    syn_sweep_data,
    seq_crc_valid,
    seq_crc_stop,
    seq_crc_data,
    syn_crc_valid,
    syn_crc_stop,
    syn_crc_data
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam POSTS_W = LANES * POST_W;
  localparam MAG_ADDR_W = 4;
  localparam LAYER_W = CODE_ROW_W;
  localparam COUNT_W = ITER_W + 1;
  localparam PERF_W = 32;
  localparam LLRS_W = LANES * LLR_W;
  localparam SHIFT_CMD_W = LLRS_W + CODE_SHIFT_W + 1;
  localparam CHECK_W = CODE_DEG_W + 4;
  localparam WRITE_W = CODE_DEG_W + 1;
  localparam SYND_W = 6;
  localparam WTAG_W = 2;
  localparam CRC_IN_W = LANES + 1;

  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PH_LOAD = 3'd1;
  localparam [PHASE_W-1:0] PH_ITER = 3'd2;
  localparam [PHASE_W-1:0] PH_SWEEP = 3'd3;
  localparam [PHASE_W-1:0] PH_UNLOAD = 3'd4;
  localparam [PHASE_W-1:0] PH_FINISH = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire sch_cgo_valid;
  output wire sch_cgo_stop;
  input wire [CGO_W-1:0] sch_cgo_data;
  output wire dec_cdone_valid;
  input wire dec_cdone_stop;
  output wire [CDONE_W-1:0] dec_cdone_data;
  input wire sch_kill_dec_valid;
  output wire sch_kill_dec_stop;
  input wire [KILL_W-1:0] sch_kill_dec_data;
  output wire dec_lrd_req_valid;
  input wire dec_lrd_req_stop;
  output wire [BA_REQ_W-1:0] dec_lrd_req_data;
  input wire sbf_clrd_rsp_valid;
  output wire sbf_clrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  output wire dec_lwr_valid;
  input wire dec_lwr_stop;
  output wire [BA_LLR_WR_W-1:0] dec_lwr_data;
  output wire dec_hwr_valid;
  input wire dec_hwr_stop;
  output wire [HD_WR_W-1:0] dec_hwr_data;
  output wire post_re;
  output wire [BLOCK_W-1:0] post_raddr;
  output wire sign_re;
  output wire [CODE_CIRC_W-1:0] sign_raddr;
  output wire seq_shift_valid;
  input wire seq_shift_stop;
  output wire [SHIFT_CMD_W-1:0] seq_shift_data;
  input wire shf_post_valid;
  output wire shf_post_stop;
  input wire [POSTS_W-1:0] shf_post_data;
  output wire post_load;
  output wire [BLOCK_W-1:0] post_waddr;
  output wire [CODE_CIRC_W-1:0] sign_waddr;
  output wire mag_re;
  output wire [MAG_ADDR_W-1:0] mag_addr;
  output wire [OFFSET_W-1:0] offset;
  output wire seq_check_valid;
  input wire seq_check_stop;
  output wire [CHECK_W-1:0] seq_check_data;
  output wire seq_load_valid;
  input wire seq_load_stop;
  output wire seq_load_data;
  output wire seq_write_valid;
  input wire seq_write_stop;
  output wire [WRITE_W-1:0] seq_write_data;
  output wire seq_synd_valid;
  input wire seq_synd_stop;
  output wire [SYND_W-1:0] seq_synd_data;
  output wire seq_wtag_valid;
  input wire seq_wtag_stop;
  output wire [WTAG_W-1:0] seq_wtag_data;
  input wire syn_verdict_valid;
  output wire syn_verdict_stop;
  input wire syn_verdict_data;
  input wire syn_sweep_valid;
  output wire syn_sweep_stop;
  input wire [UNSAT_W-1:0] syn_sweep_data;
  output wire seq_crc_valid;
  input wire seq_crc_stop;
  output wire [CRC_IN_W-1:0] seq_crc_data;
  input wire syn_crc_valid;
  output wire syn_crc_stop;
  input wire syn_crc_data;

  // go and invocation registers
  reg [PHASE_W-1:0] phase_q;
  reg [SLOT_W-1:0] slot_q;
  reg [ITER_W-1:0] budget_q;
  reg final_q;
  reg [OFFSET_W-1:0] offset_q;
  reg killed_q;
  reg converged_q;
  reg stopped_q;
  reg [ITER_W-1:0] stop_iter_q;
  reg iter_done_q;
  reg hard_unload_q;
  reg [UNSAT_W-1:0] unsat_q;
  reg [COUNT_W-1:0] decided_iter_q;
  reg crc_wait_q;
  reg crc_done_q;
  reg crc_ok_q;
  reg code_q;

  // cycles per layer, code A and code B apart
  reg [PERF_W-1:0] perf_layer_cycles_q;
  reg [PERF_W-1:0] perf_layers_q;
  reg [PERF_W-1:0] perf_layer_cycles_b_q;
  reg [PERF_W-1:0] perf_layers_b_q;
  reg [PERF_W-1:0] perf_gap_q;
  reg perf_started_q;

  wire cgo_take;
  wire cgo_code;
  wire kill_hit;
  wire phase_load;
  wire phase_iter;
  wire phase_sweep;
  wire phase_unload;
  wire phase_finish;
  wire done_in_stop;
  wire done_push;
  wire [CDONE_W-1:0] done_word;

  // between the read stream, the write phase, the prefetch and the unload
  wire iter_issue;
  wire unload_issue;
  wire rd_slot;
  wire rd_first;
  wire rd_last;
  wire rd_done_q;
  wire st_busy;
  wire load_next;
  wire [BLOCK_W-1:0] load_next_col;
  wire s4_check_last;
  wire s4_slot;
  wire s4_unload;
  wire [BLOCK_W-1:0] s4_col;
  wire s4_last_info;
  wire finalize;
  wire finalize_slot;
  wire [LAYER_W-1:0] finalize_layer;
  wire [COUNT_W-1:0] finalize_iter;
  wire [1:0] old_ready;
  wire [1:0] wr_active;
  wire [2*CODE_DEG_W-1:0] wr_ptr;
  wire write_busy;
  wire w2_valid;
  wire [BLOCK_W-1:0] w2_col;
  wire decide;
  wire decide_converged;
  wire [COUNT_W-1:0] decide_iter;
  wire rsp_take;
  wire [BLOCK_W:0] rsp_block;
  wire [LLRS_W-1:0] load_data;
  wire ul_room;
  wire outputs_idle;
  wire crc_last;

  wire pipe_busy;
  wire load_finished;
  wire iter_finished;
  wire sweep_finished;
  wire unload_finished;
  wire finish_ready;

  // go and kill
  assign sch_cgo_stop = (phase_q != PH_IDLE);
  assign cgo_take = sch_cgo_valid && (phase_q == PH_IDLE);
  assign cgo_code = sch_cgo_data[CGO_CODE_LSB];
  assign sch_kill_dec_stop = 1'b0;
  assign kill_hit = sch_kill_dec_valid && (phase_q != PH_IDLE) && !finish_ready &&
      (sch_kill_dec_data == slot_q);
  assign offset = offset_q;

  assign phase_load = (phase_q == PH_LOAD);
  assign phase_iter = (phase_q == PH_ITER);
  assign phase_sweep = (phase_q == PH_SWEEP);
  assign phase_unload = (phase_q == PH_UNLOAD);
  assign phase_finish = (phase_q == PH_FINISH);

  // read stream, stage registers and hazard scoreboard
  mt_lseq_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .cgo_take(cgo_take),
      .cgo_code(cgo_code),
      .phase_load(phase_load),
      .phase_iter(phase_iter),
      .phase_sweep(phase_sweep),
      .phase_unload(phase_unload),
      .phase_finish(phase_finish),
      .killed(killed_q),
      .converged(converged_q),
      .budget(budget_q),
      .hard_unload(hard_unload_q),
      .iter_finished(iter_finished),
      .sweep_finished(sweep_finished),
      .load_take(rsp_take && phase_load),
      .load_col(rsp_block[BLOCK_W-1:0]),
      .load_data(load_data),
      .ul_room(ul_room),
      .old_ready(old_ready),
      .wr_active(wr_active),
      .wr_ptr(wr_ptr),
      .w2_valid(w2_valid),
      .w2_col(w2_col),
      .iter_issue(iter_issue),
      .unload_issue(unload_issue),
      .rd_slot(rd_slot),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_done_q(rd_done_q),
      .st_busy(st_busy),
      .post_re(post_re),
      .post_raddr(post_raddr),
      .sign_re(sign_re),
      .sign_raddr(sign_raddr),
      .seq_shift_valid(seq_shift_valid),
      .seq_shift_stop(seq_shift_stop),
      .seq_shift_data(seq_shift_data),
      .seq_check_valid(seq_check_valid),
      .seq_check_stop(seq_check_stop),
      .seq_check_data(seq_check_data),
      .seq_synd_valid(seq_synd_valid),
      .seq_synd_stop(seq_synd_stop),
      .seq_synd_data(seq_synd_data),
      .load_next(load_next),
      .load_next_col(load_next_col),
      .s4_check_last(s4_check_last),
      .s4_slot(s4_slot),
      .s4_unload(s4_unload),
      .s4_col(s4_col),
      .s4_last_info(s4_last_info),
      .sign_waddr(sign_waddr),
      .finalize(finalize),
      .finalize_slot(finalize_slot),
      .finalize_layer(finalize_layer),
      .finalize_iter(finalize_iter)
  );

  // write phase and convergence decision
  mt_lseq_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .cgo_take(cgo_take),
      .cgo_code(cgo_code),
      .killed(killed_q),
      .converged(converged_q),
      .decided_iter(decided_iter_q),
      .load_next(load_next),
      .load_next_col(load_next_col),
      .finalize(finalize),
      .finalize_slot(finalize_slot),
      .finalize_layer(finalize_layer),
      .finalize_iter(finalize_iter),
      .wr_active(wr_active),
      .wr_ptr(wr_ptr),
      .write_busy(write_busy),
      .seq_write_valid(seq_write_valid),
      .seq_write_stop(seq_write_stop),
      .seq_write_data(seq_write_data),
      .post_load(post_load),
      .post_waddr(post_waddr),
      .w2_valid(w2_valid),
      .w2_col(w2_col),
      .seq_wtag_valid(seq_wtag_valid),
      .seq_wtag_stop(seq_wtag_stop),
      .seq_wtag_data(seq_wtag_data),
      .syn_verdict_valid(syn_verdict_valid),
      .syn_verdict_stop(syn_verdict_stop),
      .syn_verdict_data(syn_verdict_data),
      .decide(decide),
      .decide_converged(decide_converged),
      .decide_iter(decide_iter)
  );

  // check state prefetch and write-back
  mt_lseq_pf u_pf (
      .clk(clk),
      .rst_n(rst_n),
      .cgo_take(cgo_take),
      .cgo_code(cgo_code),
      .phase_iter(phase_iter),
      .killed(killed_q),
      .converged(converged_q),
      .budget(budget_q),
      .iter_issue(iter_issue),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .s4_check_last(s4_check_last),
      .s4_slot(s4_slot),
      .finalize(finalize),
      .finalize_layer(finalize_layer),
      .old_ready(old_ready),
      .mag_re(mag_re),
      .mag_addr(mag_addr),
      .seq_load_valid(seq_load_valid),
      .seq_load_stop(seq_load_stop),
      .seq_load_data(seq_load_data)
  );

  // llr requests, unload and credits
  mt_lseq_ul u_ul (
      .clk(clk),
      .rst_n(rst_n),
      .cgo_take(cgo_take),
      .load_finished(load_finished),
      .phase_load(phase_load),
      .phase_unload(phase_unload),
      .killed(killed_q),
      .hard_unload(hard_unload_q),
      .slot(slot_q),
      .unload_issue(unload_issue),
      .s4_unload(s4_unload),
      .s4_col(s4_col),
      .s4_last_info(s4_last_info),
      .shf_post_valid(shf_post_valid),
      .shf_post_stop(shf_post_stop),
      .shf_post_data(shf_post_data),
      .dec_lrd_req_valid(dec_lrd_req_valid),
      .dec_lrd_req_stop(dec_lrd_req_stop),
      .dec_lrd_req_data(dec_lrd_req_data),
      .sbf_clrd_rsp_valid(sbf_clrd_rsp_valid),
      .sbf_clrd_rsp_stop(sbf_clrd_rsp_stop),
      .sbf_clrd_rsp_data(sbf_clrd_rsp_data),
      .dec_lwr_valid(dec_lwr_valid),
      .dec_lwr_stop(dec_lwr_stop),
      .dec_lwr_data(dec_lwr_data),
      .dec_hwr_valid(dec_hwr_valid),
      .dec_hwr_stop(dec_hwr_stop),
      .dec_hwr_data(dec_hwr_data),
      .rsp_take(rsp_take),
      .rsp_block(rsp_block),
      .load_data(load_data),
      .ul_room(ul_room),
      .outputs_idle(outputs_idle),
      .crc_last(crc_last),
      .seq_crc_valid(seq_crc_valid),
      .seq_crc_stop(seq_crc_stop),
      .seq_crc_data(seq_crc_data)
  );

  // phase control
  assign pipe_busy = st_busy;
  assign load_finished = (phase_q == PH_LOAD) && !killed_q && (rsp_block == BLOCKS) && !pipe_busy;
  assign iter_finished = (phase_q == PH_ITER) && (converged_q || iter_done_q || killed_q) &&
      (rd_first || rd_done_q) && !pipe_busy && !write_busy;
  assign sweep_finished = (phase_q == PH_SWEEP) && !killed_q && syn_sweep_valid;
  assign unload_finished = (phase_q == PH_UNLOAD) && !killed_q && rd_done_q && !pipe_busy;
  assign finish_ready = (phase_q == PH_FINISH) && outputs_idle && !pipe_busy &&
      !write_busy && !crc_wait_q && (killed_q || !hard_unload_q || crc_done_q);

  assign done_push = finish_ready;

  // The syndrome answers a sweep, an iteration and the crc at any time, so
  // their channels are never stopped. A killed invocation still waits for the
  // crc of a last block already sent, so that no stale result reaches the next.
  assign syn_sweep_stop = 1'b0;
  assign syn_crc_stop = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_wait_q <= 1'b0;
      crc_done_q <= 1'b0;
      crc_ok_q   <= 1'b0;
    end else if (cgo_take) begin
      crc_wait_q <= 1'b0;
      crc_done_q <= 1'b0;
      crc_ok_q   <= 1'b0;
    end else begin
      if (crc_last) begin
        crc_wait_q <= 1'b1;
      end
      if (syn_crc_valid) begin
        crc_wait_q <= 1'b0;
        crc_done_q <= 1'b1;
        crc_ok_q   <= syn_crc_data;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      slot_q <= {SLOT_W{1'b0}};
      code_q <= CODE_SEL_A;
      budget_q <= {ITER_W{1'b0}};
      final_q <= 1'b0;
      offset_q <= {OFFSET_W{1'b0}};
      killed_q <= 1'b0;
      converged_q <= 1'b0;
      stopped_q <= 1'b0;
      stop_iter_q <= {ITER_W{1'b0}};
      iter_done_q <= 1'b0;
      hard_unload_q <= 1'b0;
      unsat_q <= {UNSAT_W{1'b0}};
      decided_iter_q <= {COUNT_W{1'b0}};
    end else begin
      if (kill_hit) begin
        killed_q <= 1'b1;
        if ((phase_q != PH_ITER) && (phase_q != PH_FINISH)) begin
          phase_q <= PH_FINISH;
        end
      end
      if (decide) begin
        decided_iter_q <= decide_iter;
        if (decide_converged) begin
          converged_q <= 1'b1;
          stopped_q   <= 1'b1;
          stop_iter_q <= decide_iter[ITER_W-1:0];
        end else if (decide_iter == {1'b0, budget_q}) begin
          iter_done_q <= 1'b1;
        end
      end
      case (phase_q)
        PH_IDLE: begin
          if (cgo_take) begin
            phase_q <= PH_LOAD;
            slot_q <= sch_cgo_data[CGO_SLOT_LSB+:SLOT_W];
            code_q <= cgo_code;
            budget_q <= sch_cgo_data[CGO_BUDGET_LSB+:ITER_W];
            final_q <= sch_cgo_data[CGO_FINAL_LSB];
            offset_q <= sch_cgo_data[CGO_OFFSET_LSB+:OFFSET_W];
            killed_q <= 1'b0;
            converged_q <= 1'b0;
            stopped_q <= 1'b0;
            stop_iter_q <= {ITER_W{1'b0}};
            iter_done_q <= 1'b0;
            hard_unload_q <= 1'b0;
            unsat_q <= {UNSAT_W{1'b0}};
            decided_iter_q <= {COUNT_W{1'b0}};
          end
        end
        PH_LOAD: begin
          if (load_finished) begin
            if (budget_q != {ITER_W{1'b0}}) begin
              phase_q <= PH_ITER;
            end else if (final_q) begin
              phase_q <= PH_SWEEP;
            end else begin
              phase_q <= PH_UNLOAD;
            end
          end
        end
        PH_ITER: begin
          if (iter_finished) begin
            if (killed_q) begin
              phase_q <= PH_FINISH;
            end else if (converged_q) begin
              phase_q <= PH_UNLOAD;
              hard_unload_q <= 1'b1;
            end else if (final_q) begin
              phase_q <= PH_SWEEP;
            end else begin
              phase_q <= PH_UNLOAD;
            end
          end
        end
        PH_SWEEP: begin
          if (sweep_finished) begin
            phase_q <= PH_UNLOAD;
            hard_unload_q <= 1'b1;
            unsat_q <= syn_sweep_data;
            if (syn_sweep_data == {UNSAT_W{1'b0}}) begin
              converged_q <= 1'b1;
            end
          end
        end
        PH_UNLOAD: begin
          if (unload_finished) begin
            phase_q <= PH_FINISH;
          end
        end
        PH_FINISH: begin
          if (done_push && !done_in_stop) begin
            phase_q <= PH_IDLE;
          end
        end
        default: begin
          phase_q <= PH_IDLE;
        end
      endcase
    end
  end

  // done word
  assign done_word[CDONE_SLOT_LSB+:SLOT_W] = slot_q;
  assign done_word[CDONE_CONVERGED_LSB] = converged_q && !killed_q;
  assign done_word[CDONE_ITERS_LSB+:ITER_W] = killed_q ? {ITER_W{1'b0}} :
      stopped_q ? (stop_iter_q - 1'b1) : budget_q;
  assign done_word[CDONE_UNSAT_LSB+:UNSAT_W] = (killed_q || converged_q) ? {UNSAT_W{1'b0}} :
      unsat_q;
  assign done_word[CDONE_CRC_OK_LSB] = !killed_q && hard_unload_q && crc_ok_q;
  assign done_word[CDONE_KILLED_LSB] = killed_q;

  mt_eb #(
      .WIDTH(CDONE_W)
  ) u_done_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_stop(done_in_stop),
      .in_data(done_word),
      .out_valid(dec_cdone_valid),
      .out_stop(dec_cdone_stop),
      .out_data(dec_cdone_data)
  );

  // Cycles between the first reads of consecutive layers, summed apart for
  // each code, because the codes have different layer counts and degrees.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_layer_cycles_q <= {PERF_W{1'b0}};
      perf_layers_q <= {PERF_W{1'b0}};
      perf_layer_cycles_b_q <= {PERF_W{1'b0}};
      perf_layers_b_q <= {PERF_W{1'b0}};
      perf_gap_q <= {PERF_W{1'b0}};
      perf_started_q <= 1'b0;
    end else if (phase_q != PH_ITER) begin
      perf_gap_q <= {PERF_W{1'b0}};
      perf_started_q <= 1'b0;
    end else if (iter_issue && rd_first) begin
      perf_gap_q <= {{(PERF_W - 1) {1'b0}}, 1'b1};
      perf_started_q <= 1'b1;
      if (perf_started_q && (code_q == CODE_SEL_B)) begin
        perf_layer_cycles_b_q <= perf_layer_cycles_b_q + perf_gap_q;
        perf_layers_b_q <= perf_layers_b_q + 1'b1;
      end else if (perf_started_q) begin
        perf_layer_cycles_q <= perf_layer_cycles_q + perf_gap_q;
        perf_layers_q <= perf_layers_q + 1'b1;
      end
    end else begin
      perf_gap_q <= perf_gap_q + 1'b1;
    end
  end

endmodule

`default_nettype wire
