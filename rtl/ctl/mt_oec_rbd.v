`default_nettype none

module mt_oec_rbd #(
    parameter WORDS = 264
) (
    clk,
    rst_n,
    reg_rbc_valid,
    reg_rbc_data,
    rbc_e,
    rbc_code,
    reg_rkill_valid,
    reg_rkill_tag,
    out_rdone,
    rbd_read,
    rbd_read_word,
    rbd_read_data,
    rbd_freeze,
    rbd_ctx,
    rbd_busy,
    oec_rcp_valid,
    oec_rcp_stop,
    oec_rcp_data,
    oec_rbt_valid,
    oec_rbt_stop,
    oec_rbt_data
);

  `include "mt_params.vh"
  `include "mt_gf_tables.vh"

  localparam WORD_W = $clog2(WORDS);
  localparam SUMS_W = 2 * OEC_BEAT_W;
  localparam BYTES = OEC_BEAT_W / GF_SYM_W;
  localparam [WORD_W-1:0] LAST_WORD = WORDS - 1;
  // a reduced build for proofs has fewer words than a code-B payload
  localparam [WORD_W-1:0] LAST_WORD_B = (OUT_BEATS_B < WORDS) ? OUT_BEATS_B - 1 : WORDS - 1;
  localparam CRC_W = 32;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB88320;
  localparam [CRC_W-1:0] CRC_ONES = 32'hFFFFFFFF;
  localparam PAYLOAD_TAIL_BITS = OEC_BEAT_W - CRC_W;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_PTR_W = 3;
  localparam FIFO_COUNT_W = FIFO_PTR_W + 1;
  localparam [FIFO_COUNT_W-1:0] FIFO_FULL = FIFO_DEPTH;
  localparam [1:0] SETUP_LAST = 2'd2;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SETUP = 3'd1;
  localparam [STATE_W-1:0] ST_CHECK = 3'd2;
  localparam [STATE_W-1:0] ST_CHECK_END = 3'd3;
  localparam [STATE_W-1:0] ST_HAND = 3'd4;
  localparam [STATE_W-1:0] ST_ABORT = 3'd5;
  localparam [STATE_W-1:0] ST_STREAM = 3'd6;
  localparam [STATE_W-1:0] ST_WAIT = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire reg_rbc_valid;
  input wire [RBC_W-1:0] reg_rbc_data;
  input wire [OEC_E_W-1:0] rbc_e;
  input wire [CODE_SEL_W-1:0] rbc_code;
  input wire reg_rkill_valid;
  input wire [TAG_W-1:0] reg_rkill_tag;
  input wire out_rdone;
  output wire rbd_read;
  output wire [WORD_W-1:0] rbd_read_word;
  input wire [SUMS_W-1:0] rbd_read_data;
  output wire rbd_freeze;
  output wire [OEC_CTX_W-1:0] rbd_ctx;
  output wire rbd_busy;
  output wire oec_rcp_valid;
  input wire oec_rcp_stop;
  output wire [RCP_W-1:0] oec_rcp_data;
  output wire oec_rbt_valid;
  input wire oec_rbt_stop;
  output wire [RBT_W-1:0] oec_rbt_data;

  // reflected crc-32 over the first count bits of data, bit 0 first
  function [CRC_W-1:0] crc_feed;
    input [CRC_W-1:0] crc_in;
    input [OEC_BEAT_W-1:0] data;
    input integer count;
    integer bit_index;
    reg [CRC_W-1:0] value;
    begin
      value = crc_in;
      for (bit_index = 0; bit_index < count; bit_index = bit_index + 1) begin
        if (value[0] ^ data[bit_index]) begin
          value = (value >> 1) ^ CRC_POLY;
        end else begin
          value = value >> 1;
        end
      end
      crc_feed = value;
    end
  endfunction

  // The crc is linear, so a beat is a state matrix and a data matrix, built
  // here as constants. A bit-serial loop would synthesize to a chain 128 deep.
  function [CRC_W*CRC_W-1:0] state_masks;
    input integer count;
    integer column;
    integer row;
    reg [CRC_W-1:0] image;
    begin
      state_masks = {(CRC_W * CRC_W) {1'b0}};
      for (column = 0; column < CRC_W; column = column + 1) begin
        image = crc_feed({{(CRC_W - 1) {1'b0}}, 1'b1} << column, {OEC_BEAT_W{1'b0}}, count);
        for (row = 0; row < CRC_W; row = row + 1) begin
          state_masks[row*CRC_W+column] = image[row];
        end
      end
    end
  endfunction

  function [CRC_W*OEC_BEAT_W-1:0] data_masks;
    input integer count;
    integer column;
    integer row;
    reg [CRC_W-1:0] image;
    begin
      data_masks = {(CRC_W * OEC_BEAT_W) {1'b0}};
      for (column = 0; column < count; column = column + 1) begin
        image = crc_feed({CRC_W{1'b0}}, {{(OEC_BEAT_W - 1) {1'b0}}, 1'b1} << column, count);
        for (row = 0; row < CRC_W; row = row + 1) begin
          data_masks[row*OEC_BEAT_W+column] = image[row];
        end
      end
    end
  endfunction

  localparam [CRC_W*CRC_W-1:0] STATE_FULL = state_masks(OEC_BEAT_W);
  localparam [CRC_W*CRC_W-1:0] STATE_TAIL = state_masks(PAYLOAD_TAIL_BITS);
  localparam [CRC_W*OEC_BEAT_W-1:0] DATA_FULL = data_masks(OEC_BEAT_W);
  localparam [CRC_W*OEC_BEAT_W-1:0] DATA_TAIL = data_masks(PAYLOAD_TAIL_BITS);

  // command
  reg [STATE_W-1:0] state_q;
  reg busy_q;
  reg freeze_q;
  reg killed_q;
  reg rdone_seen_q;
  reg mismatch_q;
  reg [TAG_W-1:0] tag_q;
  reg [OEC_CTX_W-1:0] ctx_q;
  reg [OEC_INDEX_W-1:0] index_a_q;
  reg [OEC_INDEX_W-1:0] index_b_q;
  reg two_q;
  reg check_q;
  reg [CODE_SEL_W-1:0] code_q;
  reg [WORD_W-1:0] last_word_q;
  reg [1:0] setup_q;
  reg [GF_SYM_W-1:0] exp_a_q;
  reg [GF_SYM_W-1:0] exp_b_q;
  reg [GF_SYM_W-1:0] log_sum_q;
  reg [GF_SYM_W-1:0] inverse_q;
  reg [WORD_W-1:0] word_q;
  reg [FIFO_COUNT_W-1:0] outstanding_q;

  // read pipeline: issue, read data, two products, crc feed
  reg p0_valid_q;
  reg p0_check_q;
  reg p0_last_q;
  reg p0_marker_q;
  reg r_valid_q;
  reg r_check_q;
  reg r_last_q;
  reg r_marker_q;
  reg [SUMS_W-1:0] r_data_q;
  reg m1_valid_q;
  reg m1_last_q;
  reg m1_marker_q;
  reg [OEC_BEAT_W-1:0] m1_t_q;
  reg [OEC_BEAT_W-1:0] m1_a_q;
  reg m2_valid_q;
  reg m2_last_q;
  reg m2_marker_q;
  reg [OEC_BEAT_W-1:0] m2_d_q;
  reg f_valid_q;
  reg f_last_q;
  reg f_marker_q;
  reg [OEC_BEAT_W-1:0] f_d_q;
  reg [CRC_W-1:0] f_feed_q;
  reg [CRC_W-1:0] crc_q;

  // beats waiting for the output buffer
  reg [RBT_W-1:0] fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_COUNT_W-1:0] fifo_write_q;
  reg [FIFO_COUNT_W-1:0] fifo_read_q;

  wire kill_now;
  wire credit;
  wire stream_issue;
  wire marker_issue;
  wire issue;
  wire check_issue;
  wire fifo_empty;
  wire fifo_pop;
  wire rbt_in_stop;
  wire rcp_in_valid;
  // verilator lint_off UNUSEDSIGNAL
  wire rcp_in_stop;
  // verilator lint_on UNUSEDSIGNAL
  reg [RCP_W-1:0] rcp_in_data;
  wire pipe_empty;
  wire [OEC_BEAT_W-1:0] sum_a;
  wire [OEC_BEAT_W-1:0] sum_b;
  wire [OEC_BEAT_W-1:0] check_product;
  wire [OEC_BEAT_W-1:0] b_product;
  wire [OEC_BEAT_W-1:0] d_product;
  reg [BYTES-1:0] byte_differs;
  reg [CRC_W-1:0] feed;
  reg [CRC_W-1:0] crc_next;
  wire [RBT_W-1:0] fifo_entry;
  integer row;
  integer entry;
  genvar sym;

  assign kill_now = reg_rkill_valid && (reg_rkill_tag == tag_q) && busy_q && !killed_q;

  // issue
  assign credit = outstanding_q != FIFO_FULL;
  assign check_issue = (state_q == ST_CHECK) && !kill_now;
  assign stream_issue = (state_q == ST_STREAM) && !killed_q && !kill_now && credit;
  assign marker_issue = (state_q == ST_STREAM) && killed_q && credit;
  assign issue = stream_issue || marker_issue;
  assign rbd_read = check_issue || stream_issue;
  assign rbd_read_word = word_q;

  // The completion buffer is empty at the hand-over, because the output took
  // the last rebuild's completion before its out_rdone, so its stop is not read.
  assign rcp_in_valid = (state_q == ST_HAND) || (state_q == ST_ABORT);

  always @(*) begin
    rcp_in_data = {RCP_W{1'b0}};
    rcp_in_data[RCP_TAG_LSB+:TAG_W] = tag_q;
    rcp_in_data[RCP_CODE_LSB+:CODE_SEL_W] = code_q;
    if ((state_q == ST_ABORT) || kill_now) begin
      rcp_in_data[RCP_STATUS_LSB+:STATUS_W] = ST_ABORTED;
      rcp_in_data[RCP_STATUS_ONLY_LSB] = 1'b1;
    end else if (mismatch_q) begin
      rcp_in_data[RCP_STATUS_LSB+:STATUS_W] = ST_RECOVERY_MISMATCH;
    end else begin
      rcp_in_data[RCP_STATUS_LSB+:STATUS_W] = ST_RECOVERED;
    end
  end

  mt_eb #(
      .WIDTH(RCP_W)
  ) u_rcp_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rcp_in_valid),
      .in_stop  (rcp_in_stop),
      .in_data  (rcp_in_data),
      .out_valid(oec_rcp_valid),
      .out_stop (oec_rcp_stop),
      .out_data (oec_rcp_data)
  );

  assign pipe_empty = !p0_valid_q && !r_valid_q && !m1_valid_q && !m2_valid_q && !f_valid_q &&
      fifo_empty && !oec_rbt_valid && !rbt_in_stop;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      busy_q        <= 1'b0;
      freeze_q      <= 1'b0;
      killed_q      <= 1'b0;
      rdone_seen_q  <= 1'b0;
      mismatch_q    <= 1'b0;
      setup_q       <= 2'd0;
      word_q        <= {WORD_W{1'b0}};
      ctx_q         <= {OEC_CTX_W{1'b0}};
      outstanding_q <= {FIFO_COUNT_W{1'b0}};
    end else begin
      outstanding_q <= outstanding_q + {{(FIFO_COUNT_W - 1) {1'b0}}, issue} -
          {{(FIFO_COUNT_W - 1) {1'b0}}, fifo_pop};
      if (busy_q && out_rdone) begin
        rdone_seen_q <= 1'b1;
      end
      if (kill_now) begin
        killed_q <= 1'b1;
      end
      if (r_valid_q && r_check_q && (|byte_differs)) begin
        mismatch_q <= 1'b1;
      end

      case (state_q)
        ST_IDLE: begin
          if (reg_rbc_valid) begin
            state_q      <= ST_SETUP;
            busy_q       <= 1'b1;
            freeze_q     <= 1'b1;
            killed_q     <= 1'b0;
            rdone_seen_q <= 1'b0;
            mismatch_q   <= 1'b0;
            setup_q      <= 2'd0;
            word_q       <= {WORD_W{1'b0}};
            ctx_q        <= reg_rbc_data[RBC_CTX_LSB+:OEC_CTX_W];
          end
        end
        ST_SETUP: begin
          setup_q <= setup_q + 1'b1;
          if (kill_now) begin
            state_q  <= ST_ABORT;
            freeze_q <= 1'b0;
          end else if (setup_q == SETUP_LAST) begin
            state_q <= check_q ? ST_CHECK : ST_HAND;
          end
        end
        ST_CHECK: begin
          if (kill_now) begin
            state_q  <= ST_ABORT;
            freeze_q <= 1'b0;
          end else begin
            word_q <= word_q + 1'b1;
            if (word_q == last_word_q) begin
              state_q <= ST_CHECK_END;
              word_q  <= {WORD_W{1'b0}};
            end
          end
        end
        ST_CHECK_END: begin
          if (kill_now) begin
            state_q  <= ST_ABORT;
            freeze_q <= 1'b0;
          end else if (!p0_valid_q && !r_valid_q) begin
            state_q <= ST_HAND;
          end
        end
        ST_HAND: begin
          state_q <= kill_now ? ST_WAIT : ST_STREAM;
          if (kill_now) begin
            freeze_q <= 1'b0;
          end
        end
        ST_ABORT: begin
          state_q <= ST_WAIT;
        end
        ST_STREAM: begin
          if (kill_now) begin
            freeze_q <= 1'b0;
          end
          if (stream_issue) begin
            word_q <= word_q + 1'b1;
            if (word_q == last_word_q) begin
              state_q  <= ST_WAIT;
              freeze_q <= 1'b0;
            end
          end
          if (marker_issue) begin
            state_q <= ST_WAIT;
          end
        end
        default: begin
          if ((rdone_seen_q || out_rdone) && pipe_empty) begin
            state_q <= ST_IDLE;
            busy_q  <= 1'b0;
          end
        end
      endcase
    end
  end

  // command fields and constants
  always @(posedge clk) begin
    if ((state_q == ST_IDLE) && reg_rbc_valid) begin
      tag_q       <= reg_rbc_data[RBC_TAG_LSB+:TAG_W];
      index_a_q   <= reg_rbc_data[RBC_A_LSB+:OEC_INDEX_W];
      index_b_q   <= reg_rbc_data[RBC_B_LSB+:OEC_INDEX_W];
      two_q       <= reg_rbc_data[RBC_TWO_LSB];
      check_q     <= (rbc_e == 2'd2) && !reg_rbc_data[RBC_TWO_LSB];
      code_q      <= rbc_code;
      last_word_q <= (rbc_code == CODE_SEL_B) ? LAST_WORD_B : LAST_WORD;
    end
    if (state_q == ST_SETUP) begin
      exp_a_q   <= gf_exp({{(GF_SYM_W - OEC_INDEX_W) {1'b0}}, index_a_q});
      exp_b_q   <= gf_exp({{(GF_SYM_W - OEC_INDEX_W) {1'b0}}, index_b_q});
      log_sum_q <= gf_log(exp_a_q ^ exp_b_q);
      inverse_q <= gf_exp(8'd255 - log_sum_q);
    end
  end

  // pipeline valid flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid_q <= 1'b0;
      r_valid_q  <= 1'b0;
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
      f_valid_q  <= 1'b0;
    end else begin
      p0_valid_q <= check_issue || issue;
      r_valid_q  <= p0_valid_q;
      m1_valid_q <= r_valid_q && !r_check_q;
      m2_valid_q <= m1_valid_q;
      f_valid_q  <= m2_valid_q;
    end
  end

  always @(posedge clk) begin
    p0_check_q  <= check_issue;
    p0_last_q   <= marker_issue || (word_q == last_word_q);
    p0_marker_q <= marker_issue;
    if (p0_valid_q) begin
      r_check_q  <= p0_check_q;
      r_last_q   <= p0_last_q;
      r_marker_q <= p0_marker_q;
      r_data_q   <= p0_marker_q ? {SUMS_W{1'b0}} : rbd_read_data;
    end
  end

  assign sum_a = r_data_q[0+:OEC_BEAT_W];
  assign sum_b = r_data_q[OEC_BEAT_W+:OEC_BEAT_W];

  // products by the command's constants
  generate
    for (sym = 0; sym < BYTES; sym = sym + 1) begin : g_mul
      mt_gf_mul u_check_mul (
          .a(sum_a[sym*GF_SYM_W+:GF_SYM_W]),
          .b(exp_a_q),
          .p(check_product[sym*GF_SYM_W+:GF_SYM_W])
      );

      mt_gf_mul u_b_mul (
          .a(sum_a[sym*GF_SYM_W+:GF_SYM_W]),
          .b(exp_b_q),
          .p(b_product[sym*GF_SYM_W+:GF_SYM_W])
      );

      mt_gf_mul u_d_mul (
          .a(m1_t_q[sym*GF_SYM_W+:GF_SYM_W]),
          .b(inverse_q),
          .p(d_product[sym*GF_SYM_W+:GF_SYM_W])
      );
    end
  endgenerate

  // check B = alpha^a A, every byte but the crc bytes of the last word
  always @(*) begin
    for (row = 0; row < BYTES; row = row + 1) begin
      byte_differs[row] = (sum_b[row*GF_SYM_W+:GF_SYM_W] != check_product[row*GF_SYM_W+:GF_SYM_W]) &&
          !(r_last_q && (row >= PAYLOAD_TAIL_BITS / GF_SYM_W));
    end
  end

  // rebuilt payload
  always @(posedge clk) begin
    if (r_valid_q) begin
      m1_last_q   <= r_last_q;
      m1_marker_q <= r_marker_q;
      m1_t_q      <= sum_b ^ b_product;
      m1_a_q      <= sum_a;
    end
    if (m1_valid_q) begin
      m2_last_q   <= m1_last_q;
      m2_marker_q <= m1_marker_q;
      m2_d_q      <= two_q ? d_product : m1_a_q;
    end
    if (m2_valid_q) begin
      f_last_q   <= m2_last_q;
      f_marker_q <= m2_marker_q;
      f_d_q      <= m2_d_q;
      f_feed_q   <= feed;
    end
  end

  // crc, feed-forward term of a beat then the state update
  always @(*) begin
    for (row = 0; row < CRC_W; row = row + 1) begin
      if (m2_last_q) begin
        feed[row] = ^(m2_d_q & DATA_TAIL[row*OEC_BEAT_W+:OEC_BEAT_W]);
      end else begin
        feed[row] = ^(m2_d_q & DATA_FULL[row*OEC_BEAT_W+:OEC_BEAT_W]);
      end
      if (f_last_q) begin
        crc_next[row] = ^(crc_q & STATE_TAIL[row*CRC_W+:CRC_W]) ^ f_feed_q[row];
      end else begin
        crc_next[row] = ^(crc_q & STATE_FULL[row*CRC_W+:CRC_W]) ^ f_feed_q[row];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_ONES;
    end else if ((state_q == ST_IDLE) && reg_rbc_valid) begin
      crc_q <= CRC_ONES;
    end else if (f_valid_q && !f_marker_q) begin
      crc_q <= crc_next;
    end
  end

  // the last beat carries the crc, least significant byte first
  assign fifo_entry = (f_last_q && !f_marker_q) ?
      {1'b1, ~crc_next, f_d_q[PAYLOAD_TAIL_BITS-1:0]} : {f_last_q, f_d_q};

  // beat buffer
  assign fifo_empty = fifo_write_q == fifo_read_q;
  assign fifo_pop = !fifo_empty && !rbt_in_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_q <= {FIFO_COUNT_W{1'b0}};
      fifo_read_q  <= {FIFO_COUNT_W{1'b0}};
    end else begin
      if (f_valid_q) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin
      if (f_valid_q && (fifo_write_q[FIFO_PTR_W-1:0] == entry[FIFO_PTR_W-1:0])) begin
        fifo_q[entry] <= fifo_entry;
      end
    end
  end

  mt_eb #(
      .WIDTH(RBT_W)
  ) u_rbt_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (!fifo_empty),
      .in_stop  (rbt_in_stop),
      .in_data  (fifo_q[fifo_read_q[FIFO_PTR_W-1:0]]),
      .out_valid(oec_rbt_valid),
      .out_stop (oec_rbt_stop),
      .out_data (oec_rbt_data)
  );

  assign rbd_freeze = freeze_q;
  assign rbd_ctx = ctx_q;
  assign rbd_busy = busy_q;

endmodule

`default_nettype wire
