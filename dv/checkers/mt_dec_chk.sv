`default_nettype none

// layer sequencer: phase control and the done channel
module mt_lseq_chk (
    input wire clk,
    input wire rst_n,
    input wire iter_issue,
    input wire stopping,
    input wire w3_write,
    input wire done_push,
    input wire done_in_stop,
    input wire crc_last,
    input wire crc_wait_q,
    input wire syn_crc_valid,
    input wire sweep_token,
    input wire sweep_phase
);

  // the done offer holds until taken
  a_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) done_push && done_in_stop |=> done_push)
  else $error("%m: done offer withdrawn");

  // one crc result for each last information block sent
  a_crc_result_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) syn_crc_valid |-> crc_wait_q)
  else $error("%m: crc result without its last block");

  a_crc_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) crc_last |-> !crc_wait_q)
  else $error("%m: a second last block sent before the crc result");

  c_sweep_token_after_kill :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_token && !sweep_phase);

  c_read_stall :
  cover property (@(posedge clk) disable iff (!rst_n) w3_write && iter_issue);

  c_read_after_stop :
  cover property (@(posedge clk) disable iff (!rst_n) iter_issue && stopping);

endmodule

// read stream: the hazard scoreboard
module mt_lseq_rd_chk #(
    parameter int BLOCKS  = 144,
    parameter int BLOCK_W = 8,
    parameter int CIRC_W  = 9,
    parameter int COL_W   = 8
) (
    input wire clk,
    input wire rst_n,
    input wire cgo_take,
    input wire iter_finished,
    input wire [BLOCKS-1:0] pending_q,
    input wire iter_issue,
    input wire sweep_issue,
    input wire [BLOCK_W-1:0] rd_col,
    input wire w2_valid,
    input wire [BLOCK_W-1:0] w2_col,
    input wire [CIRC_W-1:0] rd_k,
    input wire [COL_W-1:0] rd_circ_col,
    input wire [COL_W-1:0] rd_next_col,
    input wire code,
    input wire col_reading,
    input wire rd_first,
    input wire [3:0] rd_layer,
    input wire rd_slot,
    input wire finalize,
    input wire finalize_slot
);

  `include "mt_code.vh"

  // column of a circulant of the code, zero past the last one
  function automatic logic [CODE_COL_W-1:0] table_col(input logic code_b, input int k);
    if (code_b) begin
      return (k < CODE_B_CIRCS) ? CODE_B_CIRC_COL[k*CODE_COL_W+:CODE_COL_W] : '0;
    end
    return (k < CODE_CIRCS) ? CODE_CIRC_COL[k*CODE_COL_W+:CODE_COL_W] : '0;
  endfunction

  // the columns looked up ahead are those of the current and the next circulant in layer reads
  a_circ_col_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_reading |->
    rd_circ_col == table_col(code, int'(rd_k)) && rd_next_col == table_col(code, int'(rd_k) + 1))
  else $error("%m: circulant %0d of code %0d has columns %0d and %0d looked up ahead", rd_k,
               code, rd_circ_col, rd_next_col);

  // slots of the last layer issued and the last layer finalized in this invocation
  logic issued_any_q;
  logic issued_slot_q;
  logic finalized_any_q;
  logic finalized_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_any_q <= 1'b0;
      issued_slot_q <= 1'b0;
      finalized_any_q <= 1'b0;
      finalized_slot_q <= 1'b0;
    end else if (cgo_take) begin
      issued_any_q <= 1'b0;
      finalized_any_q <= 1'b0;
    end else begin
      if (iter_issue && rd_first) begin
        issued_any_q <= 1'b1;
        issued_slot_q <= rd_slot;
      end
      if (finalize) begin
        finalized_any_q <= 1'b1;
        finalized_slot_q <= finalize_slot;
      end
    end
  end

  // consecutive layers take different check state slots, across the iteration wrap too
  a_slot_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
    iter_issue && rd_first && issued_any_q |-> rd_slot != issued_slot_q)
  else $error("%m: a layer issued in slot %0d after a layer of the same slot", rd_slot);

  a_finalize_slot_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
    finalize && finalized_any_q |-> finalize_slot != finalized_slot_q)
  else $error("%m: a layer finalized in slot %0d after a layer of the same slot", finalize_slot);

  // an odd layer count starts the next iteration in the second slot
  c_first_layer_second_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    iter_issue && rd_first && (rd_layer == '0) && rd_slot);

  // the scoreboard is empty at every load
  a_scoreboard_empty_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) cgo_take |-> (pending_q == '0))
  else $error("%m: pending-write bits %h set at a load", pending_q);

  // a stop mid-layer still reads the layer to its end, so its dropped writes clear every bit
  a_scoreboard_empty_after_iterations :
  assert property (@(posedge clk) disable iff (!rst_n) iter_finished |-> (pending_q == '0))
  else $error("%m: pending-write bits %h set after the iterations", pending_q);

  // no read of a block with a write pending
  a_no_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (iter_issue || sweep_issue) |-> !pending_q[rd_col])
  else $error("%m: read of block %0d with its write pending", rd_col);

  // every layer write, landed or dropped, has its pending bit
  a_write_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n) w2_valid |-> pending_q[w2_col])
  else $error("%m: write of block %0d without a pending bit", w2_col);

endmodule

// write phase
module mt_lseq_wr_chk (
    input wire clk,
    input wire rst_n,
    input wire finalize,
    input wire finalize_slot,
    input wire [1:0] wr_active_q,
    input wire w2_valid,
    input wire w2_drop,
    input wire w2_iter_end,
    input wire decide,
    input wire writer_waits
);

  // a finalized layer never takes over a slot that is still writing
  a_writer_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) finalize |-> !wr_active_q[finalize_slot])
  else $error("%m: slot %0d finalized while its writer is active", finalize_slot);

  // the syndrome's verdict comes exactly three cycles after w2 of an iteration's last write
  a_verdict_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    w2_valid && !w2_drop && w2_iter_end |-> ##3 decide)
  else $error("%m: no verdict three cycles after an iteration's last write");

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide |-> $past(w2_valid && !w2_drop && w2_iter_end, 3))
  else $error("%m: verdict without an iteration's last write");

  c_dropped_write :
  cover property (@(posedge clk) disable iff (!rst_n) w2_valid && w2_drop);

  c_held_write :
  cover property (@(posedge clk) disable iff (!rst_n) writer_waits);

endmodule

// unload and credits
module mt_lseq_ul_chk (
    input wire clk,
    input wire rst_n,
    input wire s4_unload,
    input wire shf_post_valid,
    input wire rsp_take,
    input wire [3:0] outstanding_q,
    input wire lc_push,
    input wire lc_in_stop,
    input wire lwr_push,
    input wire lwr_in_stop,
    input wire hwr_push,
    input wire hwr_in_stop
);

  // an unload read meets its posterior
  a_unload_has_posterior :
  assert property (@(posedge clk) disable iff (!rst_n) s4_unload |-> shf_post_valid)
  else $error("%m: unload read at stage 4 without its posterior");

  // responses only for issued reads, and credits keep every queue from stopping
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> (outstanding_q != 0))
  else $error("%m: llr response without a read in flight");

  a_lc_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) lc_push |-> !lc_in_stop)
  else $error("%m: channel llr queue full");

  a_lwr_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) lwr_push |-> !lwr_in_stop)
  else $error("%m: llr write queue full");

  a_hwr_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) hwr_push |-> !hwr_in_stop)
  else $error("%m: hard-decision write queue full");

endmodule

// Memories of the decoder. The posterior memory, the check sign store and the Q
// buffer are 1R1W register files, which return undefined data for a read of the
// word written on the same edge, and the check magnitude store is a one-port
// macro. The design keeps every read apart from a write of the same word, and it
// uses read data only in the cycle after the read.
module mt_dec_mem_chk #(
    parameter int BLOCK_W = 8,
    parameter int CIRC_W  = 9
) (
    input wire clk,
    input wire rst_n,
    input wire post_re,
    input wire [BLOCK_W-1:0] post_raddr,
    input wire post_we,
    input wire [BLOCK_W-1:0] post_waddr,
    input wire sign_re,
    input wire [CIRC_W-1:0] sign_raddr,
    input wire sign_we,
    input wire [CIRC_W-1:0] sign_waddr,
    input wire mag_ce,
    input wire mag_we,
    input wire mag_load
);

  // the scoreboard holds a read of a block until the write of its last layer has landed
  a_post_read_apart_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_re && post_we |-> (post_raddr != post_waddr))
  else $error("%m: posterior block %0d read and written on one edge", post_raddr);

  // a circulant's signs are read once an iteration and written four cycles after the read
  a_sign_read_apart_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    sign_re && sign_we |-> (sign_raddr != sign_waddr))
  else $error("%m: check sign word %0d read and written on one edge", sign_raddr);

  // the one-port store answers only a read, and its data is taken in the next cycle
  a_mag_load_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) mag_load |-> $past(mag_ce && !mag_we))
  else $error("%m: check state loaded in a cycle that follows no read of the store");

  c_post_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) post_re && post_we);

  c_sign_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) sign_re && sign_we);

endmodule

// Q buffer of the check node array
module mt_cnu_chk #(
    parameter int ADDR_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire re,
    input wire [ADDR_W-1:0] raddr,
    input wire we,
    input wire [ADDR_W-1:0] waddr
);

  // a layer's reads write a position of its slot's half only after that slot's
  // writer has read it, so a read never meets the write of its word
  a_qbuf_read_apart_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) re && we |-> (raddr != waddr))
  else $error("%m: Q buffer word %0d read and written on one edge", raddr);

  c_qbuf_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) re && we);

endmodule

module mt_synd_chk #(
    parameter int LANES = 256
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire w2_valid,
    input wire w2_parity_set,
    input wire [LANES-1:0] w2_flip,
    input wire [1:0] changed_any
);

  // a write that changed a hard decision keeps its iteration from converging
  a_change_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
    w2_valid && (|w2_flip) && !start |=> changed_any[$past(w2_parity_set)])
  else $error("%m: changed hard decision not recorded for parity set %0d", $past(w2_parity_set));

  c_change_recorded :
  cover property (@(posedge clk) disable iff (!rst_n) w2_valid && (|w2_flip));

endmodule

// Channels between the decoder's units. No consumer stalls, so every stop stays
// low, and channels that a unit joins arrive in the same cycle.
module mt_dec_chan_chk #(
    parameter int STOPS = 20
) (
    input wire clk,
    input wire rst_n,
    input wire [STOPS-1:0] stops,
    input wire seq_check_valid,
    input wire shf_post_valid,
    input wire shf_sign_valid,
    input wire seq_synd_read,
    input wire shf_hard_valid,
    input wire seq_wtag_valid,
    input wire cnu_flip_valid,
    input wire cnu_post_valid,
    input wire post_load,
    input wire mag_re,
    input wire cnu_state_valid
);

  a_never_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stops == '0)
  else $error("%m: an internal channel stopped (%b)", stops);

  a_check_join :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_check_valid |-> shf_post_valid && shf_sign_valid)
  else $error("%m: read tags without their posterior or check signs");

  a_sign_join :
  assert property (@(posedge clk) disable iff (!rst_n) shf_sign_valid |-> seq_check_valid)
  else $error("%m: check signs without read tags");

  a_synd_join :
  assert property (@(posedge clk) disable iff (!rst_n) seq_synd_read |-> shf_hard_valid)
  else $error("%m: syndrome tags without hard decisions");

  a_write_join :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wtag_valid == cnu_flip_valid)
  else $error("%m: write tags and flips apart");

  a_post_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(post_load && cnu_post_valid))
  else $error("%m: load and layer update write the posterior together");

  a_mag_port_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(mag_re && cnu_state_valid))
  else $error("%m: check state read and written together");

endmodule

`default_nettype wire

bind mt_lseq mt_lseq_chk u_mt_lseq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iter_issue(iter_issue),
    .stopping(killed_q || converged_q),
    .w3_write(seq_wtag_valid),
    .done_push(done_push),
    .done_in_stop(done_in_stop),
    .crc_last(crc_last),
    .crc_wait_q(crc_wait_q),
    .syn_crc_valid(syn_crc_valid),
    .sweep_token(syn_sweep_valid),
    .sweep_phase(phase_q == PH_SWEEP)
);

bind mt_lseq_rd mt_lseq_rd_chk #(
    .BLOCKS (BLOCKS),
    .BLOCK_W(BLOCK_W),
    .CIRC_W (CODE_CIRC_W),
    .COL_W  (CODE_COL_W)
) u_mt_lseq_rd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cgo_take(cgo_take),
    .iter_finished(iter_finished),
    .pending_q(pending_q),
    .iter_issue(iter_issue),
    .sweep_issue(sweep_issue),
    .rd_col(rd_col),
    .w2_valid(w2_valid),
    .w2_col(w2_col),
    .rd_k(rd_k_q),
    .rd_circ_col(rd_circ_col_q),
    .rd_next_col(rd_next_col_q),
    .code(code_q),
    .col_reading(col_reading),
    .rd_first(rd_first),
    .rd_layer(rd_layer_q),
    .rd_slot(rd_slot),
    .finalize(finalize),
    .finalize_slot(finalize_slot)
);

bind mt_lseq_wr mt_lseq_wr_chk u_mt_lseq_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .finalize(finalize),
    .finalize_slot(finalize_slot),
    .wr_active_q(wr_active_q),
    .w2_valid(wp_valid_q[2]),
    .w2_drop(wp_drop_q[2]),
    .w2_iter_end(wp_iter_end_q[2]),
    .decide(decide),
    .writer_waits(wr_active_q[wr_slot_q] && writer_held && !w0_drop)
);

bind mt_lseq_ul mt_lseq_ul_chk u_mt_lseq_ul_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s4_unload(s4_unload),
    .shf_post_valid(shf_post_valid),
    .rsp_take(rsp_take),
    .outstanding_q(outstanding_q),
    .lc_push(rsp_take && !phase_load),
    .lc_in_stop(lc_in_stop),
    .lwr_push(ul_take && !hard_unload),
    .lwr_in_stop(lwr_in_stop),
    .hwr_push(ul_take && hard_unload),
    .hwr_in_stop(hwr_in_stop)
);

bind mt_dec mt_dec_mem_chk #(
    .BLOCK_W(BLOCK_W),
    .CIRC_W (CODE_CIRC_W)
) u_mt_dec_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .post_re(post_re),
    .post_raddr(post_raddr),
    .post_we(post_load || cnu_post_valid),
    .post_waddr(post_waddr),
    .sign_re(sign_re),
    .sign_raddr(sign_raddr),
    .sign_we(cnu_qsign_valid),
    .sign_waddr(sign_waddr),
    .mag_ce(mag_re || cnu_state_valid),
    .mag_we(cnu_state_valid),
    .mag_load(seq_load_valid)
);

bind mt_dec mt_dec_chan_chk #(
    .STOPS(16)
) u_mt_dec_chan_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stops({
      seq_shift_stop,
      shf_post_stop,
      shf_hard_stop,
      shf_sign_stop,
      seq_check_stop,
      seq_load_stop,
      seq_write_stop,
      cnu_qsign_stop,
      cnu_state_stop,
      cnu_post_stop,
      cnu_flip_stop,
      seq_synd_stop,
      seq_wtag_stop,
      seq_crc_stop,
      syn_verdict_stop,
      syn_sweep_stop || syn_crc_stop
    }),
    .seq_check_valid(seq_check_valid),
    .shf_post_valid(shf_post_valid),
    .shf_sign_valid(shf_sign_valid),
    .seq_synd_read(seq_synd_valid && !seq_synd_data[0]),
    .shf_hard_valid(shf_hard_valid),
    .seq_wtag_valid(seq_wtag_valid),
    .cnu_flip_valid(cnu_flip_valid),
    .cnu_post_valid(cnu_post_valid),
    .post_load(post_load),
    .mag_re(mag_re),
    .cnu_state_valid(cnu_state_valid)
);

bind mt_cnu mt_cnu_chk #(
    .ADDR_W(QBUF_ADDR_W)
) u_mt_cnu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .re(seq_write_valid),
    .raddr(qbuf_raddr),
    .we(s5_valid_q),
    .waddr(qbuf_waddr)
);

bind mt_synd mt_synd_chk #(
    .LANES(LANES)
) u_mt_synd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .w2_valid(w2_valid),
    .w2_parity_set(w2_parity_set),
    .w2_flip(cnu_flip_data),
    .changed_any(changed_any_q)
);

bind mt_dec mt_chan_chk #(
    .WIDTH(CGO_W)
) u_cgo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sch_cgo_valid),
    .stop (sch_cgo_stop),
    .data (sch_cgo_data)
);

bind mt_dec mt_chan_chk #(
    .WIDTH(CDONE_W)
) u_cdone_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(dec_cdone_valid),
    .stop (dec_cdone_stop),
    .data (dec_cdone_data)
);

bind mt_dec mt_chan_chk #(
    .WIDTH(BA_REQ_W)
) u_lrd_req_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(dec_lrd_req_valid),
    .stop (dec_lrd_req_stop),
    .data (dec_lrd_req_data)
);

bind mt_dec mt_chan_chk #(
    .WIDTH(BA_LLR_WR_W)
) u_lwr_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(dec_lwr_valid),
    .stop (dec_lwr_stop),
    .data (dec_lwr_data)
);

bind mt_dec mt_chan_chk #(
    .WIDTH(HD_WR_W)
) u_hwr_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(dec_hwr_valid),
    .stop (dec_hwr_stop),
    .data (dec_hwr_data)
);
