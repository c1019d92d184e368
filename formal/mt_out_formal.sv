`default_nettype none

module mt_out_formal #(
    parameter int NUM_SLOTS = 3
) (
    input wire clk,
    input wire rst_n,

    input wire sch_cpl_valid,
    input wire [57:0] sch_cpl_data,
    input wire reg_qab_valid,
    input wire [7:0] reg_qab_data,
    input wire sch_kill_out_valid,
    input wire [2:0] sch_kill_out_data,
    input wire sch_live_valid,
    input wire [7:0] sch_live_seq,
    input wire out_rel_stop,
    input wire out_rec_stop,
    input wire out_hrd_req_stop,
    input wire sbf_hrd_rsp_valid,
    input wire [255:0] sbf_hrd_rsp_data,
    input wire m_axis_tready,
    input wire [20:0] cfg_lms,
    input wire lms_place_free,

    // scheduler model: a sector is bound to a slot, or a recovery job
    input wire bind_valid,
    input wire [2:0] bind_slot,
    input wire bind_recovery,

    // ABORT of the register block, any tag in any cycle
    input wire okill_valid,
    input wire [7:0] okill_tag,

    // rebuild model: a command, its completion, its beats and its kill
    input wire rebuild_go,
    input wire [7:0] rebuild_tag,
    input wire oec_rcp_valid,
    input wire [2:0] rcp_status,
    input wire rcp_status_only,
    input wire rcp_code,
    input wire oec_rbt_valid,
    input wire [128:0] oec_rbt_data,
    input wire rkill_valid
);

  `include "mt_params.vh"

  wire [RCP_W-1:0] oec_rcp_data;
  logic [TAG_W-1:0] rb_tag_q;

  // the tag of the abort checker, any value, fixed from the first cycle
  logic [TAG_W-1:0] watch_tag;
  always @(posedge clk) watch_tag <= watch_tag;

  wire sch_cpl_stop;
  wire reg_qab_stop;
  wire sch_kill_out_stop;
  wire out_rel_valid;
  wire [REL_W-1:0] out_rel_data;
  wire out_rec_valid;
  wire [REC_W-1:0] out_rec_data;
  wire out_hrd_req_valid;
  wire [HD_REQ_W-1:0] out_hrd_req_data;
  wire sbf_hrd_rsp_stop;
  wire m_axis_tvalid;
  wire [HD_WORD_W/2-1:0] m_axis_tdata;
  wire [HD_WORD_W/16-1:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [OUT_TUSER_W-1:0] m_axis_tuser;
  wire out_col_valid;
  wire [COL_W-1:0] out_col_data;
  wire oec_rcp_stop;
  wire oec_rbt_stop;
  wire out_rdone;
  wire [1:0] out_lms_places;

  mt_out #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .sch_cpl_valid(sch_cpl_valid),
      .sch_cpl_stop(sch_cpl_stop),
      .sch_cpl_data(sch_cpl_data),
      .reg_qab_valid(reg_qab_valid),
      .reg_qab_stop(reg_qab_stop),
      .reg_qab_data(reg_qab_data),
      .sch_kill_out_valid(sch_kill_out_valid),
      .sch_kill_out_stop(sch_kill_out_stop),
      .sch_kill_out_data(sch_kill_out_data),
      .sch_live_valid(sch_live_valid),
      .sch_live_seq(sch_live_seq),
      .out_rel_valid(out_rel_valid),
      .out_rel_stop(out_rel_stop),
      .out_rel_data(out_rel_data),
      .out_rec_valid(out_rec_valid),
      .out_rec_stop(out_rec_stop),
      .out_rec_data(out_rec_data),
      .out_hrd_req_valid(out_hrd_req_valid),
      .out_hrd_req_stop(out_hrd_req_stop),
      .out_hrd_req_data(out_hrd_req_data),
      .sbf_hrd_rsp_valid(sbf_hrd_rsp_valid),
      .sbf_hrd_rsp_stop(sbf_hrd_rsp_stop),
      .sbf_hrd_rsp_data(sbf_hrd_rsp_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .reg_member_map({(NUM_SLOTS * MB_W) {1'b0}}),
      .out_col_valid(out_col_valid),
      .out_col_stop(1'b0),
      .out_col_data(out_col_data),
      .oec_rcp_valid(oec_rcp_valid),
      .oec_rcp_stop(oec_rcp_stop),
      .oec_rcp_data(oec_rcp_data),
      .oec_rbt_valid(oec_rbt_valid),
      .oec_rbt_stop(oec_rbt_stop),
      .oec_rbt_data(oec_rbt_data),
      .out_rdone(out_rdone),
      .reg_rkill_valid(rkill_valid),
      .reg_rkill_tag(rb_tag_q),
      .reg_okill_valid(okill_valid),
      .reg_okill_tag(okill_tag),
      .cfg_lms(cfg_lms),
      .lms_place_free(lms_place_free),
      .out_lms_places(out_lms_places)
  );

  wire [SLOT_W-1:0] cpl_slot = sch_cpl_data[CPL_SLOT_LSB+:SLOT_W];
  wire [SEQ_W-1:0] cpl_seq = sch_cpl_data[CPL_SEQ_LSB+:SEQ_W];
  wire [STATUS_W-1:0] cpl_status = sch_cpl_data[CPL_STATUS_LSB+:STATUS_W];
  wire rel_xfer = out_rel_valid && !out_rel_stop;
  wire req_xfer = out_hrd_req_valid && !out_hrd_req_stop;

  function automatic logic older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // reset in the first cycle
  logic started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Scheduler model. A bound sector is live from its binding to its release
  // and takes the next sequence number. A recovery job is never live and
  // takes the next number when it completes.
  logic [NUM_SLOTS-1:0] live_q;
  logic [NUM_SLOTS-1:0] recovery_q;
  logic [NUM_SLOTS-1:0] done_q;
  logic [NUM_SLOTS-1:0] in_order_q;
  logic [NUM_SLOTS-1:0] kill_ok_q;
  logic [SEQ_W-1:0] seq_q[NUM_SLOTS];
  logic [SEQ_W-1:0] seq_next_q;
  logic model_live_valid_q;
  logic [SEQ_W-1:0] model_live_seq_q;
  logic [2:0] reads_q;
  logic qab_retry_q;
  logic [7:0] qab_data_q;

  // oldest live sector, registered as in the scheduler
  logic live_any;
  logic [SEQ_W-1:0] live_oldest;
  always @(*) begin
    live_any = |live_q;
    live_oldest = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (live_q[s]) begin
        live_oldest = seq_q[s];
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (live_q[s] && older(seq_q[s], live_oldest)) begin
        live_oldest = seq_q[s];
      end
    end
  end

  // The scheduler dispatches oldest first, so every sector in flight lies
  // within a few numbers of the newest. A bind that would stretch the window
  // past SEQ_WINDOW is left out.
  localparam int SEQ_WINDOW = 8;
  logic too_far;
  always @(*) begin
    too_far = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if ((live_q[s] || done_q[s]) && 8'(seq_next_q - seq_q[s]) >= SEQ_WINDOW - 1) begin
        too_far = 1'b1;
      end
    end
  end

  wire slot_idle = bind_slot < NUM_SLOTS && !live_q[bind_slot] && !recovery_q[bind_slot] &&
      !done_q[bind_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      recovery_q <= '0;
      done_q <= '0;
      in_order_q <= '0;
      kill_ok_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        seq_q[s] <= '0;
      end
      seq_next_q <= '0;
      model_live_valid_q <= 1'b0;
      model_live_seq_q <= '0;
      reads_q <= '0;
      qab_retry_q <= 1'b0;
      qab_data_q <= '0;
    end else begin
      model_live_valid_q <= live_any;
      model_live_seq_q <= live_oldest;
      reads_q <= reads_q + req_xfer - sbf_hrd_rsp_valid;
      qab_retry_q <= reg_qab_valid && reg_qab_stop;
      qab_data_q <= reg_qab_data;
      if (bind_valid && !bind_recovery) begin
        seq_next_q <= seq_next_q + 1'b1;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (bind_valid && bind_slot == s) begin
          live_q[s] <= !bind_recovery;
          recovery_q[s] <= bind_recovery;
          seq_q[s] <= seq_next_q;
          kill_ok_q[s] <= 1'b0;
        end
        if (sch_cpl_valid && cpl_slot == s) begin
          done_q[s] <= 1'b1;
          in_order_q[s] <= sch_cpl_data[CPL_IN_ORDER_LSB];
          seq_q[s] <= cpl_seq;
          kill_ok_q[s] <= 1'b1;
        end
        if (sch_kill_out_valid && sch_kill_out_data == s) begin
          kill_ok_q[s] <= 1'b0;
        end
        if (rel_xfer && out_rel_data[REL_SLOT_LSB+:SLOT_W] == s) begin
          live_q[s] <= 1'b0;
          recovery_q[s] <= 1'b0;
          done_q[s] <= 1'b0;
        end
      end
    end
  end

  // environment: the channel rules of the scheduler, the register block and
  // the sample buffer
  always @(*) begin
    if (rst_n) begin
      if (bind_valid) begin
        assume (slot_idle && !too_far);
      end
      if (sch_cpl_valid) begin
        assume (cpl_slot < NUM_SLOTS && (live_q[cpl_slot] || recovery_q[cpl_slot]) &&
                !done_q[cpl_slot] && !(bind_valid && bind_slot == cpl_slot));
        assume (cpl_seq == (recovery_q[cpl_slot] ? seq_next_q : seq_q[cpl_slot]));
        assume (!recovery_q[cpl_slot] || !sch_cpl_data[CPL_IN_ORDER_LSB]);
        assume (cpl_status <= ST_FORMAT_ERROR);
        assume (sch_cpl_data[CPL_DATA_LSB] == (cpl_status == ST_GOOD ||
                cpl_status == ST_FAILED || cpl_status == ST_MISCORRECTED));
        assume (sch_cpl_data[CPL_NORMAL_LSB] == !recovery_q[cpl_slot]);
      end
      // mt_lms frees only a place that was taken
      if (lms_place_free) begin
        assume (out_lms_places != '0);
      end
      if (sch_kill_out_valid) begin
        assume (sch_kill_out_data < NUM_SLOTS && (kill_ok_q[sch_kill_out_data] ||
                sch_cpl_valid && cpl_slot == sch_kill_out_data));
      end
      assume (sch_live_valid == model_live_valid_q && sch_live_seq == model_live_seq_q);
      if (sbf_hrd_rsp_valid) begin
        assume (reads_q != '0);
      end
      if (qab_retry_q) begin
        assume (reg_qab_valid && reg_qab_data == qab_data_q);
      end
    end
  end

  // Rebuild model, one at a time as the register block accepts them. A
  // rebuild holds its tag from its command to its record. A new command comes
  // no sooner than the second cycle after the record and after the done pulse
  // of the one before, and its kill at most once from the third cycle after
  // the command, as two-cycle APB accesses space them.
  logic rb_active_q;
  logic rb_killed_q;
  logic rb_offered_q;
  logic rb_sent_q;
  logic rb_stream_q;
  logic rb_data_q;
  logic rb_code_q;
  logic rb_rdone_q;
  logic [1:0] rb_age_q;
  logic [1:0] rb_free_q;
  logic [1:0] rb_idle_q;
  logic [8:0] rb_beats_q;
  logic rcp_retry_q;
  logic [RCP_W-1:0] rcp_retry_data_q;
  logic rbt_retry_q;
  logic [RBT_W-1:0] rbt_retry_data_q;

  assign oec_rcp_data = {rcp_code, rcp_status_only, rcp_status, rb_tag_q};
  wire rcp_xfer = oec_rcp_valid && !oec_rcp_stop;
  wire rbt_xfer = oec_rbt_valid && !oec_rbt_stop;
  wire rbt_last = oec_rbt_data[RBT_LAST_LSB];
  wire rb_record = out_rec_valid && !out_rec_stop && out_rec_data[REC_TAG_LSB+:TAG_W] == rb_tag_q;
  wire [8:0] rb_last_beat = rb_code_q == CODE_SEL_B ? 9'(OUT_BEATS_B - 1) : 9'(OUT_BEATS - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_active_q <= 1'b0;
      rb_tag_q <= '0;
      rb_killed_q <= 1'b0;
      rb_offered_q <= 1'b0;
      rb_sent_q <= 1'b0;
      rb_stream_q <= 1'b0;
      rb_data_q <= 1'b0;
      rb_code_q <= 1'b0;
      rb_rdone_q <= 1'b1;
      rb_age_q <= '0;
      rb_free_q <= 2'd3;
      rb_idle_q <= 2'd3;
      rb_beats_q <= '0;
      rcp_retry_q <= 1'b0;
      rcp_retry_data_q <= '0;
      rbt_retry_q <= 1'b0;
      rbt_retry_data_q <= '0;
    end else begin
      rcp_retry_q <= oec_rcp_valid && oec_rcp_stop;
      rcp_retry_data_q <= oec_rcp_data;
      rbt_retry_q <= oec_rbt_valid && oec_rbt_stop;
      rbt_retry_data_q <= oec_rbt_data;
      if (rb_age_q != 2'd3) begin
        rb_age_q <= rb_age_q + 1'b1;
      end
      if (!rb_active_q && rb_free_q != 2'd3) begin
        rb_free_q <= rb_free_q + 1'b1;
      end
      if (rb_idle_q != 2'd3) begin
        rb_idle_q <= rb_idle_q + 1'b1;
      end
      if (rkill_valid) begin
        rb_killed_q <= 1'b1;
      end
      if (oec_rcp_valid && !rb_offered_q) begin
        rb_offered_q <= 1'b1;
        rb_stream_q <= !rcp_status_only;
        rb_data_q <= !rcp_status_only;
        rb_code_q <= rcp_code;
      end
      if (rcp_xfer) begin
        rb_sent_q <= 1'b1;
      end
      if (rbt_xfer) begin
        rb_beats_q <= rb_beats_q + 1'b1;
        if (rbt_last) begin
          rb_stream_q <= 1'b0;
        end
      end
      if (rb_record && rb_active_q) begin
        rb_active_q <= 1'b0;
        rb_free_q <= '0;
      end
      if (out_rdone) begin
        rb_rdone_q <= 1'b1;
        rb_idle_q <= '0;
      end
      if (rebuild_go) begin
        rb_active_q <= 1'b1;
        rb_tag_q <= rebuild_tag;
        rb_killed_q <= 1'b0;
        rb_offered_q <= 1'b0;
        rb_sent_q <= 1'b0;
        rb_stream_q <= 1'b0;
        rb_data_q <= 1'b0;
        rb_rdone_q <= 1'b0;
        rb_age_q <= '0;
        rb_beats_q <= '0;
      end
    end
  end

  // Tags of rebuilds have bit 7 set and those of sectors and queued aborts
  // clear, which stands for the register block keeping every tag in use once.
  always @(*) begin
    if (rst_n) begin
      if (rebuild_go) begin
        assume (!rb_active_q && rb_rdone_q && rb_free_q != '0 && rb_idle_q != '0 && !rb_stream_q &&
                rebuild_tag[TAG_W-1] && (rebuild_tag != watch_tag || !u_abort_chk.in_use_q));
      end
      if (sch_cpl_valid) begin
        assume (!sch_cpl_data[CPL_TAG_LSB+TAG_W-1]);
      end
      if (reg_qab_valid) begin
        assume (!reg_qab_data[TAG_W-1]);
      end
      if (oec_rcp_valid) begin
        assume (rb_active_q && !rb_sent_q && !rebuild_go);
        assume (rcp_status_only ? rcp_status == ST_ABORTED && rb_killed_q :
                rcp_status == ST_RECOVERED || rcp_status == ST_RECOVERY_MISMATCH);
      end
      if (rcp_retry_q) begin
        assume (oec_rcp_valid && oec_rcp_data == rcp_retry_data_q);
      end
      if (oec_rbt_valid) begin
        assume (rb_stream_q && !rebuild_go);
        assume (rbt_last == (rb_beats_q == rb_last_beat) || rbt_last && rb_killed_q);
      end
      if (rbt_retry_q) begin
        assume (oec_rbt_valid && oec_rbt_data == rbt_retry_data_q);
      end
      if (rkill_valid) begin
        assume (rb_active_q && !rb_killed_q && rb_age_q >= 2'd2 && !rebuild_go);
      end
    end
  end

  // An in-order packet starts only when every older live sector has left.
  // This needs the scheduler model, so it is proved here only.
  wire [SLOT_W-1:0] start_index = u_out.u_table.pick_slot_q;
  logic older_live;
  always @(*) begin
    older_live = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (s != start_index && live_q[s] && older(seq_q[s], seq_q[start_index])) begin
        older_live = 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n && u_out.start_slot && start_index < NUM_SLOTS && in_order_q[start_index]) begin
      a_in_order_oldest_live : assert (!older_live);
    end
  end

  // Lemmas that tie the checker's and the model's state to the unit's own,
  // so that the properties above become inductive.
  wire [SLOT_W-1:0] rec_main_slot = u_out.u_rec_eb.main_data_q[REC_SLOT_LSB+:SLOT_W];
  wire [SLOT_W-1:0] rec_skid_slot = u_out.u_rec_eb.skid_data_q[REC_SLOT_LSB+:SLOT_W];
  wire [STATUS_W-1:0] rec_main_status = u_out.u_rec_eb.main_data_q[REC_STATUS_LSB+:STATUS_W];
  wire [STATUS_W-1:0] rec_skid_status = u_out.u_rec_eb.skid_data_q[REC_STATUS_LSB+:STATUS_W];
  wire rec_main = u_out.u_rec_eb.main_valid_q;
  wire rec_skid = u_out.u_rec_eb.skid_valid_q;
  wire engine_busy = u_out.eng_q != 2'd0;
  wire [1:0] head = u_out.u_chk.sent_head_q;
  wire [1:0] skid_at = head + 2'(rec_main);
  wire [1:0] cur_at = head + 2'(rec_main) + 2'(rec_skid);
  wire [SLOT_W-1:0] cur_slot = u_out.cur_slotless_q ? '1 : u_out.cur_slot_q;

  logic [NUM_SLOTS-1:0] pick_older;
  always @(*) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pick_older[s] = u_out.u_chk.eligible_q[s] &&
          older(u_out.u_chk.seq_q[s], u_out.u_chk.seq_q[u_out.u_table.pick_slot_q]);
    end
  end

  always @(*) begin
    if (rst_n) begin
      l_rec_skid : assert (!rec_skid || rec_main);
      l_sent_count : assert (u_out.u_chk.sent_count_q == 3'(rec_main) + 3'(rec_skid) +
                             3'(engine_busy));
      if (rec_main) begin
        l_rec_main_slot : assert (u_out.u_chk.sent_slot_q[head] == rec_main_slot);
        l_rec_main_killed : assert (!u_out.u_chk.sent_killed_q[head] ||
                                    rec_main_status == ST_ABORTED);
      end
      if (rec_skid) begin
        l_rec_skid_slot : assert (u_out.u_chk.sent_slot_q[skid_at] == rec_skid_slot);
        l_rec_skid_killed : assert (!u_out.u_chk.sent_killed_q[skid_at] ||
                                    rec_skid_status == ST_ABORTED);
      end
      if (engine_busy) begin
        l_cur_slot : assert (u_out.u_chk.sent_slot_q[cur_at] == cur_slot);
        l_cur_killed : assert (u_out.u_chk.sent_killed_q[cur_at] == u_out.u_chk.packet_killed_q);
        if (u_out.u_chk.packet_killed_q) begin
          if (u_out.cur_rebuilt_q) begin
            l_cur_rebuilt_killed : assert (u_out.cur_cut_q || !u_out.cur_data_q ||
                                           u_out.u_oec.kept_q && u_out.u_oec.kept_tag_q == u_out.cur_tag_q &&
                                           u_out.eng_q == 2'd1 && !u_out.m_valid_q && u_out.beat_q == '0);
          end else begin
            l_cur_aborted : assert (u_out.cur_status_q == ST_ABORTED && !u_out.cur_data_q);
          end
          if (u_out.eng_q == 2'd2) begin
            l_last_aborted : assert (u_out.last_status_q == ST_ABORTED);
          end
        end
      end
      if (u_out.u_table.pick_valid_q && !u_out.u_table.pick_qab_q) begin
        l_pick : assert (u_out.u_table.pick_slot_q < NUM_SLOTS &&
                         u_out.u_chk.eligible_q[u_out.u_table.pick_slot_q] && pick_older == '0);
      end
    end
  end

  // release buffer, engine and output register
  wire rel_main = u_out.u_rel_eb.main_valid_q;
  wire rel_skid = u_out.u_rel_eb.skid_valid_q;
  wire [SLOT_W-1:0] rel_main_slot = u_out.u_rel_eb.main_data_q[REL_SLOT_LSB+:SLOT_W];
  wire [SLOT_W-1:0] rel_skid_slot = u_out.u_rel_eb.skid_data_q[REL_SLOT_LSB+:SLOT_W];
  wire engine_send = u_out.eng_q == 2'd1;
  wire engine_last = u_out.eng_q == 2'd2;

  always @(*) begin
    if (rst_n) begin
      l_rel_skid : assert (!rel_skid || rel_main);
      l_rel_main_slot : assert (!rel_main || rel_main_slot < NUM_SLOTS);
      l_rel_skid_slot : assert (!rel_skid || rel_skid_slot < NUM_SLOTS &&
                                rel_skid_slot != rel_main_slot);
      l_pick_slot : assert (u_out.u_table.pick_slot_q < NUM_SLOTS);
      l_engine : assert (u_out.eng_q != 2'd3);
      l_idle_quiet : assert (engine_busy || !u_out.m_valid_q);
      l_send_beat : assert (!(engine_send && u_out.m_valid_q && u_out.m_last_q));
      l_last_beat : assert (!(engine_last && u_out.m_valid_q) || u_out.m_last_q);
      l_packets : assert (u_out.u_chk.packets_q == 3'(rec_main) + 3'(rec_skid) +
                          3'(engine_last && !u_out.m_valid_q));
      l_sent_tail : assert (u_out.u_chk.sent_tail_q == 2'(head + u_out.u_chk.sent_count_q));
      l_qab_count : assert (u_out.u_chk.qab_waiting_q == 4'(u_out.u_table.qab_count_q) &&
                            u_out.u_table.qab_count_q <= 3'd4);
      if (engine_busy && !u_out.cur_slotless_q) begin
        l_cur_entry : assert (u_out.cur_slot_q < NUM_SLOTS &&
                              u_out.u_table.ent_valid_q[u_out.cur_slot_q] &&
                              u_out.u_table.ent_active_q[u_out.cur_slot_q]);
      end
    end
  end

  // tags of the records, the packet in progress and the slotless aborts
  wire [TAG_W-1:0] rec_main_tag = u_out.u_rec_eb.main_data_q[REC_TAG_LSB+:TAG_W];
  wire [TAG_W-1:0] rec_skid_tag = u_out.u_rec_eb.skid_data_q[REC_TAG_LSB+:TAG_W];
  wire [2:0] qab_count = u_out.u_table.qab_count_q;

  always @(*) begin
    if (rst_n) begin
      l_qab_pointers : assert (u_out.u_table.qab_tail_q == 2'(u_out.u_table.qab_head_q + qab_count) &&
                               u_out.u_chk.qab_tail_q == 3'(u_out.u_chk.qab_head_q + qab_count));
      if (rec_main) begin
        l_rec_main_tag : assert (u_out.u_chk.sent_tag_q[head] == rec_main_tag);
      end
      if (rec_skid) begin
        l_rec_skid_tag : assert (u_out.u_chk.sent_tag_q[skid_at] == rec_skid_tag);
      end
      if (engine_busy) begin
        l_cur_tag : assert (u_out.u_chk.sent_tag_q[cur_at] == u_out.cur_tag_q);
      end
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_qab_lemma
    wire [1:0] at = 2'(u_out.u_table.qab_head_q + i);
    wire [2:0] chk_at = 3'(u_out.u_chk.qab_head_q + i);
    wire rebuilt = u_out.u_table.qab_rebuilt_q[at];
    wire only = u_out.u_table.qab_status_only_q[at];
    wire [STATUS_W-1:0] status = u_out.u_table.qab_status_q[at];
    always @(*) begin
      if (rst_n && i < qab_count) begin
        l_qab_tag : assert (u_out.u_chk.qab_tag_q[3'(u_out.u_chk.qab_head_q + i)] ==
                            u_out.u_table.qab_tag_q[2'(u_out.u_table.qab_head_q + i)]);
        l_qab_code : assert (u_out.u_chk.qab_code_q[3'(u_out.u_chk.qab_head_q + i)] ==
                             u_out.u_table.qab_code_q[2'(u_out.u_table.qab_head_q + i)]);
        l_qab_rebuilt : assert (u_out.u_chk.qab_rebuilt_q[chk_at] == rebuilt &&
                                u_out.u_chk.qab_only_q[chk_at] == only && u_out.u_chk.qab_status_q[chk_at] == status);
        l_qab_rebuilt_tag : assert (u_out.u_table.qab_tag_q[at][TAG_W-1] == rebuilt &&
                                    (!rebuilt || u_out.u_table.qab_tag_q[at] == rb_tag_q && only == !rb_data_q &&
                                     u_out.u_table.qab_code_q[at] == rb_code_q));
        l_qab_okilled : assert (!u_out.u_chk.qab_okilled_q[chk_at] || u_out.u_table.qab_killed_q[at]);
        l_qab_status : assert (only ? status == ST_ABORTED :
                               rebuilt && (status == ST_RECOVERED || status == ST_RECOVERY_MISMATCH));
      end
    end
  end

  // codes of the entries, records and packet, and the beat count of a data packet
  wire [CODE_SEL_W-1:0] rec_main_code = u_out.u_rec_eb.main_data_q[REC_CODE_LSB+:CODE_SEL_W];
  wire [CODE_SEL_W-1:0] rec_skid_code = u_out.u_rec_eb.skid_data_q[REC_CODE_LSB+:CODE_SEL_W];
  wire [8:0] last_beat = u_out.cur_code_q == CODE_SEL_B ? 9'(OUT_BEATS_B - 1) : 9'(OUT_BEATS - 1);
  wire data_on_offer = u_out.m_valid_q && !u_out.m_cut_q && !u_out.m_user_q[OU_STATUS_ONLY_LSB];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_code_lemma
    always @(*) begin
      if (rst_n) begin
        l_entry_code : assert (u_out.u_chk.code_q[s] == u_out.u_table.ent_code_q[s]);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (rec_main) begin
        l_rec_main_code : assert (u_out.u_chk.sent_code_q[head] == rec_main_code);
      end
      if (rec_skid) begin
        l_rec_skid_code : assert (u_out.u_chk.sent_code_q[skid_at] == rec_skid_code);
      end
      if (engine_busy) begin
        l_cur_code : assert (u_out.u_chk.sent_code_q[cur_at] == u_out.cur_code_q &&
                             u_out.u_chk.packet_code_q == u_out.cur_code_q &&
                             u_out.u_chk.packet_last_beat_q == last_beat);
      end
      if (engine_send && u_out.cur_data_q) begin
        l_send_beats : assert (u_out.u_chk.packet_beats_q + 9'(u_out.m_valid_q) == u_out.beat_q &&
                               u_out.beat_q <= last_beat);
      end
      if (engine_busy && u_out.cur_slotless_q) begin
        l_slotless_status : assert (u_out.cur_rebuilt_q ? (u_out.cur_data_q ? u_out.cur_status_q == ST_RECOVERED ||
                                                          u_out.cur_status_q == ST_RECOVERY_MISMATCH :
                                                          u_out.cur_status_q == ST_ABORTED) :
                                    !u_out.cur_data_q && u_out.cur_status_q == ST_ABORTED);
      end
      if (u_out.m_valid_q && u_out.m_cut_q) begin
        l_cut_status : assert (u_out.m_user_q[OU_STATUS_LSB+:STATUS_W] == ST_ABORTED &&
                               !u_out.m_user_q[OU_STATUS_ONLY_LSB]);
      end
      if (engine_send && u_out.m_valid_q) begin
        l_send_data : assert (u_out.cur_data_q && data_on_offer);
      end
      if (engine_last && data_on_offer) begin
        l_last_beats : assert (u_out.cur_data_q && u_out.u_chk.packet_beats_q == last_beat &&
                               u_out.beat_q == last_beat + 1'b1);
      end
    end
  end

  // kept ABORT tags, and the packet of a tag that met one
  for (genvar k = 0; k < 5; k++) begin : g_okill_lemma
    always @(*) begin
      if (rst_n) begin
        l_okill_hold : assert (u_out.u_chk.okill_seen_q[k] == u_out.u_table.okill_hold_q[k] &&
                               u_out.u_chk.okill_seen_tag_q[k] == u_out.u_table.okill_hold_tag_q[k]);
      end
    end
  end

  always @(*) begin
    if (rst_n && engine_busy && u_out.u_chk.packet_okilled_q) begin
      l_okill_packet : assert (u_out.beat_q == '0 &&
                               (u_out.u_chk.packet_beats_q == '0 || engine_last && !u_out.m_valid_q) &&
                               (u_out.cur_rebuilt_q ? u_out.cur_cut_q :
                                !u_out.cur_data_q && u_out.cur_status_q == ST_ABORTED));
      if (u_out.m_valid_q) begin
        l_okill_beat : assert (u_out.m_last_q && u_out.m_user_q[OU_STATUS_ONLY_LSB] &&
                               u_out.m_user_q[OU_STATUS_LSB+:STATUS_W] == ST_ABORTED);
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lemma
    wire waiting = u_out.u_chk.waiting_q[s];
    wire releasing = rel_main && rel_main_slot == s || rel_skid && rel_skid_slot == s;
    always @(*) begin
      if (rst_n) begin
        l_active : assert (u_out.u_table.ent_active_q[s] == (engine_busy && !u_out.cur_slotless_q &&
                                                   u_out.cur_slot_q == s));
        l_unreleased : assert (u_out.u_chk.unreleased_q[s] ==
                               (u_out.u_table.ent_valid_q[s] || releasing) &&
                               !(u_out.u_table.ent_valid_q[s] && releasing));
        l_done : assert (done_q[s] == u_out.u_chk.unreleased_q[s] &&
                         !(live_q[s] && recovery_q[s]) &&
                         (!done_q[s] || live_q[s] || recovery_q[s]));
        l_waiting : assert (waiting == (u_out.u_table.ent_valid_q[s] && !u_out.u_table.ent_active_q[s]));
        l_window : assert (!(live_q[s] || done_q[s]) ||
                           8'(seq_next_q - seq_q[s]) < SEQ_WINDOW);
        if (model_live_valid_q && live_q[s]) begin
          l_live_oldest : assert (!older(seq_q[s], model_live_seq_q));
        end
        l_okilled : assert (!u_out.u_chk.okilled_q[s] || waiting && u_out.u_table.ent_killed_q[s]);
        if (waiting) begin
          l_entry : assert (u_out.u_table.ent_seq_q[s] == u_out.u_chk.seq_q[s] &&
                            u_out.u_table.ent_tag_q[s] == u_out.u_chk.tag_q[s] &&
                            u_out.u_table.ent_in_order_q[s] == u_out.u_chk.in_order_q[s] &&
                            (u_out.u_table.ent_killed_q[s] || !u_out.u_chk.killed_q[s]));
          l_model : assert (u_out.u_chk.seq_q[s] == seq_q[s] && done_q[s] &&
                            u_out.u_chk.in_order_q[s] == in_order_q[s]);
          l_in_order_live : assert (!in_order_q[s] || live_q[s]);
        end
      end
    end
  end

  // training decisions: the checker's shadow fields, its queues of decisions
  // and the records and releases on their way
  wire ended = engine_last && !u_out.m_valid_q;
  wire cur_rel = ended && !u_out.cur_slotless_q;
  wire [REC_W-1:0] rec_main_data = u_out.u_rec_eb.main_data_q;
  wire [REC_W-1:0] rec_skid_data = u_out.u_rec_eb.skid_data_q;
  wire [REL_W-1:0] rel_main_data = u_out.u_rel_eb.main_data_q;
  wire [REL_W-1:0] rel_skid_data = u_out.u_rel_eb.skid_data_q;
  wire [1:0] lms_rec_head = u_out.u_lms_chk.rec_head_q;
  wire [1:0] lms_rel_head = u_out.u_lms_chk.rel_head_q;
  wire [1:0] lms_rec_skid = lms_rec_head + 2'(rec_main);
  wire [1:0] lms_rec_cur = lms_rec_head + 2'(rec_main) + 2'(rec_skid);
  wire [1:0] lms_rel_skid = lms_rel_head + 2'(rel_main);
  wire [1:0] lms_rel_cur = lms_rel_head + 2'(rel_main) + 2'(rel_skid);

  function automatic logic rel_match(input logic [REL_W-1:0] data, input logic [1:0] index);
    rel_match = data[REL_SLOT_LSB+:SLOT_W] == u_out.u_lms_chk.rel_slot_q[index] &&
        data[REL_TRAIN_LSB] == u_out.u_lms_chk.rel_train_q[index] &&
        (!data[REL_TRAIN_LSB] ||
         data[REL_READERS_LSB+:READERS] == u_out.u_lms_chk.rel_readers_q[index] &&
         data[REL_MU_LSB+:LMS_MU_W] == u_out.u_lms_chk.rel_mu_q[index] &&
         data[REL_EPOCH_LSB+:LMS_EPOCH_W] == u_out.u_lms_chk.rel_epoch_q[index]);
  endfunction

  always @(*) begin
    if (rst_n) begin
      l_lms_rec_count : assert (u_out.u_lms_chk.rec_count_q == 3'(rec_main) + 3'(rec_skid) + 3'(ended) &&
                                u_out.u_lms_chk.rec_tail_q == 2'(lms_rec_head + u_out.u_lms_chk.rec_count_q));
      l_lms_rel_count : assert (u_out.u_lms_chk.rel_count_q == 3'(rel_main) + 3'(rel_skid) + 3'(cur_rel) &&
                                u_out.u_lms_chk.rel_tail_q == 2'(lms_rel_head + u_out.u_lms_chk.rel_count_q));
      if (rec_main) begin
        l_lms_rec_main : assert (rec_main_data[REC_TRAINED_LSB] == u_out.u_lms_chk.rec_train_q[lms_rec_head] &&
                                 rec_main_data[REC_VERSION_LSB+:8] == u_out.u_lms_chk.rec_version_q[lms_rec_head]);
      end
      if (rec_skid) begin
        l_lms_rec_skid : assert (rec_skid_data[REC_TRAINED_LSB] == u_out.u_lms_chk.rec_train_q[lms_rec_skid] &&
                                 rec_skid_data[REC_VERSION_LSB+:8] == u_out.u_lms_chk.rec_version_q[lms_rec_skid]);
      end
      if (ended) begin
        l_lms_rec_cur : assert (u_out.train_q == u_out.u_lms_chk.rec_train_q[lms_rec_cur] &&
                                u_out.cur_version_q == u_out.u_lms_chk.rec_version_q[lms_rec_cur]);
      end
      if (rel_main) begin
        l_lms_rel_main : assert (rel_match(rel_main_data, lms_rel_head));
      end
      if (rel_skid) begin
        l_lms_rel_skid : assert (rel_match(rel_skid_data, lms_rel_skid));
      end
      if (cur_rel) begin
        l_lms_rel_cur : assert (rel_match({u_out.train_epoch_q, u_out.train_mu_q, u_out.train_readers_q,
                                           u_out.train_q, u_out.cur_slot_q}, lms_rel_cur));
      end
      if (engine_busy) begin
        l_lms_packet : assert (u_out.u_lms_chk.packet_normal_q == u_out.cur_normal_q &&
                               u_out.u_lms_chk.packet_mode_q == u_out.cur_mode_q &&
                               u_out.u_lms_chk.packet_version_q == u_out.cur_version_q &&
                               u_out.u_lms_chk.packet_slotted_q == !u_out.cur_slotless_q &&
                               (u_out.cur_slotless_q || u_out.u_lms_chk.packet_slot_q == u_out.cur_slot_q));
      end
      if (u_out.cur_slotless_q) begin
        l_lms_slotless : assert (!u_out.cur_normal_q && u_out.cur_version_q == '0);
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lms_lemma
    always @(*) begin
      if (rst_n && u_out.u_table.ent_valid_q[s]) begin
        l_lms_entry : assert (u_out.u_lms_chk.normal_q[s] == u_out.u_table.ent_normal_q[s] &&
                              u_out.u_lms_chk.mode_q[s] == u_out.u_table.ent_mode_q[s] &&
                              u_out.u_lms_chk.version_q[s] == u_out.u_table.ent_version_q[s]);
      end
    end
  end

  // No slot is a member of a group, so nothing is collected.
  always @(*) begin
    if (rst_n) begin
      l_col_quiet : assert (!u_out.cur_collect_q && !u_out.m_collect_q &&
                            !u_out.u_oec.u_col_eb.main_valid_q && !u_out.u_oec.u_col_eb.skid_valid_q &&
                            !u_out.u_chk.packet_collect_q && u_out.u_chk.col_count_q == '0 &&
                            !u_out.u_chk.col_open_q && !u_out.u_chk.hold_ok_q);
    end
  end

  // the rebuild model's completion is at one place in the unit, under its tag
  wire rbd_wait = u_out.u_oec.wait_q;
  wire rbd_owed = u_out.u_oec.owed_q;
  wire rbd_leaving = engine_last && !u_out.m_valid_q && u_out.cur_rebuilt_q;
  wire rcp_main = u_out.u_oec.u_rcp_eb.main_valid_q;
  wire rcp_skid = u_out.u_oec.u_rcp_eb.skid_valid_q;
  wire [TAG_W-1:0] rcp_main_tag = u_out.u_oec.u_rcp_eb.main_data_q[RCP_TAG_LSB+:TAG_W];
  wire [TAG_W-1:0] rcp_skid_tag = u_out.u_oec.u_rcp_eb.skid_data_q[RCP_TAG_LSB+:TAG_W];
  wire rb_engine = engine_busy && u_out.cur_rebuilt_q;
  wire rb_rec_main = rec_main && rec_main_tag[TAG_W-1];
  wire rb_rec_skid = rec_skid && rec_skid_tag[TAG_W-1];
  logic [3:0] rb_qab;
  always @(*) begin
    for (int i = 0; i < 4; i++) begin
      rb_qab[i] = i < qab_count && u_out.u_table.qab_rebuilt_q[2'(u_out.u_table.qab_head_q + i)];
    end
  end
  wire [3:0] rb_copies = 4'(rcp_main) + 4'(rcp_skid) + 4'($countones(rb_qab)) + 4'(rb_engine) +
      4'(rb_rec_main) + 4'(rb_rec_skid);
  wire rb_started = rb_engine || rb_rec_main || rb_rec_skid;

  function automatic logic rcp_fields_ok(input logic [RCP_W-1:0] data);
    logic [STATUS_W-1:0] status;
    status = data[RCP_STATUS_LSB+:STATUS_W];
    rcp_fields_ok = data[RCP_STATUS_ONLY_LSB] == !rb_data_q && data[RCP_CODE_LSB] == rb_code_q &&
        (data[RCP_STATUS_ONLY_LSB] ? status == ST_ABORTED :
         status == ST_RECOVERED || status == ST_RECOVERY_MISMATCH);
  endfunction
  wire rbt_main = u_out.u_oec.u_rbt_eb.main_valid_q;
  wire rbt_skid = u_out.u_oec.u_rbt_eb.skid_valid_q;
  wire rbt_main_last = u_out.u_oec.u_rbt_eb.main_data_q[RBT_LAST_LSB];
  wire rbt_skid_last = u_out.u_oec.u_rbt_eb.skid_data_q[RBT_LAST_LSB];
  logic [NUM_SLOTS-1:0] entry_tag_high;
  always @(*) begin
    for (int e = 0; e < NUM_SLOTS; e++) begin
      entry_tag_high[e] = u_out.u_table.ent_tag_q[e][TAG_W-1];
    end
  end

  always @(*) begin
    if (rst_n) begin
      l_rb_copies : assert (rb_copies == 4'(rb_active_q && rb_sent_q));
      l_rb_tags : assert ((!rcp_main || rcp_main_tag == rb_tag_q) && (!rcp_skid || rcp_skid_tag == rb_tag_q) &&
                          (!rb_engine || u_out.cur_tag_q == rb_tag_q) &&
                          (!rb_rec_main || rec_main_tag == rb_tag_q) && (!rb_rec_skid || rec_skid_tag == rb_tag_q));
      l_late_count : assert (u_out.u_oec.late_count_q <= 3'd4 &&
                             u_out.u_oec.record_q == (rb_rec_main || rb_rec_skid) &&
                             (!(rb_started || rbd_wait || u_out.u_oec.rdone_q) ||
                              u_out.u_oec.tag_q == rb_tag_q));
      if (!rb_rdone_q && !rbd_wait && !u_out.u_oec.rdone_q && u_out.u_oec.late_count_q != '0) begin
        l_late_before : assert (4'(rb_age_q) + 4'(u_out.u_oec.late_count_q) <= 4'd2);
      end
      if (rcp_main) begin
        l_rcp_main : assert (rcp_fields_ok(u_out.u_oec.u_rcp_eb.main_data_q));
      end
      if (rcp_skid) begin
        l_rcp_skid : assert (rcp_fields_ok(u_out.u_oec.u_rcp_eb.skid_data_q));
      end
      l_rb_offered : assert (!rb_sent_q || rb_offered_q);
      l_rb_stream : assert ((!rb_stream_q || rb_offered_q && rb_data_q && rb_beats_q <= rb_last_beat) &&
                            rb_beats_q <= rb_last_beat + 9'd1 &&
                            (rb_rdone_q ? !u_out.u_chk.rbt_last_seen_q :
                             u_out.u_chk.rbt_last_seen_q == (rb_offered_q && rb_data_q && !rb_stream_q)));
      l_rbt_entries : assert ((!rbt_main || rb_offered_q && rb_data_q && !rb_rdone_q) &&
                              (!rb_data_q || rb_offered_q) && (!rb_rdone_q || !rb_stream_q) &&
                              (!(rbt_main && rbt_main_last) || !rbt_skid && !rb_stream_q) &&
                              (!(rbt_skid && rbt_skid_last) || !rb_stream_q) && (!rbt_skid || rbt_main));
      if (rbd_wait) begin
        l_rbt_owed : assert (u_out.u_chk.rbd_owed_q == rb_data_q &&
                             (rbd_owed || !rbt_main) &&
                             (!rbd_owed || rb_stream_q || rbt_main && rbt_main_last || rbt_skid && rbt_skid_last));
      end
      if (!rbd_wait && !u_out.u_oec.rdone_q && !rb_rdone_q) begin
        l_rbt_before : assert (9'(rbt_main) + 9'(rbt_skid) == rb_beats_q &&
                               (!rb_data_q || rb_stream_q || (rbt_skid ? rbt_skid_last : rbt_main && rbt_main_last)));
      end
      if (u_out.u_oec.rbd_sending) begin
        l_rbt_sending : assert (u_out.beat_q + 9'(rbt_main) + 9'(rbt_skid) == rb_beats_q &&
                                rb_code_q == u_out.cur_code_q && rb_beats_q <= rb_last_beat + 9'd1);
      end
      l_rb_tag : assert (!rb_active_q || rb_tag_q[TAG_W-1]);
      l_rb_engine : assert (!engine_busy || u_out.cur_tag_q[TAG_W-1] == u_out.cur_rebuilt_q &&
                            (!u_out.cur_rebuilt_q || u_out.cur_data_q == rb_data_q &&
                             u_out.cur_code_q == rb_code_q));
      l_entry_tag : assert ((entry_tag_high & u_out.u_table.ent_valid_q) == '0);
      if (rb_offered_q && !rb_sent_q) begin
        l_rb_retry : assert (rcp_retry_q && rcp_retry_data_q[RCP_TAG_LSB+:TAG_W] == rb_tag_q);
      end
      if (rbd_wait || u_out.u_oec.rdone_q) begin
        l_rb_waiting : assert (!rb_rdone_q && u_out.u_oec.tag_q == rb_tag_q && rb_sent_q && !rcp_main &&
                               !rcp_skid && rb_qab == '0);
      end
      if (!rb_rdone_q && !rbd_wait && !u_out.u_oec.rdone_q) begin
        l_rb_before : assert (rb_active_q && !rb_started);
      end
      if (rb_rdone_q) begin
        l_rb_after : assert (!rbd_wait && !u_out.u_oec.rdone_q && !rcp_main && !rcp_skid && rb_qab == '0 &&
                             !rb_engine && (!rb_active_q || rb_rec_main || rb_rec_skid));
      end
    end
  end

  // rebuild at the output against the checker's view of it

  always @(*) begin
    if (rst_n) begin
      if (rb_rec_main || rb_rec_skid || rbd_leaving) begin
        l_rb_left : assert (u_out.u_chk.left_q && u_out.u_chk.left_record_q && u_out.u_chk.left_tag_q == rb_tag_q);
      end
      l_kill_rb : assert (!u_out.u_chk.kill_q || !rb_rdone_q && u_out.u_chk.kill_tag_q == rb_tag_q);
      if (u_out.u_chk.kill_q && !u_out.u_oec.rdone_q) begin
        l_kept : assert (u_out.u_oec.kept_q && u_out.u_oec.kept_tag_q == u_out.u_chk.kill_tag_q);
      end
      l_rbd_owed_wait : assert ((!rbd_owed || rbd_wait) &&
                                (!u_out.u_chk.rbd_left_q || u_out.u_chk.rbd_pending_q));
      l_rbd_pending : assert (u_out.u_chk.rbd_pending_q == (rbd_wait || u_out.u_oec.rdone_q));
      if (rbd_wait || u_out.u_oec.rdone_q) begin
        l_rbd_rdone_tag : assert (u_out.u_chk.rbd_tag_q == u_out.u_oec.tag_q);
      end
      if (rbd_wait) begin
        l_rbd_tag : assert (u_out.u_chk.rbd_tag_q == u_out.u_oec.tag_q && !u_out.u_oec.late_q);
        l_rbd_owed : assert ((!rbd_owed || u_out.u_chk.rbd_owed_q) &&
                             (rbd_owed || !u_out.u_chk.rbd_owed_q || u_out.u_chk.rbt_last_seen_q));
        l_rbd_left : assert (u_out.u_chk.rbd_left_q == (u_out.u_oec.left_q || rbd_leaving) &&
                             u_out.u_oec.left_q != (engine_busy && u_out.cur_rebuilt_q));
      end
      if (u_out.u_oec.rdone_q) begin
        l_rbd_done : assert (u_out.u_chk.rbd_left_q);
      end
    end
  end

  // abort cut point, followed for one tag

  mt_out_abort_chk u_abort_chk (
      .clk(clk),
      .rst_n(rst_n),
      .watch_tag(watch_tag),
      .cpl_valid(sch_cpl_valid),
      .cpl_tag(sch_cpl_data[CPL_TAG_LSB+:TAG_W]),
      .qab_valid(reg_qab_valid),
      .qab_stop(reg_qab_stop),
      .qab_tag(reg_qab_data),
      .rcp_valid(oec_rcp_valid),
      .rcp_stop(oec_rcp_stop),
      .rcp_tag(rb_tag_q),
      .rec_valid(out_rec_valid),
      .rec_stop(out_rec_stop),
      .rec_tag(out_rec_data[REC_TAG_LSB+:TAG_W]),
      .okill_valid(okill_valid),
      .okill_tag(okill_tag),
      .rkill_valid(rkill_valid),
      .rkill_tag(rb_tag_q),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_last(m_axis_tlast),
      .m_user(m_axis_tuser),
      .m_data(m_axis_tdata)
  );

  // The watched tag is in use once at a time, from its completion to its
  // record, as the register block keeps it.
  wire cpl_watch = sch_cpl_valid && sch_cpl_data[CPL_TAG_LSB+:TAG_W] == watch_tag;
  wire qab_watch = reg_qab_valid && reg_qab_data == watch_tag;

  always @(*) begin
    if (rst_n) begin
      if (cpl_watch || qab_watch) begin
        assume (!u_abort_chk.in_use_q && !(cpl_watch && qab_watch));
      end
    end
  end

  // where the watched tag is: table entries, slotless queue, engine, records
  wire watch_engine = engine_busy && u_out.cur_tag_q == watch_tag;
  wire watch_rec_main = rec_main && rec_main_tag == watch_tag;
  wire watch_rec_skid = rec_skid && rec_skid_tag == watch_tag;
  wire watch_rcp_main = u_out.u_oec.u_rcp_eb.main_valid_q &&
      u_out.u_oec.u_rcp_eb.main_data_q[RCP_TAG_LSB+:TAG_W] == watch_tag;
  wire watch_rcp_skid = u_out.u_oec.u_rcp_eb.skid_valid_q &&
      u_out.u_oec.u_rcp_eb.skid_data_q[RCP_TAG_LSB+:TAG_W] == watch_tag;
  logic [NUM_SLOTS-1:0] watch_entry;
  logic [3:0] watch_qab;
  always @(*) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      watch_entry[s] = u_out.u_table.ent_valid_q[s] && u_out.u_table.ent_tag_q[s] == watch_tag;
    end
    for (int i = 0; i < 4; i++) begin
      watch_qab[i] = i < qab_count &&
          u_out.u_table.qab_tag_q[2'(u_out.u_table.qab_head_q + i)] == watch_tag;
    end
  end
  wire [3:0] watch_copies = 4'($countones(watch_entry)) + 4'($countones(watch_qab)) +
      4'(watch_engine && u_out.cur_slotless_q) + 4'(watch_rec_main) + 4'(watch_rec_skid) + 4'(watch_rcp_main) + 4'(watch_rcp_skid);

  wire first_offer = u_out.m_valid_q && !u_abort_chk.held_q && u_out.u_chk.packet_beats_q == '0;
  wire not_offered = engine_send && !u_out.m_valid_q && u_out.u_chk.packet_beats_q == '0;
  wire left_all = engine_last && !u_out.m_valid_q;

  always @(*) begin
    if (rst_n) begin
      l_beat_tag : assert (!u_out.m_valid_q || u_out.m_user_q[OU_TAG_LSB+:TAG_W] == u_out.cur_tag_q);
      l_status_packet : assert (!(engine_send && !u_out.cur_data_q) || u_out.beat_q == '0 &&
                                u_out.u_chk.packet_beats_q == '0 && !u_out.m_valid_q);
      l_beat_count : assert (!engine_busy || 10'(u_out.u_chk.packet_beats_q) + 10'(u_out.m_valid_q) <=
                             10'(last_beat) + 10'd1 && (u_out.cur_data_q ||
                             10'(u_out.u_chk.packet_beats_q) + 10'(u_out.m_valid_q) <= 10'd1));
      l_cut_due : assert (!(engine_busy && u_out.u_chk.packet_cut_due_q) || u_out.cur_cut_q);
      l_cut_last : assert (!(engine_last && u_out.m_valid_q && u_out.cur_cut_q && u_out.cur_rebuilt_q) ||
                           u_out.m_user_q[OU_STATUS_LSB+:STATUS_W] == ST_ABORTED);
      l_cut_data : assert (!(u_out.m_valid_q && u_out.m_cut_q) || u_out.cur_data_q && u_out.beat_q != '0 &&
                           u_out.u_chk.packet_beats_q == u_out.beat_q);
      if (engine_busy) begin
        l_cur_packet : assert (u_out.u_chk.packet_rebuilt_q == u_out.cur_rebuilt_q &&
                               u_out.u_chk.packet_tag_q == u_out.cur_tag_q &&
                               (!u_out.cur_rebuilt_q || u_out.cur_slotless_q &&
                                u_out.u_chk.packet_status_q == u_out.cur_status_q &&
                                u_out.u_chk.packet_only_q == !u_out.cur_data_q &&
                                u_out.cur_passes_q == '0 && u_out.cur_iters_q == '0 &&
                                u_out.cur_unsat_q == '0));
      end
      if (u_out.m_valid_q) begin
        l_beat_fields : assert (u_out.m_user_q[OU_PASSES_LSB+:PASS_W] == u_out.cur_passes_q &&
                                u_out.m_user_q[OU_ITERS_LSB+:ITER_W] == u_out.cur_iters_q &&
                                (u_out.m_cut_q || u_out.m_user_q[OU_STATUS_ONLY_LSB] ||
                                 u_out.m_user_q[OU_STATUS_LSB+:STATUS_W] == u_out.cur_status_q &&
                                 u_out.m_user_q[OU_UNSAT_LSB+:UNSAT_W] == u_out.cur_unsat_q));
        if (u_out.m_user_q[OU_STATUS_ONLY_LSB]) begin
          l_only_beat : assert ((!u_out.cur_data_q || u_out.cur_cut_q) && u_out.beat_q == '0 &&
                                u_out.u_chk.packet_beats_q == '0 && u_out.m_last_q && engine_last);
        end
        if (u_out.cur_rebuilt_q && u_out.m_user_q[OU_STATUS_ONLY_LSB]) begin
          l_rebuilt_only : assert (u_out.m_user_q[OU_STATUS_LSB+:STATUS_W] == ST_ABORTED &&
                                   u_out.m_user_q[OU_UNSAT_LSB+:UNSAT_W] == '0);
        end
      end
      l_cut_beat : assert (!(u_out.m_valid_q && u_out.m_cut_q) || u_out.m_last_q && u_out.m_data_q == '0);
      if (engine_busy && !u_out.cur_slotless_q) begin
        l_active_tag : assert (u_out.u_table.ent_tag_q[u_out.cur_slot_q] == u_out.cur_tag_q);
      end
      l_watch_copies : assert (watch_copies == 4'(u_abort_chk.in_use_q));
      l_watch_state : assert (!(u_abort_chk.pending_q && u_abort_chk.open_q) &&
                              (!u_abort_chk.pending_q || u_abort_chk.in_use_q) &&
                              (!u_abort_chk.open_q || watch_engine) &&
                              (!u_abort_chk.due_q || u_abort_chk.open_q) &&
                              (!u_abort_chk.only_q || u_abort_chk.pending_q || u_abort_chk.open_q));
      l_watch_waiting : assert (watch_qab == '0 && (watch_entry & ~u_out.u_table.ent_active_q) == '0 &&
                                !watch_rcp_main && !watch_rcp_skid ||
                                u_abort_chk.pending_q && !watch_engine);
      l_watch_rebuilt : assert (!u_abort_chk.in_use_q || u_abort_chk.rebuilt_q == watch_tag[TAG_W-1]);
      l_watch_rec : assert (!(watch_rec_main || watch_rec_skid) ||
                            !u_abort_chk.pending_q && !u_abort_chk.open_q);
      if (watch_engine) begin
        l_watch_pending : assert (u_abort_chk.pending_q == (first_offer || not_offered));
        l_watch_open : assert (u_abort_chk.open_q == !(first_offer || not_offered || left_all));
      end
      if (u_abort_chk.due_q) begin
        l_watch_due : assert (engine_send && u_out.cur_cut_q && u_out.cur_data_q && u_out.beat_q != '0 &&
                              (!u_out.m_valid_q || u_abort_chk.held_q) ||
                              engine_last && u_out.m_valid_q && u_out.m_cut_q);
      end
      if (u_abort_chk.only_q) begin
        l_watch_only_entry : assert ((watch_entry & ~u_out.u_table.ent_active_q &
                                      ~u_out.u_table.ent_killed_q) == '0);
        if (u_abort_chk.rebuilt_q) begin
          l_watch_only_kept : assert (u_out.u_oec.kept_q && u_out.u_oec.kept_tag_q == watch_tag);
        end
        l_watch_only_where : assert (watch_engine && (not_offered || first_offer ||
                                                      u_out.m_valid_q && u_abort_chk.open_q) ||
                                     !watch_engine && u_abort_chk.pending_q);
        if (watch_engine && not_offered) begin
          l_watch_only_engine : assert (u_out.cur_cut_q || !u_out.cur_data_q &&
                                        u_out.cur_status_q == ST_ABORTED || u_out.cur_rebuilt_q &&
                                        u_out.u_oec.kept_q && u_out.u_oec.kept_tag_q == watch_tag);
        end
        if (watch_engine && u_out.m_valid_q) begin
          l_watch_only_beat : assert (u_out.m_last_q && u_out.m_user_q[OU_STATUS_ONLY_LSB] &&
                                      u_out.m_user_q[OU_STATUS_LSB+:STATUS_W] == ST_ABORTED &&
                                      u_out.u_chk.packet_beats_q == '0);
        end
      end
    end
  end

  // reachability
  always @(*) begin
    if (rst_n) begin
      c_in_order_pair : cover (u_out.start_slot && in_order_q[start_index] &&
                               |(u_out.u_chk.waiting_q & u_out.u_chk.in_order_q));
      c_killed_start : cover (u_out.start_slot && u_out.u_chk.start_killed);
      c_slotless : cover (out_rec_valid && !out_rec_stop &&
                          out_rec_data[REC_SLOT_LSB+:SLOT_W] == '1);
      c_cut : cover (u_out.kill_cur);
      c_code_b : cover (m_axis_tvalid && m_axis_tuser[OU_CODE_LSB] && out_rec_valid);
      c_okill_late_cpl : cover (sch_cpl_valid && u_out.u_table.cpl_okill && !okill_valid);
      c_okill_late_slq : cover (u_out.u_table.slq_push && u_out.u_table.slq_okill && !okill_valid);
      c_okill_leave : cover (m_axis_tvalid && m_axis_tready && u_out.u_chk.packet_okilled_q &&
                             u_out.u_table.okill_hold_q == '0 && !okill_valid);
    end
  end

endmodule

bind mt_out mt_out_chk #(
    .NUM_SLOTS (NUM_SLOTS),
    .CHECK_TAGS(1'b1)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cpl_valid(sch_cpl_valid),
    .cpl_data(sch_cpl_data),
    .qab_valid(reg_qab_valid),
    .qab_stop(reg_qab_stop),
    .qab_tag(reg_qab_data),
    .kill_valid(sch_kill_out_valid),
    .kill_slot(sch_kill_out_data),
    .live_valid(sch_live_valid),
    .live_seq(sch_live_seq),
    .rel_valid(out_rel_valid),
    .rel_stop(out_rel_stop),
    .rel_slot(out_rel_data[REL_SLOT_LSB+:SLOT_W]),
    .rec_valid(out_rec_valid),
    .rec_stop(out_rec_stop),
    .rec_data(out_rec_data),
    .m_valid(m_axis_tvalid),
    .m_ready(m_axis_tready),
    .m_last(m_axis_tlast),
    .m_user(m_axis_tuser),
    .m_data(m_axis_tdata),
    .member_map(reg_member_map),
    .col_valid(out_col_valid),
    .col_stop(out_col_stop),
    .col_data(out_col_data),
    .rcp_take(rcp_take),
    .rcp_data(rcp_data),
    .rbt_valid(oec_rbt_valid),
    .rbt_stop(oec_rbt_stop),
    .rbt_last(oec_rbt_data[RBT_LAST_LSB]),
    .rkill_valid(reg_rkill_valid),
    .rkill_tag(reg_rkill_tag),
    .rdone(out_rdone),
    .okill_valid(reg_okill_valid),
    .okill_tag(reg_okill_tag),
    .start_slot(start_slot),
    .start_qab(start_qab),
    .start_rebuilt(start_qab && head_rebuilt),
    .start_index(pick_slot),
    .engine_idle(eng_q == ENG_IDLE),
    .engine_send(eng_q == ENG_SEND),
    .m_hold(m_hold)
);

bind mt_out mt_out_lms_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_lms_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cpl_valid(sch_cpl_valid),
    .cpl_data(sch_cpl_data),
    .start_slot(start_slot),
    .start_qab(start_qab),
    .start_index(pick_slot),
    .m_valid(m_axis_tvalid),
    .m_ready(m_axis_tready),
    .m_last(m_axis_tlast),
    .m_user(m_axis_tuser),
    .rec_valid(out_rec_valid),
    .rec_stop(out_rec_stop),
    .rec_data(out_rec_data),
    .rel_valid(out_rel_valid),
    .rel_stop(out_rel_stop),
    .rel_data(out_rel_data),
    .cfg_lms(cfg_lms),
    .place_free(lms_place_free),
    .places(out_lms_places),
    .train(train)
);

`default_nettype wire
