`default_nettype none

module mt_out #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    sch_cpl_valid,
    sch_cpl_stop,
    sch_cpl_data,
    reg_qab_valid,
    reg_qab_stop,
    reg_qab_data,
    sch_kill_out_valid,
    sch_kill_out_stop,
    sch_kill_out_data,
    sch_live_valid,
    sch_live_seq,
    out_rel_valid,
    out_rel_stop,
    out_rel_data,
    out_rec_valid,
    out_rec_stop,
    out_rec_data,
    out_hrd_req_valid,
    out_hrd_req_stop,
    out_hrd_req_data,
    sbf_hrd_rsp_valid,
    sbf_hrd_rsp_stop,
    sbf_hrd_rsp_data,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    reg_member_map,
    out_col_valid,
    out_col_stop,
    out_col_data,
    oec_rcp_valid,
    oec_rcp_stop,
    oec_rcp_data,
    oec_rbt_valid,
    oec_rbt_stop,
    oec_rbt_data,
    out_rdone,
    reg_rkill_valid,
    reg_rkill_tag,
    reg_okill_valid,
    reg_okill_tag,
    cfg_lms,
    lms_place_free,
    out_lms_places
);

  `include "mt_params.vh"

  localparam HD_DEPTH = 4;
  localparam HD_INDEX_W = 2;
  localparam HD_COUNT_W = 3;
  localparam BEAT_W = 9;
  localparam BEAT_DATA_W = HD_WORD_W / 2;
  localparam KEEP_W = BEAT_DATA_W / 8;
  localparam [BLOCK_W-1:0] LAST_BLOCK = INFO_BLOCKS - 1;
  localparam [BLOCK_W-1:0] LAST_BLOCK_B = INFO_BLOCKS_B - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = OUT_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT_B = OUT_BEATS_B - 1;

  // a slotless record carries this slot number
  localparam [SLOT_W-1:0] SLOT_NONE = {SLOT_W{1'b1}};

  // packet engine
  localparam ENG_W = 2;
  localparam [ENG_W-1:0] ENG_IDLE = 2'd0;
  localparam [ENG_W-1:0] ENG_SEND = 2'd1;
  localparam [ENG_W-1:0] ENG_LAST = 2'd2;

  input wire clk;
  input wire rst_n;

  input wire sch_cpl_valid;
  output wire sch_cpl_stop;
  input wire [CPL_W-1:0] sch_cpl_data;

  input wire reg_qab_valid;
  output wire reg_qab_stop;
  input wire [QAB_W-1:0] reg_qab_data;

  input wire sch_kill_out_valid;
  output wire sch_kill_out_stop;
  input wire [KILL_W-1:0] sch_kill_out_data;

  input wire sch_live_valid;
  input wire [SEQ_W-1:0] sch_live_seq;

  output wire out_rel_valid;
  input wire out_rel_stop;
  output wire [REL_W-1:0] out_rel_data;

  output wire out_rec_valid;
  input wire out_rec_stop;
  output wire [REC_W-1:0] out_rec_data;

  output wire out_hrd_req_valid;
  input wire out_hrd_req_stop;
  output wire [HD_REQ_W-1:0] out_hrd_req_data;

  input wire sbf_hrd_rsp_valid;
  output wire sbf_hrd_rsp_stop;
  input wire [HD_WORD_W-1:0] sbf_hrd_rsp_data;

  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [BEAT_DATA_W-1:0] m_axis_tdata;
  output wire [KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tlast;
  output wire [OUT_TUSER_W-1:0] m_axis_tuser;

  input wire [NUM_SLOTS*MB_W-1:0] reg_member_map;

  output wire out_col_valid;
  input wire out_col_stop;
  output wire [COL_W-1:0] out_col_data;

  input wire oec_rcp_valid;
  output wire oec_rcp_stop;
  input wire [RCP_W-1:0] oec_rcp_data;

  input wire oec_rbt_valid;
  output wire oec_rbt_stop;
  input wire [RBT_W-1:0] oec_rbt_data;

  output wire out_rdone;

  input wire reg_rkill_valid;
  input wire [TAG_W-1:0] reg_rkill_tag;

  input wire reg_okill_valid;
  input wire [TAG_W-1:0] reg_okill_tag;

  input wire [LCF_W-1:0] cfg_lms;
  input wire lms_place_free;
  output wire [LMS_PLACES_W-1:0] out_lms_places;

  integer i;

  // readers of a reader mode
  function [READERS-1:0] mode_readers;
    input [MODE_W-1:0] mode;
    begin
      case (mode)
        MODE_READER1: mode_readers = 2'b10;
        MODE_JOINT:   mode_readers = 2'b11;
        default:      mode_readers = 2'b01;
      endcase
    end
  endfunction

  function [OUT_TUSER_W-1:0] sideband;
    input [TAG_W-1:0] tag;
    input [STATUS_W-1:0] status;
    input status_only;
    input [PASS_W-1:0] passes;
    input [ITER_W-1:0] iters;
    input [UNSAT_W-1:0] unsat;
    input [CODE_SEL_W-1:0] code;
    begin
      sideband = {OUT_TUSER_W{1'b0}};
      sideband[OU_TAG_LSB+:TAG_W] = tag;
      sideband[OU_STATUS_LSB+:STATUS_W] = status;
      sideband[OU_STATUS_ONLY_LSB] = status_only;
      sideband[OU_PASSES_LSB+:PASS_W] = passes;
      sideband[OU_ITERS_LSB+:ITER_W] = iters;
      sideband[OU_UNSAT_LSB+:UNSAT_W] = unsat;
      sideband[OU_CODE_LSB+:CODE_SEL_W] = code;
    end
  endfunction

  // packet engine
  reg [ENG_W-1:0] eng_q;
  reg [SLOT_W-1:0] cur_slot_q;
  reg cur_slotless_q;
  reg [TAG_W-1:0] cur_tag_q;
  reg [STATUS_W-1:0] cur_status_q;
  reg [PASS_W-1:0] cur_passes_q;
  reg [ITER_W-1:0] cur_iters_q;
  reg [UNSAT_W-1:0] cur_unsat_q;
  reg cur_held_q;
  reg cur_data_q;
  reg cur_cut_q;
  reg [BEAT_W-1:0] beat_q;
  reg [BLOCK_W-1:0] req_block_q;
  reg [HD_COUNT_W-1:0] pending_q;
  reg [STATUS_W-1:0] last_status_q;
  reg [UNSAT_W-1:0] last_unsat_q;
  reg cur_rebuilt_q;
  reg cur_collect_q;
  reg [OEC_GROUP_W-1:0] cur_group_q;
  reg [OEC_INDEX_W-1:0] cur_member_index_q;
  reg start_late_q;
  reg [LMS_SHADOW_VERSION_W-1:0] cur_version_q;
  reg cur_normal_q;
  reg [MODE_W-1:0] cur_mode_q;
  reg [CODE_SEL_W-1:0] cur_code_q;

  // training decision of the packet, taken at its last beat
  reg train_q;
  reg [READERS-1:0] train_readers_q;
  reg [LMS_MU_W-1:0] train_mu_q;
  reg [LMS_EPOCH_W-1:0] train_epoch_q;
  reg [LMS_PLACES_W-1:0] places_q;

  // hard-decision words read ahead
  reg [HD_WORD_W-1:0] hd_q[0:HD_DEPTH-1];
  reg [HD_INDEX_W-1:0] hd_head_q;
  reg [HD_INDEX_W-1:0] hd_tail_q;
  reg [HD_COUNT_W-1:0] hd_count_q;

  // output register
  reg m_valid_q;
  reg [BEAT_DATA_W-1:0] m_data_q;
  reg m_last_q;
  reg [OUT_TUSER_W-1:0] m_user_q;
  reg m_collect_q;
  reg m_first_q;
  reg m_cut_q;

  // A collected beat waits while the collection buffer is full. mt_oec never
  // stops the channel, so this costs no cycle of the stream.
  wire col_full;
  wire m_hold = m_collect_q && col_full;
  wire m_transfer = m_valid_q && !m_hold && m_axis_tready;

  assign m_axis_tvalid = m_valid_q && !m_hold;
  assign m_axis_tdata = m_data_q;
  assign m_axis_tkeep = {KEEP_W{1'b1}};
  assign m_axis_tlast = m_last_q;
  assign m_axis_tuser = m_user_q;

  // completions, kills and read data are always taken
  assign sch_cpl_stop = 1'b0;
  assign sch_kill_out_stop = 1'b0;
  assign sbf_hrd_rsp_stop = 1'b0;

  wire [SLOT_W-1:0] kill_slot = sch_kill_out_data;

  // completion table and the next packet
  wire rcp_valid;
  wire rcp_take;
  wire [RCP_W-1:0] rcp_data;
  wire rbd_busy;
  wire finish;
  wire start_slot;
  wire start_qab;
  wire [SLOT_W-1:0] pick_slot;
  wire start_killed;
  wire head_killed;
  wire [TAG_W-1:0] pick_tag;
  wire [STATUS_W-1:0] pick_status;
  wire [PASS_W-1:0] pick_passes;
  wire [ITER_W-1:0] pick_iters;
  wire [UNSAT_W-1:0] pick_unsat;
  wire pick_held;
  wire pick_data;
  wire [LMS_SHADOW_VERSION_W-1:0] pick_version;
  wire pick_normal;
  wire [MODE_W-1:0] pick_mode;
  wire [CODE_SEL_W-1:0] pick_code;
  wire head_rebuilt;
  wire [TAG_W-1:0] head_tag;
  wire [STATUS_W-1:0] head_status;
  wire head_status_only;
  wire [CODE_SEL_W-1:0] head_code;

  mt_out_table #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .sch_cpl_valid(sch_cpl_valid),
      .sch_cpl_data(sch_cpl_data),
      .reg_qab_valid(reg_qab_valid),
      .reg_qab_stop(reg_qab_stop),
      .reg_qab_data(reg_qab_data),
      .rcp_valid(rcp_valid),
      .rcp_take(rcp_take),
      .rcp_data(rcp_data),
      .sch_kill_out_valid(sch_kill_out_valid),
      .sch_kill_out_data(sch_kill_out_data),
      .sch_live_valid(sch_live_valid),
      .sch_live_seq(sch_live_seq),
      .reg_okill_valid(reg_okill_valid),
      .reg_okill_tag(reg_okill_tag),
      .engine_idle(eng_q == ENG_IDLE),
      .rebuilt_busy(rbd_busy),
      .done_valid(finish && !cur_slotless_q),
      .done_slot(cur_slot_q),
      .start_slot(start_slot),
      .start_qab(start_qab),
      .pick_slot(pick_slot),
      .pick_killed(start_killed),
      .pick_tag(pick_tag),
      .pick_status(pick_status),
      .pick_passes(pick_passes),
      .pick_iters(pick_iters),
      .pick_unsat(pick_unsat),
      .pick_held(pick_held),
      .pick_data(pick_data),
      .pick_version(pick_version),
      .pick_normal(pick_normal),
      .pick_mode(pick_mode),
      .pick_code(pick_code),
      .head_rebuilt(head_rebuilt),
      .head_tag(head_tag),
      .head_status(head_status),
      .head_status_only(head_status_only),
      .head_code(head_code),
      .head_killed(head_killed)
  );

  // outer code side
  wire kill_valid;
  wire [TAG_W-1:0] kill_tag;
  wire beat_valid;
  wire [OEC_BEAT_W-1:0] beat_data;
  wire start = start_slot || start_qab;

  // member entry of the packet's slot
  reg [MB_W-1:0] member;
  always @* begin
    member = {MB_W{1'b0}};
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      if (cur_slot_q == i[SLOT_W-1:0]) begin
        member = reg_member_map[i*MB_W+:MB_W];
      end
    end
  end

  // kill: cut the packet in progress. A rebuilt packet loads no further data
  // beat on the kill's own edge, so the beat after the one on offer is the cut.
  wire kill_pause;
  wire kill_rebuilt = cur_rebuilt_q && kill_valid && kill_tag == cur_tag_q;
  wire kill_cur = eng_q == ENG_SEND && (sch_kill_out_valid && !cur_slotless_q &&
      kill_slot == cur_slot_q || kill_rebuilt);

  // An ABORT stops every load on the edge on which it takes effect and cuts
  // the packet of its tag there, so the beat on offer is the last one before
  // the cut. The pause keeps the tag compare out of the load enables.
  wire okill_pause = reg_okill_valid;
  wire okill_cur = eng_q == ENG_SEND && reg_okill_valid && reg_okill_tag == cur_tag_q;

  // beats
  wire out_free = !m_valid_q || m_transfer;
  wire hd_empty = hd_count_q == {HD_COUNT_W{1'b0}};
  wire [HD_WORD_W-1:0] hd_head = hd_q[hd_head_q];
  wire [BEAT_DATA_W-1:0] beat_half = beat_q[0] ? hd_head[HD_WORD_W-1:BEAT_DATA_W] :
      hd_head[BEAT_DATA_W-1:0];
  wire started_data = beat_q != {BEAT_W{1'b0}};
  wire send_status = eng_q == ENG_SEND && out_free && !okill_pause &&
      (!cur_data_q || cur_cut_q && !started_data);
  wire send_cut = eng_q == ENG_SEND && out_free && !okill_pause && cur_data_q && cur_cut_q &&
      started_data;
  wire word_ready = cur_rebuilt_q ? beat_valid : !hd_empty;
  wire send_data = eng_q == ENG_SEND && out_free && !okill_pause && cur_data_q && !cur_cut_q &&
      word_ready && !(cur_rebuilt_q && kill_pause);
  // packet length by the code: 264 beats, or 258 for code B
  wire code_b = cur_code_q == CODE_SEL_B;
  wire [BEAT_W-1:0] last_beat = code_b ? LAST_BEAT_B : LAST_BEAT;
  wire [BLOCK_W-1:0] last_block = code_b ? LAST_BLOCK_B : LAST_BLOCK;
  wire send_last = send_data && beat_q == last_beat;
  wire hd_pop = send_data && beat_q[0] && !cur_rebuilt_q;
  wire beat_take = send_data && cur_rebuilt_q;

  wire [STATUS_W-1:0] status_beat_status = cur_cut_q ? ST_ABORTED : cur_status_q;
  wire [UNSAT_W-1:0] status_beat_unsat = cur_cut_q ? {UNSAT_W{1'b0}} : cur_unsat_q;

  reg [OUT_TUSER_W-1:0] beat_user;
  always @* begin
    if (send_status) begin
      beat_user = sideband(cur_tag_q, status_beat_status, 1'b1, cur_passes_q, cur_iters_q,
                           status_beat_unsat, cur_code_q);
    end else if (send_cut) begin
      beat_user = sideband(cur_tag_q, ST_ABORTED, 1'b0, cur_passes_q, cur_iters_q, cur_unsat_q, cur_code_q);
    end else begin
      beat_user = sideband(cur_tag_q, cur_status_q, 1'b0, cur_passes_q, cur_iters_q, cur_unsat_q,
                           cur_code_q);
    end
  end

  wire load_beat = send_status || send_cut || send_data;
  wire load_last = send_status || send_cut || send_last;

  // reads ahead, only while the words fit in the buffer
  wire req_in_stop;
  wire [HD_COUNT_W:0] hd_claimed = hd_count_q + pending_q;
  wire req_want = eng_q == ENG_SEND && cur_data_q && !cur_cut_q && !cur_rebuilt_q &&
      req_block_q <= last_block && hd_claimed < HD_DEPTH;
  wire req_push = req_want && !req_in_stop;

  // A read is offered only while its buffer has room, because a cut ends the
  // reads of the packet and would take a waiting one back.
  mt_eb #(
      .WIDTH(HD_REQ_W)
  ) u_req_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_push),
      .in_stop(req_in_stop),
      .in_data({req_block_q, cur_slot_q}),
      .out_valid(out_hrd_req_valid),
      .out_stop(out_hrd_req_stop),
      .out_data(out_hrd_req_data)
  );

  // a word that arrives after a cut is dropped
  wire hd_keep = sbf_hrd_rsp_valid && eng_q == ENG_SEND && !cur_cut_q;

  // finish: the last beat has left and every read has returned
  wire rec_in_stop;
  wire rel_in_stop;
  assign finish = eng_q == ENG_LAST && !m_valid_q && pending_q == {HD_COUNT_W{1'b0}} &&
      !rec_in_stop && !(rel_in_stop && !cur_slotless_q);

  // an aborted packet never holds its slot
  wire last_aborted = last_status_q == ST_ABORTED;

  reg [REC_W-1:0] rec_data;
  always @* begin
    rec_data = {REC_W{1'b0}};
    rec_data[REC_TAG_LSB+:TAG_W] = cur_tag_q;
    rec_data[REC_STATUS_LSB+:STATUS_W] = last_status_q;
    rec_data[REC_PASSES_LSB+:PASS_W] = cur_passes_q;
    rec_data[REC_ITERS_LSB+:ITER_W] = cur_iters_q;
    rec_data[REC_UNSAT_LSB+:UNSAT_W] = last_unsat_q;
    rec_data[REC_HELD_LSB] = cur_held_q && !last_aborted;
    rec_data[REC_SLOT_LSB+:SLOT_W] = cur_slotless_q ? SLOT_NONE : cur_slot_q;
    rec_data[REC_TRAINED_LSB] = train_q;
    rec_data[REC_VERSION_LSB+:LMS_SHADOW_VERSION_W] = cur_version_q;
    rec_data[REC_CODE_LSB+:CODE_SEL_W] = cur_code_q;
  end

  reg [REL_W-1:0] rel_data;
  always @* begin
    rel_data = {REL_W{1'b0}};
    rel_data[REL_SLOT_LSB+:SLOT_W] = cur_slot_q;
    rel_data[REL_TRAIN_LSB] = train_q;
    rel_data[REL_ABORTED_LSB] = last_aborted;
    rel_data[REL_READERS_LSB+:READERS] = train_readers_q;
    rel_data[REL_MU_LSB+:LMS_MU_W] = train_mu_q;
    rel_data[REL_EPOCH_LSB+:LMS_EPOCH_W] = train_epoch_q;
  end

  mt_eb #(
      .WIDTH(REC_W)
  ) u_rec_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish),
      .in_stop(rec_in_stop),
      .in_data(rec_data),
      .out_valid(out_rec_valid),
      .out_stop(out_rec_stop),
      .out_data(out_rec_data)
  );

  mt_eb #(
      .WIDTH(REL_W)
  ) u_rel_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish && !cur_slotless_q),
      .in_stop(rel_in_stop),
      .in_data(rel_data),
      .out_valid(out_rel_valid),
      .out_stop(out_rel_stop),
      .out_data(out_rel_data)
  );

  // A sector trains when its packet's last beat leaves as a GOOD data beat of a
  // normal job, with an enabled reader of its mode and a free place. The
  // decision reads the beat as sent, so a packet cut by an ABORT never trains.
  wire last_transfer = m_transfer && m_last_q;
  wire last_good = m_user_q[OU_STATUS_LSB+:STATUS_W] == ST_GOOD && !m_user_q[OU_STATUS_ONLY_LSB];
  wire [READERS-1:0] train_readers = mode_readers(cur_mode_q) & cfg_lms[LCF_EN_LSB+:READERS];
  wire train = last_transfer && last_good && cur_normal_q && |train_readers &&
      places_q < LMS_PLACES;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_q <= 1'b0;
      train_readers_q <= {READERS{1'b0}};
      train_mu_q <= {LMS_MU_W{1'b0}};
      train_epoch_q <= {LMS_EPOCH_W{1'b0}};
      places_q <= {LMS_PLACES_W{1'b0}};
    end else begin
      // a release without training carries the slot alone, as before
      if (last_transfer) begin
        train_q <= train;
        train_readers_q <= train ? train_readers : {READERS{1'b0}};
        train_mu_q <= train ? cfg_lms[LCF_MU_LSB+:LMS_MU_W] : {LMS_MU_W{1'b0}};
        train_epoch_q <= train ? cfg_lms[LCF_EPOCH_LSB+:LMS_EPOCH_W] : {LMS_EPOCH_W{1'b0}};
      end
      places_q <= places_q + {{(LMS_PLACES_W - 1) {1'b0}}, train} -
          {{(LMS_PLACES_W - 1) {1'b0}}, lms_place_free};
    end
  end

  assign out_lms_places = places_q;

  // engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_q <= ENG_IDLE;
      cur_slot_q <= {SLOT_W{1'b0}};
      cur_slotless_q <= 1'b0;
      cur_tag_q <= {TAG_W{1'b0}};
      cur_status_q <= {STATUS_W{1'b0}};
      cur_passes_q <= {PASS_W{1'b0}};
      cur_iters_q <= {ITER_W{1'b0}};
      cur_unsat_q <= {UNSAT_W{1'b0}};
      cur_held_q <= 1'b0;
      cur_data_q <= 1'b0;
      cur_cut_q <= 1'b0;
      beat_q <= {BEAT_W{1'b0}};
      req_block_q <= {BLOCK_W{1'b0}};
      pending_q <= {HD_COUNT_W{1'b0}};
      last_status_q <= {STATUS_W{1'b0}};
      last_unsat_q <= {UNSAT_W{1'b0}};
      cur_rebuilt_q <= 1'b0;
      cur_collect_q <= 1'b0;
      cur_group_q <= {OEC_GROUP_W{1'b0}};
      cur_member_index_q <= {OEC_INDEX_W{1'b0}};
      start_late_q <= 1'b0;
      cur_version_q <= {LMS_SHADOW_VERSION_W{1'b0}};
      cur_normal_q <= 1'b0;
      cur_mode_q <= {MODE_W{1'b0}};
      cur_code_q <= CODE_SEL_A;
    end else begin
      pending_q <= pending_q + {{(HD_COUNT_W - 1) {1'b0}}, req_push} -
          {{(HD_COUNT_W - 1) {1'b0}}, sbf_hrd_rsp_valid};

      if (start_qab) begin
        eng_q <= ENG_SEND;
        cur_slot_q <= {SLOT_W{1'b0}};
        cur_slotless_q <= 1'b1;
        cur_tag_q <= head_tag;
        cur_status_q <= head_status;
        cur_passes_q <= {PASS_W{1'b0}};
        cur_iters_q <= {ITER_W{1'b0}};
        cur_unsat_q <= {UNSAT_W{1'b0}};
        cur_held_q <= 1'b0;
        cur_data_q <= !head_status_only;
        cur_cut_q <= head_killed;
        cur_rebuilt_q <= head_rebuilt;
        cur_collect_q <= 1'b0;
        cur_version_q <= {LMS_SHADOW_VERSION_W{1'b0}};
        cur_normal_q <= 1'b0;
        cur_mode_q <= {MODE_W{1'b0}};
        cur_code_q <= head_code;
      end
      if (start_slot) begin
        eng_q <= ENG_SEND;
        cur_slot_q <= pick_slot;
        cur_slotless_q <= 1'b0;
        cur_tag_q <= pick_tag;
        cur_status_q <= start_killed ? ST_ABORTED : pick_status;
        cur_passes_q <= pick_passes;
        cur_iters_q <= pick_iters;
        cur_unsat_q <= start_killed ? {UNSAT_W{1'b0}} : pick_unsat;
        cur_held_q <= pick_held;
        cur_data_q <= pick_data && !start_killed;
        cur_cut_q <= 1'b0;
        cur_rebuilt_q <= 1'b0;
        cur_collect_q <= 1'b0;
        cur_version_q <= pick_version;
        cur_normal_q <= pick_normal;
        cur_mode_q <= pick_mode;
        cur_code_q <= pick_code;
      end

      // The member entry is taken in the cycle after the start, to keep it off
      // the pick's paths. No data beat is loaded that early, and the entry of a
      // slot does not change while its packet is in progress.
      start_late_q <= start_slot;
      if (start_late_q) begin
        cur_collect_q <= member[MB_MEMBER_LSB] && cur_status_q == ST_GOOD && cur_data_q;
        cur_group_q <= member[MB_GROUP_LSB+:OEC_GROUP_W];
        cur_member_index_q <= member[MB_INDEX_LSB+:OEC_INDEX_W];
      end
      if (start) begin
        beat_q <= {BEAT_W{1'b0}};
        req_block_q <= {BLOCK_W{1'b0}};
      end

      if (kill_cur || okill_cur) begin
        cur_cut_q <= 1'b1;
      end
      if (req_push) begin
        req_block_q <= req_block_q + 1'b1;
      end
      if (send_data) begin
        beat_q <= beat_q + 1'b1;
      end
      if (load_last) begin
        eng_q <= ENG_LAST;
        last_status_q <= beat_user[OU_STATUS_LSB+:STATUS_W];
        last_unsat_q <= beat_user[OU_UNSAT_LSB+:UNSAT_W];
      end
      if (finish) begin
        eng_q <= ENG_IDLE;
      end
    end
  end

  // read-ahead buffer, emptied at the end of every packet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_head_q  <= {HD_INDEX_W{1'b0}};
      hd_tail_q  <= {HD_INDEX_W{1'b0}};
      hd_count_q <= {HD_COUNT_W{1'b0}};
    end else if (finish) begin
      hd_head_q  <= {HD_INDEX_W{1'b0}};
      hd_tail_q  <= {HD_INDEX_W{1'b0}};
      hd_count_q <= {HD_COUNT_W{1'b0}};
    end else begin
      if (hd_keep) begin
        hd_tail_q <= hd_tail_q + 1'b1;
      end
      if (hd_pop) begin
        hd_head_q <= hd_head_q + 1'b1;
      end
      hd_count_q <= hd_count_q + {{(HD_COUNT_W - 1) {1'b0}}, hd_keep} -
          {{(HD_COUNT_W - 1) {1'b0}}, hd_pop};
    end
  end

  always @(posedge clk) begin
    if (hd_keep) begin
      hd_q[hd_tail_q] <= sbf_hrd_rsp_data;
    end
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
      m_last_q <= 1'b0;
      m_user_q <= {OUT_TUSER_W{1'b0}};
      m_collect_q <= 1'b0;
      m_first_q <= 1'b0;
      m_cut_q <= 1'b0;
    end else if (load_beat) begin
      m_valid_q <= 1'b1;
      m_last_q <= load_last;
      m_user_q <= beat_user;
      m_collect_q <= cur_collect_q && !send_status;
      m_first_q <= send_data && !started_data;
      m_cut_q <= send_cut;
    end else if (m_transfer) begin
      m_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_beat) begin
      m_data_q <= !send_data ? {BEAT_DATA_W{1'b0}} : cur_rebuilt_q ? beat_data : beat_half;
    end
  end

  // collection, rebuilt beats, kill and done
  reg [COL_W-1:0] col_beat;
  always @* begin
    col_beat = {COL_W{1'b0}};
    col_beat[COL_DATA_LSB+:OEC_BEAT_W] = m_data_q;
    col_beat[COL_FIRST_LSB] = m_first_q;
    col_beat[COL_LAST_LSB] = m_last_q;
    col_beat[COL_CUT_LSB] = m_cut_q;
    col_beat[COL_GROUP_LSB+:OEC_GROUP_W] = cur_group_q;
    col_beat[COL_INDEX_LSB+:OEC_INDEX_W] = cur_member_index_q;
    col_beat[COL_CODE_LSB+:CODE_SEL_W] = cur_code_q;
  end

  mt_out_oec u_oec (
      .clk(clk),
      .rst_n(rst_n),
      .col_push(m_transfer && m_collect_q),
      .col_full(col_full),
      .col_beat(col_beat),
      .out_col_valid(out_col_valid),
      .out_col_stop(out_col_stop),
      .out_col_data(out_col_data),
      .oec_rcp_valid(oec_rcp_valid),
      .oec_rcp_stop(oec_rcp_stop),
      .oec_rcp_data(oec_rcp_data),
      .rcp_valid(rcp_valid),
      .rcp_take(rcp_take),
      .rcp_data(rcp_data),
      .oec_rbt_valid(oec_rbt_valid),
      .oec_rbt_stop(oec_rbt_stop),
      .oec_rbt_data(oec_rbt_data),
      .beat_valid(beat_valid),
      .beat_take(beat_take),
      .beat_data(beat_data),
      .reg_rkill_valid(reg_rkill_valid),
      .reg_rkill_tag(reg_rkill_tag),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_pause_tag(cur_tag_q),
      .kill_pause(kill_pause),
      .rbd_start(start_qab && head_rebuilt),
      .rbd_start_tag(head_tag),
      .rbd_start_beats(!head_status_only),
      .rbd_sending(eng_q == ENG_SEND && cur_rebuilt_q && cur_data_q && !cur_cut_q),
      .rbd_left(finish && cur_rebuilt_q),
      .rbd_busy(rbd_busy),
      .rec_take(out_rec_valid && !out_rec_stop),
      .rec_tag(out_rec_data[REC_TAG_LSB+:TAG_W]),
      .out_rdone(out_rdone)
  );

endmodule

`default_nettype wire
