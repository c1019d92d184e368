`default_nettype none

module mt_det_write (
    clk,
    rst_n,
    start,
    abort,
    slot,
    load,
    llr_words,
    req_valid,
    req_stop,
    req_data,
    busy,
    written
);

  `include "mt_params.vh"

  localparam SUB_BITS = 64;
  localparam SLOT_LLR_W = SUB_BITS * LLR_W;
  localparam ENGINE_W = 4;
  localparam PART_W = 2;
  localparam SUBWINDOW_W = 6;
  localparam QUARTER_W = 7;
  localparam [BLOCK_W-1:0] WINDOW_BLOCKS = 9;
  localparam EIGHTH_W = QUARTER_W - BANK_W;
  localparam [PART_W-1:0] LAST_PART = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire abort;
  input wire [SLOT_W-1:0] slot;
  input wire load;
  input wire [NUM_ENGINES*SLOT_LLR_W-1:0] llr_words;
  output wire req_valid;
  input wire req_stop;
  output wire [BA_LLR_WR_W-1:0] req_data;
  output wire busy;
  output wire [SUBWINDOW_W-1:0] written;

  reg [NUM_ENGINES*SLOT_LLR_W-1:0] holding_q;
  reg holding_valid_q;
  reg [PART_W-1:0] part_q;
  reg [SUBWINDOW_W-1:0] written_q;

  wire [QUARTER_W-1:0] quarter;
  wire [BANK_W-1:0] base;
  wire issue;
  wire [BANK_BLOCKS_W-1:0] blocks;
  wire [LLR_BANKS_W-1:0] data;

  // part p writes half p[1] of the sub-window for engines 8 p[0] to 8 p[0] + 7
  assign quarter = {written_q, part_q[1]};
  assign base = quarter[BANK_W-1:0] + quarter[2*BANK_W-1:BANK_W];
  assign issue = holding_valid_q && !abort && !req_stop;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = b;
      wire [ENGINE_W-1:0] engine;
      wire [ BLOCK_W-1:0] block;

      assign engine = {part_q[0], BANK - base};
      assign block = WINDOW_BLOCKS * {{(BLOCK_W - ENGINE_W) {1'b0}}, engine} +
          {{(BLOCK_W - EIGHTH_W) {1'b0}}, quarter[QUARTER_W-1:BANK_W]};
      assign blocks[b*BLOCK_W+:BLOCK_W] = block;
      assign data[b*LLR_WORD_W+:LLR_WORD_W] =
          holding_q[engine*SLOT_LLR_W+part_q[1]*LLR_WORD_W+:LLR_WORD_W];
    end
  endgenerate

  assign req_valid = issue;
  assign req_data = {data, blocks, {NUM_BANKS{1'b1}}, slot};
  assign busy = holding_valid_q;
  assign written = written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding_valid_q <= 1'b0;
      part_q <= {PART_W{1'b0}};
      written_q <= {SUBWINDOW_W{1'b0}};
    end else if (start || abort) begin
      holding_valid_q <= 1'b0;
      part_q <= {PART_W{1'b0}};
      if (start) begin
        written_q <= {SUBWINDOW_W{1'b0}};
      end
    end else if (load) begin
      holding_valid_q <= 1'b1;
      part_q <= {PART_W{1'b0}};
    end else if (issue) begin
      part_q <= part_q + 1'b1;
      if (part_q == LAST_PART) begin
        holding_valid_q <= 1'b0;
        written_q <= written_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      holding_q <= llr_words;
    end
  end

endmodule

`default_nettype wire
