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
    sbf_hrd_rsp_data
);

  parameter NUM_SLOTS = 6;

  `include "mt_params.vh"

  localparam DEPTH = NUM_SLOTS * INFO_BLOCKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W-1:0] SLOT_STRIDE = INFO_BLOCKS;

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

  reg                  read_q;

  wire                 read;
  wire [ HD_REQ_W-1:0] request;
  wire [   ADDR_W-1:0] addr;
  wire [HD_WORD_W-1:0] rdata;
  // verilator lint_off UNUSEDSIGNAL
  wire                 rsp_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  // decoder writes first, delivery reads the other cycles
  assign dec_hwr_stop = 1'b0;
  assign read = out_hrd_req_valid && !dec_hwr_valid;
  assign out_hrd_req_stop = dec_hwr_valid;

  assign request = dec_hwr_valid ? dec_hwr_data[HD_REQ_W-1:0] : out_hrd_req_data;
  assign addr = {{(ADDR_W - SLOT_W) {1'b0}}, request[HD_SLOT_LSB+:SLOT_W]} * SLOT_STRIDE +
      {{(ADDR_W - BLOCK_W) {1'b0}}, request[HD_BLOCK_LSB+:BLOCK_W]};

  mt_ram_sp #(
      .WIDTH(HD_WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .ce   (dec_hwr_valid || read),
      .we   (dec_hwr_valid),
      .addr (addr),
      .wdata(dec_hwr_data[HD_REQ_W+:HD_WORD_W]),
      .rdata(rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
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

endmodule

`default_nettype wire
