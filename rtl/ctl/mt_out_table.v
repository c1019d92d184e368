`default_nettype none

module mt_out_table #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    sch_cpl_valid,
    sch_cpl_data,
    reg_qab_valid,
    reg_qab_stop,
    reg_qab_data,
    rcp_valid,
    rcp_take,
    rcp_data,
    sch_kill_out_valid,
    sch_kill_out_data,
    sch_live_valid,
    sch_live_seq,
    reg_okill_valid,
    reg_okill_tag,
    engine_idle,
    rebuilt_busy,
    done_valid,
    done_slot,
    start_slot,
    start_qab,
    pick_slot,
    pick_killed,
    pick_tag,
    pick_status,
    pick_passes,
    pick_iters,
    pick_unsat,
    pick_held,
    pick_data,
    pick_version,
    pick_normal,
    pick_mode,
    pick_code,
    head_rebuilt,
    head_tag,
    head_status,
    head_status_only,
    head_code,
    head_killed
);

  `include "mt_params.vh"

  localparam QAB_DEPTH = 4;
  localparam QAB_INDEX_W = 2;
  localparam QAB_COUNT_W = 3;
  localparam SLOT_INDEX_W = NUM_SLOTS > 2 ? $clog2(NUM_SLOTS) : 1;

  input wire clk;
  input wire rst_n;

  input wire sch_cpl_valid;
  input wire [CPL_W-1:0] sch_cpl_data;

  input wire reg_qab_valid;
  output wire reg_qab_stop;
  input wire [QAB_W-1:0] reg_qab_data;

  input wire rcp_valid;
  output wire rcp_take;
  input wire [RCP_W-1:0] rcp_data;

  input wire sch_kill_out_valid;
  input wire [KILL_W-1:0] sch_kill_out_data;

  input wire sch_live_valid;
  input wire [SEQ_W-1:0] sch_live_seq;

  input wire reg_okill_valid;
  input wire [TAG_W-1:0] reg_okill_tag;

  input wire engine_idle;
  input wire rebuilt_busy;
  input wire done_valid;
  input wire [SLOT_W-1:0] done_slot;

  output wire start_slot;
  output wire start_qab;
  output wire [SLOT_W-1:0] pick_slot;
  output wire pick_killed;
  output reg [TAG_W-1:0] pick_tag;
  output reg [STATUS_W-1:0] pick_status;
  output reg [PASS_W-1:0] pick_passes;
  output reg [ITER_W-1:0] pick_iters;
  output reg [UNSAT_W-1:0] pick_unsat;
  output reg pick_held;
  output reg pick_data;
  output reg [LMS_SHADOW_VERSION_W-1:0] pick_version;
  output reg pick_normal;
  output reg [MODE_W-1:0] pick_mode;
  output reg [CODE_SEL_W-1:0] pick_code;
  output wire head_rebuilt;
  output wire [TAG_W-1:0] head_tag;
  output wire [STATUS_W-1:0] head_status;
  output wire head_status_only;
  output wire [CODE_SEL_W-1:0] head_code;
  output wire head_killed;

  integer i;
  integer j;

  function older;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] diff;
    begin
      diff  = a - b;
      older = diff[SEQ_W-1];
    end
  endfunction

  // completion table, one entry per slot
  reg [NUM_SLOTS-1:0] ent_valid_q;
  reg [NUM_SLOTS-1:0] ent_active_q;
  reg [NUM_SLOTS-1:0] ent_killed_q;
  reg [NUM_SLOTS-1:0] ent_in_order_q;
  reg [NUM_SLOTS-1:0] ent_held_q;
  reg [NUM_SLOTS-1:0] ent_data_q;
  reg [NUM_SLOTS-1:0] ent_normal_q;
  reg [LMS_SHADOW_VERSION_W-1:0] ent_version_q[0:NUM_SLOTS-1];
  reg [MODE_W-1:0] ent_mode_q[0:NUM_SLOTS-1];
  reg [CODE_SEL_W-1:0] ent_code_q[0:NUM_SLOTS-1];
  reg [TAG_W-1:0] ent_tag_q[0:NUM_SLOTS-1];
  reg [SEQ_W-1:0] ent_seq_q[0:NUM_SLOTS-1];
  reg [STATUS_W-1:0] ent_status_q[0:NUM_SLOTS-1];
  reg [PASS_W-1:0] ent_passes_q[0:NUM_SLOTS-1];
  reg [ITER_W-1:0] ent_iters_q[0:NUM_SLOTS-1];
  reg [UNSAT_W-1:0] ent_unsat_q[0:NUM_SLOTS-1];
  // slotless completions that were queued before the entry arrived
  reg [QAB_COUNT_W-1:0] ent_qab_ahead_q[0:NUM_SLOTS-1];

  // slotless completions: queued aborts and rebuilt packets
  reg [TAG_W-1:0] qab_tag_q[0:QAB_DEPTH-1];
  reg [QAB_DEPTH-1:0] qab_rebuilt_q;
  reg [QAB_DEPTH-1:0] qab_status_only_q;
  reg [STATUS_W-1:0] qab_status_q[0:QAB_DEPTH-1];
  reg [CODE_SEL_W-1:0] qab_code_q[0:QAB_DEPTH-1];
  reg [QAB_DEPTH-1:0] qab_killed_q;
  reg [QAB_INDEX_W-1:0] qab_head_q;
  reg [QAB_INDEX_W-1:0] qab_tail_q;
  reg [QAB_COUNT_W-1:0] qab_count_q;

  assign reg_qab_stop = qab_count_q == QAB_DEPTH;

  wire qab_push = reg_qab_valid && !reg_qab_stop;
  assign rcp_take = rcp_valid && !qab_push && qab_count_q != QAB_DEPTH;
  wire slq_push = qab_push || rcp_take;
  wire qab_empty = qab_count_q == {QAB_COUNT_W{1'b0}};
  wire [SLOT_W-1:0] cpl_slot = sch_cpl_data[CPL_SLOT_LSB+:SLOT_W];
  wire [SLOT_W-1:0] kill_slot = sch_kill_out_data;
  wire [SLOT_INDEX_W-1:0] cpl_index = cpl_slot[SLOT_INDEX_W-1:0];
  wire [SLOT_INDEX_W-1:0] done_index = done_slot[SLOT_INDEX_W-1:0];
  wire [TAG_W-1:0] cpl_tag = sch_cpl_data[CPL_TAG_LSB+:TAG_W];
  wire [TAG_W-1:0] rcp_tag = rcp_data[RCP_TAG_LSB+:TAG_W];

  // next packet: the oldest eligible entry by sequence number, unless the
  // slotless completion at the head of its queue came first
  reg [NUM_SLOTS-1:0] eligible;
  reg [NUM_SLOTS-1:0] oldest;
  reg [NUM_SLOTS-1:0] before_qab;
  reg ahead;
  reg [SLOT_W-1:0] oldest_slot;
  always @* begin
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      eligible[i] = ent_valid_q[i] && !ent_active_q[i] &&
          (!ent_in_order_q[i] || sch_live_valid && ent_seq_q[i] == sch_live_seq);
      before_qab[i] = ent_qab_ahead_q[i] == {QAB_COUNT_W{1'b0}};
    end
    // no entry is oldest when the numbers lie more than half the space apart
    oldest_slot = {SLOT_W{1'b0}};
    for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (eligible[i]) begin
        oldest_slot = i[SLOT_W-1:0];
      end
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      oldest[i] = eligible[i];
      for (j = 0; j < NUM_SLOTS; j = j + 1) begin
        ahead = older(ent_seq_q[j], ent_seq_q[i]) || ent_seq_q[j] == ent_seq_q[i] && j < i;
        if (j != i && eligible[j] && ahead) begin
          oldest[i] = 1'b0;
        end
      end
      if (oldest[i]) begin
        oldest_slot = i[SLOT_W-1:0];
      end
    end
  end

  wire pick_qab_now = !qab_empty && !(|(eligible & before_qab));
  wire pick_any_now = !qab_empty || |eligible;

  reg pick_valid_q;
  reg pick_qab_q;
  reg [SLOT_W-1:0] pick_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_qab_q   <= 1'b0;
      pick_slot_q  <= {SLOT_W{1'b0}};
    end else begin
      pick_valid_q <= pick_any_now;
      pick_qab_q   <= pick_qab_now;
      pick_slot_q  <= oldest_slot;
    end
  end

  assign pick_slot = pick_slot_q;
  wire [SLOT_INDEX_W-1:0] pick_index = pick_slot_q[SLOT_INDEX_W-1:0];

  // entry of the pick, reads by slot index stop at the last slot
  reg pick_ready;
  reg entry_killed;
  always @* begin
    pick_ready = 1'b0;
    entry_killed = 1'b0;
    pick_tag = {TAG_W{1'b0}};
    pick_status = {STATUS_W{1'b0}};
    pick_passes = {PASS_W{1'b0}};
    pick_iters = {ITER_W{1'b0}};
    pick_unsat = {UNSAT_W{1'b0}};
    pick_held = 1'b0;
    pick_data = 1'b0;
    pick_version = {LMS_SHADOW_VERSION_W{1'b0}};
    pick_normal = 1'b0;
    pick_mode = {MODE_W{1'b0}};
    pick_code = CODE_SEL_A;
    if (pick_index < NUM_SLOTS) begin
      pick_ready = ent_valid_q[pick_index] && !ent_active_q[pick_index];
      entry_killed = ent_killed_q[pick_index];
      pick_tag = ent_tag_q[pick_index];
      pick_status = ent_status_q[pick_index];
      pick_passes = ent_passes_q[pick_index];
      pick_iters = ent_iters_q[pick_index];
      pick_unsat = ent_unsat_q[pick_index];
      pick_held = ent_held_q[pick_index];
      pick_data = ent_data_q[pick_index];
      pick_version = ent_version_q[pick_index];
      pick_normal = ent_normal_q[pick_index];
      pick_mode = ent_mode_q[pick_index];
      pick_code = ent_code_q[pick_index];
    end
  end

  assign head_rebuilt = qab_rebuilt_q[qab_head_q];
  assign head_tag = qab_tag_q[qab_head_q];
  assign head_status = qab_status_q[qab_head_q];
  assign head_status_only = qab_status_only_q[qab_head_q];
  assign head_code = qab_code_q[qab_head_q];

  // A completion that the scheduler sent just before it saw an ABORT reaches
  // the table up to 3 cycles after the ABORT's pulse, and the scheduler's kill
  // for it one cycle later. The tag is therefore kept for OKILL_HOLD cycles and
  // kills every completion of it that arrives in that time. Arrivals are
  // marked on their own edge, a cycle ahead of any pick of them, so the pick
  // path needs no compare. A new job of the tag cannot complete this early.
  localparam OKILL_HOLD = 5;

  reg [OKILL_HOLD-1:0] okill_hold_q;
  reg [TAG_W-1:0] okill_hold_tag_q[0:OKILL_HOLD-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      okill_hold_q <= {OKILL_HOLD{1'b0}};
      for (i = 0; i < OKILL_HOLD; i = i + 1) begin
        okill_hold_tag_q[i] <= {TAG_W{1'b0}};
      end
    end else begin
      okill_hold_q <= {okill_hold_q[OKILL_HOLD-2:0], reg_okill_valid};
      okill_hold_tag_q[0] <= reg_okill_tag;
      for (i = 1; i < OKILL_HOLD; i = i + 1) begin
        okill_hold_tag_q[i] <= okill_hold_tag_q[i-1];
      end
    end
  end

  // arrivals of a live or kept ABORT tag
  wire [TAG_W-1:0] slq_tag = qab_push ? reg_qab_data : rcp_tag;
  reg cpl_okill;
  reg slq_okill;
  always @* begin
    cpl_okill = reg_okill_valid && reg_okill_tag == cpl_tag;
    slq_okill = reg_okill_valid && reg_okill_tag == slq_tag;
    for (i = 0; i < OKILL_HOLD; i = i + 1) begin
      if (okill_hold_q[i] && okill_hold_tag_q[i] == cpl_tag) begin
        cpl_okill = 1'b1;
      end
      if (okill_hold_q[i] && okill_hold_tag_q[i] == slq_tag) begin
        slq_okill = 1'b1;
      end
    end
  end

  // an ABORT kills every waiting completion of its tag
  wire head_okill = reg_okill_valid && reg_okill_tag == head_tag;
  wire pick_okill = reg_okill_valid && reg_okill_tag == pick_tag;
  assign head_killed = qab_killed_q[qab_head_q] || head_okill;

  // The pick is a cycle old, so it is confirmed before the start. A rebuilt
  // packet also waits for the end of the one before.
  wire pick_ok = pick_valid_q && (pick_qab_q ? !qab_empty && !(head_rebuilt && rebuilt_busy) :
      pick_ready);
  wire start = engine_idle && pick_ok;
  assign start_qab = start && pick_qab_q;
  assign start_slot = start && !pick_qab_q;
  assign pick_killed = entry_killed || sch_kill_out_valid && kill_slot == pick_slot_q || pick_okill;

  // table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= {NUM_SLOTS{1'b0}};
      ent_active_q <= {NUM_SLOTS{1'b0}};
      ent_killed_q <= {NUM_SLOTS{1'b0}};
      ent_in_order_q <= {NUM_SLOTS{1'b0}};
      ent_held_q <= {NUM_SLOTS{1'b0}};
      ent_data_q <= {NUM_SLOTS{1'b0}};
      ent_normal_q <= {NUM_SLOTS{1'b0}};
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        ent_version_q[i] <= {LMS_SHADOW_VERSION_W{1'b0}};
        ent_mode_q[i] <= {MODE_W{1'b0}};
        ent_code_q[i] <= CODE_SEL_A;
        ent_tag_q[i] <= {TAG_W{1'b0}};
        ent_seq_q[i] <= {SEQ_W{1'b0}};
        ent_status_q[i] <= {STATUS_W{1'b0}};
        ent_passes_q[i] <= {PASS_W{1'b0}};
        ent_iters_q[i] <= {ITER_W{1'b0}};
        ent_unsat_q[i] <= {UNSAT_W{1'b0}};
        ent_qab_ahead_q[i] <= {QAB_COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (start_qab && ent_qab_ahead_q[i] != {QAB_COUNT_W{1'b0}}) begin
          ent_qab_ahead_q[i] <= ent_qab_ahead_q[i] - 1'b1;
        end
        if ((sch_kill_out_valid && kill_slot == i[SLOT_W-1:0] ||
             reg_okill_valid && reg_okill_tag == ent_tag_q[i]) && ent_valid_q[i] &&
            !ent_active_q[i]) begin
          ent_killed_q[i] <= 1'b1;
        end
      end
      if (start_slot) begin
        ent_active_q[pick_index] <= 1'b1;
      end
      if (done_valid) begin
        ent_valid_q[done_index]  <= 1'b0;
        ent_active_q[done_index] <= 1'b0;
        ent_killed_q[done_index] <= 1'b0;
      end
      if (sch_cpl_valid) begin
        ent_valid_q[cpl_index] <= 1'b1;
        ent_active_q[cpl_index] <= 1'b0;
        ent_killed_q[cpl_index] <= sch_kill_out_valid && kill_slot == cpl_slot || cpl_okill;
        ent_tag_q[cpl_index] <= cpl_tag;
        ent_seq_q[cpl_index] <= sch_cpl_data[CPL_SEQ_LSB+:SEQ_W];
        ent_status_q[cpl_index] <= sch_cpl_data[CPL_STATUS_LSB+:STATUS_W];
        ent_passes_q[cpl_index] <= sch_cpl_data[CPL_PASSES_LSB+:PASS_W];
        ent_iters_q[cpl_index] <= sch_cpl_data[CPL_ITERS_LSB+:ITER_W];
        ent_unsat_q[cpl_index] <= sch_cpl_data[CPL_UNSAT_LSB+:UNSAT_W];
        ent_in_order_q[cpl_index] <= sch_cpl_data[CPL_IN_ORDER_LSB];
        ent_held_q[cpl_index] <= sch_cpl_data[CPL_HELD_LSB];
        ent_data_q[cpl_index] <= sch_cpl_data[CPL_DATA_LSB];
        ent_normal_q[cpl_index] <= sch_cpl_data[CPL_NORMAL_LSB];
        ent_version_q[cpl_index] <= sch_cpl_data[CPL_VERSION_LSB+:LMS_SHADOW_VERSION_W];
        ent_mode_q[cpl_index] <= sch_cpl_data[CPL_MODE_LSB+:MODE_W];
        ent_code_q[cpl_index] <= sch_cpl_data[CPL_CODE_LSB+:CODE_SEL_W];
        ent_qab_ahead_q[cpl_index] <= qab_count_q - {{(QAB_COUNT_W - 1) {1'b0}}, start_qab};
      end
    end
  end

  // slotless queue, a rebuilt completion only in a cycle without an abort
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qab_head_q  <= {QAB_INDEX_W{1'b0}};
      qab_tail_q  <= {QAB_INDEX_W{1'b0}};
      qab_count_q <= {QAB_COUNT_W{1'b0}};
      qab_rebuilt_q <= {QAB_DEPTH{1'b0}};
      qab_status_only_q <= {QAB_DEPTH{1'b0}};
      qab_killed_q <= {QAB_DEPTH{1'b0}};
      for (i = 0; i < QAB_DEPTH; i = i + 1) begin
        qab_tag_q[i] <= {TAG_W{1'b0}};
        qab_status_q[i] <= {STATUS_W{1'b0}};
        qab_code_q[i] <= CODE_SEL_A;
      end
    end else begin
      for (i = 0; i < QAB_DEPTH; i = i + 1) begin
        if (reg_okill_valid && reg_okill_tag == qab_tag_q[i]) begin
          qab_killed_q[i] <= 1'b1;
        end
      end
      if (qab_push) begin
        qab_killed_q[qab_tail_q] <= slq_okill;
        qab_tag_q[qab_tail_q] <= reg_qab_data;
        qab_rebuilt_q[qab_tail_q] <= 1'b0;
        qab_status_only_q[qab_tail_q] <= 1'b1;
        qab_status_q[qab_tail_q] <= ST_ABORTED;
        qab_code_q[qab_tail_q] <= CODE_SEL_A;
      end else if (rcp_take) begin
        qab_killed_q[qab_tail_q] <= slq_okill;
        qab_tag_q[qab_tail_q] <= rcp_tag;
        qab_rebuilt_q[qab_tail_q] <= 1'b1;
        qab_status_only_q[qab_tail_q] <= rcp_data[RCP_STATUS_ONLY_LSB];
        qab_status_q[qab_tail_q] <= rcp_data[RCP_STATUS_LSB+:STATUS_W];
        qab_code_q[qab_tail_q] <= rcp_data[RCP_CODE_LSB+:CODE_SEL_W];
      end
      if (slq_push) begin
        qab_tail_q <= qab_tail_q + 1'b1;
      end
      if (start_qab) begin
        qab_head_q <= qab_head_q + 1'b1;
      end
      qab_count_q <= qab_count_q + {{(QAB_COUNT_W - 1) {1'b0}}, slq_push} -
          {{(QAB_COUNT_W - 1) {1'b0}}, start_qab};
    end
  end

endmodule

`default_nettype wire
