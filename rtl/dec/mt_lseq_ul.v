`default_nettype none

module mt_lseq_ul (
    clk,
    rst_n,
    cgo_take,
    load_finished,
    phase_load,
    phase_unload,
    killed,
    hard_unload,
    slot,
    unload_issue,
    s4_unload,
    s4_col,
    s4_last_info,
    shf_post_valid,
    shf_post_stop,
    shf_post_data,
    dec_lrd_req_valid,
    dec_lrd_req_stop,
    dec_lrd_req_data,
    sbf_clrd_rsp_valid,
    sbf_clrd_rsp_stop,
    sbf_clrd_rsp_data,
    dec_lwr_valid,
    dec_lwr_stop,
    dec_lwr_data,
    dec_hwr_valid,
    dec_hwr_stop,
    dec_hwr_data,
    rsp_take,
    rsp_block,
    load_data,
    ul_room,
    outputs_idle,
    crc_last,
    seq_crc_valid,
    seq_crc_stop,
    seq_crc_data
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam POSTS_W = LANES * POST_W;
  localparam LLRS_W = LANES * LLR_W;

  // output queues and the channel llr buffer, in elastic buffers of two
  localparam OUT_STAGES = 3;
  localparam OUT_CAP = 2 * OUT_STAGES;
  localparam LC_STAGES = 2;
  localparam LC_CAP = 2 * LC_STAGES;
  localparam CREDIT_W = 4;

  // dataword crc input
  localparam CRC_HARD_LSB = 0;
  localparam CRC_LAST_LSB = LANES;
  localparam CRC_IN_W = LANES + 1;

  input wire clk;
  input wire rst_n;
  input wire cgo_take;
  input wire load_finished;
  input wire phase_load;
  input wire phase_unload;
  input wire killed;
  input wire hard_unload;
  input wire [SLOT_W-1:0] slot;
  input wire unload_issue;
  input wire s4_unload;
  input wire [BLOCK_W-1:0] s4_col;
  input wire s4_last_info;
  input wire shf_post_valid;
  output wire shf_post_stop;
  input wire [POSTS_W-1:0] shf_post_data;
  output wire dec_lrd_req_valid;
  input wire dec_lrd_req_stop;
  output wire [BA_REQ_W-1:0] dec_lrd_req_data;
  input wire sbf_clrd_rsp_valid;
  output wire sbf_clrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  output wire dec_lwr_valid;
  input wire dec_lwr_stop;
  output wire [BA_LLR_WR_W-1:0] dec_lwr_data;
  output wire dec_hwr_valid;
  input wire dec_hwr_stop;
  output wire [HD_WR_W-1:0] dec_hwr_data;
  output wire rsp_take;
  output wire [BLOCK_W:0] rsp_block;
  output wire [LLRS_W-1:0] load_data;
  output wire ul_room;
  output wire outputs_idle;
  output wire crc_last;
  output wire seq_crc_valid;
  input wire seq_crc_stop;
  output wire [CRC_IN_W-1:0] seq_crc_data;

  // bank b of block c holds lane group (b - c) mod 8
  function [LLRS_W-1:0] banks_to_lanes;
    input [LLR_BANKS_W-1:0] banks;
    input [BANK_W-1:0] rotation;
    begin
      banks_to_lanes = (banks >> (rotation * LLR_WORD_W)) |
          (banks << (LLR_BANKS_W - rotation * LLR_WORD_W));
    end
  endfunction

  function [LLR_BANKS_W-1:0] lanes_to_banks;
    input [LLRS_W-1:0] lanes;
    input [BANK_W-1:0] rotation;
    reg [BANK_W-1:0] back;
    begin
      back = -rotation;
      lanes_to_banks = (lanes >> (back * LLR_WORD_W)) | (lanes << (LLRS_W - back * LLR_WORD_W));
    end
  endfunction

  integer lane;

  // llr array requests
  reg [BLOCK_W:0] req_block_q;
  reg [BLOCK_W:0] rsp_block_q;
  reg [CREDIT_W-1:0] outstanding_q;
  reg [CREDIT_W-1:0] lc_count_q;
  reg [CREDIT_W-1:0] ul_lc_inflight_q;
  reg [CREDIT_W-1:0] out_credit_q;
  reg [LLRS_W-1:0] load_data_q;

  // unload results
  reg [LLRS_W-1:0] ul_channel;
  reg [LLRS_W-1:0] ul_extrinsic;
  reg [LANES-1:0] ul_hard;
  reg signed [POST_W:0] ul_difference;

  wire req_in_stop;
  wire req_push;
  wire [LLRS_W-1:0] rsp_lanes;
  wire lc_in_stop;
  wire lc_out_valid;
  wire [LLR_BANKS_W-1:0] lc_out_data;
  wire lc_pop;
  wire ul_take;
  wire ext_unload_s4;
  wire lwr_in_stop;
  wire hwr_in_stop;
  wire out_leave;
  wire [CRC_IN_W-1:0] crc_word;

  // The consumer never stops this channel, so the buffer never fills and its
  // input stop is not read.
  // verilator lint_off UNUSEDSIGNAL
  wire crc_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  // llr array read requests, for the load and the extrinsic unload
  assign req_push = !killed && !req_in_stop && !lc_in_stop && (req_block_q < BLOCKS) &&
      (phase_load ||
       (phase_unload && !hard_unload && (outstanding_q + lc_count_q < LC_CAP)));

  mt_eb #(
      .WIDTH(BA_REQ_W)
  ) u_req_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_push),
      .in_stop(req_in_stop),
      .in_data({{NUM_BANKS{req_block_q[BLOCK_W-1:0]}}, {NUM_BANKS{1'b1}}, slot}),
      .out_valid(dec_lrd_req_valid),
      .out_stop(dec_lrd_req_stop),
      .out_data(dec_lrd_req_data)
  );

  // responses are never stopped, as a request goes out only with room for its response
  assign sbf_clrd_rsp_stop = 1'b0;
  assign rsp_take = sbf_clrd_rsp_valid;
  assign rsp_block = rsp_block_q;
  assign rsp_lanes = banks_to_lanes(sbf_clrd_rsp_data, rsp_block_q[BANK_W-1:0]);

  always @(posedge clk) begin
    if (rsp_take) begin
      load_data_q <= rsp_lanes;
    end
  end

  assign load_data = load_data_q;

  // channel llrs waiting for the extrinsic unload
  mt_dec_queue #(
      .WIDTH (LLR_BANKS_W),
      .STAGES(LC_STAGES)
  ) u_lc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_take && !phase_load),
      .in_stop(lc_in_stop),
      .in_data(sbf_clrd_rsp_data),
      .out_valid(lc_out_valid),
      .out_stop(!lc_pop),
      .out_data(lc_out_data)
  );

  assign shf_post_stop = 1'b0;
  assign ul_take = s4_unload && shf_post_valid;
  assign ext_unload_s4 = ul_take && !hard_unload;
  assign lc_pop = lc_out_valid && (ext_unload_s4 || killed);

  // room for one more unload read in the output queues and, for the extrinsic
  // unload, a channel llr word that no read in flight has claimed
  assign ul_room = (out_credit_q < OUT_CAP) && !(hard_unload ? hwr_in_stop : lwr_in_stop) &&
      (hard_unload || (lc_count_q > ul_lc_inflight_q));

  // unload results, straight into the output queues
  always @(*) begin
    ul_channel = banks_to_lanes(lc_out_data, s4_col[BANK_W-1:0]);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ul_difference = $signed({shf_post_data[lane*POST_W+POST_W-1],
                               shf_post_data[lane*POST_W+:POST_W]}) - $signed(
          {{(POST_W + 1 - LLR_W) {ul_channel[lane*LLR_W+LLR_W-1]}}, ul_channel[lane*LLR_W+:LLR_W]});
      if (ul_difference > LLR_MAX) begin
        ul_extrinsic[lane*LLR_W+:LLR_W] = LLR_MAX;
      end else if (ul_difference < -LLR_MAX) begin
        ul_extrinsic[lane*LLR_W+:LLR_W] = -LLR_MAX;
      end else begin
        ul_extrinsic[lane*LLR_W+:LLR_W] = ul_difference[LLR_W-1:0];
      end
      ul_hard[lane] = shf_post_data[lane*POST_W+POST_W-1];
    end
  end

  // The crc of a hard-decision unload. The last information block of the code
  // is flagged, as it holds the stored crc and the result waits on it.
  assign crc_word[CRC_HARD_LSB+:LANES] = ul_hard;
  assign crc_word[CRC_LAST_LSB] = s4_last_info;

  mt_eb #(
      .WIDTH(CRC_IN_W)
  ) u_crc_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ul_take && hard_unload),
      .in_stop(crc_in_stop),
      .in_data(crc_word),
      .out_valid(seq_crc_valid),
      .out_stop(seq_crc_stop),
      .out_data(seq_crc_data)
  );

  assign crc_last = ul_take && hard_unload && s4_last_info;

  mt_dec_queue #(
      .WIDTH (BA_LLR_WR_W),
      .STAGES(OUT_STAGES)
  ) u_lwr_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ul_take && !hard_unload),
      .in_stop(lwr_in_stop),
      .in_data({
        lanes_to_banks(ul_extrinsic, s4_col[BANK_W-1:0]),
        {NUM_BANKS{s4_col}},
        {NUM_BANKS{1'b1}},
        slot
      }),
      .out_valid(dec_lwr_valid),
      .out_stop(dec_lwr_stop),
      .out_data(dec_lwr_data)
  );

  mt_dec_queue #(
      .WIDTH (HD_WR_W),
      .STAGES(OUT_STAGES)
  ) u_hwr_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ul_take && hard_unload),
      .in_stop(hwr_in_stop),
      .in_data({ul_hard, s4_col, slot}),
      .out_valid(dec_hwr_valid),
      .out_stop(dec_hwr_stop),
      .out_data(dec_hwr_data)
  );

  assign out_leave = (dec_lwr_valid && !dec_lwr_stop) || (dec_hwr_valid && !dec_hwr_stop);

  // credits: llr reads in flight, queued channel llrs, unload words in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {CREDIT_W{1'b0}};
      lc_count_q <= {CREDIT_W{1'b0}};
      ul_lc_inflight_q <= {CREDIT_W{1'b0}};
      out_credit_q <= {CREDIT_W{1'b0}};
    end else begin
      outstanding_q <= outstanding_q + {{(CREDIT_W - 1) {1'b0}}, req_push} -
          {{(CREDIT_W - 1) {1'b0}}, rsp_take};
      lc_count_q <= lc_count_q + {{(CREDIT_W - 1) {1'b0}}, rsp_take && !phase_load} -
          {{(CREDIT_W - 1) {1'b0}}, lc_pop};
      ul_lc_inflight_q <= ul_lc_inflight_q +
          {{(CREDIT_W - 1) {1'b0}}, unload_issue && !hard_unload} -
          {{(CREDIT_W - 1) {1'b0}}, ext_unload_s4};
      out_credit_q <= out_credit_q + {{(CREDIT_W - 1) {1'b0}}, unload_issue} -
          {{(CREDIT_W - 1) {1'b0}}, out_leave};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_block_q <= {(BLOCK_W + 1) {1'b0}};
      rsp_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else if (cgo_take || load_finished) begin
      req_block_q <= {(BLOCK_W + 1) {1'b0}};
      rsp_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else begin
      if (req_push) begin
        req_block_q <= req_block_q + 1'b1;
      end
      if (rsp_take) begin
        rsp_block_q <= rsp_block_q + 1'b1;
      end
    end
  end

  assign outputs_idle = (out_credit_q == {CREDIT_W{1'b0}}) && (outstanding_q == {CREDIT_W{1'b0}}) &&
      (lc_count_q == {CREDIT_W{1'b0}}) && !dec_lrd_req_valid;

endmodule

`default_nettype wire
