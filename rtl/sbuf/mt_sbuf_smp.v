`default_nettype none

module mt_sbuf_smp (
    clk,
    rst_n,
    det_srd_req_valid,
    det_srd_req_stop,
    det_srd_req_data,
    sbf_srd_rsp_valid,
    sbf_srd_rsp_stop,
    sbf_srd_rsp_data,
    lms_smp_req_valid,
    lms_smp_req_stop,
    lms_smp_req_data,
    sbf_lsmp_rsp_valid,
    sbf_lsmp_rsp_stop,
    sbf_lsmp_rsp_data,
    word_valid,
    word_data,
    word_take
);

  parameter NUM_SLOTS = 6;

  `include "mt_params.vh"

  localparam DEPTH = NUM_SLOTS * BLOCKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W-1:0] SLOT_STRIDE = BLOCKS;
  localparam LMS_DEPTH = 2;
  localparam LMS_COUNT_W = $clog2(LMS_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire det_srd_req_valid;
  output wire det_srd_req_stop;
  input wire [BA_REQ_W-1:0] det_srd_req_data;
  output wire sbf_srd_rsp_valid;
  input wire sbf_srd_rsp_stop;
  output wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  input wire lms_smp_req_valid;
  output wire lms_smp_req_stop;
  input wire [LSR_W-1:0] lms_smp_req_data;
  output wire sbf_lsmp_rsp_valid;
  input wire sbf_lsmp_rsp_stop;
  output wire [SMP_WORD_W-1:0] sbf_lsmp_rsp_data;
  input wire word_valid;
  input wire [SW_W-1:0] word_data;
  output wire word_take;

  reg                    read_q;
  reg  [  NUM_BANKS-1:0] read_enable_q;

  wire [  NUM_BANKS-1:0] det_enable;
  wire [     ADDR_W-1:0] det_base;
  wire [     BANK_W-1:0] word_bank;
  wire [     ADDR_W-1:0] word_addr;
  wire [SMP_BANKS_W-1:0] read_data;
  wire [SMP_BANKS_W-1:0] bank_rdata;
  // verilator lint_off UNUSEDSIGNAL
  wire                   rsp_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  // detector first, the input takes any bank the detector leaves
  assign det_srd_req_stop = 1'b0;
  assign det_enable = det_srd_req_valid ? det_srd_req_data[BA_EN_LSB+:NUM_BANKS] :
      {NUM_BANKS{1'b0}};
  assign det_base = {{(ADDR_W - SLOT_W) {1'b0}}, det_srd_req_data[BA_SLOT_LSB+:SLOT_W]} *
      SLOT_STRIDE;

  assign word_bank = word_data[SW_GROUP_LSB+:BANK_W] + word_data[SW_BLOCK_LSB+:BANK_W];
  assign word_addr = {{(ADDR_W - SLOT_W) {1'b0}}, word_data[SW_SLOT_LSB+:SLOT_W]} * SLOT_STRIDE +
      {{(ADDR_W - BLOCK_W) {1'b0}}, word_data[SW_BLOCK_LSB+:BLOCK_W]};
  assign word_take = word_valid && !det_enable[word_bank];

  // training reads
  // A training read takes its bank only in a cycle that neither the detector
  // nor the input wants it, and only with room for its word, so it never
  // delays another port and a stop from mt_lms never holds an array.
  reg                    lms_read_q;
  reg  [     BANK_W-1:0] lms_bank_q;
  reg  [LMS_COUNT_W-1:0] lms_claimed_q;

  wire                   lms_valid;
  wire                   lms_stop;
  wire [      LSR_W-1:0] lms_request;
  wire [     BANK_W-1:0] lms_bank;
  wire [     ADDR_W-1:0] lms_addr;
  wire                   lms_room;
  wire                   lms_read;
  wire                   lms_pop;
  wire [SMP_WORD_W-1:0]  lms_word;
  wire [LMS_COUNT_W-1:0] lms_count;
  // verilator lint_off UNUSEDSIGNAL
  wire                   lms_queue_stop;
  wire                   lms_second_stop;
  wire [$clog2(LMS_DEPTH)-1:0] lms_head_index;
  wire                   lms_head_ahead;
  wire [LMS_DEPTH*SMP_WORD_W-1:0] lms_entries;
  wire [LMS_DEPTH-1:0]   lms_first_load;
  wire [LMS_DEPTH-1:0]   lms_second_load;
  // verilator lint_on UNUSEDSIGNAL

  mt_eb #(
      .WIDTH(LSR_W)
  ) u_lms_req_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lms_smp_req_valid),
      .in_stop  (lms_smp_req_stop),
      .in_data  (lms_smp_req_data),
      .out_valid(lms_valid),
      .out_stop (lms_stop),
      .out_data (lms_request)
  );

  assign lms_bank = lms_request[LSR_GROUP_LSB+:BANK_W] + lms_request[LSR_BLOCK_LSB+:BANK_W];
  assign lms_addr = {{(ADDR_W - SLOT_W) {1'b0}}, lms_request[LSR_SLOT_LSB+:SLOT_W]} *
      SLOT_STRIDE + {{(ADDR_W - BLOCK_W) {1'b0}}, lms_request[LSR_BLOCK_LSB+:BLOCK_W]};
  assign lms_room = lms_claimed_q < LMS_DEPTH[LMS_COUNT_W-1:0];
  assign lms_read = lms_valid && lms_room && !det_enable[lms_bank] &&
      !(word_valid && word_bank == lms_bank);
  assign lms_stop = !lms_read;
  assign lms_pop = sbf_lsmp_rsp_valid && !sbf_lsmp_rsp_stop;

  // banks
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire write = word_take && (word_bank == bank);
      wire training_read = lms_read && (lms_bank == bank);
      wire [ADDR_W-1:0] det_addr = det_base + {{(ADDR_W - BLOCK_W) {1'b0}},
          det_srd_req_data[BA_BLOCKS_LSB+bank*BLOCK_W+:BLOCK_W]};
      wire [SMP_WORD_W-1:0] rdata;

      mt_ram_sp #(
          .WIDTH(SMP_WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (det_enable[bank] || write || training_read),
          .we   (write),
          .addr (det_enable[bank] ? det_addr : (training_read ? lms_addr : word_addr)),
          .wdata(word_data[SW_DATA_LSB+:SMP_WORD_W]),
          .rdata(rdata)
      );

      // banks not read return zero
      assign read_data[bank*SMP_WORD_W+:SMP_WORD_W] = read_enable_q[bank] ? rdata :
          {SMP_WORD_W{1'b0}};
      assign bank_rdata[bank*SMP_WORD_W+:SMP_WORD_W] = rdata;
    end
  endgenerate

  assign lms_word = bank_rdata[lms_bank_q*SMP_WORD_W+:SMP_WORD_W];

  // response one cycle after the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= 1'b0;
      read_enable_q <= {NUM_BANKS{1'b0}};
      lms_read_q    <= 1'b0;
      lms_bank_q    <= {BANK_W{1'b0}};
      lms_claimed_q <= {LMS_COUNT_W{1'b0}};
    end else begin
      read_q        <= det_srd_req_valid;
      read_enable_q <= det_enable;
      lms_read_q    <= lms_read;
      if (lms_read) begin
        lms_bank_q <= lms_bank;
      end
      lms_claimed_q <= lms_claimed_q + {{(LMS_COUNT_W - 1) {1'b0}}, lms_read} -
          {{(LMS_COUNT_W - 1) {1'b0}}, lms_pop};
    end
  end

  // training words, in request order
  mt_sbuf_queue #(
      .WIDTH  (SMP_WORD_W),
      .DEPTH  (LMS_DEPTH),
      .PORTS  (1),
      .AHEAD_W(1)
  ) u_lms_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (lms_read_q),
      .first_stop  (lms_queue_stop),
      .first_data  (lms_word),
      .first_ahead (1'b0),
      .second_valid(1'b0),
      .second_stop (lms_second_stop),
      .second_data ({SMP_WORD_W{1'b0}}),
      .second_ahead(1'b0),
      .count       (lms_count),
      .head_index  (lms_head_index),
      .head        (sbf_lsmp_rsp_data),
      .head_ahead  (lms_head_ahead),
      .entries     (lms_entries),
      .first_load  (lms_first_load),
      .second_load (lms_second_load),
      .ahead_step  (1'b0),
      .pop         (lms_pop)
  );

  assign sbf_lsmp_rsp_valid = lms_count != {LMS_COUNT_W{1'b0}};

  // The requester has room for every response it asks for, so the buffer
  // never stops and a read is accepted every cycle.
  mt_eb #(
      .WIDTH(SMP_BANKS_W)
  ) u_rsp_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_q),
      .in_stop  (rsp_in_stop),
      .in_data  (read_data),
      .out_valid(sbf_srd_rsp_valid),
      .out_stop (sbf_srd_rsp_stop),
      .out_data (sbf_srd_rsp_data)
  );

endmodule

`default_nettype wire
