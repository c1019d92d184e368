`default_nettype none

module mt_sbuf_hd (
    clk,
    rst_n,
    dec_hwr_valid,
    dec_hwr_stop,
    dec_hwr_data,
    out_hrd_req_valid,
    out_hrd_req_stop,
    out_hrd_req_data,
    sbf_hrd_rsp_valid,
    sbf_hrd_rsp_stop,
    sbf_hrd_rsp_data,
    lms_hd_req_valid,
    lms_hd_req_stop,
    lms_hd_req_data,
    sbf_lhd_rsp_valid,
    sbf_lhd_rsp_stop,
    sbf_lhd_rsp_data
);

  parameter NUM_SLOTS = 6;

  `include "mt_params.vh"

  localparam DEPTH = NUM_SLOTS * INFO_BLOCKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W-1:0] SLOT_STRIDE = INFO_BLOCKS;
  localparam WRITE_DEPTH = 2;
  localparam READ_DEPTH = 2;
  localparam WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam AHEAD_W = $clog2(READ_DEPTH + 1);
  localparam RANK_W = AHEAD_W + 1;
  localparam WRITE_PTR_W = $clog2(WRITE_DEPTH);
  localparam READ_PTR_W = $clog2(READ_DEPTH);
  localparam LMS_DEPTH = 2;
  localparam LMS_COUNT_W = $clog2(LMS_DEPTH + 1);

  // queued write
  localparam WRITE_ADDR_LSB = 0;
  localparam WRITE_DATA_LSB = WRITE_ADDR_LSB + ADDR_W;
  localparam WRITE_W = WRITE_DATA_LSB + HD_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire dec_hwr_valid;
  output wire dec_hwr_stop;
  input wire [HD_WR_W-1:0] dec_hwr_data;
  input wire out_hrd_req_valid;
  output wire out_hrd_req_stop;
  input wire [HD_REQ_W-1:0] out_hrd_req_data;
  output wire sbf_hrd_rsp_valid;
  input wire sbf_hrd_rsp_stop;
  output wire [HD_WORD_W-1:0] sbf_hrd_rsp_data;
  input wire lms_hd_req_valid;
  output wire lms_hd_req_stop;
  input wire [HD_REQ_W-1:0] lms_hd_req_data;
  output wire sbf_lhd_rsp_valid;
  input wire sbf_lhd_rsp_stop;
  output wire [HD_WORD_W-1:0] sbf_lhd_rsp_data;

  reg                            read_q;

  wire                           read_push;
  wire [            AHEAD_W-1:0] write_ahead;
  wire [            AHEAD_W-1:0] no_ahead;
  wire [      WRITE_COUNT_W-1:0] write_count;
  wire [            AHEAD_W-1:0] read_count;
  wire [            WRITE_W-1:0] write_head;
  wire [            AHEAD_W-1:0] write_head_ahead;
  wire [         READ_PTR_W-1:0] read_head_index;
  wire [             ADDR_W-1:0] read_head;
  wire [  READ_DEPTH*ADDR_W-1:0] read_entries;
  wire [         READ_DEPTH-1:0] clash;
  wire                           write_serve;
  wire                           read_serve;
  wire [             ADDR_W-1:0] addr;
  wire [          HD_WORD_W-1:0] rdata;
  // verilator lint_off UNUSEDSIGNAL
  wire                           write_second_stop;
  wire                           read_second_stop;
  wire [        WRITE_PTR_W-1:0] write_head_index;
  wire [WRITE_DEPTH*WRITE_W-1:0] write_entries;
  wire [            AHEAD_W-1:0] read_head_ahead;
  wire [        WRITE_DEPTH-1:0] write_first_load;
  wire [        WRITE_DEPTH-1:0] write_second_load;
  wire [         READ_DEPTH-1:0] read_first_load;
  wire [         READ_DEPTH-1:0] read_second_load;
  wire                           rsp_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  function [ADDR_W-1:0] word_address;
    input [HD_REQ_W-1:0] request;
    begin
      word_address = {{(ADDR_W - SLOT_W) {1'b0}}, request[HD_SLOT_LSB+:SLOT_W]} * SLOT_STRIDE +
          {{(ADDR_W - BLOCK_W) {1'b0}}, request[HD_BLOCK_LSB+:BLOCK_W]};
    end
  endfunction

  // A read taken in the cycle of a write is older than the write, so it
  // returns the old word.
  assign read_push = out_hrd_req_valid && !out_hrd_req_stop;
  assign write_ahead = read_count - {{(AHEAD_W - 1) {1'b0}}, read_serve} +
      {{(AHEAD_W - 1) {1'b0}}, read_push};
  assign no_ahead = {AHEAD_W{1'b0}};

  mt_sbuf_queue #(
      .WIDTH  (WRITE_W),
      .DEPTH  (WRITE_DEPTH),
      .PORTS  (1),
      .AHEAD_W(AHEAD_W)
  ) u_write_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (dec_hwr_valid),
      .first_stop  (dec_hwr_stop),
      .first_data  ({dec_hwr_data[HD_REQ_W+:HD_WORD_W], word_address(dec_hwr_data[HD_REQ_W-1:0])}),
      .first_ahead (write_ahead),
      .second_valid(1'b0),
      .second_stop (write_second_stop),
      .second_data ({WRITE_W{1'b0}}),
      .second_ahead(no_ahead),
      .count       (write_count),
      .head_index  (write_head_index),
      .head        (write_head),
      .head_ahead  (write_head_ahead),
      .entries     (write_entries),
      .first_load  (write_first_load),
      .second_load (write_second_load),
      .ahead_step  (read_serve),
      .pop         (write_serve)
  );

  mt_sbuf_queue #(
      .WIDTH  (ADDR_W),
      .DEPTH  (READ_DEPTH),
      .PORTS  (1),
      .AHEAD_W(AHEAD_W)
  ) u_read_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (out_hrd_req_valid),
      .first_stop  (out_hrd_req_stop),
      .first_data  (word_address(out_hrd_req_data)),
      .first_ahead (no_ahead),
      .second_valid(1'b0),
      .second_stop (read_second_stop),
      .second_data ({ADDR_W{1'b0}}),
      .second_ahead(no_ahead),
      .count       (read_count),
      .head_index  (read_head_index),
      .head        (read_head),
      .head_ahead  (read_head_ahead),
      .entries     (read_entries),
      .first_load  (read_first_load),
      .second_load (read_second_load),
      .ahead_step  (1'b0),
      .pop         (read_serve)
  );

  // decoder writes first, unless an older read of the same word waits
  genvar older;
  generate
    for (older = 0; older < READ_DEPTH; older = older + 1) begin : g_clash
      localparam [RANK_W-1:0] POSITION = older;
      localparam [RANK_W-1:0] WRAPPED = older + READ_DEPTH;

      wire [RANK_W-1:0] head_position = {{(RANK_W - READ_PTR_W) {1'b0}}, read_head_index};
      wire [RANK_W-1:0] rank = (POSITION >= head_position) ?
          POSITION - head_position : WRAPPED - head_position;

      assign clash[older] = (rank < {1'b0, write_head_ahead}) &&
          (read_entries[older*ADDR_W+:ADDR_W] == write_head[WRITE_ADDR_LSB+:ADDR_W]);
    end
  endgenerate

  assign write_serve = (write_count != {WRITE_COUNT_W{1'b0}}) && !(|clash);
  assign read_serve = !write_serve && (read_count != {AHEAD_W{1'b0}});

  // training reads
  // Every decoder write and delivery read is queued a cycle before it can
  // take the array, so a training read served in a cycle when both queues
  // are empty never delays either. The slot in training takes no writes,
  // so the read needs no place in the order of the queued accesses.
  reg                    lms_read_q;
  reg  [LMS_COUNT_W-1:0] lms_claimed_q;

  wire                   lms_valid;
  wire                   lms_stop;
  wire [   HD_REQ_W-1:0] lms_request;
  wire                   lms_serve;
  wire                   lms_pop;
  wire [LMS_COUNT_W-1:0] lms_count;
  // verilator lint_off UNUSEDSIGNAL
  wire                   lms_queue_stop;
  wire                   lms_second_stop;
  wire [$clog2(LMS_DEPTH)-1:0] lms_head_index;
  wire                   lms_head_ahead;
  wire [LMS_DEPTH*HD_WORD_W-1:0] lms_entries;
  wire [LMS_DEPTH-1:0]   lms_first_load;
  wire [LMS_DEPTH-1:0]   lms_second_load;
  // verilator lint_on UNUSEDSIGNAL

  mt_eb #(
      .WIDTH(HD_REQ_W)
  ) u_lms_req_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lms_hd_req_valid),
      .in_stop  (lms_hd_req_stop),
      .in_data  (lms_hd_req_data),
      .out_valid(lms_valid),
      .out_stop (lms_stop),
      .out_data (lms_request)
  );

  assign lms_serve = lms_valid && (lms_claimed_q < LMS_DEPTH[LMS_COUNT_W-1:0]) &&
      (write_count == {WRITE_COUNT_W{1'b0}}) && (read_count == {AHEAD_W{1'b0}});
  assign lms_stop = !lms_serve;
  assign lms_pop = sbf_lhd_rsp_valid && !sbf_lhd_rsp_stop;

  assign addr = write_serve ? write_head[WRITE_ADDR_LSB+:ADDR_W] :
      (read_serve ? read_head : word_address(lms_request));

  mt_ram_sp #(
      .WIDTH(HD_WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .ce   (write_serve || read_serve || lms_serve),
      .we   (write_serve),
      .addr (addr),
      .wdata(write_head[WRITE_DATA_LSB+:HD_WORD_W]),
      .rdata(rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      lms_read_q <= 1'b0;
      lms_claimed_q <= {LMS_COUNT_W{1'b0}};
    end else begin
      read_q <= read_serve;
      lms_read_q <= lms_serve;
      lms_claimed_q <= lms_claimed_q + {{(LMS_COUNT_W - 1) {1'b0}}, lms_serve} -
          {{(LMS_COUNT_W - 1) {1'b0}}, lms_pop};
    end
  end

  mt_eb #(
      .WIDTH(HD_WORD_W)
  ) u_rsp_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_q),
      .in_stop  (rsp_in_stop),
      .in_data  (rdata),
      .out_valid(sbf_hrd_rsp_valid),
      .out_stop (sbf_hrd_rsp_stop),
      .out_data (sbf_hrd_rsp_data)
  );

  // training words, in request order
  mt_sbuf_queue #(
      .WIDTH  (HD_WORD_W),
      .DEPTH  (LMS_DEPTH),
      .PORTS  (1),
      .AHEAD_W(1)
  ) u_lms_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (lms_read_q),
      .first_stop  (lms_queue_stop),
      .first_data  (rdata),
      .first_ahead (1'b0),
      .second_valid(1'b0),
      .second_stop (lms_second_stop),
      .second_data ({HD_WORD_W{1'b0}}),
      .second_ahead(1'b0),
      .count       (lms_count),
      .head_index  (lms_head_index),
      .head        (sbf_lhd_rsp_data),
      .head_ahead  (lms_head_ahead),
      .entries     (lms_entries),
      .first_load  (lms_first_load),
      .second_load (lms_second_load),
      .ahead_step  (1'b0),
      .pop         (lms_pop)
  );

  assign sbf_lhd_rsp_valid = lms_count != {LMS_COUNT_W{1'b0}};

endmodule

`default_nettype wire
