`default_nettype none

module mt_reg #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    cfg_pset_normal,
    sch_lkp_valid,
    sch_lkp_stop,
    sch_lkp_data,
    reg_cmd_valid,
    reg_cmd_stop,
    reg_cmd_data,
    reg_qab_valid,
    reg_qab_stop,
    reg_qab_data,
    out_rec_valid,
    out_rec_stop,
    out_rec_data,
    sch_busy_map,
    sch_held_map,
    enc_error
);

  `include "mt_params.vh"

  // register map
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_STATUS = 12'h004;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h008;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h00C;
  localparam [11:0] ADDR_APPLY = 12'h0C0;
  localparam [11:0] ADDR_JOB_PUSH = 12'h100;
  localparam [11:0] ADDR_ABORT = 12'h104;
  localparam [11:0] ADDR_RECOVER = 12'h108;
  localparam [11:0] ADDR_RELEASE = 12'h10C;
  localparam [11:0] ADDR_TAG_UNRESERVE = 12'h110;
  localparam [11:0] ADDR_EW0 = 12'h114;
  localparam [11:0] ADDR_EW1 = 12'h118;
  localparam [11:0] ADDR_EW_CTRL = 12'h11C;
  localparam [11:0] ADDR_REC0 = 12'h120;
  localparam [11:0] ADDR_REC1 = 12'h124;
  localparam [11:0] ADDR_REC_POP = 12'h128;
  localparam [11:0] ADDR_COUNTERS = 12'h140;
  localparam [11:0] ADDR_COUNT_CLEAR = 12'h17C;

  // parameter set banks, selected by paddr[11:5]
  localparam [6:0] BANK_STAGE_NORMAL = 7'h02;
  localparam [6:0] BANK_STAGE_RECOVERY = 7'h03;
  localparam [6:0] BANK_ACTIVE_NORMAL = 7'h04;
  localparam [6:0] BANK_ACTIVE_RECOVERY = 7'h05;

  localparam [31:0] ID_VALUE = 32'h4D540100;
  localparam PARAM_REGS = 8;
  localparam PARAM_INDEX_W = 3;

  // parameter register indices within a set
  localparam [PARAM_INDEX_W-1:0] PR_TARGET0 = 3'd0;
  localparam [PARAM_INDEX_W-1:0] PR_TARGET1 = 3'd1;
  localparam [PARAM_INDEX_W-1:0] PR_DET_SCALE = 3'd6;
  localparam [PARAM_INDEX_W-1:0] PR_DEC_CTRL = 3'd7;

  // interrupt bits
  localparam IRQ_W = 6;
  localparam IRQ_RECORD = 0;
  localparam IRQ_JOB_REJECT = 1;
  localparam IRQ_UNKNOWN_TAG = 2;
  localparam IRQ_ABORT_UNKNOWN = 3;
  localparam IRQ_RECORD_OVERFLOW = 4;
  localparam IRQ_ENC_ERROR = 5;

  // counters
  localparam NUM_COUNTERS = 10;
  localparam COUNTER_INDEX_W = 4;
  localparam CNT_SECTORS = 0;
  localparam CNT_GOOD = 1;
  localparam CNT_FAILED = 2;
  localparam CNT_MISCORRECTED = 3;
  localparam CNT_ABORTED = 4;
  localparam CNT_FORMAT_ERROR = 5;
  localparam CNT_UNKNOWN = 6;
  localparam CNT_RECORD_DROPS = 7;
  localparam CNT_ITERATIONS = 8;
  localparam CNT_PASSES = 9;

  // job queue and record fifo
  localparam QUEUE_INDEX_W = 4;
  localparam QUEUE_COUNT_W = 5;
  localparam RECORD_INDEX_W = 4;
  localparam RECORD_COUNT_W = 5;
  localparam RECORD_FIELDS_W = REC_HELD_LSB + 1;
  localparam NUM_TAGS = 256;

  // a record from the slotless abort queue carries this slot number
  localparam [SLOT_W-1:0] SLOT_NONE = {SLOT_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire [11:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  // every write is a full word and protection is not checked
  // verilator lint_off UNUSEDSIGNAL
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  // verilator lint_on UNUSEDSIGNAL
  output reg [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  output wire [PSET_W-1:0] cfg_pset_normal;

  input wire sch_lkp_valid;
  output wire sch_lkp_stop;
  input wire [LKP_W-1:0] sch_lkp_data;

  output wire reg_cmd_valid;
  input wire reg_cmd_stop;
  output wire [CMD_W-1:0] reg_cmd_data;

  output wire reg_qab_valid;
  input wire reg_qab_stop;
  output wire [QAB_W-1:0] reg_qab_data;

  input wire out_rec_valid;
  output wire out_rec_stop;
  input wire [REC_W-1:0] out_rec_data;

  input wire [NUM_SLOTS_MAX-1:0] sch_busy_map;
  input wire [NUM_SLOTS_MAX-1:0] sch_held_map;

  input wire enc_error;

  integer i;

  // reset values and writable fields of the parameter registers
  function [31:0] param_reset;
    input [PARAM_INDEX_W-1:0] index;
    begin
      case (index)
        PR_TARGET0:   param_reset = 32'h00020C0A;
        PR_DET_SCALE: param_reset = 32'h00040302;
        PR_DEC_CTRL:  param_reset = 32'h0A280601;
        default:      param_reset = 32'h00000000;
      endcase
    end
  endfunction

  function [31:0] param_mask;
    input [PARAM_INDEX_W-1:0] index;
    begin
      case (index)
        PR_TARGET0:   param_mask = 32'h3F3F3F3F;
        PR_TARGET1:   param_mask = 32'h0000003F;
        PR_DET_SCALE: param_mask = 32'h000F0707;
        PR_DEC_CTRL:  param_mask = 32'h3F3F0707;
        default:      param_mask = 32'h1F1F1F1F;
      endcase
    end
  endfunction

  // apb decode
  wire apb_access = psel && penable && pready;
  wire apb_write = apb_access && pwrite;
  wire apb_read = apb_access && !pwrite;
  wire aligned = paddr[1:0] == 2'b00;
  wire [6:0] bank = paddr[11:5];
  wire [PARAM_INDEX_W-1:0] param_index = paddr[4:2];
  wire [COUNTER_INDEX_W-1:0] counter_index = paddr[5:2];
  wire [TAG_W-1:0] wr_tag = pwdata[TAG_W-1:0];

  wire hit_stage_normal = aligned && bank == BANK_STAGE_NORMAL;
  wire hit_stage_recovery = aligned && bank == BANK_STAGE_RECOVERY;
  wire hit_active_normal = aligned && bank == BANK_ACTIVE_NORMAL;
  wire hit_active_recovery = aligned && bank == BANK_ACTIVE_RECOVERY;
  wire hit_counter = aligned && paddr[11:6] == ADDR_COUNTERS[11:6] && counter_index < NUM_COUNTERS;

  wire hit_id = paddr == ADDR_ID;
  wire hit_status = paddr == ADDR_STATUS;
  wire hit_irq_status = paddr == ADDR_IRQ_STATUS;
  wire hit_irq_enable = paddr == ADDR_IRQ_ENABLE;
  wire hit_apply = paddr == ADDR_APPLY;
  wire hit_job_push = paddr == ADDR_JOB_PUSH;
  wire hit_abort = paddr == ADDR_ABORT;
  wire hit_recover = paddr == ADDR_RECOVER;
  wire hit_release = paddr == ADDR_RELEASE;
  wire hit_tag_unreserve = paddr == ADDR_TAG_UNRESERVE;
  wire hit_ew0 = paddr == ADDR_EW0;
  wire hit_ew1 = paddr == ADDR_EW1;
  wire hit_ew_ctrl = paddr == ADDR_EW_CTRL;
  wire hit_rec0 = paddr == ADDR_REC0;
  wire hit_rec1 = paddr == ADDR_REC1;
  wire hit_rec_pop = paddr == ADDR_REC_POP;
  wire hit_count_clear = paddr == ADDR_COUNT_CLEAR;

  wire hit_readable = hit_id || hit_status || hit_irq_status || hit_irq_enable ||
      hit_stage_normal || hit_stage_recovery || hit_active_normal || hit_active_recovery ||
      hit_ew0 || hit_ew1 || hit_ew_ctrl || hit_rec0 || hit_rec1 || hit_counter;
  wire hit_writable = hit_irq_status || hit_irq_enable || hit_stage_normal ||
      hit_stage_recovery || hit_apply || hit_job_push || hit_abort || hit_recover ||
      hit_release || hit_tag_unreserve || hit_ew0 || hit_ew1 || hit_ew_ctrl || hit_rec_pop ||
      hit_count_clear;

  // registers
  reg [31:0] stage_normal_q[0:PARAM_REGS-1];
  reg [31:0] stage_recovery_q[0:PARAM_REGS-1];
  reg [31:0] active_normal_q[0:PARAM_REGS-1];
  reg [31:0] active_recovery_q[0:PARAM_REGS-1];
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg [31:0] ew0_q;
  reg [31:0] ew1_q;
  reg [1:0] ew_ctrl_q;
  reg [31:0] counter_q[0:NUM_COUNTERS-1];

  // job queue
  reg [QUEUE_DEPTH-1:0] queue_used_q;
  reg [QUEUE_DEPTH-1:0] queue_aborted_q;
  reg [TAG_W-1:0] queue_tag_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_in_order_q;
  reg [QUEUE_DEPTH-1:0] queue_hold_q;
  reg [QUEUE_COUNT_W-1:0] job_count_q;

  // tag bookkeeping per slot, and reserved tags
  reg [NUM_SLOTS-1:0] bound_q;
  reg [TAG_W-1:0] bound_tag_q[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] abort_sent_q;
  reg [NUM_SLOTS-1:0] held_q;
  reg [TAG_W-1:0] held_tag_q[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] release_pend_q;
  reg [NUM_TAGS-1:0] reserved_q;

  // abort command waiting for the command stream
  reg abort_cmd_valid_q;
  reg [TAG_W-1:0] abort_cmd_tag_q;

  // record fifo
  reg [RECORD_FIELDS_W-1:0] record_q[0:RECORD_DEPTH-1];
  reg [RECORD_INDEX_W-1:0] record_head_q;
  reg [RECORD_INDEX_W-1:0] record_tail_q;
  reg [RECORD_COUNT_W-1:0] record_count_q;

  // tag searches
  reg [QUEUE_DEPTH-1:0] wr_queue_hit;
  reg [QUEUE_DEPTH-1:0] lkp_queue_hit;
  reg [NUM_SLOTS-1:0] wr_bound_hit;
  reg [NUM_SLOTS-1:0] wr_held_hit;
  wire [TAG_W-1:0] lkp_tag = sch_lkp_data[LKP_TAG_LSB+:TAG_W];
  wire [SLOT_W-1:0] lkp_slot = sch_lkp_data[LKP_SLOT_LSB+:SLOT_W];

  always @* begin
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      wr_queue_hit[i]  = queue_used_q[i] && !queue_aborted_q[i] && queue_tag_q[i] == wr_tag;
      lkp_queue_hit[i] = queue_used_q[i] && !queue_aborted_q[i] && queue_tag_q[i] == lkp_tag;
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      wr_bound_hit[i] = bound_q[i] && bound_tag_q[i] == wr_tag;
      wr_held_hit[i]  = held_q[i] && held_tag_q[i] == wr_tag;
    end
  end

  wire wr_queued = |wr_queue_hit;
  wire wr_bound = |wr_bound_hit;
  wire wr_held = |wr_held_hit;
  wire wr_reserved = reserved_q[wr_tag];
  wire wr_in_use = wr_queued || wr_bound || wr_held || wr_reserved;
  wire queue_full = &queue_used_q;

  // write requests
  wire write_push = apb_write && hit_job_push;
  wire push_reject = wr_in_use || queue_full;
  wire push_ok = write_push && !push_reject;
  wire write_abort = apb_write && hit_abort;
  wire abort_queued = write_abort && wr_queued;
  wire abort_held = write_abort && !wr_queued && wr_held;
  wire abort_bound = write_abort && !wr_queued && !wr_held && wr_bound;
  wire abort_unknown = write_abort && !wr_in_use;
  wire write_release = apb_write && hit_release;
  wire release_ok = write_release && wr_held;
  wire write_unreserve = apb_write && hit_tag_unreserve;
  wire write_apply = apb_write && hit_apply;
  wire write_pop = apb_write && hit_rec_pop;
  wire write_clear = apb_write && hit_count_clear;

  // recovery is not built, so RECOVER always ends with an error
  wire access_error = !(pwrite ? hit_writable : hit_readable) ||
      (pwrite && hit_job_push && push_reject) || (pwrite && hit_release && !wr_held) ||
      (pwrite && hit_recover);

  assign pready  = rst_n;
  assign pslverr = apb_access && access_error;

  // first free queue entry
  reg [QUEUE_INDEX_W-1:0] push_index;
  always @* begin
    push_index = {QUEUE_INDEX_W{1'b0}};
    for (i = QUEUE_DEPTH - 1; i >= 0; i = i - 1) begin
      if (!queue_used_q[i]) begin
        push_index = i[QUEUE_INDEX_W-1:0];
      end
    end
  end

  // first aborted entry, sent to the output as a slotless packet
  reg [QUEUE_INDEX_W-1:0] qab_index;
  wire qab_any = |queue_aborted_q;
  always @* begin
    qab_index = {QUEUE_INDEX_W{1'b0}};
    for (i = QUEUE_DEPTH - 1; i >= 0; i = i - 1) begin
      if (queue_aborted_q[i]) begin
        qab_index = i[QUEUE_INDEX_W-1:0];
      end
    end
  end

  wire qab_in_stop;
  wire qab_push = qab_any && !qab_in_stop;

  // first slot with a release to send
  reg [SLOT_W-1:0] release_slot;
  wire release_any = |release_pend_q;
  always @* begin
    release_slot = {SLOT_W{1'b0}};
    for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (release_pend_q[i]) begin
        release_slot = i[SLOT_W-1:0];
      end
    end
  end

  // command stream: pending abort, then releases, then lookup answers
  wire cmd_in_stop;
  wire cmd_send_abort = abort_cmd_valid_q && !cmd_in_stop;
  wire cmd_send_release = !abort_cmd_valid_q && release_any && !cmd_in_stop;
  wire lkp_take = sch_lkp_valid && !abort_cmd_valid_q && !release_any && !cmd_in_stop &&
      !write_abort;
  wire lkp_reserved = reserved_q[lkp_tag];
  wire lkp_job = lkp_take && !lkp_reserved && |lkp_queue_hit;
  wire lkp_unknown = lkp_take && !lkp_reserved && !(|lkp_queue_hit);
  wire lkp_unreserve = lkp_take && lkp_reserved;

  assign sch_lkp_stop = !lkp_take;

  reg lkp_in_order;
  reg lkp_hold;
  always @* begin
    lkp_in_order = 1'b0;
    lkp_hold = 1'b0;
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      if (lkp_queue_hit[i]) begin
        lkp_in_order = queue_in_order_q[i];
        lkp_hold = queue_hold_q[i];
      end
    end
  end

  reg [CMD_W-1:0] cmd_data;
  always @* begin
    cmd_data = {CMD_W{1'b0}};
    if (abort_cmd_valid_q) begin
      cmd_data[CMD_KIND_LSB+:2] = CMD_ABORT;
      cmd_data[CMD_TAG_LSB+:TAG_W] = abort_cmd_tag_q;
    end else if (release_any) begin
      cmd_data[CMD_KIND_LSB+:2] = CMD_RELEASE;
      cmd_data[CMD_TAG_LSB+:TAG_W] = held_tag_q[release_slot];
      cmd_data[CMD_SLOT_LSB+:SLOT_W] = release_slot;
    end else begin
      cmd_data[CMD_KIND_LSB+:2] = lkp_job ? CMD_JOB : CMD_UNKNOWN;
      cmd_data[CMD_TAG_LSB+:TAG_W] = lkp_tag;
      cmd_data[CMD_SLOT_LSB+:SLOT_W] = lkp_slot;
      cmd_data[CMD_IN_ORDER_LSB] = lkp_in_order;
      cmd_data[CMD_HOLD_LSB] = lkp_hold;
    end
  end

  mt_eb #(
      .WIDTH(CMD_W)
  ) u_cmd_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_send_abort || cmd_send_release || lkp_take),
      .in_stop(cmd_in_stop),
      .in_data(cmd_data),
      .out_valid(reg_cmd_valid),
      .out_stop(reg_cmd_stop),
      .out_data(reg_cmd_data)
  );

  mt_eb #(
      .WIDTH(QAB_W)
  ) u_qab_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(qab_any),
      .in_stop(qab_in_stop),
      .in_data(queue_tag_q[qab_index]),
      .out_valid(reg_qab_valid),
      .out_stop(reg_qab_stop),
      .out_data(reg_qab_data)
  );

  // records are always taken, so the tag bookkeeping sees every one
  assign out_rec_stop = 1'b0;

  wire rec_take = out_rec_valid;
  wire [TAG_W-1:0] rec_tag = out_rec_data[REC_TAG_LSB+:TAG_W];
  wire [STATUS_W-1:0] rec_status = out_rec_data[REC_STATUS_LSB+:STATUS_W];
  wire [PASS_W-1:0] rec_passes = out_rec_data[REC_PASSES_LSB+:PASS_W];
  wire [ITER_W-1:0] rec_iters = out_rec_data[REC_ITERS_LSB+:ITER_W];
  wire rec_held = out_rec_data[REC_HELD_LSB];
  wire [SLOT_W-1:0] rec_slot = out_rec_data[REC_SLOT_LSB+:SLOT_W];
  wire rec_slotted = rec_slot != SLOT_NONE;

  // A held record whose sector was aborted releases the slot at once, because
  // the abort met the last beat and the tag has already left.
  wire rec_abort_seen = rec_slotted && (abort_sent_q[rec_slot] || wr_bound_hit[rec_slot] &&
      write_abort);
  wire rec_keep_held = rec_take && rec_slotted && rec_held && !rec_abort_seen;
  wire rec_auto_release = rec_take && rec_slotted && rec_held && rec_abort_seen;

  wire record_full = record_count_q == RECORD_DEPTH;
  wire record_empty = record_count_q == {RECORD_COUNT_W{1'b0}};
  wire record_pop = write_pop && !record_empty;
  wire record_push = rec_take && (!record_full || record_pop);
  wire record_drop = rec_take && !record_push;

  reg [RECORD_FIELDS_W-1:0] rec_fields;
  always @* begin
    rec_fields = out_rec_data[RECORD_FIELDS_W-1:0];
    rec_fields[REC_HELD_LSB] = rec_keep_held;
  end

  // queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_used_q <= {QUEUE_DEPTH{1'b0}};
      queue_aborted_q <= {QUEUE_DEPTH{1'b0}};
      queue_in_order_q <= {QUEUE_DEPTH{1'b0}};
      queue_hold_q <= {QUEUE_DEPTH{1'b0}};
      job_count_q <= {QUEUE_COUNT_W{1'b0}};
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        queue_tag_q[i] <= {TAG_W{1'b0}};
      end
    end else begin
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        if (lkp_job && lkp_queue_hit[i]) begin
          queue_used_q[i] <= 1'b0;
        end
        if (abort_queued && wr_queue_hit[i]) begin
          queue_aborted_q[i] <= 1'b1;
        end
      end
      if (qab_push) begin
        queue_used_q[qab_index] <= 1'b0;
        queue_aborted_q[qab_index] <= 1'b0;
      end
      if (push_ok) begin
        queue_used_q[push_index] <= 1'b1;
        queue_tag_q[push_index] <= wr_tag;
        queue_in_order_q[push_index] <= pwdata[8];
        queue_hold_q[push_index] <= pwdata[9];
      end
      job_count_q <= job_count_q + {{(QUEUE_COUNT_W - 1) {1'b0}}, push_ok} -
          {{(QUEUE_COUNT_W - 1) {1'b0}}, lkp_job} - {{(QUEUE_COUNT_W - 1) {1'b0}}, abort_queued};
    end
  end

  // tag bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= {NUM_SLOTS{1'b0}};
      abort_sent_q <= {NUM_SLOTS{1'b0}};
      held_q <= {NUM_SLOTS{1'b0}};
      release_pend_q <= {NUM_SLOTS{1'b0}};
      reserved_q <= {NUM_TAGS{1'b0}};
      abort_cmd_valid_q <= 1'b0;
      abort_cmd_tag_q <= {TAG_W{1'b0}};
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        bound_tag_q[i] <= {TAG_W{1'b0}};
        held_tag_q[i]  <= {TAG_W{1'b0}};
      end
    end else begin
      if (lkp_job) begin
        bound_q[lkp_slot] <= 1'b1;
        bound_tag_q[lkp_slot] <= lkp_tag;
        abort_sent_q[lkp_slot] <= 1'b0;
      end

      if (abort_queued) begin
        reserved_q[wr_tag] <= 1'b1;
      end
      if (lkp_unreserve) begin
        reserved_q[lkp_tag] <= 1'b0;
      end
      if (write_unreserve) begin
        reserved_q[wr_tag] <= 1'b0;
      end

      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (abort_bound && wr_bound_hit[i]) begin
          abort_sent_q[i] <= 1'b1;
        end
        if ((abort_held || release_ok) && wr_held_hit[i]) begin
          held_q[i] <= 1'b0;
          release_pend_q[i] <= 1'b1;
        end
      end

      if (cmd_send_release) begin
        release_pend_q[release_slot] <= 1'b0;
      end

      if (rec_take && rec_slotted) begin
        bound_q[rec_slot] <= 1'b0;
        abort_sent_q[rec_slot] <= 1'b0;
        held_tag_q[rec_slot] <= rec_tag;
      end
      if (rec_keep_held) begin
        held_q[rec_slot] <= 1'b1;
      end
      if (rec_auto_release) begin
        release_pend_q[rec_slot] <= 1'b1;
      end

      if (cmd_send_abort) begin
        abort_cmd_valid_q <= 1'b0;
      end
      if (abort_bound && !(|(wr_bound_hit & abort_sent_q))) begin
        abort_cmd_valid_q <= 1'b1;
        abort_cmd_tag_q   <= wr_tag;
      end
    end
  end

  // record fifo
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_head_q  <= {RECORD_INDEX_W{1'b0}};
      record_tail_q  <= {RECORD_INDEX_W{1'b0}};
      record_count_q <= {RECORD_COUNT_W{1'b0}};
    end else begin
      if (record_push) begin
        record_tail_q <= record_tail_q + 1'b1;
      end
      if (record_pop) begin
        record_head_q <= record_head_q + 1'b1;
      end
      record_count_q <= record_count_q + {{(RECORD_COUNT_W - 1) {1'b0}}, record_push} -
          {{(RECORD_COUNT_W - 1) {1'b0}}, record_pop};
    end
  end

  always @(posedge clk) begin
    if (record_push) begin
      record_q[record_tail_q] <= rec_fields;
    end
  end

  // parameter sets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < PARAM_REGS; i = i + 1) begin
        stage_normal_q[i] <= param_reset(i[PARAM_INDEX_W-1:0]);
        stage_recovery_q[i] <= param_reset(i[PARAM_INDEX_W-1:0]);
        active_normal_q[i] <= param_reset(i[PARAM_INDEX_W-1:0]);
        active_recovery_q[i] <= param_reset(i[PARAM_INDEX_W-1:0]);
      end
    end else begin
      if (apb_write && hit_stage_normal) begin
        stage_normal_q[param_index] <= pwdata & param_mask(param_index);
      end
      if (apb_write && hit_stage_recovery) begin
        stage_recovery_q[param_index] <= pwdata & param_mask(param_index);
      end
      if (write_apply && pwdata[0]) begin
        for (i = 0; i < PARAM_REGS; i = i + 1) begin
          active_normal_q[i] <= stage_normal_q[i];
        end
      end
      if (write_apply && pwdata[1]) begin
        for (i = 0; i < PARAM_REGS; i = i + 1) begin
          active_recovery_q[i] <= stage_recovery_q[i];
        end
      end
    end
  end

  // erasure windows and interrupt enables
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ew0_q <= 32'd0;
      ew1_q <= 32'd0;
      ew_ctrl_q <= 2'd0;
      irq_enable_q <= {IRQ_W{1'b0}};
    end else begin
      if (apb_write && hit_ew0) begin
        ew0_q <= pwdata;
      end
      if (apb_write && hit_ew1) begin
        ew1_q <= pwdata;
      end
      if (apb_write && hit_ew_ctrl) begin
        ew_ctrl_q <= pwdata[1:0];
      end
      if (apb_write && hit_irq_enable) begin
        irq_enable_q <= pwdata[IRQ_W-1:0];
      end
    end
  end

  // interrupt status, a new event wins over a clear
  reg [IRQ_W-1:0] irq_set;
  always @* begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[IRQ_RECORD] = record_push;
    irq_set[IRQ_JOB_REJECT] = write_push && push_reject;
    irq_set[IRQ_UNKNOWN_TAG] = lkp_unknown;
    irq_set[IRQ_ABORT_UNKNOWN] = abort_unknown;
    irq_set[IRQ_RECORD_OVERFLOW] = record_drop;
    irq_set[IRQ_ENC_ERROR] = enc_error;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~({IRQ_W{apb_write && hit_irq_status}} &
          pwdata[IRQ_W-1:0])) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // counters
  reg [NUM_COUNTERS-1:0] counter_inc;
  always @* begin
    counter_inc = {NUM_COUNTERS{1'b0}};
    counter_inc[CNT_SECTORS] = lkp_job;
    counter_inc[CNT_GOOD] = rec_take && rec_status == ST_GOOD;
    counter_inc[CNT_FAILED] = rec_take && rec_status == ST_FAILED;
    counter_inc[CNT_MISCORRECTED] = rec_take && rec_status == ST_MISCORRECTED;
    counter_inc[CNT_ABORTED] = rec_take && rec_status == ST_ABORTED;
    counter_inc[CNT_FORMAT_ERROR] = rec_take && rec_status == ST_FORMAT_ERROR;
    counter_inc[CNT_UNKNOWN] = lkp_unknown;
    counter_inc[CNT_RECORD_DROPS] = record_drop;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_COUNTERS; i = i + 1) begin
        counter_q[i] <= 32'd0;
      end
    end else if (write_clear) begin
      for (i = 0; i < NUM_COUNTERS; i = i + 1) begin
        counter_q[i] <= 32'd0;
      end
    end else begin
      for (i = 0; i < CNT_ITERATIONS; i = i + 1) begin
        if (counter_inc[i]) begin
          counter_q[i] <= counter_q[i] + 32'd1;
        end
      end
      if (rec_take) begin
        counter_q[CNT_ITERATIONS] <= counter_q[CNT_ITERATIONS] + {{(32 - ITER_W) {1'b0}}, rec_iters};
        counter_q[CNT_PASSES] <= counter_q[CNT_PASSES] + {{(32 - PASS_W) {1'b0}}, rec_passes};
      end
    end
  end

  // read data
  wire [RECORD_FIELDS_W-1:0] record_head = record_q[record_head_q];
  reg [31:0] read_data;
  always @* begin
    read_data = 32'd0;
    if (hit_id) begin
      read_data = ID_VALUE;
    end
    if (hit_status) begin
      read_data[4:0] = job_count_q;
      read_data[15:8] = sch_busy_map;
      read_data[23:16] = sch_held_map;
      read_data[24] = !record_empty;
    end
    if (hit_irq_status) begin
      read_data[IRQ_W-1:0] = irq_status_q;
    end
    if (hit_irq_enable) begin
      read_data[IRQ_W-1:0] = irq_enable_q;
    end
    if (hit_stage_normal) begin
      read_data = stage_normal_q[param_index];
    end
    if (hit_stage_recovery) begin
      read_data = stage_recovery_q[param_index];
    end
    if (hit_active_normal) begin
      read_data = active_normal_q[param_index];
    end
    if (hit_active_recovery) begin
      read_data = active_recovery_q[param_index];
    end
    if (hit_ew0) begin
      read_data = ew0_q;
    end
    if (hit_ew1) begin
      read_data = ew1_q;
    end
    if (hit_ew_ctrl) begin
      read_data[1:0] = ew_ctrl_q;
    end
    if (hit_rec0 && !record_empty) begin
      read_data[31] = 1'b1;
      read_data[7:0] = record_head[REC_TAG_LSB+:TAG_W];
      read_data[10:8] = record_head[REC_STATUS_LSB+:STATUS_W];
      read_data[14:12] = record_head[REC_PASSES_LSB+:PASS_W];
      read_data[21:16] = record_head[REC_ITERS_LSB+:ITER_W];
      read_data[24] = record_head[REC_HELD_LSB];
    end
    if (hit_rec1 && !record_empty) begin
      read_data[UNSAT_W-1:0] = record_head[REC_UNSAT_LSB+:UNSAT_W];
    end
    if (hit_counter) begin
      read_data = counter_q[counter_index];
    end
  end

  always @* begin
    prdata = 32'd0;
    if (apb_read && !access_error) begin
      prdata = read_data;
    end
  end

  // active normal set as the parameter bus
  reg [PSET_W-1:0] pset_bus;
  always @* begin
    pset_bus = {PSET_W{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      pset_bus[PS_TAPS_LSB+TAP_W*i+:TAP_W] = active_normal_q[PR_TARGET0][8*i+:TAP_W];
    end
    pset_bus[PS_TAPS_LSB+TAP_W*4+:TAP_W] = active_normal_q[PR_TARGET1][TAP_W-1:0];
    for (i = 0; i < NP_SETS; i = i + 1) begin
      pset_bus[PS_NP_LSB+2*COEF_W*i+:COEF_W] = active_normal_q[2+i/2][16*(i%2)+:COEF_W];
      pset_bus[PS_NP_LSB+2*COEF_W*i+COEF_W+:COEF_W] = active_normal_q[2+i/2][16*(i%2)+8+:COEF_W];
    end
    pset_bus[PS_DSHIFT_LSB+:SHIFT_W]  = active_normal_q[PR_DET_SCALE][2:0];
    pset_bus[PS_ASHIFT_LSB+:SHIFT_W]  = active_normal_q[PR_DET_SCALE][10:8];
    pset_bus[PS_OSHIFT_LSB+:OSHIFT_W] = active_normal_q[PR_DET_SCALE][19:16];
    pset_bus[PS_OFFSET_LSB+:OFFSET_W] = active_normal_q[PR_DEC_CTRL][2:0];
    pset_bus[PS_PASS_CAP_LSB+:PASS_W] = active_normal_q[PR_DEC_CTRL][10:8];
    pset_bus[PS_ITER_CAP_LSB+:ITER_W] = active_normal_q[PR_DEC_CTRL][21:16];
    pset_bus[PS_BUDGET_LSB+:ITER_W]   = active_normal_q[PR_DEC_CTRL][29:24];
  end

  assign cfg_pset_normal = pset_bus;

endmodule

`default_nettype wire
