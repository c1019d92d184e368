`default_nettype none

// rebuild bookkeeping: one completion a rebuild, kill, beats and done
module mt_oec_rbd_chk #(
    parameter int WORDS = 264
) (
    input wire clk,
    input wire rst_n,

    input wire cmd_valid,
    input wire [22:0] cmd_data,
    input wire kill_valid,
    input wire [7:0] kill_tag,
    input wire rdone,
    input wire busy,
    input wire freeze,
    input wire read,
    input wire hand_valid,
    input wire hand_stop,
    input wire rcp_valid,
    input wire rcp_stop,
    input wire [12:0] rcp_data,
    input wire rbt_valid,
    input wire rbt_stop,
    input wire [128:0] rbt_data
);

  `include "mt_params.vh"

  // A rebuild that the output never stops hands its last beat, or its
  // status-only completion, within this many cycles, and ends this many
  // cycles after out_rdone.
  localparam int LIVE_BOUND = 2 * WORDS + 24;
  localparam int LIVE_W = $clog2(LIVE_BOUND + 1);

  wire rcp_xfer = rcp_valid && !rcp_stop;
  wire rbt_xfer = rbt_valid && !rbt_stop;
  wire rcp_status_only = rcp_data[RCP_STATUS_ONLY_LSB];
  wire [STATUS_W-1:0] rcp_status = rcp_data[RCP_STATUS_LSB+:STATUS_W];
  wire [TAG_W-1:0] rcp_tag = rcp_data[RCP_TAG_LSB+:TAG_W];
  wire rbt_last = rbt_data[RBT_LAST_LSB];
  wire rcp_code_b = rcp_data[RCP_CODE_LSB+:CODE_SEL_W] == CODE_SEL_B;

  // bookkeeping of the rebuild in progress, from the accepting edge
  logic busy_was_q;
  logic [TAG_W-1:0] tag_q;
  logic killed_q;
  logic cpl_offered_q;
  logic cpl_taken_q;
  logic data_cpl_q;
  logic status_only_q;
  logic killed_before_cpl_q;
  logic last_taken_q;
  logic rdone_seen_q;
  logic [LIVE_W-1:0] live_q;
  logic code_b_q;
  logic [$clog2(WORDS)-1:0] beats_q;

  wire kill_hit = kill_valid && busy && kill_tag == tag_q && !killed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_was_q <= 1'b0;
      tag_q <= '0;
      killed_q <= 1'b0;
      cpl_offered_q <= 1'b0;
      cpl_taken_q <= 1'b0;
      data_cpl_q <= 1'b0;
      status_only_q <= 1'b0;
      killed_before_cpl_q <= 1'b0;
      last_taken_q <= 1'b0;
      rdone_seen_q <= 1'b0;
      code_b_q <= 1'b0;
      beats_q <= '0;
    end else begin
      busy_was_q <= busy;
      if (cmd_valid && !busy) begin
        tag_q <= cmd_data[RBC_TAG_LSB+:TAG_W];
        killed_q <= 1'b0;
        cpl_offered_q <= 1'b0;
        cpl_taken_q <= 1'b0;
        data_cpl_q <= 1'b0;
        status_only_q <= 1'b0;
        killed_before_cpl_q <= 1'b0;
        last_taken_q <= 1'b0;
        rdone_seen_q <= 1'b0;
        beats_q <= '0;
      end else begin
        if (kill_hit) begin
          killed_q <= 1'b1;
          killed_before_cpl_q <= !cpl_offered_q && !rcp_valid;
        end
        if (rbt_xfer) begin
          beats_q <= beats_q + 1'b1;
        end
        if (rcp_valid) begin
          code_b_q <= rcp_code_b;
          cpl_offered_q <= 1'b1;
          data_cpl_q <= !rcp_status_only;
          status_only_q <= rcp_status_only;
        end
        if (rcp_xfer) begin
          cpl_taken_q <= 1'b1;
        end
        if (rbt_xfer && rbt_last) begin
          last_taken_q <= 1'b1;
        end
        if (busy && rdone) begin
          rdone_seen_q <= 1'b1;
        end
      end
    end
  end

  wire busy_fell = busy_was_q && !busy;

  // cycles of a rebuild in which it alone can move, waiting neither on a stop
  // nor on out_rdone
  wire waiting_rdone = cpl_taken_q && (status_only_q || last_taken_q) && !rdone_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (!busy || rcp_stop || rbt_stop || waiting_rdone) begin
      live_q <= '0;
    end else if (live_q != LIVE_W'(LIVE_BOUND)) begin
      live_q <= live_q + 1'b1;
    end
  end

  // commands from mt_reg: a rebuild only while none is in progress
  a_cmd_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_valid || !busy);

  // a completion goes into an empty buffer, so it is never held back
  a_hand_free :
  assert property (@(posedge clk) disable iff (!rst_n) !hand_valid || !hand_stop);

  // exactly one completion a rebuild, for its tag
  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n) !rcp_xfer || busy && !cpl_taken_q);
  a_cpl_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !rcp_valid || rcp_tag == tag_q);
  a_cpl_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_fell || cpl_taken_q);

  // status-only exactly for ABORTED, and ABORTED only after a kill that came first
  a_cpl_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rcp_valid || (rcp_status_only ? rcp_status == ST_ABORTED :
      rcp_status == ST_RECOVERED || rcp_status == ST_RECOVERY_MISMATCH));
  a_aborted_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) !rcp_valid || !rcp_status_only || killed_q);
  a_kill_early_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rcp_valid || !killed_before_cpl_q || rcp_status_only);

  // beats only after a data completion was offered, and none after the last
  a_beat_after_data_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rbt_valid || busy && (data_cpl_q || rcp_valid && !rcp_status_only));
  a_no_beat_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) !rbt_valid || !last_taken_q);

  // a data completion ends with a beat marked last, the marker after a kill
  a_stream_ends :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_fell || status_only_q || last_taken_q);

  // a rebuild that is not killed streams the payload of its code: 264 beats, or 258 in code B
  a_stream_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rbt_xfer && rbt_last && !killed_q && !kill_hit) ||
      beats_q == (code_b_q ? $clog2(WORDS)'((OUT_BEATS_B < WORDS) ? OUT_BEATS_B - 1 : WORDS - 1) :
      $clog2(WORDS)'(WORDS - 1)))
  else $error("%m: last rebuilt beat is beat %0d", beats_q);

  // busy until out_rdone, and reads only while frozen and not killed
  a_busy_until_rdone :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_fell || rdone_seen_q);
  a_read_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !read || freeze && busy);
  a_no_read_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) !read || !killed_q);

  // no hang: a rebuild that the output lets through finishes in bounded time
  a_no_hang :
  assert property (@(posedge clk) disable iff (!rst_n) live_q != LIVE_W'(LIVE_BOUND));

  c_kill_before_cpl :
  cover property (@(posedge clk) disable iff (!rst_n) rcp_xfer && rcp_status_only);
  c_kill_marker :
  cover property (@(posedge clk) disable iff (!rst_n) busy_fell && killed_q && data_cpl_q);
  c_full_packet :
  cover property (@(posedge clk) disable iff (!rst_n) busy_fell && !killed_q);

endmodule

// collection, context state and channels of the whole unit
module mt_oec_chk #(
    parameter int WORDS = 264
) (
    input wire clk,
    input wire rst_n,

    input wire out_col_valid,
    input wire out_col_stop,
    input wire [152:0] out_col_data,
    input wire oec_rcp_valid,
    input wire oec_rcp_stop,
    input wire [12:0] oec_rcp_data,
    input wire oec_rbt_valid,
    input wire oec_rbt_stop,
    input wire [128:0] oec_rbt_data,
    input wire reg_open_valid,
    input wire [25:0] reg_open_data,
    input wire [3:0] frozen,
    input wire [3:0] col_read,
    input wire [$clog2(WORDS)-1:0] col_read_word,
    input wire [3:0] col_write,
    input wire [$clog2(WORDS)-1:0] col_write_word,
    input wire [WORDS-1:0] written0,
    input wire [WORDS-1:0] written1,
    input wire [WORDS-1:0] written2,
    input wire [WORDS-1:0] written3,
    input wire [4*100-1:0] ctx_state,
    input wire busy,
    input wire member_drop,
    input wire group_broken
);

  `include "mt_params.vh"

  localparam logic [$clog2(WORDS)-1:0] LAST_WORD = $clog2(WORDS)'(WORDS - 1);
  localparam logic [$clog2(WORDS)-1:0] LAST_WORD_B = $clog2(WORDS)'((OUT_BEATS_B < WORDS) ? OUT_BEATS_B - 1 : WORDS - 1);

  logic [WORDS-1:0] written[OEC_CONTEXTS];
  logic [WORDS-1:0] written_was_q[OEC_CONTEXTS];
  logic [OEC_CONTEXTS-1:0] write_was_q;
  logic [$clog2(WORDS)-1:0] write_word_was_q;
  logic [OEC_CONTEXTS-1:0] open_was_q;
  logic out_of_reset_q;

  assign written[0] = written0;
  assign written[1] = written1;
  assign written[2] = written2;
  assign written[3] = written3;

  wire [OEC_CTX_W-1:0] open_ctx = reg_open_data[OPN_CTX_LSB+:OEC_CTX_W];

  mt_chan_chk #(
      .WIDTH(COL_W)
  ) u_col_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_col_valid),
      .stop (out_col_stop),
      .data (out_col_data)
  );

  mt_chan_chk #(
      .WIDTH(RCP_W)
  ) u_rcp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(oec_rcp_valid),
      .stop (oec_rcp_stop),
      .data (oec_rcp_data)
  );

  mt_chan_chk #(
      .WIDTH(RBT_W)
  ) u_rbt_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(oec_rbt_valid),
      .stop (oec_rbt_stop),
      .data (oec_rbt_data)
  );

  // collection never stops m_axis: no stop from the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  a_col_never_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !out_col_stop)
  else $error("%m: collection beat stopped");

  always_ff @(posedge clk) begin
    write_was_q <= col_write;
    write_word_was_q <= col_write_word;
    open_was_q <= '0;
    if (reg_open_valid) begin
      open_was_q[open_ctx] <= 1'b1;
    end
    for (int c = 0; c < OEC_CONTEXTS; c++) begin
      written_was_q[c] <= written[c];
    end
  end

  for (genvar c = 0; c < OEC_CONTEXTS; c++) begin : g_ctx
    // a frozen context takes no write
    a_no_write_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) !col_write[c] || !frozen[c])
    else $error("%m: sums of frozen context %0d written", c);

    // nor any read for a collection
    a_no_read_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) !col_read[c] || !frozen[c])
    else $error("%m: frozen context %0d read for a collection", c);

    // read and write of one word never meet, since the memories do not define it
    a_no_read_write_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(col_read[c] && col_write[c] && col_read_word == col_write_word))
    else $error("%m: context %0d reads the word it writes", c);

    // written flags: clear after an open, and set only by a write of that word
    a_written_cleared :
    assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q) !open_was_q[c] || written[c] == '0)
    else $error("%m: written flags of context %0d not clear after its open", c);

    a_written_by_write :
    assert property (@(posedge clk) disable iff (!rst_n || !out_of_reset_q)
        (written[c] & ~written_was_q[c]) == '0 ||
        write_was_q[c] && (written[c] & ~written_was_q[c]) == (WORDS'(1) << write_word_was_q))
    else $error("%m: written flag of context %0d set without its write", c);
  end

  // Collection beats from mt_out: packets of WORDS beats (OUT_BEATS_B in
  // code B), or cut short by a beat with cut and last, first beats only
  // between packets, and one code on every beat of a packet.
  logic in_packet_q;
  logic [$clog2(WORDS)-1:0] col_word_q;
  wire col_xfer = out_col_valid && !out_col_stop;
  wire col_first = out_col_data[COL_FIRST_LSB];
  wire col_last = out_col_data[COL_LAST_LSB];
  wire col_cut = out_col_data[COL_CUT_LSB];
  wire col_code_b = out_col_data[COL_CODE_LSB+:CODE_SEL_W] == CODE_SEL_B;
  logic col_code_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      col_word_q <= '0;
      col_code_b_q <= 1'b0;
    end else if (col_xfer) begin
      in_packet_q <= !col_last;
      col_word_q <= col_last ? '0 : col_word_q + 1'b1;
      col_code_b_q <= col_code_b;
    end
  end

  a_col_first :
  assert property (@(posedge clk) disable iff (!rst_n) !col_xfer || col_first == !in_packet_q)
  else $error("%m: first flag %0d with a packet %s", col_first, in_packet_q ? "in progress" : "ended");

  a_col_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !col_xfer || col_last == (col_cut || col_word_q == (col_code_b ? LAST_WORD_B : LAST_WORD)))
  else $error("%m: beat %0d with last %0d cut %0d", col_word_q, col_last, col_cut);

  a_col_one_code :
  assert property (@(posedge clk) disable iff (!rst_n) !col_xfer || col_first || col_code_b == col_code_b_q)
  else $error("%m: code of a collection beat changed inside its packet");

  // Quiet in reset, from the third edge in reset on. Verilator may skip the
  // first edge of a reset that was already low when the clock started.
  logic [1:0] reset_edges_q = 2'd0;

  always @(posedge clk) begin
    reset_edges_q <= (rst_n !== 1'b0) ? 2'd0 : reset_edges_q + {1'b0, reset_edges_q != 2'd2};
    if (rst_n === 1'b0 && reset_edges_q == 2'd2) begin
      a_reset_quiet :
      assert (oec_rcp_valid === 1'b0 && oec_rbt_valid === 1'b0 && out_col_stop === 1'b0 && busy === 1'b0 &&
          ctx_state === '0 && member_drop === 1'b0 && group_broken === 1'b0)
      else $error("%m: output not at its reset value in reset");
    end
  end

  c_open_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_open_valid && col_write[open_ctx]);

endmodule

`default_nettype wire
