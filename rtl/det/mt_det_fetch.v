`default_nettype none

module mt_det_fetch (
    clk,
    rst_n,
    start,
    active,
    slot,
    zero_apriori,
    periods_started,
    sample_req_valid,
    sample_req_stop,
    sample_req_data,
    llr_req_valid,
    llr_req_stop,
    llr_req_data,
    sample_rsp_valid,
    sample_rsp_data,
    llr_rsp_valid,
    llr_rsp_data,
    fill_sample_valid,
    fill_sample_history,
    fill_sample_slot,
    fill_sample_half,
    fill_sample_words,
    fill_llr_valid,
    fill_llr_slot,
    fill_llr_half,
    fill_llr_words,
    fetched,
    idle
);

  `include "mt_params.vh"

  localparam SLOT_INDEX_W = 2;
  localparam ACCESS_W = 8;
  localparam PERIOD_W = 6;
  localparam QUARTER_W = 7;
  localparam INFO_W = 1 + SLOT_INDEX_W + 1 + QUARTER_W;
  localparam ENGINE_W = 4;
  localparam EIGHTH_W = QUARTER_W - BANK_W;
  localparam SIGNED_BLOCK_W = BLOCK_W + 2;
  localparam START_ACCESSES = 12;
  localparam SUBWINDOWS = 36;
  localparam [ACCESS_W-1:0] ALL_ACCESSES = START_ACCESSES + 4 * SUBWINDOWS;
  localparam [SIGNED_BLOCK_W-1:0] WINDOW_BLOCKS = 9;
  localparam [SMP_READER_W-1:0] BLANK_READER = {GROUP_LANES{1'b1, {SAMPLE_W{1'b0}}}};
  localparam [SMP_WORD_W-1:0] BLANK_SAMPLES = {READERS{BLANK_READER}};

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire active;
  input wire [SLOT_W-1:0] slot;
  input wire zero_apriori;
  input wire [PERIOD_W-1:0] periods_started;
  output wire sample_req_valid;
  input wire sample_req_stop;
  output wire [BA_REQ_W-1:0] sample_req_data;
  output wire llr_req_valid;
  input wire llr_req_stop;
  output wire [BA_REQ_W-1:0] llr_req_data;
  input wire sample_rsp_valid;
  input wire [SMP_BANKS_W-1:0] sample_rsp_data;
  input wire llr_rsp_valid;
  input wire [LLR_BANKS_W-1:0] llr_rsp_data;
  output wire [NUM_ENGINES-1:0] fill_sample_valid;
  output wire fill_sample_history;
  output wire [SLOT_INDEX_W-1:0] fill_sample_slot;
  output wire fill_sample_half;
  output wire [NUM_ENGINES*SMP_WORD_W-1:0] fill_sample_words;
  output wire [NUM_ENGINES-1:0] fill_llr_valid;
  output wire [SLOT_INDEX_W-1:0] fill_llr_slot;
  output wire fill_llr_half;
  output wire [NUM_ENGINES*LLR_WORD_W-1:0] fill_llr_words;
  output wire [ACCESS_W-1:0] fetched;
  output wire idle;

  reg [ACCESS_W-1:0] issued_q;
  reg [INFO_W-1:0] issue_info_q;
  reg [ACCESS_W-1:0] sample_done_q;
  reg [ACCESS_W-1:0] llr_done_q;

  wire [INFO_W-1:0] issue_info;
  wire [INFO_W-1:0] sample_info;
  wire [INFO_W-1:0] llr_info;
  wire [ACCESS_W-1:0] issue_subwindow;
  wire permitted;
  wire issue;
  wire [NUM_BANKS-1:0] enables;
  wire [BANK_BLOCKS_W-1:0] blocks;
  wire [NUM_ENGINES-1:0] sample_engine_enable;
  wire [NUM_ENGINES-1:0] llr_engine_enable;

  // Accesses 0 to 11 load the two sub-windows of period 0 and the two samples
  // before each, the others load sub-windows 0 to 35 in order. Sub-window j
  // and half h give the quarter index 2 j + h + 8, which stays positive.
  function [INFO_W-1:0] access_info;
    input [ACCESS_W-1:0] index;
    reg [ACCESS_W-1:0] rest;
    begin
      rest = index - START_ACCESSES;
      case (index[3:1])
        3'd0: access_info = {1'b1, 2'd3, index[0], 7'd5};
        3'd1: access_info = {1'b0, 2'd3, index[0], 7'd6};
        3'd2: access_info = {1'b0, 2'd3, index[0], 7'd7};
        3'd3: access_info = {1'b1, 2'd2, index[0], 7'd79};
        3'd4: access_info = {1'b0, 2'd2, index[0], 7'd80};
        default: access_info = {1'b0, 2'd2, index[0], 7'd81};
      endcase
      if (index >= START_ACCESSES) begin
        access_info = {1'b0, rest[3:2], rest[0], rest[QUARTER_W:1] + 7'd8};
      end
    end
  endfunction

  // bank of an engine's word, and its block counted from the slot start
  function [BANK_W-1:0] bank_of;
    input [2*BANK_W-1:0] quarter;
    input [BANK_W-1:0] engine;
    begin
      bank_of = quarter[BANK_W-1:0] + quarter[2*BANK_W-1:BANK_W] - 1'b1 + engine;
    end
  endfunction

  function [SIGNED_BLOCK_W-1:0] block_of;
    input [EIGHTH_W-1:0] eighth;
    input [ENGINE_W-1:0] engine;
    begin
      block_of = WINDOW_BLOCKS * {{(SIGNED_BLOCK_W - ENGINE_W) {1'b0}}, engine} +
          {{(SIGNED_BLOCK_W - EIGHTH_W) {1'b0}}, eighth} - 1'b1;
    end
  endfunction

  function block_valid;
    input [SIGNED_BLOCK_W-1:0] block;
    begin
      block_valid = !block[SIGNED_BLOCK_W-1] && (block < BLOCKS);
    end
  endfunction

  // request issue
  assign issue_info = issue_info_q;
  assign issue_subwindow = (issued_q - START_ACCESSES) >> 2;
  assign permitted = (issued_q < START_ACCESSES + 8) ||
      (issue_subwindow <= {{(ACCESS_W - PERIOD_W) {1'b0}}, periods_started});
  assign issue = active && (issued_q < ALL_ACCESSES) && permitted && !sample_req_stop &&
      (zero_apriori || !llr_req_stop);

  genvar b;
  genvar e;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = b;
      wire [ENGINE_W-1:0] engine;
      wire [SIGNED_BLOCK_W-1:0] block;
      assign engine = {issue_info[QUARTER_W], BANK - bank_of(issue_info[2*BANK_W-1:0], 3'd0)};
      assign block = block_of(issue_info[QUARTER_W-1:BANK_W], engine);
      assign enables[b] = block_valid(block);
      assign blocks[b*BLOCK_W+:BLOCK_W] = block[BLOCK_W-1:0];
    end
  endgenerate

  assign sample_req_valid = issue;
  assign sample_req_data = {blocks, enables, slot};
  assign llr_req_valid = issue && !zero_apriori;
  assign llr_req_data = {blocks, enables, slot};

  // The access of the next request is looked up as the count moves, which
  // keeps the lookup out of the path to the request buffers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_info_q <= access_info({ACCESS_W{1'b0}});
    end else if (start) begin
      issue_info_q <= access_info({ACCESS_W{1'b0}});
    end else if (issue) begin
      issue_info_q <= access_info(issued_q + 1'b1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= {ACCESS_W{1'b0}};
      sample_done_q <= {ACCESS_W{1'b0}};
      llr_done_q <= {ACCESS_W{1'b0}};
    end else if (start) begin
      issued_q <= {ACCESS_W{1'b0}};
      sample_done_q <= {ACCESS_W{1'b0}};
      llr_done_q <= {ACCESS_W{1'b0}};
    end else begin
      if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
      if (sample_rsp_valid) begin
        sample_done_q <= sample_done_q + 1'b1;
      end
      if (llr_rsp_valid) begin
        llr_done_q <= llr_done_q + 1'b1;
      end
    end
  end

  // responses, each bank word to the engine that asked for it
  assign sample_info = access_info(sample_done_q);
  assign llr_info = access_info(llr_done_q);

  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : g_engine
      localparam [ENGINE_W-1:0] ENGINE = e;
      wire [BANK_W-1:0] sample_bank;
      wire [BANK_W-1:0] llr_bank;
      wire sample_present;
      wire llr_present;

      assign sample_bank = bank_of(sample_info[2*BANK_W-1:0], ENGINE[BANK_W-1:0]);
      assign llr_bank = bank_of(llr_info[2*BANK_W-1:0], ENGINE[BANK_W-1:0]);
      assign sample_present = block_valid(block_of(sample_info[QUARTER_W-1:BANK_W], ENGINE));
      assign llr_present = block_valid(block_of(llr_info[QUARTER_W-1:BANK_W], ENGINE));

      assign sample_engine_enable[e] = sample_info[QUARTER_W] == ENGINE[ENGINE_W-1];
      assign llr_engine_enable[e] = llr_info[QUARTER_W] == ENGINE[ENGINE_W-1];

      // a missing neighbour reads as erased samples with no a-priori value
      assign fill_sample_words[e*SMP_WORD_W+:SMP_WORD_W] = sample_present ?
          sample_rsp_data[sample_bank*SMP_WORD_W+:SMP_WORD_W] : BLANK_SAMPLES;
      assign fill_llr_words[e*LLR_WORD_W+:LLR_WORD_W] = (llr_present && !zero_apriori) ?
          llr_rsp_data[llr_bank*LLR_WORD_W+:LLR_WORD_W] : {LLR_WORD_W{1'b0}};
    end
  endgenerate

  // on pass 1 the a-priori words are zero and follow the sample responses
  assign fill_sample_valid = sample_rsp_valid ? sample_engine_enable : {NUM_ENGINES{1'b0}};
  assign fill_sample_history = sample_info[INFO_W-1];
  assign fill_sample_slot = sample_info[INFO_W-2:INFO_W-1-SLOT_INDEX_W];
  assign fill_sample_half = sample_info[0];

  assign fill_llr_valid = zero_apriori ?
      ((sample_rsp_valid && !sample_info[INFO_W-1]) ? sample_engine_enable : {NUM_ENGINES{1'b0}}) :
      ((llr_rsp_valid && !llr_info[INFO_W-1]) ? llr_engine_enable : {NUM_ENGINES{1'b0}});
  assign fill_llr_slot = zero_apriori ? fill_sample_slot : llr_info[INFO_W-2:INFO_W-1-SLOT_INDEX_W];
  assign fill_llr_half = zero_apriori ? sample_info[0] : llr_info[0];

  assign fetched = (zero_apriori || (sample_done_q < llr_done_q)) ? sample_done_q : llr_done_q;
  assign idle = (sample_done_q == issued_q) && (zero_apriori || (llr_done_q == issued_q));

endmodule

`default_nettype wire
