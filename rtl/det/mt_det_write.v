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

  // bank selects of part 0 of sub-window 0
  function [NUM_BANKS*ENGINE_W-1:0] first_engines;
    input integer banks;
    integer bank;
    begin
      first_engines = {(NUM_BANKS * ENGINE_W) {1'b0}};
      for (bank = 0; bank < banks; bank = bank + 1) begin
        first_engines[bank*ENGINE_W+:ENGINE_W] = bank[ENGINE_W-1:0];
      end
    end
  endfunction

  function [BANK_BLOCKS_W-1:0] first_blocks;
    input integer banks;
    integer bank;
    reg [BLOCK_W-1:0] block;
    begin
      first_blocks = {BANK_BLOCKS_W{1'b0}};
      block = {BLOCK_W{1'b0}};
      for (bank = 0; bank < banks; bank = bank + 1) begin
        first_blocks[bank*BLOCK_W+:BLOCK_W] = block;
        block = block + WINDOW_BLOCKS;
      end
    end
  endfunction

  localparam [NUM_BANKS*ENGINE_W-1:0] RESET_ENGINES = first_engines(NUM_BANKS);
  localparam [BANK_BLOCKS_W-1:0] RESET_BLOCKS = first_blocks(NUM_BANKS);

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
  reg [NUM_BANKS*ENGINE_W-1:0] engine_q;
  reg [BANK_BLOCKS_W-1:0] blocks_q;
  reg half_q;

  wire [PART_W-1:0] part_load;
  wire [PART_W-1:0] part_following;
  wire [PART_W-1:0] part_selected;
  wire [QUARTER_W-1:0] quarter;
  wire [BANK_W-1:0] base;
  wire issue;
  wire [NUM_BANKS*ENGINE_W-1:0] engines;
  wire [BANK_BLOCKS_W-1:0] blocks;
  wire [LLR_BANKS_W-1:0] data;

  assign issue = holding_valid_q && !abort && !req_stop;

  // Part p writes half p[1] of the sub-window for engines 8 p[0] to 8 p[0] + 7.
  // The engine and block of every bank are set up with the part counter, which
  // keeps the bank arithmetic off the wide data select.
  assign part_load = {PART_W{1'b0}};
  assign part_following = part_q + 1'b1;
  assign part_selected = load ? part_load : part_following;
  assign quarter = {written_q, part_selected[1]};
  assign base = quarter[BANK_W-1:0] + quarter[2*BANK_W-1:BANK_W];

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = b;
      wire [ENGINE_W-1:0] engine;

      assign engine = {part_selected[0], BANK - base};
      assign engines[b*ENGINE_W+:ENGINE_W] = engine;
      assign blocks[b*BLOCK_W+:BLOCK_W] = WINDOW_BLOCKS * {{(BLOCK_W - ENGINE_W) {1'b0}}, engine} +
          {{(BLOCK_W - EIGHTH_W) {1'b0}}, quarter[QUARTER_W-1:BANK_W]};
      assign data[b*LLR_WORD_W+:LLR_WORD_W] =
          holding_q[engine_q[b*ENGINE_W+:ENGINE_W]*SLOT_LLR_W+half_q*LLR_WORD_W+:LLR_WORD_W];
    end
  endgenerate

  assign req_valid = issue;
  assign req_data = {data, blocks_q, {NUM_BANKS{1'b1}}, slot};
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

  // A select loaded without a part to write is never used, because every
  // sub-window starts with a load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= RESET_ENGINES;
      blocks_q <= RESET_BLOCKS;
      half_q <= 1'b0;
    end else if (load || issue) begin
      engine_q <= engines;
      blocks_q <= blocks;
      half_q <= part_selected[1];
    end
  end

  always @(posedge clk) begin
    if (load) begin
      holding_q <= llr_words;
    end
  end

endmodule

`default_nettype wire
