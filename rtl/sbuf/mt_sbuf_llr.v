`default_nettype none

module mt_sbuf_llr (
    clk,
    rst_n,
    det_lrd_req_valid,
    det_lrd_req_stop,
    det_lrd_req_data,
    sbf_dlrd_rsp_valid,
    sbf_dlrd_rsp_stop,
    sbf_dlrd_rsp_data,
    det_lwr_valid,
    det_lwr_stop,
    det_lwr_data,
    dec_lrd_req_valid,
    dec_lrd_req_stop,
    dec_lrd_req_data,
    sbf_clrd_rsp_valid,
    sbf_clrd_rsp_stop,
    sbf_clrd_rsp_data,
    dec_lwr_valid,
    dec_lwr_stop,
    dec_lwr_data
);

  parameter NUM_SLOTS = 6;

  `include "mt_params.vh"

  localparam DEPTH = NUM_SLOTS * BLOCKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W-1:0] SLOT_STRIDE = BLOCKS;

  input wire clk;
  input wire rst_n;
  input wire det_lrd_req_valid;
  output wire det_lrd_req_stop;
  input wire [BA_REQ_W-1:0] det_lrd_req_data;
  output wire sbf_dlrd_rsp_valid;
  input wire sbf_dlrd_rsp_stop;
  output wire [LLR_BANKS_W-1:0] sbf_dlrd_rsp_data;
  input wire det_lwr_valid;
  output wire det_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] det_lwr_data;
  input wire dec_lrd_req_valid;
  output wire dec_lrd_req_stop;
  input wire [BA_REQ_W-1:0] dec_lrd_req_data;
  output wire sbf_clrd_rsp_valid;
  input wire sbf_clrd_rsp_stop;
  output wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  input wire dec_lwr_valid;
  output wire dec_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] dec_lwr_data;

  reg                    det_write_turn_q;
  reg                    dec_write_turn_q;
  reg                    det_read_q;
  reg                    dec_read_q;
  reg  [  NUM_BANKS-1:0] read_enable_q;

  wire                   det_busy;
  wire                   det_read;
  wire                   det_write;
  wire                   dec_read;
  wire                   dec_write;
  wire                   write;
  wire [   BA_REQ_W-1:0] request;
  wire [LLR_BANKS_W-1:0] write_data;
  wire [  NUM_BANKS-1:0] enable;
  wire [     ADDR_W-1:0] base;
  wire [LLR_BANKS_W-1:0] read_data;
  // verilator lint_off UNUSEDSIGNAL
  wire                   det_rsp_in_stop;
  wire                   dec_rsp_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  // detector first, reads and writes of one requester take turns
  assign det_busy = det_lrd_req_valid || det_lwr_valid;
  assign det_write = det_lwr_valid && (!det_lrd_req_valid || det_write_turn_q);
  assign det_read = det_lrd_req_valid && !det_write;
  assign dec_write = !det_busy && dec_lwr_valid && (!dec_lrd_req_valid || dec_write_turn_q);
  assign dec_read = !det_busy && dec_lrd_req_valid && !(dec_lwr_valid && dec_write_turn_q);

  assign det_lrd_req_stop = !det_read;
  assign det_lwr_stop = !det_write;
  assign dec_lrd_req_stop = !dec_read;
  assign dec_lwr_stop = !dec_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_write_turn_q <= 1'b0;
      dec_write_turn_q <= 1'b0;
    end else begin
      if (det_read || det_write) begin
        det_write_turn_q <= det_read;
      end
      if (dec_read || dec_write) begin
        dec_write_turn_q <= dec_read;
      end
    end
  end

  // the one access of this cycle
  assign write = det_write || dec_write;
  assign request = det_read ? det_lrd_req_data :
      det_write ? det_lwr_data[BA_REQ_W-1:0] :
      dec_read ? dec_lrd_req_data : dec_lwr_data[BA_REQ_W-1:0];
  assign write_data = det_write ? det_lwr_data[BA_REQ_W+:LLR_BANKS_W] :
      dec_lwr_data[BA_REQ_W+:LLR_BANKS_W];
  assign enable = (det_read || det_write || dec_read || dec_write) ?
      request[BA_EN_LSB+:NUM_BANKS] : {NUM_BANKS{1'b0}};
  assign base = {{(ADDR_W - SLOT_W) {1'b0}}, request[BA_SLOT_LSB+:SLOT_W]} * SLOT_STRIDE;

  // banks
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire [ADDR_W-1:0] addr = base + {{(ADDR_W - BLOCK_W) {1'b0}},
          request[BA_BLOCKS_LSB+bank*BLOCK_W+:BLOCK_W]};
      wire [LLR_WORD_W-1:0] rdata;

      mt_ram_sp #(
          .WIDTH(LLR_WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (enable[bank]),
          .we   (write),
          .addr (addr),
          .wdata(write_data[bank*LLR_WORD_W+:LLR_WORD_W]),
          .rdata(rdata)
      );

      // banks not read return zero
      assign read_data[bank*LLR_WORD_W+:LLR_WORD_W] = read_enable_q[bank] ? rdata :
          {LLR_WORD_W{1'b0}};
    end
  endgenerate

  // responses one cycle after the read, to the requester that asked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_read_q    <= 1'b0;
      dec_read_q    <= 1'b0;
      read_enable_q <= {NUM_BANKS{1'b0}};
    end else begin
      det_read_q    <= det_read;
      dec_read_q    <= dec_read;
      read_enable_q <= write ? {NUM_BANKS{1'b0}} : enable;
    end
  end

  mt_eb #(
      .WIDTH(LLR_BANKS_W)
  ) u_det_rsp_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (det_read_q),
      .in_stop  (det_rsp_in_stop),
      .in_data  (read_data),
      .out_valid(sbf_dlrd_rsp_valid),
      .out_stop (sbf_dlrd_rsp_stop),
      .out_data (sbf_dlrd_rsp_data)
  );

  mt_eb #(
      .WIDTH(LLR_BANKS_W)
  ) u_dec_rsp_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_read_q),
      .in_stop  (dec_rsp_in_stop),
      .in_data  (read_data),
      .out_valid(sbf_clrd_rsp_valid),
      .out_stop (sbf_clrd_rsp_stop),
      .out_data (sbf_clrd_rsp_data)
  );

endmodule

`default_nettype wire
