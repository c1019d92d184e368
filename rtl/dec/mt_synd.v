`default_nettype none

module mt_synd (
    clk,
    rst_n,
    start,
    s3_valid,
    s3_first,
    s3_last,
    s3_sweep,
    s3_parity_set,
    s3_post,
    w2_valid,
    w2_parity_set,
    w2_flip,
    clear_valid,
    clear_parity_set,
    unsat_any,
    changed_any,
    sweep_count,
    sweep_busy,
    crc_valid,
    crc_block,
    crc_hd,
    crc_done,
    crc_ok
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam POSTS_W = LANES * POST_W;
  localparam CRC_W = 32;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB88320;
  localparam [CRC_W-1:0] CRC_ONES = 32'hFFFFFFFF;
  localparam CRC_TAIL_BITS = LANES - CRC_W;
  localparam [BLOCK_W-1:0] LAST_INFO_BLOCK = INFO_BLOCKS - 1;
  localparam GROUPS = 16;
  localparam GROUP_BITS = LANES / GROUPS;
  localparam GROUP_COUNT_W = 5;
  localparam LAYER_COUNT_W = LANE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire s3_valid;
  input wire s3_first;
  input wire s3_last;
  input wire s3_sweep;
  input wire s3_parity_set;
  input wire [POSTS_W-1:0] s3_post;
  input wire w2_valid;
  input wire w2_parity_set;
  input wire [LANES-1:0] w2_flip;
  input wire clear_valid;
  input wire clear_parity_set;
  output wire [1:0] unsat_any;
  output wire [1:0] changed_any;
  output wire [UNSAT_W-1:0] sweep_count;
  output wire sweep_busy;
  input wire crc_valid;
  input wire [BLOCK_W-1:0] crc_block;
  input wire [LANES-1:0] crc_hd;
  output wire crc_done;
  output wire crc_ok;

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

  reg [LANES-1:0] hard;
  reg [LANES-1:0] check_parity;
  reg [LANES-1:0] accum_q;
  reg [LANES-1:0] parity_q;
  reg parity_valid_q;
  reg parity_sweep_q;
  reg parity_set_q;
  reg [GROUPS*GROUP_COUNT_W-1:0] group_count_q;
  reg count_valid_q;
  reg [LAYER_COUNT_W-1:0] layer_count;
  reg [GROUP_COUNT_W-1:0] group_sum;
  reg [UNSAT_W-1:0] sweep_count_q;
  reg [1:0] unsat_any_q;
  reg [1:0] changed_any_q;

  reg crc_a_valid_q;
  reg crc_a_last_q;
  reg [CRC_W-1:0] crc_a_feed_q;
  reg [CRC_W-1:0] crc_stored_q;
  reg [CRC_W-1:0] crc_q;
  reg [CRC_W-1:0] crc_next;
  reg [CRC_W-1:0] crc_a_feed;
  reg crc_done_q;
  reg crc_ok_q;

  integer lane;
  integer group;
  integer row;

  // hard decisions as read
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      hard[lane] = s3_post[lane*POST_W+POST_W-1];
    end
    if (s3_first) begin
      check_parity = hard;
    end else begin
      check_parity = accum_q ^ hard;
    end
  end

  always @(posedge clk) begin
    if (s3_valid) begin
      accum_q <= check_parity;
    end
    if (s3_valid && s3_last) begin
      parity_q <= check_parity;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_valid_q <= 1'b0;
      parity_sweep_q <= 1'b0;
      parity_set_q   <= 1'b0;
    end else begin
      parity_valid_q <= s3_valid && s3_last;
      parity_sweep_q <= s3_sweep;
      parity_set_q   <= s3_parity_set;
    end
  end

  // per-iteration flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsat_any_q   <= 2'b00;
      changed_any_q <= 2'b00;
    end else if (start) begin
      unsat_any_q   <= 2'b00;
      changed_any_q <= 2'b00;
    end else begin
      if (clear_valid) begin
        unsat_any_q[clear_parity_set]   <= 1'b0;
        changed_any_q[clear_parity_set] <= 1'b0;
      end
      if (parity_valid_q && !parity_sweep_q && |parity_q) begin
        unsat_any_q[parity_set_q] <= 1'b1;
      end
      if (w2_valid && |w2_flip) begin
        changed_any_q[w2_parity_set] <= 1'b1;
      end
    end
  end

  assign unsat_any   = unsat_any_q;
  assign changed_any = changed_any_q;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      sweep_count_q <= {UNSAT_W{1'b0}};
    end else begin
      count_valid_q <= parity_valid_q && parity_sweep_q;
      if (start) begin
        sweep_count_q <= {UNSAT_W{1'b0}};
      end else if (count_valid_q) begin
        sweep_count_q <= sweep_count_q + {{(UNSAT_W - LAYER_COUNT_W) {1'b0}}, layer_count};
      end
    end
  end

  assign sweep_count = sweep_count_q;
  assign sweep_busy  = parity_valid_q || count_valid_q;

  // crc of the dataword, feed-forward term then state update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_a_valid_q <= 1'b0;
      crc_a_last_q  <= 1'b0;
    end else begin
      crc_a_valid_q <= crc_valid;
      crc_a_last_q  <= crc_valid && (crc_block == LAST_INFO_BLOCK);
    end
  end

  always @(*) begin
    for (row = 0; row < CRC_W; row = row + 1) begin
      if (crc_block == LAST_INFO_BLOCK) begin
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
      if (crc_block == LAST_INFO_BLOCK) begin
        crc_stored_q <= crc_hd[LANES-1-:CRC_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q      <= CRC_ONES;
      crc_done_q <= 1'b0;
      crc_ok_q   <= 1'b0;
    end else if (start) begin
      crc_q      <= CRC_ONES;
      crc_done_q <= 1'b0;
      crc_ok_q   <= 1'b0;
    end else if (crc_a_valid_q) begin
      crc_q <= crc_next;
      if (crc_a_last_q) begin
        crc_done_q <= 1'b1;
        crc_ok_q   <= (crc_next ^ CRC_ONES) == crc_stored_q;
      end
    end
  end

  assign crc_done = crc_done_q;
  assign crc_ok   = crc_ok_q;

endmodule

`default_nettype wire
