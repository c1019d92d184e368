`default_nettype none

module mt_oec #(
    parameter WORDS = 264
) (
    clk,
    rst_n,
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
    reg_open_valid,
    reg_open_data,
    reg_rbc_valid,
    reg_rbc_data,
    reg_rkill_valid,
    reg_rkill_tag,
    oec_ctx_state,
    oec_rbd_busy,
    oec_rbd_ctx,
    oec_member_drop,
    oec_group_broken
);

  `include "mt_params.vh"
  `include "mt_gf_tables.vh"

  localparam WORD_W = $clog2(WORDS);
  localparam SUMS_W = 2 * OEC_BEAT_W;
  localparam BYTES = OEC_BEAT_W / GF_SYM_W;
  localparam CRC_BYTES = 4;
  localparam [WORD_W-1:0] LAST_WORD = WORDS - 1;
  localparam [WORD_W-1:0] LAST_WORD_B = (OUT_BEATS_B < WORDS) ? OUT_BEATS_B - 1 : WORDS - 1;
  localparam RANGE_W = OEC_INDEX_W + 1;

  input wire clk;
  input wire rst_n;
  input wire out_col_valid;
  output wire out_col_stop;
  input wire [COL_W-1:0] out_col_data;
  output wire oec_rcp_valid;
  input wire oec_rcp_stop;
  output wire [RCP_W-1:0] oec_rcp_data;
  output wire oec_rbt_valid;
  input wire oec_rbt_stop;
  output wire [RBT_W-1:0] oec_rbt_data;
  input wire out_rdone;
  input wire reg_open_valid;
  input wire [OPN_W-1:0] reg_open_data;
  input wire reg_rbc_valid;
  input wire [RBC_W-1:0] reg_rbc_data;
  input wire reg_rkill_valid;
  input wire [TAG_W-1:0] reg_rkill_tag;
  output wire [OEC_CONTEXTS*CST_W-1:0] oec_ctx_state;
  output wire oec_rbd_busy;
  output wire [OEC_CTX_W-1:0] oec_rbd_ctx;
  output wire oec_member_drop;
  output wire oec_group_broken;

  // context state
  reg [OEC_CONTEXTS-1:0] open_q;
  reg [OEC_GROUP_W-1:0] group_q[0:OEC_CONTEXTS-1];
  reg [OEC_G_W-1:0] size_g_q[0:OEC_CONTEXTS-1];
  reg [OEC_E_W-1:0] size_e_q[0:OEC_CONTEXTS-1];
  reg [CODE_SEL_W-1:0] code_q[0:OEC_CONTEXTS-1];
  reg [OEC_MEMBERS_MAX-1:0] bitmap_q[0:OEC_CONTEXTS-1];
  reg [OEC_COUNT_W-1:0] count_q[0:OEC_CONTEXTS-1];
  reg [OEC_CONTEXTS-1:0] broken_q;
  reg [OEC_CONTEXTS-1:0] not_collected_q;
  reg [OEC_CONTEXTS-1:0] collecting_q;

  // head beat counter
  reg [WORD_W-1:0] head_word_q;

  // admission stage
  reg a_valid_q;
  reg a_first_q;
  reg a_last_q;
  reg a_cut_q;
  reg a_take_q;
  reg a_match_q;
  reg [OEC_CTX_W-1:0] a_ctx_q;
  reg [OEC_INDEX_W-1:0] a_index_q;
  reg [WORD_W-1:0] a_word_q;
  reg a_tail_q;
  reg [GF_SYM_W-1:0] a_alpha_q;
  reg [OEC_BEAT_W-1:0] a_data_q;

  // packet being collected
  reg cur_valid_q;
  reg [OEC_CTX_W-1:0] cur_ctx_q;
  reg [OEC_INDEX_W-1:0] cur_index_q;

  // write stage
  reg w_valid_q;
  reg [OEC_CTX_W-1:0] w_ctx_q;
  reg [WORD_W-1:0] w_word_q;
  reg [SUMS_W-1:0] w_delta_q;

  reg member_drop_q;
  reg group_broken_q;

  wire col_valid;
  wire [COL_W-1:0] col_data;
  wire h_first;
  wire h_last;
  wire h_cut;
  wire [OEC_GROUP_W-1:0] h_group;
  wire [OEC_INDEX_W-1:0] h_index;
  wire [WORD_W-1:0] h_word;
  wire [CODE_SEL_W-1:0] h_code;
  wire h_tail;
  reg [OEC_CONTEXTS-1:0] h_match;
  reg [OEC_CONTEXTS-1:0] h_code_match;
  reg [OEC_CTX_W-1:0] h_ctx;
  reg h_take;

  wire [OEC_CTX_W-1:0] open_ctx;
  wire [OEC_CTX_W-1:0] rbc_ctx;
  wire [OEC_CONTEXTS-1:0] open_hit;
  wire [OEC_CONTEXTS-1:0] rbc_hit;
  wire [OEC_CONTEXTS-1:0] frozen;

  wire a_cancel;
  wire admit;
  wire a_continue;
  wire a_stray_first;
  wire a_drop;
  wire collect_beat;
  wire [OEC_CTX_W-1:0] col_ctx;
  wire [OEC_BEAT_W-1:0] a_masked;
  wire [OEC_BEAT_W-1:0] a_product;

  wire [SUMS_W-1:0] read_data[0:OEC_CONTEXTS-1];
  // verilator lint_off UNUSEDSIGNAL
  wire [WORDS-1:0] written[0:OEC_CONTEXTS-1];
  // verilator lint_on UNUSEDSIGNAL
  wire rbd_read;
  wire [WORD_W-1:0] rbd_read_word;
  wire rbd_freeze;
  wire [OEC_CTX_W-1:0] rbd_ctx;

  integer c;
  genvar ctx;
  genvar sym;

  // collection beats, taken every cycle
  mt_eb #(
      .WIDTH(COL_W),
      .EAGER_LOAD(1)
  ) u_col_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_col_valid),
      .in_stop  (out_col_stop),
      .in_data  (out_col_data),
      .out_valid(col_valid),
      .out_stop (1'b0),
      .out_data (col_data)
  );

  assign h_first = col_data[COL_FIRST_LSB];
  assign h_last = col_data[COL_LAST_LSB];
  assign h_cut = col_data[COL_CUT_LSB];
  assign h_group = col_data[COL_GROUP_LSB+:OEC_GROUP_W];
  assign h_index = col_data[COL_INDEX_LSB+:OEC_INDEX_W];
  assign h_code = col_data[COL_CODE_LSB+:CODE_SEL_W];
  assign h_word = h_first ? {WORD_W{1'b0}} : head_word_q;
  assign h_tail = h_word == ((h_code == CODE_SEL_B) ? LAST_WORD_B : LAST_WORD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_word_q <= {WORD_W{1'b0}};
    end else if (col_valid) begin
      head_word_q <= h_word + 1'b1;
    end
  end

  // commands
  assign open_ctx = reg_open_data[OPN_CTX_LSB+:OEC_CTX_W];
  assign rbc_ctx  = reg_rbc_data[RBC_CTX_LSB+:OEC_CTX_W];

  generate
    for (ctx = 0; ctx < OEC_CONTEXTS; ctx = ctx + 1) begin : g_cmd
      assign open_hit[ctx] = reg_open_valid && (open_ctx == ctx);
      assign rbc_hit[ctx]  = reg_rbc_valid && (rbc_ctx == ctx);
      assign frozen[ctx]   = rbd_freeze && (rbd_ctx == ctx);
    end
  endgenerate

  // Look-ahead at the head beat: a first beat that will be admitted at the
  // next edge marks its context COLLECTING on this edge. A context opened on
  // this edge matches nothing, because its group is about to change. A packet
  // of one beat is never taken, because the read of word 0 by the packet
  // after it would meet its write. A data packet has 264 beats, or 258 in
  // code B, and a packet of the other code than its context's is not taken.
  always @(*) begin
    h_ctx = {OEC_CTX_W{1'b0}};
    for (c = 0; c < OEC_CONTEXTS; c = c + 1) begin
      h_match[c] = open_q[c] && (group_q[c] == h_group) && !open_hit[c];
      h_code_match[c] = h_match[c] && (code_q[c] == h_code);
    end
    for (c = OEC_CONTEXTS - 1; c >= 0; c = c - 1) begin
      if (h_match[c]) begin
        h_ctx = c[OEC_CTX_W-1:0];
      end
    end
    h_take = col_valid && h_first && !h_last && !h_cut && (|h_code_match) &&
        ({1'b0, h_index} < ({1'b0, size_g_q[h_ctx]} + {{(RANGE_W - OEC_E_W) {1'b0}}, size_e_q[h_ctx]})) &&
        !bitmap_q[h_ctx][h_index] && !frozen[h_ctx] && !rbc_hit[h_ctx];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_first_q <= 1'b0;
      a_last_q  <= 1'b0;
      a_cut_q   <= 1'b0;
      a_take_q  <= 1'b0;
      a_match_q <= 1'b0;
    end else begin
      a_valid_q <= col_valid;
      a_first_q <= col_valid && h_first;
      a_last_q  <= col_valid && h_last;
      a_cut_q   <= col_valid && h_cut;
      a_take_q  <= h_take;
      a_match_q <= col_valid && (|h_match);
    end
  end

  always @(posedge clk) begin
    if (col_valid) begin
      a_ctx_q   <= h_ctx;
      a_index_q <= h_index;
      a_word_q  <= h_word;
      a_tail_q  <= h_tail;
      a_alpha_q <= gf_exp({{(GF_SYM_W - OEC_INDEX_W) {1'b0}}, h_index});
      a_data_q  <= col_data[COL_DATA_LSB+:OEC_BEAT_W];
    end
  end

  // Admission. The rebuild and open pulses of this cycle act on the coming
  // edge, so they cancel an admission into their context, and the bitmap is
  // looked at again because the packet before may have set the bit since.
  assign a_cancel = rbc_hit[a_ctx_q] || open_hit[a_ctx_q] || frozen[a_ctx_q] ||
      bitmap_q[a_ctx_q][a_index_q];
  assign admit = a_valid_q && a_first_q && a_take_q && !a_cancel;
  assign a_continue = a_valid_q && !a_first_q && cur_valid_q && !open_hit[cur_ctx_q];
  assign a_stray_first = a_valid_q && a_first_q && cur_valid_q;
  assign a_drop = a_valid_q && a_first_q && !a_last_q && !a_cut_q && !admit;
  assign collect_beat = admit || (a_continue && !a_cut_q);
  assign col_ctx = a_first_q ? a_ctx_q : cur_ctx_q;

  // The last beat holds the CRC in bytes 12 to 15, which are not summed.
  assign a_masked = a_tail_q ?
      {{(CRC_BYTES * GF_SYM_W) {1'b0}}, a_data_q[OEC_BEAT_W-CRC_BYTES*GF_SYM_W-1:0]} : a_data_q;

  generate
    for (sym = 0; sym < BYTES; sym = sym + 1) begin : g_col_mul
      mt_gf_mul u_mul (
          .a(a_masked[sym*GF_SYM_W+:GF_SYM_W]),
          .b(a_alpha_q),
          .p(a_product[sym*GF_SYM_W+:GF_SYM_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      w_valid_q   <= 1'b0;
    end else begin
      w_valid_q <= collect_beat;
      // an open ends the collection into its context, between beats as well
      if (admit) begin
        cur_valid_q <= 1'b1;
      end else if (cur_valid_q && open_hit[cur_ctx_q]) begin
        cur_valid_q <= 1'b0;
      end else if (a_valid_q && (a_first_q || a_last_q || a_cut_q)) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      cur_ctx_q   <= a_ctx_q;
      cur_index_q <= a_index_q;
    end
    if (collect_beat) begin
      w_ctx_q   <= col_ctx;
      w_word_q  <= a_word_q;
      w_delta_q <= {a_product, a_masked};
    end
  end

  // context state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q          <= {OEC_CONTEXTS{1'b0}};
      broken_q        <= {OEC_CONTEXTS{1'b0}};
      not_collected_q <= {OEC_CONTEXTS{1'b0}};
      collecting_q    <= {OEC_CONTEXTS{1'b0}};
      member_drop_q   <= 1'b0;
      group_broken_q  <= 1'b0;
      for (c = 0; c < OEC_CONTEXTS; c = c + 1) begin
        group_q[c]  <= {OEC_GROUP_W{1'b0}};
        size_g_q[c] <= {OEC_G_W{1'b0}};
        size_e_q[c] <= {OEC_E_W{1'b0}};
        code_q[c]   <= CODE_SEL_A;
        bitmap_q[c] <= {OEC_MEMBERS_MAX{1'b0}};
        count_q[c]  <= {OEC_COUNT_W{1'b0}};
      end
    end else begin
      member_drop_q  <= a_drop;
      group_broken_q <= (a_continue && a_cut_q) || a_stray_first;
      for (c = 0; c < OEC_CONTEXTS; c = c + 1) begin
        // end of a collection, or an admission cancelled
        if (a_valid_q && a_first_q && a_match_q && (a_ctx_q == c[OEC_CTX_W-1:0]) && !admit) begin
          collecting_q[c] <= 1'b0;
        end
        if (cur_valid_q && (cur_ctx_q == c[OEC_CTX_W-1:0]) && a_valid_q && (a_first_q || a_last_q || a_cut_q) &&
            !(admit && (a_ctx_q == c[OEC_CTX_W-1:0]))) begin
          collecting_q[c] <= 1'b0;
        end
        if (a_continue && a_last_q && !a_cut_q && (cur_ctx_q == c[OEC_CTX_W-1:0])) begin
          bitmap_q[c][cur_index_q] <= 1'b1;
          count_q[c] <= count_q[c] + 1'b1;
        end
        if (((a_continue && a_cut_q) || a_stray_first) && (cur_ctx_q == c[OEC_CTX_W-1:0])) begin
          broken_q[c] <= 1'b1;
        end
        if (a_drop && a_match_q && (a_ctx_q == c[OEC_CTX_W-1:0]) && !open_hit[c]) begin
          not_collected_q[c] <= 1'b1;
        end

        // pending admission, set last so that it wins over an end on the same edge
        if (h_take && (h_ctx == c[OEC_CTX_W-1:0])) begin
          collecting_q[c] <= 1'b1;
        end

        if (open_hit[c]) begin
          open_q[c] <= 1'b1;
          group_q[c] <= reg_open_data[OPN_GROUP_LSB+:OEC_GROUP_W];
          size_g_q[c] <= reg_open_data[OPN_G_LSB+:OEC_G_W];
          size_e_q[c] <= reg_open_data[OPN_E_LSB+:OEC_E_W];
          code_q[c] <= reg_open_data[OPN_CODE_LSB+:CODE_SEL_W];
          bitmap_q[c] <= {OEC_MEMBERS_MAX{1'b0}};
          count_q[c] <= {OEC_COUNT_W{1'b0}};
          broken_q[c] <= 1'b0;
          not_collected_q[c] <= 1'b0;
          collecting_q[c] <= 1'b0;
        end
      end
    end
  end

  assign oec_member_drop  = member_drop_q;
  assign oec_group_broken = group_broken_q;

  // sums, one pair of memories per context
  generate
    for (ctx = 0; ctx < OEC_CONTEXTS; ctx = ctx + 1) begin : g_ctx
      wire [SUMS_W-1:0] sums_read_data;
      wire [WORDS-1:0] sums_written;

      mt_oec_sums #(
          .WORDS(WORDS)
      ) u_sums (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear         (open_hit[ctx]),
          .col_read      (collect_beat && (col_ctx == ctx)),
          .col_read_word (a_word_q),
          .col_write     (w_valid_q && (w_ctx_q == ctx)),
          .col_write_word(w_word_q),
          .col_delta     (w_delta_q),
          .rbd_read      (rbd_read && (rbd_ctx == ctx)),
          .rbd_read_word (rbd_read_word),
          .read_data     (sums_read_data),
          .written       (sums_written)
      );

      assign read_data[ctx] = sums_read_data;
      assign written[ctx] = sums_written;

      assign oec_ctx_state[ctx*CST_W+CST_OPEN_LSB] = open_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_GROUP_LSB+:OEC_GROUP_W] = group_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_G_LSB+:OEC_G_W] = size_g_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_E_LSB+:OEC_E_W] = size_e_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_COUNT_LSB+:OEC_COUNT_W] = count_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_BROKEN_LSB] = broken_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_DROP_LSB] = not_collected_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_FROZEN_LSB] = frozen[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_COLLECTING_LSB] = collecting_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_BITMAP_LSB+:OEC_MEMBERS_MAX] = bitmap_q[ctx];
      assign oec_ctx_state[ctx*CST_W+CST_CODE_LSB+:CODE_SEL_W] = code_q[ctx];
    end
  endgenerate

  // rebuild engine
  mt_oec_rbd #(
      .WORDS(WORDS)
  ) u_rbd (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_rbc_valid  (reg_rbc_valid),
      .reg_rbc_data   (reg_rbc_data),
      .rbc_e          (size_e_q[rbc_ctx]),
      .rbc_code       (code_q[rbc_ctx]),
      .reg_rkill_valid(reg_rkill_valid),
      .reg_rkill_tag  (reg_rkill_tag),
      .out_rdone      (out_rdone),
      .rbd_read       (rbd_read),
      .rbd_read_word  (rbd_read_word),
      .rbd_read_data  (read_data[rbd_ctx]),
      .rbd_freeze     (rbd_freeze),
      .rbd_ctx        (rbd_ctx),
      .rbd_busy       (oec_rbd_busy),
      .oec_rcp_valid  (oec_rcp_valid),
      .oec_rcp_stop   (oec_rcp_stop),
      .oec_rcp_data   (oec_rcp_data),
      .oec_rbt_valid  (oec_rbt_valid),
      .oec_rbt_stop   (oec_rbt_stop),
      .oec_rbt_data   (oec_rbt_data)
  );

  assign oec_rbd_ctx = rbd_ctx;

endmodule

`default_nettype wire
