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
    cfg_engine_clocks_on,
    cfg_enc_group,
    cfg_enc_group_write,
    sbf_bind_valid,
    sbf_bind_stop,
    sbf_bind_data,
    sch_lkp_valid,
    sch_lkp_stop,
    sch_lkp_data,
    reg_cmd_valid,
    reg_cmd_stop,
    reg_cmd_data,
    reg_qab_valid,
    reg_qab_stop,
    reg_qab_data,
    reg_rcmd_valid,
    reg_rcmd_stop,
    reg_rcmd_data,
    out_rec_valid,
    out_rec_stop,
    out_rec_data,
    sch_busy_map,
    sch_held_map,
    enc_error,
    reg_member_map,
    reg_open_valid,
    reg_open_data,
    reg_rbc_valid,
    reg_rbc_data,
    reg_rkill_valid,
    reg_rkill_tag,
    reg_okill_valid,
    reg_okill_tag,
    oec_ctx_state,
    oec_rbd_busy,
    oec_rbd_ctx,
    oec_member_drop,
    oec_group_broken,
    cfg_lms,
    cfg_lms_version,
    out_lms_places,
    lms_training,
    lms_pub_valid,
    lms_pub_stop,
    lms_pub_data,
    reg_lan_valid,
    reg_lan_stop,
    reg_lan_data
);

  `include "mt_params.vh"

  // register map
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_STATUS = 12'h004;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h008;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h00C;
  localparam [11:0] ADDR_CAPS = 12'h010;
  localparam [11:0] ADDR_CLOCK_CTRL = 12'h014;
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
  localparam [11:0] ADDR_EW_READERS = 12'h12C;
  localparam [11:0] ADDR_JOB_PUSH_B = 12'h130;
  localparam [11:0] ADDR_COUNTERS = 12'h140;
  localparam [11:0] ADDR_COUNT_CLEAR = 12'h17C;

  // parameter set banks, selected by paddr[11:5]
  localparam [6:0] BANK_STAGE_NORMAL = 7'h02;
  localparam [6:0] BANK_STAGE_RECOVERY = 7'h03;
  localparam [6:0] BANK_ACTIVE_NORMAL = 7'h04;
  localparam [6:0] BANK_ACTIVE_RECOVERY = 7'h05;
  localparam [6:0] BANK_STAGE_NORMAL_R1 = 7'h10;
  localparam [6:0] BANK_STAGE_RECOVERY_R1 = 7'h11;
  localparam [6:0] BANK_ACTIVE_NORMAL_R1 = 7'h12;
  localparam [6:0] BANK_ACTIVE_RECOVERY_R1 = 7'h13;

  localparam [31:0] ID_VALUE = 32'h4D540100;
  localparam [31:0] CAPS_VALUE = 32'h00000012;

  // A set holds its eight release 1.0 registers at indices 0 to 7 and the
  // reader 1 block at 8 to 15.
  localparam BLOCK_REGS = 8;
  localparam PARAM_REGS = 2 * BLOCK_REGS;
  localparam PARAM_INDEX_W = 4;

  // parameter register indices within a set
  localparam [PARAM_INDEX_W-1:0] PR_TARGET0 = 4'd0;
  localparam [PARAM_INDEX_W-1:0] PR_TARGET1 = 4'd1;
  localparam [PARAM_INDEX_W-1:0] PR_NP0 = 4'd2;
  localparam [PARAM_INDEX_W-1:0] PR_DET_SCALE = 4'd6;
  localparam [PARAM_INDEX_W-1:0] PR_DEC_CTRL = 4'd7;
  localparam [PARAM_INDEX_W-1:0] PR_R1_TARGET0 = 4'd8;
  localparam [PARAM_INDEX_W-1:0] PR_R1_TARGET1 = 4'd9;
  localparam [PARAM_INDEX_W-1:0] PR_R1_NP0 = 4'd10;
  localparam [PARAM_INDEX_W-1:0] PR_R1_DET_SCALE = 4'd14;
  localparam [PARAM_INDEX_W-1:0] PR_READER_MODE = 4'd15;

  // erasure window reader selects
  localparam EW_SELECT_W = 2;
  localparam [EW_SELECT_W-1:0] EW_SELECT_READER0 = 2'd1;
  localparam [EW_SELECT_W-1:0] EW_SELECT_READER1 = 2'd2;

  // interrupt bits
  localparam IRQ_W = 8;
  localparam IRQ_RECORD = 0;
  localparam IRQ_JOB_REJECT = 1;
  localparam IRQ_UNKNOWN_TAG = 2;
  localparam IRQ_ABORT_UNKNOWN = 3;
  localparam IRQ_RECORD_OVERFLOW = 4;
  localparam IRQ_ENC_ERROR = 5;
  localparam IRQ_MEMBER_DROP = 6;
  localparam IRQ_GROUP_BROKEN = 7;

  // write targets
  localparam WRITE_KINDS = 18;
  localparam WR_IRQ_STATUS = 0;
  localparam WR_IRQ_ENABLE = 1;
  localparam WR_STAGE_NORMAL = 2;
  localparam WR_STAGE_RECOVERY = 3;
  localparam WR_APPLY = 4;
  localparam WR_JOB_PUSH = 5;
  localparam WR_ABORT = 6;
  localparam WR_RECOVER = 7;
  localparam WR_RELEASE = 8;
  localparam WR_TAG_UNRESERVE = 9;
  localparam WR_EW0 = 10;
  localparam WR_EW1 = 11;
  localparam WR_EW_CTRL = 12;
  localparam WR_REC_POP = 13;
  localparam WR_COUNT_CLEAR = 14;
  localparam WR_EW_READERS = 15;
  localparam WR_CLOCK_CTRL = 16;
  localparam WR_JOB_PUSH_B = 17;

  localparam NUM_COUNTERS = 12;
  localparam COUNTER_INDEX_W = 4;
  localparam QUEUE_COUNT_W = 5;
  localparam RECORD_TRAINED_BIT = REC_HELD_LSB + 1;
  localparam RECORD_VERSION_LSB = REC_HELD_LSB + 2;
  localparam RECORD_CODE_LSB = RECORD_VERSION_LSB + LMS_SHADOW_VERSION_W;
  localparam RECORD_FIELDS_W = RECORD_CODE_LSB + CODE_SEL_W;
  localparam PARAM_SET_W = PARAM_REGS * 32;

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
  output wire cfg_engine_clocks_on;
  output wire [EGR_W-1:0] cfg_enc_group;
  output wire cfg_enc_group_write;

  input wire sbf_bind_valid;
  output wire sbf_bind_stop;
  input wire [TAG_W-1:0] sbf_bind_data;
  input wire sch_lkp_valid;
  output wire sch_lkp_stop;
  input wire [LKP_W-1:0] sch_lkp_data;

  output wire reg_cmd_valid;
  input wire reg_cmd_stop;
  output wire [CMD_W-1:0] reg_cmd_data;

  output wire reg_qab_valid;
  input wire reg_qab_stop;
  output wire [QAB_W-1:0] reg_qab_data;

  output wire reg_rcmd_valid;
  input wire reg_rcmd_stop;
  output wire [RC_W-1:0] reg_rcmd_data;

  input wire out_rec_valid;
  output wire out_rec_stop;
  input wire [REC_W-1:0] out_rec_data;

  input wire [NUM_SLOTS_MAX-1:0] sch_busy_map;
  input wire [NUM_SLOTS_MAX-1:0] sch_held_map;

  input wire enc_error;

  output wire [NUM_SLOTS*MB_W-1:0] reg_member_map;
  output wire reg_open_valid;
  output wire [OPN_W-1:0] reg_open_data;
  output wire reg_rbc_valid;
  output wire [RBC_W-1:0] reg_rbc_data;
  output wire reg_rkill_valid;
  output wire [TAG_W-1:0] reg_rkill_tag;
  output reg reg_okill_valid;
  output reg [TAG_W-1:0] reg_okill_tag;
  input wire [OEC_CONTEXTS*CST_W-1:0] oec_ctx_state;
  input wire oec_rbd_busy;
  input wire [OEC_CTX_W-1:0] oec_rbd_ctx;
  input wire oec_member_drop;
  input wire oec_group_broken;

  output wire [LCF_W-1:0] cfg_lms;
  output wire [LMS_SHADOW_VERSION_W-1:0] cfg_lms_version;
  input wire [LMS_PLACES_W-1:0] out_lms_places;
  input wire lms_training;
  input wire lms_pub_valid;
  output wire lms_pub_stop;
  input wire [LPB_W-1:0] lms_pub_data;
  output wire reg_lan_valid;
  input wire reg_lan_stop;
  output wire [LAN_W-1:0] reg_lan_data;

  integer i;
  integer k;

  // reset values and writable fields of the parameter registers
  function [31:0] param_reset;
    input [PARAM_INDEX_W-1:0] index;
    begin
      case (index)
        PR_TARGET0:      param_reset = 32'h00020C0A;
        PR_DET_SCALE:    param_reset = 32'h01040302;
        PR_DEC_CTRL:     param_reset = 32'h0A280601 | OFFSET_B_RESET << 4;
        PR_R1_TARGET0:   param_reset = 32'h00020C0A;
        PR_R1_DET_SCALE: param_reset = 32'h00000002;
        default:         param_reset = 32'h00000000;
      endcase
    end
  endfunction

  function [31:0] param_mask;
    input [PARAM_INDEX_W-1:0] index;
    begin
      case (index)
        PR_TARGET0:      param_mask = 32'h3F3F3F3F;
        PR_TARGET1:      param_mask = 32'h0000003F;
        PR_DET_SCALE:    param_mask = 32'h0F0F0707;
        PR_DEC_CTRL:     param_mask = 32'h3F3F0777;
        PR_R1_TARGET0:   param_mask = 32'h3F3F3F3F;
        PR_R1_TARGET1:   param_mask = 32'h0000003F;
        PR_R1_DET_SCALE: param_mask = 32'h00000007;
        PR_READER_MODE:  param_mask = 32'h00000003;
        default:         param_mask = 32'h1F1F1F1F;
      endcase
    end
  endfunction

  // parameter bus of one set, registers flattened
  function [PSET_W-1:0] pset_bus;
    input [PARAM_SET_W-1:0] regs;
    integer n;
    begin
      pset_bus = {PSET_W{1'b0}};
      for (n = 0; n < 4; n = n + 1) begin
        pset_bus[PS_TAPS_LSB+TAP_W*n+:TAP_W]  = regs[32*PR_TARGET0+8*n+:TAP_W];
        pset_bus[PS_TAPS1_LSB+TAP_W*n+:TAP_W] = regs[32*PR_R1_TARGET0+8*n+:TAP_W];
      end
      pset_bus[PS_TAPS_LSB+TAP_W*4+:TAP_W]  = regs[32*PR_TARGET1+:TAP_W];
      pset_bus[PS_TAPS1_LSB+TAP_W*4+:TAP_W] = regs[32*PR_R1_TARGET1+:TAP_W];
      for (n = 0; n < NP_SETS; n = n + 1) begin
        pset_bus[PS_NP_LSB+2*COEF_W*n+:COEF_W] = regs[32*PR_NP0+32*(n/2)+16*(n%2)+:COEF_W];
        pset_bus[PS_NP_LSB+2*COEF_W*n+COEF_W+:COEF_W] = regs[32*PR_NP0+32*(n/2)+16*(n%2)+8+:COEF_W];
        pset_bus[PS_NP1_LSB+2*COEF_W*n+:COEF_W] = regs[32*PR_R1_NP0+32*(n/2)+16*(n%2)+:COEF_W];
        pset_bus[PS_NP1_LSB+2*COEF_W*n+COEF_W+:COEF_W] =
            regs[32*PR_R1_NP0+32*(n/2)+16*(n%2)+8+:COEF_W];
      end
      pset_bus[PS_DSHIFT_LSB+:SHIFT_W]  = regs[32*PR_DET_SCALE+:SHIFT_W];
      pset_bus[PS_DSHIFT1_LSB+:SHIFT_W] = regs[32*PR_R1_DET_SCALE+:SHIFT_W];
      pset_bus[PS_MODE_LSB+:MODE_W]     = regs[32*PR_READER_MODE+:MODE_W];
      pset_bus[PS_ASHIFT_LSB+:SHIFT_W]  = regs[32*PR_DET_SCALE+8+:SHIFT_W];
      pset_bus[PS_OSHIFT_LSB+:OSHIFT_W] = regs[32*PR_DET_SCALE+16+:OSHIFT_W];
      pset_bus[PS_OSCALE_LSB+:OSCALE_W] = regs[32*PR_DET_SCALE+24+:OSCALE_W];
      pset_bus[PS_OFFSET_LSB+:OFFSET_W] = regs[32*PR_DEC_CTRL+:OFFSET_W];
      pset_bus[PS_OFFSET_B_LSB+:OFFSET_W] = regs[32*PR_DEC_CTRL+4+:OFFSET_W];
      pset_bus[PS_PASS_CAP_LSB+:PASS_W] = regs[32*PR_DEC_CTRL+8+:PASS_W];
      pset_bus[PS_ITER_CAP_LSB+:ITER_W] = regs[32*PR_DEC_CTRL+16+:ITER_W];
      pset_bus[PS_BUDGET_LSB+:ITER_W]   = regs[32*PR_DEC_CTRL+24+:ITER_W];
    end
  endfunction

  // predictor register k of a reader from its field in the parameter bus layout
  function [31:0] np_word;
    input [NP_W-1:0] np;
    input integer word;
    integer n;
    begin
      np_word = 32'd0;
      for (n = 0; n < 2; n = n + 1) begin
        np_word[16*n+:COEF_W] = np[2*COEF_W*(2*word+n)+:COEF_W];
        np_word[16*n+8+:COEF_W] = np[2*COEF_W*(2*word+n)+COEF_W+:COEF_W];
      end
    end
  endfunction

  // predictor registers of a reader
  function is_np0;
    input [PARAM_INDEX_W-1:0] index;
    begin
      is_np0 = index >= PR_NP0 && index <= PR_NP0 + 4'd3;
    end
  endfunction

  function is_np1;
    input [PARAM_INDEX_W-1:0] index;
    begin
      is_np1 = index >= PR_R1_NP0 && index <= PR_R1_NP0 + 4'd3;
    end
  endfunction

  // apb phases
  wire apb_setup = psel && !penable;
  wire apb_access = psel && penable && pready;

  // address decode
  wire aligned = paddr[1:0] == 2'b00;
  wire [6:0] bank = paddr[11:5];
  wire reader1_block = paddr[9];
  wire [PARAM_INDEX_W-1:0] param_index = {reader1_block, paddr[4:2]};
  wire [COUNTER_INDEX_W-1:0] counter_index = paddr[5:2];
  wire [TAG_W-1:0] wr_tag = pwdata[TAG_W-1:0];
  wire [TAG_W-1:0] wr_new_tag = pwdata[2*TAG_W-1:TAG_W];

  // group membership of a pushed job
  reg [MB_W-1:0] wr_membership;
  always @* begin
    wr_membership = {MB_W{1'b0}};
    wr_membership[MB_MEMBER_LSB] = pwdata[10];
    wr_membership[MB_INDEX_LSB+:OEC_INDEX_W] = pwdata[11+:OEC_INDEX_W];
    wr_membership[MB_GROUP_LSB+:OEC_GROUP_W] = pwdata[17+:OEC_GROUP_W];
  end

  wire hit_stage_normal = aligned && (bank == BANK_STAGE_NORMAL || bank == BANK_STAGE_NORMAL_R1);
  wire hit_stage_recovery = aligned &&
      (bank == BANK_STAGE_RECOVERY || bank == BANK_STAGE_RECOVERY_R1);
  wire hit_active_normal = aligned && (bank == BANK_ACTIVE_NORMAL || bank == BANK_ACTIVE_NORMAL_R1);
  wire hit_active_recovery = aligned &&
      (bank == BANK_ACTIVE_RECOVERY || bank == BANK_ACTIVE_RECOVERY_R1);
  wire hit_counter = aligned && paddr[11:6] == ADDR_COUNTERS[11:6] && counter_index < NUM_COUNTERS;

  wire oec_readable;
  wire oec_writable;
  wire oec_write_reject;
  wire lms_readable;
  wire lms_writable;

  wire hit_id = paddr == ADDR_ID;
  wire hit_status = paddr == ADDR_STATUS;
  wire hit_irq_status = paddr == ADDR_IRQ_STATUS;
  wire hit_irq_enable = paddr == ADDR_IRQ_ENABLE;
  wire hit_caps = paddr == ADDR_CAPS;
  wire hit_clock_ctrl = paddr == ADDR_CLOCK_CTRL;
  wire hit_apply = paddr == ADDR_APPLY;
  wire hit_job_push = paddr == ADDR_JOB_PUSH;
  wire hit_job_push_b = paddr == ADDR_JOB_PUSH_B;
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
  wire hit_ew_readers = paddr == ADDR_EW_READERS;
  wire hit_count_clear = paddr == ADDR_COUNT_CLEAR;

  wire hit_readable = hit_id || hit_status || hit_irq_status || hit_irq_enable || hit_caps ||
      hit_stage_normal || hit_stage_recovery || hit_active_normal || hit_active_recovery ||
      hit_ew0 || hit_ew1 || hit_ew_ctrl || hit_ew_readers || hit_rec0 || hit_rec1 ||
      hit_counter || hit_clock_ctrl || oec_readable || lms_readable;

  reg [WRITE_KINDS-1:0] write_hit;
  always @* begin
    write_hit = {WRITE_KINDS{1'b0}};
    write_hit[WR_IRQ_STATUS] = hit_irq_status;
    write_hit[WR_IRQ_ENABLE] = hit_irq_enable;
    write_hit[WR_STAGE_NORMAL] = hit_stage_normal;
    write_hit[WR_STAGE_RECOVERY] = hit_stage_recovery;
    write_hit[WR_APPLY] = hit_apply;
    write_hit[WR_JOB_PUSH] = hit_job_push;
    write_hit[WR_ABORT] = hit_abort;
    write_hit[WR_RECOVER] = hit_recover;
    write_hit[WR_RELEASE] = hit_release;
    write_hit[WR_TAG_UNRESERVE] = hit_tag_unreserve;
    write_hit[WR_EW0] = hit_ew0;
    write_hit[WR_EW1] = hit_ew1;
    write_hit[WR_EW_CTRL] = hit_ew_ctrl;
    write_hit[WR_REC_POP] = hit_rec_pop;
    write_hit[WR_COUNT_CLEAR] = hit_count_clear;
    write_hit[WR_EW_READERS] = hit_ew_readers;
    write_hit[WR_CLOCK_CTRL] = hit_clock_ctrl;
    write_hit[WR_JOB_PUSH_B] = hit_job_push_b;
  end
  wire hit_writable = |write_hit || oec_writable || lms_writable;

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
  reg [2*EW_SELECT_W-1:0] ew_readers_q;
  reg engine_clocks_on_q;

  // An access is decided in its setup phase, where prdata and pslverr are
  // registered, and an accepted write acts at the end of its access phase. The
  // decision still holds then, because only APB writes make a tag busy, fill
  // the queue or clear a held slot.
  reg [WRITE_KINDS-1:0] write_kind_q;
  reg [PARAM_INDEX_W-1:0] write_index_q;
  reg push_rejected_q;
  reg pslverr_q;
  reg reset_exit_q;
  // The kind is held for exactly the cycle after the setup phase, which the APB
  // protocol makes the access phase, so no port reaches the write strobes.
  wire [WRITE_KINDS-1:0] write_go = write_kind_q;

  // write requests
  wire write_push = write_go[WR_JOB_PUSH] || write_go[WR_JOB_PUSH_B];
  wire [CODE_SEL_W-1:0] write_push_code = write_go[WR_JOB_PUSH_B] ? CODE_SEL_B : CODE_SEL_A;
  wire write_abort = write_go[WR_ABORT];
  wire write_release = write_go[WR_RELEASE];
  wire write_recover = write_go[WR_RECOVER];
  wire write_unreserve = write_go[WR_TAG_UNRESERVE];
  wire write_apply = write_go[WR_APPLY];
  wire write_pop = write_go[WR_REC_POP];
  wire write_clear = write_go[WR_COUNT_CLEAR];

  wire tags_push_reject;
  wire release_reject;
  wire tags_recover_reject;

  // the tag of a rebuild in progress is in use as well
  wire wr_tag_rebuild;
  wire new_tag_rebuild;
  wire push_reject = tags_push_reject || wr_tag_rebuild;
  wire recover_reject = tags_recover_reject || new_tag_rebuild;

  wire hit_any_push = hit_job_push || hit_job_push_b;
  wire access_error = !(pwrite ? hit_writable : hit_readable) ||
      pwrite && hit_any_push && push_reject || pwrite && hit_release && release_reject ||
      pwrite && hit_recover && recover_reject || pwrite && oec_write_reject;

  // The rejects look up the written tag and refuse writes only, so the read
  // data is decided without them and no path runs from pwdata to prdata.
  wire read_error = !hit_readable;

  // PREADY rises on the edge after the block leaves reset, as the top's does.
  // An access whose setup phase was in reset had nothing decided for it. It
  // waits while PREADY is still low and then ends with PSLVERR and no effect,
  // not even JOB_REJECT. An access set up in that cycle is decided as usual.
  reg ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready  = ready_q;
  assign pslverr = pslverr_q || reset_exit_q;

  // active sets as parameter buses
  reg [PARAM_SET_W-1:0] active_normal_flat;
  reg [PARAM_SET_W-1:0] active_recovery_flat;
  always @* begin
    for (i = 0; i < PARAM_REGS; i = i + 1) begin
      active_normal_flat[32*i+:32]   = active_normal_q[i];
      active_recovery_flat[32*i+:32] = active_recovery_q[i];
    end
  end

  wire [PSET_W-1:0] pset_recovery = pset_bus(active_recovery_flat);
  assign cfg_pset_normal = pset_bus(active_normal_flat);

  // readers a window erases, both unless one is selected
  function [READERS-1:0] reader_mask;
    input [EW_SELECT_W-1:0] select;
    begin
      case (select)
        EW_SELECT_READER0: reader_mask = 2'b01;
        EW_SELECT_READER1: reader_mask = 2'b10;
        default:           reader_mask = 2'b11;
      endcase
    end
  endfunction

  // erasure windows of a recovery job
  reg [EWIN_W-1:0] ewin;
  always @* begin
    ewin = {EWIN_W{1'b0}};
    ewin[EW_EN_LSB] = ew_ctrl_q[0];
    ewin[EW_FIRST_LSB+:POS_W] = ew0_q[POS_W-1:0];
    ewin[EW_LAST_LSB+:POS_W] = ew0_q[2*POS_W-1:POS_W];
    ewin[EW_ONE_W+EW_EN_LSB] = ew_ctrl_q[1];
    ewin[EW_ONE_W+EW_FIRST_LSB+:POS_W] = ew1_q[POS_W-1:0];
    ewin[EW_ONE_W+EW_LAST_LSB+:POS_W] = ew1_q[2*POS_W-1:POS_W];
    ewin[EW_READERS_LSB+:READERS] = reader_mask(ew_readers_q[0+:EW_SELECT_W]);
    ewin[EW_ONE_W+EW_READERS_LSB+:READERS] = reader_mask(ew_readers_q[EW_SELECT_W+:EW_SELECT_W]);
  end

  // records are always taken, so the tag bookkeeping sees every one
  assign out_rec_stop = 1'b0;

  wire rec_keep_held;
  wire tags_abort_unknown;
  wire tag_in_use;
  wire bind_job;
  wire bind_unknown;
  wire lkp_job;
  wire [MB_W-1:0] lkp_membership;
  wire [QUEUE_COUNT_W-1:0] job_count;

  // an ABORT of the rebuild's tag goes to mt_oec and mt_out, not to the tag bookkeeping
  wire abort_other;
  wire rebuild_abort_unknown;
  wire abort_unknown = tags_abort_unknown || rebuild_abort_unknown;

  mt_reg_tags #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_tag(wr_tag),
      .wr_new_tag(wr_new_tag),
      .wr_in_order(pwdata[8]),
      .wr_hold(pwdata[9]),
      .wr_code(write_push_code),
      .wr_membership(wr_membership),
      .write_push(write_push),
      .write_abort(abort_other),
      .abort_access(write_abort),
      .write_release(write_release),
      .write_recover(write_recover),
      .write_unreserve(write_unreserve),
      .recover_ewin(ewin),
      .recover_pset(pset_recovery),
      .push_reject(tags_push_reject),
      .release_reject(release_reject),
      .recover_reject(tags_recover_reject),
      .abort_unknown(tags_abort_unknown),
      .tag_in_use(tag_in_use),
      .bind_job(bind_job),
      .bind_unknown(bind_unknown),
      .lkp_job(lkp_job),
      .lkp_membership(lkp_membership),
      .job_count(job_count),
      .sbf_bind_valid(sbf_bind_valid),
      .sbf_bind_stop(sbf_bind_stop),
      .sbf_bind_data(sbf_bind_data),
      .sch_lkp_valid(sch_lkp_valid),
      .sch_lkp_stop(sch_lkp_stop),
      .sch_lkp_data(sch_lkp_data),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_cmd_stop(reg_cmd_stop),
      .reg_cmd_data(reg_cmd_data),
      .reg_qab_valid(reg_qab_valid),
      .reg_qab_stop(reg_qab_stop),
      .reg_qab_data(reg_qab_data),
      .reg_rcmd_valid(reg_rcmd_valid),
      .reg_rcmd_stop(reg_rcmd_stop),
      .reg_rcmd_data(reg_rcmd_data),
      .rec_take(out_rec_valid),
      .rec_tag(out_rec_data[REC_TAG_LSB+:TAG_W]),
      .rec_slot(out_rec_data[REC_SLOT_LSB+:SLOT_W]),
      .rec_held(out_rec_data[REC_HELD_LSB]),
      .rec_keep_held(rec_keep_held)
  );

  // outer erasure code registers
  wire [31:0] oec_read_data;

  mt_reg_oec #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_oec (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .pwdata(pwdata),
      .setup_write(apb_setup && pwrite),
      .setup_read(apb_setup && !pwrite),
      .write_abort(write_abort),
      .tag_in_use(tag_in_use),
      .hit_readable(oec_readable),
      .hit_writable(oec_writable),
      .write_reject(oec_write_reject),
      .read_data(oec_read_data),
      .wr_tag_rebuild(wr_tag_rebuild),
      .new_tag_rebuild(new_tag_rebuild),
      .abort_other(abort_other),
      .abort_unknown(rebuild_abort_unknown),
      .lkp_job(lkp_job),
      .lkp_slot(sch_lkp_data[LKP_SLOT_LSB+:SLOT_W]),
      .lkp_membership(lkp_membership),
      .rec_take(out_rec_valid),
      .rec_tag(out_rec_data[REC_TAG_LSB+:TAG_W]),
      .cfg_enc_group(cfg_enc_group),
      .cfg_enc_group_write(cfg_enc_group_write),
      .reg_member_map(reg_member_map),
      .reg_open_valid(reg_open_valid),
      .reg_open_data(reg_open_data),
      .reg_rbc_valid(reg_rbc_valid),
      .reg_rbc_data(reg_rbc_data),
      .reg_rkill_valid(reg_rkill_valid),
      .reg_rkill_tag(reg_rkill_tag),
      .oec_ctx_state(oec_ctx_state),
      .oec_rbd_busy(oec_rbd_busy),
      .oec_rbd_ctx(oec_rbd_ctx)
  );

  // noise-predictor adaptation registers and landing
  wire [31:0] lms_read_data;
  wire [READERS-1:0] apply_keep;
  wire land;
  wire [READERS-1:0] land_readers;
  wire [NP_W-1:0] land_np0;
  wire [NP_W-1:0] land_np1;

  mt_reg_lms u_lms (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .pwdata(pwdata),
      .setup_write(apb_setup && pwrite),
      .hit_readable(lms_readable),
      .hit_writable(lms_writable),
      .read_data(lms_read_data),
      .active_np0(cfg_pset_normal[PS_NP_LSB+:NP_W]),
      .active_np1(cfg_pset_normal[PS_NP1_LSB+:NP_W]),
      .apply_keep(apply_keep),
      .land(land),
      .land_readers(land_readers),
      .land_np0(land_np0),
      .land_np1(land_np1),
      .cfg_lms(cfg_lms),
      .cfg_lms_version(cfg_lms_version),
      .out_lms_places(out_lms_places),
      .lms_training(lms_training),
      .lms_pub_valid(lms_pub_valid),
      .lms_pub_stop(lms_pub_stop),
      .lms_pub_data(lms_pub_data),
      .reg_lan_valid(reg_lan_valid),
      .reg_lan_stop(reg_lan_stop),
      .reg_lan_data(reg_lan_data)
  );

  // records and counters
  wire record_push;
  wire record_drop;
  wire record_empty;
  wire [RECORD_FIELDS_W-1:0] record_head;
  wire [31:0] counter_value;

  mt_reg_rec u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rec_take(out_rec_valid),
      .rec_data(out_rec_data),
      .rec_keep_held(rec_keep_held),
      .write_pop(write_pop),
      .write_clear(write_clear),
      .sector_bound(bind_job),
      .sector_unknown(bind_unknown),
      .counter_index(counter_index),
      .record_push(record_push),
      .record_drop(record_drop),
      .record_empty(record_empty),
      .record_head(record_head),
      .counter_value(counter_value)
  );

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
      if (write_go[WR_STAGE_NORMAL]) begin
        stage_normal_q[write_index_q] <= pwdata & param_mask(write_index_q);
      end
      if (write_go[WR_STAGE_RECOVERY]) begin
        stage_recovery_q[write_index_q] <= pwdata & param_mask(write_index_q);
      end
      // APPLY leaves the predictors of an adapting reader alone
      if (write_apply && pwdata[0]) begin
        for (i = 0; i < PARAM_REGS; i = i + 1) begin
          if (!(is_np0(i[PARAM_INDEX_W-1:0]) && apply_keep[0] ||
                is_np1(i[PARAM_INDEX_W-1:0]) && apply_keep[1])) begin
            active_normal_q[i] <= stage_normal_q[i];
          end
        end
      end
      if (land) begin
        for (k = 0; k < 4; k = k + 1) begin
          if (land_readers[0]) begin
            active_normal_q[PR_NP0+k[PARAM_INDEX_W-1:0]] <= np_word(land_np0, k);
          end
          if (land_readers[1]) begin
            active_normal_q[PR_R1_NP0+k[PARAM_INDEX_W-1:0]] <= np_word(land_np1, k);
          end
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
      ew_readers_q <= {(2 * EW_SELECT_W) {1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
    end else begin
      if (write_go[WR_EW0]) begin
        ew0_q <= pwdata;
      end
      if (write_go[WR_EW1]) begin
        ew1_q <= pwdata;
      end
      if (write_go[WR_EW_CTRL]) begin
        ew_ctrl_q <= pwdata[1:0];
      end
      if (write_go[WR_EW_READERS]) begin
        ew_readers_q <= pwdata[2*EW_SELECT_W-1:0];
      end
      if (write_go[WR_IRQ_ENABLE]) begin
        irq_enable_q <= pwdata[IRQ_W-1:0];
      end
    end
  end

  // engine clocks, outside the parameter sets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_clocks_on_q <= 1'b0;
    end else if (write_go[WR_CLOCK_CTRL]) begin
      engine_clocks_on_q <= pwdata[0];
    end
  end

  assign cfg_engine_clocks_on = engine_clocks_on_q;

  // interrupt status, a new event wins over a clear
  reg [IRQ_W-1:0] irq_set;
  always @* begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[IRQ_RECORD] = record_push || record_drop;
    irq_set[IRQ_JOB_REJECT] = apb_access && push_rejected_q;
    irq_set[IRQ_UNKNOWN_TAG] = bind_unknown;
    irq_set[IRQ_ABORT_UNKNOWN] = abort_unknown;
    irq_set[IRQ_RECORD_OVERFLOW] = record_drop;
    irq_set[IRQ_ENC_ERROR] = enc_error;
    irq_set[IRQ_MEMBER_DROP] = oec_member_drop;
    irq_set[IRQ_GROUP_BROKEN] = oec_group_broken;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~({IRQ_W{write_go[WR_IRQ_STATUS]}} &
          pwdata[IRQ_W-1:0])) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // read data
  reg [31:0] read_data;
  always @* begin
    read_data = 32'd0;
    if (hit_id) begin
      read_data = ID_VALUE;
    end
    if (hit_status) begin
      read_data[4:0] = job_count;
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
    if (hit_caps) begin
      read_data = CAPS_VALUE;
    end
    if (hit_clock_ctrl) begin
      read_data[0] = engine_clocks_on_q;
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
    if (hit_ew_readers) begin
      read_data[2*EW_SELECT_W-1:0] = ew_readers_q;
    end
    if (hit_rec0 && !record_empty) begin
      read_data[31] = 1'b1;
      read_data[7:0] = record_head[REC_TAG_LSB+:TAG_W];
      read_data[10:8] = record_head[REC_STATUS_LSB+:STATUS_W];
      read_data[14:12] = record_head[REC_PASSES_LSB+:PASS_W];
      read_data[21:16] = record_head[REC_ITERS_LSB+:ITER_W];
      read_data[24] = record_head[REC_HELD_LSB];
      read_data[25] = record_head[RECORD_CODE_LSB];
    end
    if (hit_rec1 && !record_empty) begin
      read_data[UNSAT_W-1:0] = record_head[REC_UNSAT_LSB+:UNSAT_W];
      read_data[12] = record_head[RECORD_TRAINED_BIT];
      read_data[16+:LMS_SHADOW_VERSION_W] = record_head[RECORD_VERSION_LSB+:LMS_SHADOW_VERSION_W];
    end
    if (hit_counter) begin
      read_data = counter_value;
    end
    if (oec_readable) begin
      read_data = oec_read_data;
    end
    if (lms_readable) begin
      read_data = lms_read_data;
    end
  end

  // setup phase decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata <= 32'd0;
      pslverr_q <= 1'b0;
      write_kind_q <= {WRITE_KINDS{1'b0}};
      write_index_q <= {PARAM_INDEX_W{1'b0}};
      push_rejected_q <= 1'b0;
      reset_exit_q <= 1'b1;
    end else begin
      if (apb_setup || ready_q) begin
        reset_exit_q <= 1'b0;
      end
      write_kind_q <= {WRITE_KINDS{1'b0}};
      if (apb_setup) begin
        prdata <= pwrite || read_error ? 32'd0 : read_data;
        pslverr_q <= access_error;
        write_kind_q <= pwrite && !access_error ? write_hit : {WRITE_KINDS{1'b0}};
        write_index_q <= param_index;
        push_rejected_q <= pwrite && hit_any_push && push_reject;
      end
    end
  end

  // An ABORT reaches the output from the edge that decides it, so that the
  // beat loaded on the edge on which the write takes effect is already the
  // cut, ahead of the tag bookkeeping's kill.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_okill_valid <= 1'b0;
      reg_okill_tag   <= {TAG_W{1'b0}};
    end else begin
      reg_okill_valid <= apb_setup && pwrite && !access_error && hit_abort;
      if (apb_setup) begin
        reg_okill_tag <= wr_tag;
      end
    end
  end

endmodule

`default_nettype wire
