`default_nettype none

module mt_synd (
    clk,
    rst_n,
    seq_synd_valid,
    seq_synd_stop,
    seq_synd_data,
    shf_hard_valid,
    shf_hard_stop,
    shf_hard_data,
    seq_wtag_valid,
    seq_wtag_stop,
    seq_wtag_data,
    cnu_flip_valid,
    cnu_flip_stop,
    cnu_flip_data,
    syn_verdict_valid,
    syn_verdict_stop,
    syn_verdict_data,
    syn_sweep_valid,
    syn_sweep_stop,
    syn_sweep_data,
    seq_crc_valid,
    seq_crc_stop,
    seq_crc_data,
    syn_crc_valid,
    syn_crc_stop,
    syn_crc_data
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam CRC_W = 32;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB88320;
  localparam [CRC_W-1:0] CRC_ONES = 32'hFFFFFFFF;
  localparam CRC_TAIL_BITS = LANES - CRC_W;
  localparam GROUPS = 16;
  localparam GROUP_BITS = LANES / GROUPS;
  localparam GROUP_COUNT_W = 5;
  localparam LAYER_COUNT_W = LANE_W + 1;

  // syndrome control: a start, or the tags of a layer or sweep read
  localparam SYND_START_LSB = 0;
  localparam SYND_FIRST_LSB = 1;
  localparam SYND_LAST_LSB = 2;
  localparam SYND_SWEEP_LSB = 3;
  localparam SYND_SET_LSB = 4;
  localparam SYND_END_LSB = 5;
  localparam SYND_W = 6;

  // write tags: parity set, last write of an iteration
  localparam WTAG_SET_LSB = 0;
  localparam WTAG_END_LSB = 1;
  localparam WTAG_W = 2;

  // Dataword crc input: hard decisions, last information block. Both codes keep
  // their crc in the last 32 bits of their last information block, so the flag
  // alone places the crc of either code.
  localparam CRC_HARD_LSB = 0;
  localparam CRC_LAST_LSB = LANES;
  localparam CRC_IN_W = LANES + 1;

  input wire clk;
  input wire rst_n;
  input wire seq_synd_valid;
  output wire seq_synd_stop;
  input wire [SYND_W-1:0] seq_synd_data;
  input wire shf_hard_valid;
  output wire shf_hard_stop;
  input wire [LANES-1:0] shf_hard_data;
  input wire seq_wtag_valid;
  output wire seq_wtag_stop;
  input wire [WTAG_W-1:0] seq_wtag_data;
  input wire cnu_flip_valid;
  output wire cnu_flip_stop;
  input wire [LANES-1:0] cnu_flip_data;
  output wire syn_verdict_valid;
  input wire syn_verdict_stop;
  output wire syn_verdict_data;
  output wire syn_sweep_valid;
  input wire syn_sweep_stop;
  output wire [UNSAT_W-1:0] syn_sweep_data;
  input wire seq_crc_valid;
  output wire seq_crc_stop;
  input wire [CRC_IN_W-1:0] seq_crc_data;
  output wire syn_crc_valid;
  input wire syn_crc_stop;
  output wire syn_crc_data;

  // reflected crc-32 over the first count bits of data, lane 0 first
  function [CRC_W-1:0] crc_feed;
    input [CRC_W-1:0] crc_in;
    input [LANES-1:0] data;
    input integer count;
    integer bit_index;
    reg [CRC_W-1:0] value;
    begin
      value = crc_in;
      for (bit_index = 0; bit_index < count; bit_index = bit_index + 1) begin
        if (value[0] ^ data[bit_index]) begin
          value = (value >> 1) ^ CRC_POLY;
        end else begin
          value = value >> 1;
        end
      end
      crc_feed = value;
    end
  endfunction

  // The crc is linear, so each step is a pair of xor matrices. They are built once
  // here, because a bit-serial loop would synthesize to a chain 256 levels deep.
  function [CRC_W*CRC_W-1:0] state_masks;
    input integer count;
    integer column;
    integer row;
    reg [CRC_W-1:0] image;
    begin
      state_masks = {(CRC_W * CRC_W) {1'b0}};
      for (column = 0; column < CRC_W; column = column + 1) begin
        image = crc_feed({{(CRC_W - 1) {1'b0}}, 1'b1} << column, {LANES{1'b0}}, count);
        for (row = 0; row < CRC_W; row = row + 1) begin
          state_masks[row*CRC_W+column] = image[row];
        end
      end
    end
  endfunction

  function [CRC_W*LANES-1:0] data_masks;
    input integer count;
    integer column;
    integer row;
    reg [CRC_W-1:0] image;
    begin
      data_masks = {(CRC_W * LANES) {1'b0}};
      for (column = 0; column < count; column = column + 1) begin
        image = crc_feed({CRC_W{1'b0}}, {{(LANES - 1) {1'b0}}, 1'b1} << column, count);
        for (row = 0; row < CRC_W; row = row + 1) begin
          data_masks[row*LANES+column] = image[row];
        end
      end
    end
  endfunction

  localparam [CRC_W*CRC_W-1:0] STATE_FULL = state_masks(LANES);
  localparam [CRC_W*CRC_W-1:0] STATE_TAIL = state_masks(CRC_TAIL_BITS);
  localparam [CRC_W*LANES-1:0] DATA_FULL = data_masks(LANES);
  localparam [CRC_W*LANES-1:0] DATA_TAIL = data_masks(CRC_TAIL_BITS);

  function [GROUP_COUNT_W-1:0] group_count;
    input [GROUP_BITS-1:0] bits;
    integer bit_index;
    begin
      group_count = {GROUP_COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP_BITS; bit_index = bit_index + 1) begin
        group_count = group_count + {{(GROUP_COUNT_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  reg [LANES-1:0] check_parity;
  reg [LANES-1:0] accum_q;
  reg [LANES-1:0] parity_q;
  reg parity_valid_q;
  reg parity_sweep_q;
  reg parity_set_q;
  reg parity_end_q;
  reg [GROUPS*GROUP_COUNT_W-1:0] group_count_q;
  reg count_valid_q;
  reg count_end_q;
  reg [LAYER_COUNT_W-1:0] layer_count;
  reg [GROUP_COUNT_W-1:0] group_sum;
  reg [UNSAT_W-1:0] sweep_count_q;
  reg [1:0] unsat_any_q;
  reg [1:0] changed_any_q;
  reg verdict_due_q;
  reg verdict_set_q;

  reg crc_a_valid_q;
  reg crc_a_last_q;
  reg [CRC_W-1:0] crc_a_feed_q;
  reg [CRC_W-1:0] crc_stored_q;
  reg [CRC_W-1:0] crc_q;
  reg [CRC_W-1:0] crc_next;
  reg [CRC_W-1:0] crc_a_feed;

  wire start;
  wire s4_valid;
  wire s4_first;
  wire s4_last;
  wire w2_valid;
  wire w2_parity_set;
  wire [UNSAT_W-1:0] sweep_next;
  wire crc_valid;
  wire crc_block_last;
  wire [LANES-1:0] crc_hd;

  // The consumer never stops these channels, so the buffers never fill and
  // their input stops are not read.
  // verilator lint_off UNUSEDSIGNAL
  wire verdict_in_stop;
  wire sweep_in_stop;
  wire crc_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  integer group;
  integer row;

  // every consumer of the decoder's internal channels takes a word each cycle
  assign seq_synd_stop = 1'b0;
  assign shf_hard_stop = 1'b0;
  assign seq_wtag_stop = 1'b0;
  assign cnu_flip_stop = 1'b0;
  assign seq_crc_stop = 1'b0;

  // a read joins its tags and its hard decisions
  assign start = seq_synd_valid && seq_synd_data[SYND_START_LSB];
  assign s4_valid = seq_synd_valid && !seq_synd_data[SYND_START_LSB] && shf_hard_valid;
  assign s4_first = seq_synd_data[SYND_FIRST_LSB];
  assign s4_last = seq_synd_data[SYND_LAST_LSB];

  // hard decisions as read
  always @(*) begin
    if (s4_first) begin
      check_parity = shf_hard_data;
    end else begin
      check_parity = accum_q ^ shf_hard_data;
    end
  end

  always @(posedge clk) begin
    if (s4_valid) begin
      accum_q <= check_parity;
    end
    if (s4_valid && s4_last) begin
      parity_q <= check_parity;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_valid_q <= 1'b0;
      parity_sweep_q <= 1'b0;
      parity_set_q   <= 1'b0;
      parity_end_q   <= 1'b0;
    end else begin
      parity_valid_q <= s4_valid && s4_last;
      parity_sweep_q <= seq_synd_data[SYND_SWEEP_LSB];
      parity_set_q   <= seq_synd_data[SYND_SET_LSB];
      parity_end_q   <= seq_synd_data[SYND_END_LSB];
    end
  end

  // per-iteration flags
  assign w2_valid = seq_wtag_valid && cnu_flip_valid;
  assign w2_parity_set = seq_wtag_data[WTAG_SET_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_any_q   <= 2'b00;
      changed_any_q <= 2'b00;
    end else if (start) begin
      unsat_any_q   <= 2'b00;
      changed_any_q <= 2'b00;
    end else begin
      if (verdict_due_q) begin
        unsat_any_q[verdict_set_q]   <= 1'b0;
        changed_any_q[verdict_set_q] <= 1'b0;
      end
      if (parity_valid_q && !parity_sweep_q && |parity_q) begin
        unsat_any_q[parity_set_q] <= 1'b1;
      end
      if (w2_valid && |cnu_flip_data) begin
        changed_any_q[w2_parity_set] <= 1'b1;
      end
    end
  end

  // convergence verdict one cycle after an iteration's last write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_due_q <= 1'b0;
      verdict_set_q <= 1'b0;
    end else begin
      verdict_due_q <= w2_valid && seq_wtag_data[WTAG_END_LSB];
      verdict_set_q <= w2_parity_set;
    end
  end

  mt_eb #(
      .WIDTH(1)
  ) u_verdict_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(verdict_due_q),
      .in_stop(verdict_in_stop),
      .in_data(!unsat_any_q[verdict_set_q] && !changed_any_q[verdict_set_q]),
      .out_valid(syn_verdict_valid),
      .out_stop(syn_verdict_stop),
      .out_data(syn_verdict_data)
  );

  // sweep count, two stages
  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_count_q[group*GROUP_COUNT_W+:GROUP_COUNT_W] <=
          group_count(parity_q[group*GROUP_BITS+:GROUP_BITS]);
    end
  end

  always @(*) begin
    layer_count = {LAYER_COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_sum   = group_count_q[group*GROUP_COUNT_W+:GROUP_COUNT_W];
      layer_count = layer_count + {{(LAYER_COUNT_W - GROUP_COUNT_W) {1'b0}}, group_sum};
    end
  end

  assign sweep_next = sweep_count_q + {{(UNSAT_W - LAYER_COUNT_W) {1'b0}}, layer_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      count_end_q   <= 1'b0;
      sweep_count_q <= {UNSAT_W{1'b0}};
    end else begin
      count_valid_q <= parity_valid_q && parity_sweep_q;
      count_end_q   <= parity_end_q;
      if (start) begin
        sweep_count_q <= {UNSAT_W{1'b0}};
      end else if (count_valid_q) begin
        sweep_count_q <= sweep_next;
      end
    end
  end

  // the count is sent with the last layer of the sweep
  mt_eb #(
      .WIDTH(UNSAT_W)
  ) u_sweep_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(count_valid_q && count_end_q),
      .in_stop(sweep_in_stop),
      .in_data(sweep_next),
      .out_valid(syn_sweep_valid),
      .out_stop(syn_sweep_stop),
      .out_data(syn_sweep_data)
  );

  // crc of the dataword, feed-forward term then state update
  assign crc_valid = seq_crc_valid;
  assign crc_block_last = seq_crc_data[CRC_LAST_LSB];
  assign crc_hd = seq_crc_data[CRC_HARD_LSB+:LANES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_a_valid_q <= 1'b0;
      crc_a_last_q  <= 1'b0;
    end else begin
      crc_a_valid_q <= crc_valid;
      crc_a_last_q  <= crc_valid && crc_block_last;
    end
  end

  always @(*) begin
    for (row = 0; row < CRC_W; row = row + 1) begin
      if (crc_block_last) begin
        crc_a_feed[row] = ^(crc_hd & DATA_TAIL[row*LANES+:LANES]);
      end else begin
        crc_a_feed[row] = ^(crc_hd & DATA_FULL[row*LANES+:LANES]);
      end
      if (crc_a_last_q) begin
        crc_next[row] = ^(crc_q & STATE_TAIL[row*CRC_W+:CRC_W]) ^ crc_a_feed_q[row];
      end else begin
        crc_next[row] = ^(crc_q & STATE_FULL[row*CRC_W+:CRC_W]) ^ crc_a_feed_q[row];
      end
    end
  end

  always @(posedge clk) begin
    if (crc_valid) begin
      crc_a_feed_q <= crc_a_feed;
      if (crc_block_last) begin
        crc_stored_q <= crc_hd[LANES-1-:CRC_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_ONES;
    end else if (start) begin
      crc_q <= CRC_ONES;
    end else if (crc_a_valid_q) begin
      crc_q <= crc_next;
    end
  end

  // the result is sent once the last information block is in
  mt_eb #(
      .WIDTH(1)
  ) u_crc_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_a_valid_q && crc_a_last_q),
      .in_stop(crc_in_stop),
      .in_data((crc_next ^ CRC_ONES) == crc_stored_q),
      .out_valid(syn_crc_valid),
      .out_stop(syn_crc_stop),
      .out_data(syn_crc_data)
  );

endmodule

`default_nettype wire
