`default_nettype none

module mt_enc_acc #(
    parameter DATA_W  = 64,
    parameter INDEX_W = 10
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               beat_valid,
    input  wire [INDEX_W-1:0] beat_index,
    input  wire [ DATA_W-1:0] beat_word,
    input  wire               beat_code,
    output wire               write_valid,
    output wire [INDEX_W-1:0] write_addr,
    output wire [ DATA_W-1:0] write_data,
    output wire               frame_done
);

  `include "mt_code.vh"

  localparam INTEGER_W = 32;
  localparam QUARTERS = 4;
  localparam QUARTER_W = 2;
  localparam FINE_W = 6;
  localparam SLOTS = CODE_INFO_WEIGHT;
  localparam SLOT_W = CODE_ROW_W + CODE_SHIFT_W;
  localparam MAP_W = SLOTS * SLOT_W;
  localparam MAP_ENTRIES = 1 << CODE_COL_W;
  localparam ROWS = CODE_ROWS_MAX;
  localparam [INDEX_W-1:0] LAST_INDEX_A = 10'd527;
  localparam [INDEX_W-1:0] LAST_INDEX_B = 10'd515;
  localparam [INDEX_W-1:0] PARITY_BASE_A = 10'd528;
  localparam [INDEX_W-1:0] PARITY_BASE_B = 10'd516;
  localparam [CODE_ROW_W-1:0] LAST_ROW_A = CODE_ROWS[CODE_ROW_W-1:0] - 1'b1;
  localparam [CODE_ROW_W-1:0] LAST_ROW_B = CODE_B_ROWS[CODE_ROW_W-1:0] - 1'b1;
  localparam [QUARTER_W-1:0] LAST_QUARTER = {QUARTER_W{1'b1}};
  localparam [ROWS-1:0] ROW_ONE = 1;
  localparam [QUARTERS-1:0] QUARTER_ONE = 1;
  localparam PARITY_OFFSET_W = CODE_ROW_W + QUARTER_W;

  // parity sequencer states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_SUM = 2'd1;
  localparam [STATE_W-1:0] ST_WRITE = 2'd2;

  // rows and shifts of every information column of a code, ascending row,
  // padded to a power of two so that the lookup cannot leave the table
  function [MAP_ENTRIES*MAP_W-1:0] column_table;
    input code_b;
    integer rows;
    integer row;
    integer start;
    integer degree;
    integer position;
    integer entry;
    integer column;
    reg [CODE_SHIFT_W-1:0] shift;
    reg [CODE_INFO_COLS*QUARTER_W-1:0] used;
    reg [QUARTER_W-1:0] slot;
    begin
      for (column = 0; column < MAP_ENTRIES; column = column + 1) begin
        column_table[column*MAP_W+:MAP_W] = {MAP_W{1'b0}};
      end
      used = {(CODE_INFO_COLS * QUARTER_W) {1'b0}};
      rows = code_b ? CODE_B_ROWS : CODE_ROWS;
      for (row = 0; row < rows; row = row + 1) begin
        if (code_b) begin
          start  = {{(INTEGER_W - CODE_CIRC_W) {1'b0}}, CODE_B_ENC_ROW_START[row*CODE_CIRC_W+:CODE_CIRC_W]};
          degree = {{(INTEGER_W - CODE_DEG_W) {1'b0}}, CODE_B_ENC_ROW_DEG[row*CODE_DEG_W+:CODE_DEG_W]};
        end else begin
          start  = row * CODE_ENC_ROW_CIRCS;
          degree = CODE_ENC_ROW_CIRCS;
        end
        for (position = 0; position < degree; position = position + 1) begin
          entry = start + position;
          if (code_b) begin
            column = {{(INTEGER_W - CODE_COL_W) {1'b0}}, CODE_B_ENC_COL[entry*CODE_COL_W+:CODE_COL_W]};
            shift  = CODE_B_ENC_SHIFT[entry*CODE_SHIFT_W+:CODE_SHIFT_W];
          end else begin
            column = {{(INTEGER_W - CODE_COL_W) {1'b0}}, CODE_ENC_COL[entry*CODE_COL_W+:CODE_COL_W]};
            shift  = CODE_ENC_SHIFT[entry*CODE_SHIFT_W+:CODE_SHIFT_W];
          end
          slot = used[column*QUARTER_W+:QUARTER_W];
          column_table[column*MAP_W+slot*SLOT_W+:SLOT_W] = {row[CODE_ROW_W-1:0], shift};
          used[column*QUARTER_W+:QUARTER_W] = slot + 1'b1;
        end
      end
    end
  endfunction

  // p_0 moved into the orientation of row 0
  function [CODE_Z-1:0] rotate_sp;
    input [CODE_Z-1:0] block;
    input [CODE_SHIFT_W-1:0] sp;
    integer lane;
    integer shift;
    begin
      shift = {{(INTEGER_W - CODE_SHIFT_W) {1'b0}}, sp};
      for (lane = 0; lane < CODE_Z; lane = lane + 1) begin
        rotate_sp[lane] = block[(lane+shift)%CODE_Z];
      end
    end
  endfunction

  // column map
  localparam [MAP_ENTRIES*MAP_W-1:0] COLUMN_MAP_A = column_table(1'b0);
  localparam [MAP_ENTRIES*MAP_W-1:0] COLUMN_MAP_B = column_table(1'b1);

  // stage 1: word and column entry
  reg                            s1_valid_q;
  reg                            s1_first_q;
  reg                            s1_final_q;
  reg                            s1_code_q;
  reg     [         INDEX_W-1:0] s1_index_q;
  reg     [          DATA_W-1:0] s1_word_q;
  reg     [           MAP_W-1:0] s1_map_q;

  // stage 2: fine rotation done, coarse placement decoded
  reg                            s2_valid_q;
  reg                            s2_first_q;
  reg                            s2_final_q;
  reg                            s2_code_q;
  reg     [          DATA_W-1:0] s2_low_q      [    0:SLOTS-1];
  reg     [          DATA_W-1:0] s2_high_q     [    0:SLOTS-1];
  reg     [            ROWS-1:0] s2_row_q      [    0:SLOTS-1];
  reg     [        QUARTERS-1:0] s2_low_at_q   [    0:SLOTS-1];
  reg     [        QUARTERS-1:0] s2_high_at_q  [    0:SLOTS-1];

  // row accumulators and parity
  reg     [          CODE_Z-1:0] lambda_q      [     0:ROWS-1];
  reg     [          CODE_Z-1:0] p0_q;
  reg     [          CODE_Z-1:0] parity_q;
  reg                            code_q;
  reg     [         STATE_W-1:0] state_q;
  reg     [      CODE_ROW_W-1:0] block_q;
  reg     [       QUARTER_W-1:0] quarter_q;
  reg                            done_q;

  // ram write register
  reg                            write_valid_q;
  reg     [         INDEX_W-1:0] write_addr_q;
  reg     [          DATA_W-1:0] write_data_q;

  reg     [          CODE_Z-1:0] lambda_sum;
  reg     [          CODE_Z-1:0] parity_next;
  reg     [          DATA_W-1:0] contribution;
  reg     [     ROWS*CODE_Z-1:0] lambda_add;

  wire    [      CODE_ROW_W-1:0] last_row;
  wire    [      CODE_ROW_W-1:0] middle_row;
  wire    [         INDEX_W-1:0] parity_base;
  wire    [          CODE_Z-1:0] p0_rotated;

  integer                        slot;
  integer                        row;
  integer                        quarter;

  assign write_valid = write_valid_q;
  assign write_addr  = write_addr_q;
  assign write_data  = write_data_q;
  assign frame_done  = done_q;

  // parity part of the payload's code
  assign last_row    = code_q ? LAST_ROW_B : LAST_ROW_A;
  assign middle_row  = code_q ? CODE_B_MIDDLE_ROW : CODE_MIDDLE_ROW;
  assign parity_base = code_q ? PARITY_BASE_B : PARITY_BASE_A;
  assign p0_rotated  = code_q ? rotate_sp(p0_q, CODE_B_SP) : rotate_sp(p0_q, CODE_SP);

  // stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= beat_valid;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      s1_first_q <= (beat_index == {INDEX_W{1'b0}});
      s1_final_q <= (beat_index == (beat_code ? LAST_INDEX_B : LAST_INDEX_A));
      s1_code_q  <= beat_code;
      s1_index_q <= beat_index;
      s1_word_q  <= beat_word;
      s1_map_q   <= beat_code ? COLUMN_MAP_B[beat_index[INDEX_W-1:QUARTER_W]*MAP_W+:MAP_W] :
                                COLUMN_MAP_A[beat_index[INDEX_W-1:QUARTER_W]*MAP_W+:MAP_W];
    end
  end

  // stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // The slice at lanes 64q of column c lands at lane (64q + i - s) mod 256 of
  // the row. The shift by s mod 64 splits it into a low part for quarter
  // (q - s div 64) mod 4 and a high part for the quarter below.
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
      wire [SLOT_W-1:0] entry = s1_map_q[slot_index*SLOT_W+:SLOT_W];
      wire [2*DATA_W-1:0] spread = {s1_word_q, {DATA_W{1'b0}}} >> entry[FINE_W-1:0];
      wire [QUARTER_W-1:0] low_quarter = s1_index_q[QUARTER_W-1:0] - entry[FINE_W+:QUARTER_W];
      wire [QUARTER_W-1:0] high_quarter = low_quarter - 1'b1;

      always @(posedge clk) begin
        if (s1_valid_q) begin
          s2_low_q[slot_index]     <= spread[DATA_W+:DATA_W];
          s2_high_q[slot_index]    <= spread[0+:DATA_W];
          s2_row_q[slot_index]     <= ROW_ONE << entry[CODE_SHIFT_W+:CODE_ROW_W];
          s2_low_at_q[slot_index]  <= QUARTER_ONE << low_quarter;
          s2_high_at_q[slot_index] <= QUARTER_ONE << high_quarter;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s1_valid_q) begin
      s2_first_q <= s1_first_q;
      s2_final_q <= s1_final_q;
      s2_code_q  <= s1_code_q;
    end
  end

  // parity sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      block_q   <= {CODE_ROW_W{1'b0}};
      quarter_q <= {QUARTER_W{1'b0}};
      done_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (s2_valid_q && s2_final_q) begin
            state_q <= ST_SUM;
          end
        end
        ST_SUM: begin
          state_q   <= ST_WRITE;
          block_q   <= {CODE_ROW_W{1'b0}};
          quarter_q <= {QUARTER_W{1'b0}};
        end
        ST_WRITE: begin
          quarter_q <= quarter_q + 1'b1;
          if (quarter_q == LAST_QUARTER) begin
            block_q <= block_q + 1'b1;
            if (block_q == last_row) begin
              state_q <= ST_IDLE;
              done_q  <= 1'b1;
            end
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // row contributions of the beat in stage 2
  always @(*) begin
    for (row = 0; row < ROWS; row = row + 1) begin
      for (quarter = 0; quarter < QUARTERS; quarter = quarter + 1) begin
        contribution = {DATA_W{1'b0}};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          contribution = contribution |
              ({DATA_W{s2_row_q[slot][row] && s2_low_at_q[slot][quarter]}} & s2_low_q[slot]) |
              ({DATA_W{s2_row_q[slot][row] && s2_high_at_q[slot][quarter]}} & s2_high_q[slot]);
        end
        lambda_add[row*CODE_Z+quarter*DATA_W+:DATA_W] = contribution;
      end
    end
  end

  // accumulate, clearing every row on the first beat of a payload
  always @(posedge clk) begin
    if (s2_valid_q) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        lambda_q[row] <= lambda_add[row*CODE_Z+:CODE_Z] ^
            (s2_first_q ? {CODE_Z{1'b0}} : lambda_q[row]);
      end
    end
  end

  // parity terms
  always @(*) begin
    lambda_sum = {CODE_Z{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      lambda_sum = lambda_sum ^ lambda_q[row];
    end
  end

  always @(*) begin
    parity_next = lambda_q[0] ^ p0_rotated;
    for (row = 1; row < ROWS; row = row + 1) begin
      if (block_q == row[CODE_ROW_W-1:0]) begin
        parity_next = lambda_q[row] ^ parity_q ^
            ((block_q == middle_row) ? p0_q : {CODE_Z{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (s2_valid_q && s2_final_q) begin
      code_q <= s2_code_q;
    end
    if (state_q == ST_SUM) begin
      p0_q     <= lambda_sum;
      parity_q <= lambda_sum;
    end else if ((state_q == ST_WRITE) && (quarter_q == LAST_QUARTER)) begin
      parity_q <= parity_next;
    end
  end

  // ram writes, info beats from stage 1 and parity from the sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= s1_valid_q || (state_q == ST_WRITE);
    end
  end

  always @(posedge clk) begin
    if (s1_valid_q) begin
      write_addr_q <= s1_index_q;
      write_data_q <= s1_word_q;
    end else if (state_q == ST_WRITE) begin
      write_addr_q <= parity_base + {{(INDEX_W - PARITY_OFFSET_W) {1'b0}}, block_q, quarter_q};
      write_data_q <= parity_q[quarter_q*DATA_W+:DATA_W];
    end
  end

endmodule

`default_nettype wire
