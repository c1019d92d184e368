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
    word_valid,
    word_data,
    word_take
);

  parameter NUM_SLOTS = 6;

  `include "mt_params.vh"

  localparam DEPTH = NUM_SLOTS * BLOCKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W-1:0] SLOT_STRIDE = BLOCKS;

  input wire clk;
  input wire rst_n;
  input wire det_srd_req_valid;
  output wire det_srd_req_stop;
  input wire [BA_REQ_W-1:0] det_srd_req_data;
  output wire sbf_srd_rsp_valid;
  input wire sbf_srd_rsp_stop;
  output wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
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

  // banks
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire write = word_take && (word_bank == bank);
      wire [ADDR_W-1:0] det_addr = det_base + {{(ADDR_W - BLOCK_W) {1'b0}},
          det_srd_req_data[BA_BLOCKS_LSB+bank*BLOCK_W+:BLOCK_W]};
      wire [SMP_WORD_W-1:0] rdata;

      mt_ram_sp #(
          .WIDTH(SMP_WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (det_enable[bank] || write),
          .we   (!det_enable[bank]),
          .addr (det_enable[bank] ? det_addr : word_addr),
          .wdata(word_data[SW_DATA_LSB+:SMP_WORD_W]),
          .rdata(rdata)
      );

      // banks not read return zero
      assign read_data[bank*SMP_WORD_W+:SMP_WORD_W] = read_enable_q[bank] ? rdata :
          {SMP_WORD_W{1'b0}};
    end
  endgenerate

  // response one cycle after the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= 1'b0;
      read_enable_q <= {NUM_BANKS{1'b0}};
    end else begin
      read_q        <= det_srd_req_valid;
      read_enable_q <= det_enable;
    end
  end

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
