`default_nettype none

module mt_reg_rec (
    clk,
    rst_n,
    rec_take,
    rec_data,
    rec_keep_held,
    write_pop,
    write_clear,
    sector_bound,
    sector_unknown,
    counter_index,
    record_push,
    record_drop,
    record_empty,
    record_head,
    counter_value
);

  `include "mt_params.vh"

  localparam RECORD_INDEX_W = 4;
  localparam RECORD_COUNT_W = 5;
  localparam RECORD_TRAINED_BIT = REC_HELD_LSB + 1;
  localparam RECORD_VERSION_LSB = REC_HELD_LSB + 2;
  localparam RECORD_CODE_LSB = RECORD_VERSION_LSB + LMS_SHADOW_VERSION_W;
  localparam RECORD_FIELDS_W = RECORD_CODE_LSB + CODE_SEL_W;
  localparam NUM_COUNTERS = 12;
  localparam COUNTER_INDEX_W = 4;

  // counters
  localparam CNT_SECTORS = 0;
  localparam CNT_GOOD = 1;
  localparam CNT_FAILED = 2;
  localparam CNT_MISCORRECTED = 3;
  localparam CNT_ABORTED = 4;
  localparam CNT_FORMAT_ERROR = 5;
  localparam CNT_UNKNOWN = 6;
  localparam CNT_RECORD_DROPS = 7;
  localparam CNT_ITERATIONS = 8;
  localparam CNT_PASSES = 9;
  localparam CNT_RECOVERED = 10;
  localparam CNT_RECOVERY_MISMATCH = 11;

  input wire clk;
  input wire rst_n;

  input wire rec_take;
  // the slot field is used by the tag bookkeeping only
  // verilator lint_off UNUSEDSIGNAL
  input wire [REC_W-1:0] rec_data;
  // verilator lint_on UNUSEDSIGNAL
  input wire rec_keep_held;
  input wire write_pop;
  input wire write_clear;
  input wire sector_bound;
  input wire sector_unknown;
  input wire [COUNTER_INDEX_W-1:0] counter_index;

  output wire record_push;
  output wire record_drop;
  output wire record_empty;
  output wire [RECORD_FIELDS_W-1:0] record_head;
  output wire [31:0] counter_value;

  integer i;

  reg [RECORD_FIELDS_W-1:0] record_q[0:RECORD_DEPTH-1];
  reg [RECORD_INDEX_W-1:0] record_head_q;
  reg [RECORD_INDEX_W-1:0] record_tail_q;
  reg [RECORD_COUNT_W-1:0] record_count_q;
  reg [31:0] counter_q[0:NUM_COUNTERS-1];

  wire [STATUS_W-1:0] rec_status = rec_data[REC_STATUS_LSB+:STATUS_W];
  wire [PASS_W-1:0] rec_passes = rec_data[REC_PASSES_LSB+:PASS_W];
  wire [ITER_W-1:0] rec_iters = rec_data[REC_ITERS_LSB+:ITER_W];

  wire record_full = record_count_q == RECORD_DEPTH;
  wire record_pop = write_pop && !record_empty;
  assign record_empty = record_count_q == {RECORD_COUNT_W{1'b0}};
  assign record_push  = rec_take && (!record_full || record_pop);
  assign record_drop  = rec_take && !record_push;

  // the held flag is the one the tag bookkeeping kept, and the slot is left out
  reg [RECORD_FIELDS_W-1:0] rec_fields;
  always @* begin
    rec_fields = {RECORD_FIELDS_W{1'b0}};
    rec_fields[REC_HELD_LSB-1:0] = rec_data[REC_HELD_LSB-1:0];
    rec_fields[REC_HELD_LSB] = rec_keep_held;
    rec_fields[RECORD_TRAINED_BIT] = rec_data[REC_TRAINED_LSB];
    rec_fields[RECORD_VERSION_LSB+:LMS_SHADOW_VERSION_W] =
        rec_data[REC_VERSION_LSB+:LMS_SHADOW_VERSION_W];
    rec_fields[RECORD_CODE_LSB+:CODE_SEL_W] = rec_data[REC_CODE_LSB+:CODE_SEL_W];
  end

  // record fifo
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_head_q  <= {RECORD_INDEX_W{1'b0}};
      record_tail_q  <= {RECORD_INDEX_W{1'b0}};
      record_count_q <= {RECORD_COUNT_W{1'b0}};
    end else begin
      if (record_push) begin
        record_tail_q <= record_tail_q + 1'b1;
      end
      if (record_pop) begin
        record_head_q <= record_head_q + 1'b1;
      end
      record_count_q <= record_count_q + {{(RECORD_COUNT_W - 1) {1'b0}}, record_push} -
          {{(RECORD_COUNT_W - 1) {1'b0}}, record_pop};
    end
  end

  always @(posedge clk) begin
    if (record_push) begin
      record_q[record_tail_q] <= rec_fields;
    end
  end

  assign record_head = record_q[record_head_q];

  // counters
  reg [NUM_COUNTERS-1:0] counter_inc;
  always @* begin
    counter_inc = {NUM_COUNTERS{1'b0}};
    counter_inc[CNT_SECTORS] = sector_bound;
    counter_inc[CNT_GOOD] = rec_take && rec_status == ST_GOOD;
    counter_inc[CNT_FAILED] = rec_take && rec_status == ST_FAILED;
    counter_inc[CNT_MISCORRECTED] = rec_take && rec_status == ST_MISCORRECTED;
    counter_inc[CNT_ABORTED] = rec_take && rec_status == ST_ABORTED;
    counter_inc[CNT_FORMAT_ERROR] = rec_take && rec_status == ST_FORMAT_ERROR;
    counter_inc[CNT_UNKNOWN] = sector_unknown;
    counter_inc[CNT_RECORD_DROPS] = record_drop;
    counter_inc[CNT_RECOVERED] = rec_take && rec_status == ST_RECOVERED;
    counter_inc[CNT_RECOVERY_MISMATCH] = rec_take && rec_status == ST_RECOVERY_MISMATCH;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_COUNTERS; i = i + 1) begin
        counter_q[i] <= 32'd0;
      end
    end else if (write_clear) begin
      for (i = 0; i < NUM_COUNTERS; i = i + 1) begin
        counter_q[i] <= 32'd0;
      end
    end else begin
      for (i = 0; i < NUM_COUNTERS; i = i + 1) begin
        if (counter_inc[i]) begin
          counter_q[i] <= counter_q[i] + 32'd1;
        end
      end
      if (rec_take) begin
        counter_q[CNT_ITERATIONS] <= counter_q[CNT_ITERATIONS] + {{(32 - ITER_W) {1'b0}}, rec_iters};
        counter_q[CNT_PASSES] <= counter_q[CNT_PASSES] + {{(32 - PASS_W) {1'b0}}, rec_passes};
      end
    end
  end

  assign counter_value = counter_index < NUM_COUNTERS ? counter_q[counter_index] : 32'd0;

endmodule

`default_nettype wire
