`default_nettype none

module mt_reg_oec #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    paddr,
    pwdata,
    setup_write,
    setup_read,
    write_abort,
    tag_in_use,
    hit_readable,
    hit_writable,
    write_reject,
    read_data,
    wr_tag_rebuild,
    new_tag_rebuild,
    abort_other,
    abort_unknown,
    lkp_job,
    lkp_slot,
    lkp_membership,
    rec_take,
    rec_tag,
    cfg_enc_group,
    cfg_enc_group_write,
    reg_member_map,
    reg_open_valid,
    reg_open_data,
    reg_rbc_valid,
    reg_rbc_data,
    reg_rkill_valid,
    reg_rkill_tag,
    oec_ctx_state,
    oec_rbd_busy,
    oec_rbd_ctx
);

  `include "mt_params.vh"

  // register map
  localparam [11:0] ADDR_ENC_GROUP = 12'h300;
  localparam [11:0] ADDR_OEC_OPEN = 12'h304;
  localparam [11:0] ADDR_OEC_REBUILD = 12'h308;
  localparam [11:0] ADDR_OEC_STATUS = 12'h30C;

  // context registers, four words per context from 0x310
  localparam [3:0] CTX_PAGE = 4'h3;
  localparam [3:0] CTX_FIRST_ROW = 4'h1;
  localparam [3:0] CTX_LAST_ROW = 4'h4;
  localparam [1:0] CTX_STATUS = 2'd0;
  localparam [1:0] CTX_FLAGS = 2'd1;
  localparam [1:0] CTX_BITMAP_LO = 2'd2;

  localparam ENABLE_BIT = 16;
  localparam ENC_CODE_LSB = 24;
  localparam OPEN_CODE_LSB = 31;
  localparam STATUS_CODE_LSB = 31;
  localparam SUM_W = OEC_COUNT_W;
  localparam [SUM_W-1:0] MEMBERS_MAX = OEC_MEMBERS_MAX;
  localparam HALF_W = OEC_MEMBERS_MAX / 2;

  input wire clk;
  input wire rst_n;

  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire setup_write;
  input wire setup_read;
  input wire write_abort;
  input wire tag_in_use;

  output wire hit_readable;
  output wire hit_writable;
  output wire write_reject;
  output reg [31:0] read_data;

  output wire wr_tag_rebuild;
  output wire new_tag_rebuild;
  output wire abort_other;
  output wire abort_unknown;

  input wire lkp_job;
  input wire [SLOT_W-1:0] lkp_slot;
  input wire [MB_W-1:0] lkp_membership;
  input wire rec_take;
  input wire [TAG_W-1:0] rec_tag;

  output wire [EGR_W-1:0] cfg_enc_group;
  output reg cfg_enc_group_write;
  output wire [NUM_SLOTS*MB_W-1:0] reg_member_map;

  output reg reg_open_valid;
  output reg [OPN_W-1:0] reg_open_data;
  output reg reg_rbc_valid;
  output reg [RBC_W-1:0] reg_rbc_data;
  output reg reg_rkill_valid;
  output reg [TAG_W-1:0] reg_rkill_tag;

  input wire [OEC_CONTEXTS*CST_W-1:0] oec_ctx_state;
  input wire oec_rbd_busy;
  input wire [OEC_CTX_W-1:0] oec_rbd_ctx;

  integer i;

  // address decode
  wire aligned = paddr[1:0] == 2'b00;
  wire hit_enc_group = paddr == ADDR_ENC_GROUP;
  wire hit_open = paddr == ADDR_OEC_OPEN;
  wire hit_rebuild = paddr == ADDR_OEC_REBUILD;
  wire hit_status = paddr == ADDR_OEC_STATUS;
  wire hit_context = aligned && paddr[11:8] == CTX_PAGE && paddr[7:4] >= CTX_FIRST_ROW &&
      paddr[7:4] <= CTX_LAST_ROW;
  wire [OEC_CTX_W-1:0] read_ctx = paddr[4+:OEC_CTX_W] - CTX_FIRST_ROW[OEC_CTX_W-1:0];
  wire [1:0] context_reg = paddr[3:2];

  assign hit_readable = hit_enc_group || hit_status || hit_context;
  assign hit_writable = hit_enc_group || hit_open || hit_rebuild;

  // context state fields
  reg [OEC_CONTEXTS-1:0] ctx_open;
  reg [OEC_CONTEXTS-1:0] ctx_broken;
  reg [OEC_CONTEXTS-1:0] ctx_drop;
  reg [OEC_CONTEXTS-1:0] ctx_frozen;
  reg [OEC_CONTEXTS-1:0] ctx_collecting;
  reg [CODE_SEL_W-1:0] ctx_code[0:OEC_CONTEXTS-1];
  reg [OEC_GROUP_W-1:0] ctx_group[0:OEC_CONTEXTS-1];
  reg [OEC_G_W-1:0] ctx_g[0:OEC_CONTEXTS-1];
  reg [OEC_E_W-1:0] ctx_e[0:OEC_CONTEXTS-1];
  reg [OEC_COUNT_W-1:0] ctx_count[0:OEC_CONTEXTS-1];
  reg [OEC_MEMBERS_MAX-1:0] ctx_bitmap[0:OEC_CONTEXTS-1];

  always @* begin
    for (i = 0; i < OEC_CONTEXTS; i = i + 1) begin
      ctx_open[i] = oec_ctx_state[i*CST_W+CST_OPEN_LSB];
      ctx_broken[i] = oec_ctx_state[i*CST_W+CST_BROKEN_LSB];
      ctx_drop[i] = oec_ctx_state[i*CST_W+CST_DROP_LSB];
      ctx_frozen[i] = oec_ctx_state[i*CST_W+CST_FROZEN_LSB];
      ctx_collecting[i] = oec_ctx_state[i*CST_W+CST_COLLECTING_LSB];
      ctx_code[i] = oec_ctx_state[i*CST_W+CST_CODE_LSB+:CODE_SEL_W];
      ctx_group[i] = oec_ctx_state[i*CST_W+CST_GROUP_LSB+:OEC_GROUP_W];
      ctx_g[i] = oec_ctx_state[i*CST_W+CST_G_LSB+:OEC_G_W];
      ctx_e[i] = oec_ctx_state[i*CST_W+CST_E_LSB+:OEC_E_W];
      ctx_count[i] = oec_ctx_state[i*CST_W+CST_COUNT_LSB+:OEC_COUNT_W];
      ctx_bitmap[i] = oec_ctx_state[i*CST_W+CST_BITMAP_LSB+:OEC_MEMBERS_MAX];
    end
  end

  // group shape check shared by ENC_GROUP and OEC_OPEN
  function shape_bad;
    input [OEC_G_W-1:0] g;
    input [OEC_E_W-1:0] e;
    reg [SUM_W-1:0] size;
    begin
      size = {1'b0, g} + {{(SUM_W - OEC_E_W) {1'b0}}, e};
      shape_bad = g == {OEC_G_W{1'b0}} || !(e == 2'd1 || e == 2'd2) || size > MEMBERS_MAX;
    end
  endfunction

  // rebuild bookkeeping
  reg rebuild_q;
  reg killed_q;
  reg [TAG_W-1:0] rebuild_tag_q;
  reg [OEC_CTX_W-1:0] rebuild_ctx_q;

  wire rebuild_busy = rebuild_q || oec_rbd_busy;
  wire [OEC_CTX_W-1:0] busy_ctx = rebuild_q ? rebuild_ctx_q : oec_rbd_ctx;
  wire rebuild_record = rec_take && rebuild_q && rec_tag == rebuild_tag_q;

  // The tag stays in use until its record is taken. An ABORT whose access
  // ends on the edge that takes the record already finds the tag free, which
  // keeps a kill from reaching the units after that record.
  wire [TAG_W-1:0] wr_tag = pwdata[TAG_W-1:0];
  wire [TAG_W-1:0] wr_new_tag = pwdata[2*TAG_W-1:TAG_W];
  assign wr_tag_rebuild = rebuild_q && wr_tag == rebuild_tag_q;
  assign new_tag_rebuild = rebuild_q && wr_new_tag == rebuild_tag_q;

  wire abort_rebuild = write_abort && wr_tag_rebuild && !rebuild_record;
  wire kill = abort_rebuild && !killed_q;
  assign abort_unknown = abort_rebuild && killed_q;
  assign abort_other = write_abort && !abort_rebuild;

  // ENC_GROUP
  wire [OEC_G_W-1:0] enc_g = pwdata[OEC_G_W-1:0];
  wire [OEC_E_W-1:0] enc_e = pwdata[8+:OEC_E_W];
  wire enc_enable = pwdata[ENABLE_BIT];
  wire [CODE_SEL_W-1:0] enc_code = pwdata[ENC_CODE_LSB+:CODE_SEL_W];
  wire enc_reject = enc_enable && shape_bad(enc_g, enc_e);

  // OEC_OPEN
  wire [OEC_GROUP_W-1:0] open_group = pwdata[OEC_GROUP_W-1:0];
  wire [OEC_G_W-1:0] open_g = pwdata[16+:OEC_G_W];
  wire [OEC_E_W-1:0] open_e = pwdata[24+:OEC_E_W];
  wire [OEC_CTX_W-1:0] open_ctx = pwdata[28+:OEC_CTX_W];
  wire [CODE_SEL_W-1:0] open_code = pwdata[OPEN_CODE_LSB+:CODE_SEL_W];

  reg open_group_taken;
  always @* begin
    open_group_taken = 1'b0;
    for (i = 0; i < OEC_CONTEXTS; i = i + 1) begin
      if (i[OEC_CTX_W-1:0] != open_ctx && ctx_open[i] && ctx_group[i] == open_group) begin
        open_group_taken = 1'b1;
      end
    end
  end

  wire open_rebuilding = rebuild_q && rebuild_ctx_q == open_ctx ||
      oec_rbd_busy && oec_rbd_ctx == open_ctx;
  wire open_reject = open_rebuilding || open_group_taken || shape_bad(open_g, open_e);

  // OEC_REBUILD
  wire [OEC_CTX_W-1:0] rbc_ctx = pwdata[8+:OEC_CTX_W];
  wire [OEC_INDEX_W-1:0] rbc_a = pwdata[16+:OEC_INDEX_W];
  wire [OEC_INDEX_W-1:0] rbc_b = pwdata[24+:OEC_INDEX_W];
  wire rbc_two = pwdata[31];

  wire [OEC_G_W-1:0] rbc_g = ctx_g[rbc_ctx];
  wire [OEC_E_W-1:0] rbc_e = ctx_e[rbc_ctx];
  wire [OEC_COUNT_W-1:0] rbc_count = ctx_count[rbc_ctx];
  wire [OEC_MEMBERS_MAX-1:0] rbc_bitmap = ctx_bitmap[rbc_ctx];
  wire [SUM_W-1:0] rbc_size = {1'b0, rbc_g} + {{(SUM_W - OEC_E_W) {1'b0}}, rbc_e};

  wire rbc_ctx_ok = ctx_open[rbc_ctx] && !ctx_broken[rbc_ctx] && !ctx_collecting[rbc_ctx];
  wire rbc_a_ok = rbc_a < rbc_g && !rbc_bitmap[rbc_a];
  wire rbc_b_ok = rbc_b != rbc_a && {1'b0, rbc_b} < rbc_size && !rbc_bitmap[rbc_b] &&
      rbc_e == 2'd2 && rbc_count == rbc_size - 7'd2;
  wire rbc_one_ok = rbc_count == rbc_size - 7'd1;
  wire rebuild_reject = rebuild_busy || !rbc_ctx_ok || !rbc_a_ok ||
      (rbc_two ? !rbc_b_ok : !rbc_one_ok) || tag_in_use;

  assign write_reject = hit_enc_group && enc_reject || hit_open && open_reject ||
      hit_rebuild && rebuild_reject;

  wire enc_accept = setup_write && hit_enc_group && !enc_reject;
  wire open_accept = setup_write && hit_open && !open_reject;
  wire rebuild_accept = setup_write && hit_rebuild && !rebuild_reject;

  // commands to mt_oec, registered on the edge that ends the setup phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_open_valid <= 1'b0;
      reg_open_data <= {OPN_W{1'b0}};
      reg_rbc_valid <= 1'b0;
      reg_rbc_data <= {RBC_W{1'b0}};
    end else begin
      reg_open_valid <= open_accept;
      if (open_accept) begin
        reg_open_data[OPN_GROUP_LSB+:OEC_GROUP_W] <= open_group;
        reg_open_data[OPN_G_LSB+:OEC_G_W] <= open_g;
        reg_open_data[OPN_E_LSB+:OEC_E_W] <= open_e;
        reg_open_data[OPN_CTX_LSB+:OEC_CTX_W] <= open_ctx;
        reg_open_data[OPN_CODE_LSB+:CODE_SEL_W] <= open_code;
      end
      reg_rbc_valid <= rebuild_accept;
      if (rebuild_accept) begin
        reg_rbc_data[RBC_TAG_LSB+:TAG_W] <= wr_tag;
        reg_rbc_data[RBC_CTX_LSB+:OEC_CTX_W] <= rbc_ctx;
        reg_rbc_data[RBC_A_LSB+:OEC_INDEX_W] <= rbc_a;
        reg_rbc_data[RBC_B_LSB+:OEC_INDEX_W] <= rbc_b;
        reg_rbc_data[RBC_TWO_LSB] <= rbc_two;
      end
    end
  end

  // rebuild in progress and its kill
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_q <= 1'b0;
      killed_q <= 1'b0;
      rebuild_tag_q <= {TAG_W{1'b0}};
      rebuild_ctx_q <= {OEC_CTX_W{1'b0}};
      reg_rkill_valid <= 1'b0;
      reg_rkill_tag <= {TAG_W{1'b0}};
    end else begin
      if (rebuild_record) begin
        rebuild_q <= 1'b0;
      end
      if (rebuild_accept) begin
        rebuild_q <= 1'b1;
        killed_q <= 1'b0;
        rebuild_tag_q <= wr_tag;
        rebuild_ctx_q <= rbc_ctx;
      end
      if (kill) begin
        killed_q <= 1'b1;
        reg_rkill_tag <= rebuild_tag_q;
      end
      reg_rkill_valid <= kill;
    end
  end

  // write group setting, taken on the edge that ends the access phase
  reg enc_write_q;
  reg [OEC_G_W-1:0] enc_g_q;
  reg [OEC_E_W-1:0] enc_e_q;
  reg enc_enable_q;
  reg [CODE_SEL_W-1:0] enc_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_write_q <= 1'b0;
      enc_g_q <= {OEC_G_W{1'b0}};
      enc_e_q <= {OEC_E_W{1'b0}};
      enc_enable_q <= 1'b0;
      enc_code_q <= CODE_SEL_A;
      cfg_enc_group_write <= 1'b0;
    end else begin
      enc_write_q <= enc_accept;
      cfg_enc_group_write <= enc_write_q;
      if (enc_write_q) begin
        enc_g_q <= enc_g;
        enc_e_q <= enc_e;
        enc_enable_q <= enc_enable;
        enc_code_q <= enc_code;
      end
    end
  end

  assign cfg_enc_group[EGR_G_LSB+:OEC_G_W] = enc_g_q;
  assign cfg_enc_group[EGR_E_LSB+:OEC_E_W] = enc_e_q;
  assign cfg_enc_group[EGR_ENABLE_LSB] = enc_enable_q;
  assign cfg_enc_group[EGR_CODE_LSB+:CODE_SEL_W] = enc_code_q;

  // group membership of the job bound to each slot
  reg [MB_W-1:0] member_q[0:NUM_SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        member_q[i] <= {MB_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (lkp_job && lkp_slot == i[SLOT_W-1:0]) begin
          member_q[i] <= lkp_membership;
        end
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_member
      assign reg_member_map[slot*MB_W+:MB_W] = member_q[slot];
    end
  endgenerate

  // high bitmap halves, latched when the low half is read
  reg [HALF_W-1:0] bitmap_hi_q[0:OEC_CONTEXTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < OEC_CONTEXTS; i = i + 1) begin
        bitmap_hi_q[i] <= {HALF_W{1'b0}};
      end
    end else if (setup_read && hit_context && context_reg == CTX_BITMAP_LO) begin
      bitmap_hi_q[read_ctx] <= ctx_bitmap[read_ctx][OEC_MEMBERS_MAX-1:HALF_W];
    end
  end

  // read data
  always @* begin
    read_data = 32'd0;
    if (hit_enc_group) begin
      read_data[OEC_G_W-1:0] = enc_g_q;
      read_data[8+:OEC_E_W] = enc_e_q;
      read_data[ENABLE_BIT] = enc_enable_q;
      read_data[ENC_CODE_LSB+:CODE_SEL_W] = enc_code_q;
    end
    if (hit_status && rebuild_busy) begin
      read_data[0] = 1'b1;
      read_data[4+:OEC_CTX_W] = busy_ctx;
      read_data[8+:TAG_W] = rebuild_tag_q;
    end
    if (hit_context) begin
      case (context_reg)
        CTX_STATUS: begin
          read_data[OEC_GROUP_W-1:0] = ctx_group[read_ctx];
          read_data[15] = ctx_open[read_ctx];
          read_data[16+:OEC_G_W] = ctx_g[read_ctx];
          read_data[22+:OEC_E_W] = ctx_e[read_ctx];
          read_data[24+:OEC_COUNT_W] = ctx_count[read_ctx];
          read_data[STATUS_CODE_LSB+:CODE_SEL_W] = ctx_code[read_ctx];
        end
        CTX_FLAGS: begin
          read_data[0] = ctx_broken[read_ctx];
          read_data[1] = ctx_drop[read_ctx];
          read_data[2] = ctx_frozen[read_ctx];
          read_data[3] = ctx_collecting[read_ctx];
        end
        CTX_BITMAP_LO: read_data = ctx_bitmap[read_ctx][HALF_W-1:0];
        default: read_data = bitmap_hi_q[read_ctx];
      endcase
    end
  end

endmodule

`default_nettype wire
