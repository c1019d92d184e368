`default_nettype none

module mt_lseq_rd (
    clk,
    rst_n,
    cgo_take,
    cgo_code,
    phase_load,
    phase_iter,
    phase_sweep,
    phase_unload,
    phase_finish,
    killed,
    converged,
    budget,
    hard_unload,
    iter_finished,
    sweep_finished,
    load_take,
    load_col,
    load_data,
    ul_room,
    old_ready,
    wr_active,
    wr_ptr,
    w2_valid,
    w2_col,
    iter_issue,
    unload_issue,
    rd_slot,
    rd_first,
    rd_last,
    rd_done_q,
    st_busy,
    post_re,
    post_raddr,
    sign_re,
    sign_raddr,
    seq_shift_valid,
    seq_shift_stop,
    seq_shift_data,
    seq_check_valid,
    seq_check_stop,
    seq_check_data,
    seq_synd_valid,
    seq_synd_stop,
    seq_synd_data,
    load_next,
    load_next_col,
    s4_check_last,
    s4_slot,
    s4_unload,
    s4_col,
    s4_last_info,
    sign_waddr,
    finalize,
    finalize_slot,
    finalize_layer,
    finalize_iter
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam LLRS_W = LANES * LLR_W;
  localparam LAYER_W = CODE_ROW_W;
  localparam COUNT_W = ITER_W + 1;

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_ITER = 2'd0;
  localparam [KIND_W-1:0] KIND_SWEEP = 2'd1;
  localparam [KIND_W-1:0] KIND_UNLOAD = 2'd2;
  localparam [KIND_W-1:0] KIND_LOAD = 2'd3;

  localparam [BLOCK_W-1:0] LAST_BLOCK = BLOCKS - 1;
  localparam [BLOCK_W-1:0] LAST_INFO_BLOCK_A = INFO_BLOCKS - 1;
  localparam [BLOCK_W-1:0] LAST_INFO_BLOCK_B = INFO_BLOCKS_B - 1;
  localparam integer LAST_LAYER_A_INDEX = CODE_ROWS - 1;
  localparam integer LAST_LAYER_B_INDEX = CODE_B_ROWS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER_A = LAST_LAYER_A_INDEX[LAYER_W-1:0];
  localparam [LAYER_W-1:0] LAST_LAYER_B = LAST_LAYER_B_INDEX[LAYER_W-1:0];

  // shift command: channel llrs of a load, shift, load flag
  localparam SHIFT_WORD_LSB = 0;
  localparam SHIFT_AMOUNT_LSB = LLRS_W;
  localparam SHIFT_LOAD_LSB = LLRS_W + CODE_SHIFT_W;
  localparam SHIFT_CMD_W = LLRS_W + CODE_SHIFT_W + 1;

  // read tags to the check node array
  localparam CHECK_POS_LSB = 0;
  localparam CHECK_FIRST_LSB = CODE_DEG_W;
  localparam CHECK_LAST_LSB = CODE_DEG_W + 1;
  localparam CHECK_SLOT_LSB = CODE_DEG_W + 2;
  localparam CHECK_FRESH_LSB = CODE_DEG_W + 3;
  localparam CHECK_W = CODE_DEG_W + 4;

  // syndrome control: a start, or the tags of a layer or sweep read
  localparam SYND_START_LSB = 0;
  localparam SYND_FIRST_LSB = 1;
  localparam SYND_LAST_LSB = 2;
  localparam SYND_SWEEP_LSB = 3;
  localparam SYND_SET_LSB = 4;
  localparam SYND_END_LSB = 5;
  localparam SYND_W = 6;

  input wire clk;
  input wire rst_n;
  input wire cgo_take;
  input wire cgo_code;
  input wire phase_load;
  input wire phase_iter;
  input wire phase_sweep;
  input wire phase_unload;
  input wire phase_finish;
  input wire killed;
  input wire converged;
  input wire [ITER_W-1:0] budget;
  input wire hard_unload;
  input wire iter_finished;
  input wire sweep_finished;
  input wire load_take;
  input wire [BLOCK_W-1:0] load_col;
  input wire [LLRS_W-1:0] load_data;
  input wire ul_room;
  input wire [1:0] old_ready;
  input wire [1:0] wr_active;
  input wire [2*CODE_DEG_W-1:0] wr_ptr;
  input wire w2_valid;
  input wire [BLOCK_W-1:0] w2_col;
  output wire iter_issue;
  output wire unload_issue;
  output wire rd_slot;
  output wire rd_first;
  output wire rd_last;
  output reg rd_done_q;
  output wire st_busy;
  output wire post_re;
  output wire [BLOCK_W-1:0] post_raddr;
  output wire sign_re;
  output wire [CODE_CIRC_W-1:0] sign_raddr;
  output wire seq_shift_valid;
  input wire seq_shift_stop;
  output wire [SHIFT_CMD_W-1:0] seq_shift_data;
  output wire seq_check_valid;
  input wire seq_check_stop;
  output wire [CHECK_W-1:0] seq_check_data;
  output wire seq_synd_valid;
  input wire seq_synd_stop;
  output wire [SYND_W-1:0] seq_synd_data;
  output wire load_next;
  output wire [BLOCK_W-1:0] load_next_col;
  output wire s4_check_last;
  output wire s4_slot;
  output wire s4_unload;
  output wire [BLOCK_W-1:0] s4_col;
  output wire s4_last_info;
  output wire [CODE_CIRC_W-1:0] sign_waddr;
  output wire finalize;
  output wire finalize_slot;
  output wire [LAYER_W-1:0] finalize_layer;
  output wire [COUNT_W-1:0] finalize_iter;

  // code tables padded to a power of two, so no index reads past their end
  localparam CIRC_SLOTS = 1 << CODE_CIRC_W;
  localparam COL_SLOTS = 1 << BLOCK_W;
  localparam LAYER_SLOTS = 1 << LAYER_W;
  localparam [CIRC_SLOTS*CODE_COL_W-1:0] CIRC_COL_A = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_COL_W) {1'b0}}, CODE_CIRC_COL
  };
  localparam [CIRC_SLOTS*CODE_COL_W-1:0] CIRC_COL_B = {
    {((CIRC_SLOTS - CODE_B_CIRCS) * CODE_COL_W) {1'b0}}, CODE_B_CIRC_COL
  };
  localparam [CIRC_SLOTS*CODE_SHIFT_W-1:0] CIRC_REL_SHIFT_A = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_SHIFT_W) {1'b0}}, CODE_CIRC_REL_SHIFT
  };
  localparam [CIRC_SLOTS*CODE_SHIFT_W-1:0] CIRC_REL_SHIFT_B = {
    {((CIRC_SLOTS - CODE_B_CIRCS) * CODE_SHIFT_W) {1'b0}}, CODE_B_CIRC_REL_SHIFT
  };
  localparam [CIRC_SLOTS*CODE_SHIFT_W-1:0] CIRC_SWEEP_SHIFT_A = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_SHIFT_W) {1'b0}}, CODE_CIRC_SWEEP_SHIFT
  };
  localparam [CIRC_SLOTS*CODE_SHIFT_W-1:0] CIRC_SWEEP_SHIFT_B = {
    {((CIRC_SLOTS - CODE_B_CIRCS) * CODE_SHIFT_W) {1'b0}}, CODE_B_CIRC_SWEEP_SHIFT
  };
  localparam [COL_SLOTS*CODE_SHIFT_W-1:0] COL_PRE_ROT_A = {
    {((COL_SLOTS - CODE_COLS) * CODE_SHIFT_W) {1'b0}}, CODE_COL_PRE_ROT
  };
  localparam [COL_SLOTS*CODE_SHIFT_W-1:0] COL_PRE_ROT_B = {
    {((COL_SLOTS - CODE_COLS) * CODE_SHIFT_W) {1'b0}}, CODE_B_COL_PRE_ROT
  };

  // the unload rotates a block back by its pre-rotation, so its table holds the negated shifts
  function [COL_SLOTS*CODE_SHIFT_W-1:0] negated_shifts;
    input [COL_SLOTS*CODE_SHIFT_W-1:0] shifts;
    integer col;
    begin
      for (col = 0; col < COL_SLOTS; col = col + 1) begin
        negated_shifts[col*CODE_SHIFT_W+:CODE_SHIFT_W] = -shifts[col*CODE_SHIFT_W+:CODE_SHIFT_W];
      end
    end
  endfunction

  localparam [COL_SLOTS*CODE_SHIFT_W-1:0] COL_UNLOAD_ROT_A = negated_shifts(COL_PRE_ROT_A);
  localparam [COL_SLOTS*CODE_SHIFT_W-1:0] COL_UNLOAD_ROT_B = negated_shifts(COL_PRE_ROT_B);
  localparam [LAYER_SLOTS*CODE_DEG_W-1:0] LAYER_DEG_A = {
    {((LAYER_SLOTS - CODE_ROWS) * CODE_DEG_W) {1'b0}}, CODE_LAYER_DEG
  };
  localparam [LAYER_SLOTS*CODE_DEG_W-1:0] LAYER_DEG_B = {
    {((LAYER_SLOTS - CODE_B_ROWS) * CODE_DEG_W) {1'b0}}, CODE_B_LAYER_DEG
  };

  localparam [CODE_COL_W-1:0] FIRST_CIRC_COL_A = CODE_CIRC_COL[0+:CODE_COL_W];
  localparam [CODE_COL_W-1:0] SECOND_CIRC_COL_A = CODE_CIRC_COL[CODE_COL_W+:CODE_COL_W];
  localparam [CODE_COL_W-1:0] FIRST_CIRC_COL_B = CODE_B_CIRC_COL[0+:CODE_COL_W];
  localparam [CODE_COL_W-1:0] SECOND_CIRC_COL_B = CODE_B_CIRC_COL[CODE_COL_W+:CODE_COL_W];
  localparam [CODE_CIRC_W-1:0] CIRC_AFTER_NEXT = 2;

  // Table lookups. Each code's table is read on its own and the code register
  // picks between the two words last, so the code adds one mux to each lookup.
  function [CODE_COL_W-1:0] circ_col;
    input code;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_col = code ? CIRC_COL_B[k*CODE_COL_W+:CODE_COL_W] :
          CIRC_COL_A[k*CODE_COL_W+:CODE_COL_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] circ_rel_shift;
    input code;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_rel_shift = code ? CIRC_REL_SHIFT_B[k*CODE_SHIFT_W+:CODE_SHIFT_W] :
          CIRC_REL_SHIFT_A[k*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] circ_sweep_shift;
    input code;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_sweep_shift = code ? CIRC_SWEEP_SHIFT_B[k*CODE_SHIFT_W+:CODE_SHIFT_W] :
          CIRC_SWEEP_SHIFT_A[k*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] col_pre_rot;
    input code;
    input [BLOCK_W-1:0] col;
    begin
      col_pre_rot = code ? COL_PRE_ROT_B[col*CODE_SHIFT_W+:CODE_SHIFT_W] :
          COL_PRE_ROT_A[col*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] col_unload_rot;
    input code;
    input [BLOCK_W-1:0] col;
    begin
      col_unload_rot = code ? COL_UNLOAD_ROT_B[col*CODE_SHIFT_W+:CODE_SHIFT_W] :
          COL_UNLOAD_ROT_A[col*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_DEG_W-1:0] layer_last_pos;
    input code;
    input [LAYER_W-1:0] layer;
    begin
      layer_last_pos = (code ? LAYER_DEG_B[layer*CODE_DEG_W+:CODE_DEG_W] :
          LAYER_DEG_A[layer*CODE_DEG_W+:CODE_DEG_W]) - 1'b1;
    end
  endfunction

  // code of the invocation
  reg code_q;
  wire [CODE_COL_W-1:0] first_circ_col;
  wire [CODE_COL_W-1:0] second_circ_col;
  wire [LAYER_W-1:0] last_layer;
  wire [BLOCK_W-1:0] last_info_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= 1'b0;
    end else if (cgo_take) begin
      code_q <= cgo_code;
    end
  end

  assign first_circ_col = code_q ? FIRST_CIRC_COL_B : FIRST_CIRC_COL_A;
  assign second_circ_col = code_q ? SECOND_CIRC_COL_B : SECOND_CIRC_COL_A;
  assign last_layer = code_q ? LAST_LAYER_B : LAST_LAYER_A;
  assign last_info_block = code_q ? LAST_INFO_BLOCK_B : LAST_INFO_BLOCK_A;

  // read stream
  reg [CODE_CIRC_W-1:0] rd_k_q;
  reg [CODE_CIRC_W-1:0] rd_k_ahead_q;
  reg [LAYER_W-1:0] rd_layer_q;
  reg [CODE_DEG_W-1:0] rd_pos_q;
  reg rd_slot_q;
  reg [COUNT_W-1:0] rd_iter_q;
  reg [BLOCK_W:0] ul_block_q;
  reg [CODE_COL_W-1:0] rd_circ_col_q;
  reg [CODE_COL_W-1:0] rd_next_col_q;

  // pipeline stages
  reg [5:1] st_valid_q;
  reg [KIND_W-1:0] st_kind_q[1:5];
  reg [BLOCK_W-1:0] st_col_q[1:4];
  reg [CODE_CIRC_W-1:0] st_k_q[1:5];
  reg [LAYER_W-1:0] st_layer_q[1:5];
  reg [CODE_DEG_W-1:0] st_pos_q[1:3];
  reg [5:1] st_slot_q;
  reg [3:1] st_first_q;
  reg [5:1] st_last_q;
  reg [COUNT_W-1:0] st_iter_q[1:5];
  reg [CODE_SHIFT_W-1:0] s1_shift_q;
  reg s4_last_info_q;
  reg post_re_q;
  reg sign_re_q;

  // hazard scoreboard
  reg [BLOCKS-1:0] pending_q;
  wire [COL_SLOTS-1:0] pending_padded;

  wire [BLOCK_W-1:0] rd_col;
  wire col_reading;
  wire col_restart;
  wire sweep_issue;
  wire [CODE_DEG_W-1:0] rd_wr_ptr;
  wire issue;
  wire [CODE_SHIFT_W-1:0] rel_shift;
  wire [CODE_SHIFT_W-1:0] sweep_shift;
  wire [CODE_SHIFT_W-1:0] unload_shift;
  wire [CODE_SHIFT_W-1:0] issue_shift;
  wire [BLOCK_W-1:0] issue_col;
  wire [SHIFT_CMD_W-1:0] shift_cmd;
  wire s3_iter;
  wire s3_sweep;
  wire [CHECK_W-1:0] check_tags;
  wire [SYND_W-1:0] synd_tags;

  // The consumers never stop these channels, so the buffers never fill and
  // their input stops are not read.
  // verilator lint_off UNUSEDSIGNAL
  wire shift_in_stop;
  wire check_in_stop;
  wire synd_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  // read stream candidates
  assign rd_col = phase_unload ? ul_block_q[BLOCK_W-1:0] : rd_circ_col_q;
  assign rd_slot = rd_slot_q;
  assign rd_first = (rd_pos_q == {CODE_DEG_W{1'b0}});
  assign rd_last = (rd_pos_q == layer_last_pos(code_q, rd_layer_q));
  assign rd_wr_ptr = wr_ptr[rd_slot*CODE_DEG_W+:CODE_DEG_W];

  // After a stop the current layer still reads to its end. Its writes then drop and clear
  // their pending bits, which a layer cut short would leave set.
  assign pending_padded = {{(COL_SLOTS - BLOCKS) {1'b0}}, pending_q};

  assign iter_issue = phase_iter && !rd_done_q &&
      (!(killed || converged) || !rd_first) &&
      !pending_padded[rd_col] && old_ready[rd_slot] &&
      (!wr_active[rd_slot] || (rd_wr_ptr > rd_pos_q));

  assign sweep_issue = phase_sweep && !killed && !rd_done_q && !pending_padded[rd_col];

  assign unload_issue = phase_unload && !killed && !rd_done_q && ul_room;

  assign issue = iter_issue || sweep_issue || unload_issue;
  assign issue_col = rd_col;
  assign rel_shift = circ_rel_shift(code_q, rd_k_q);
  assign sweep_shift = circ_sweep_shift(code_q, rd_k_q);
  assign unload_shift = col_unload_rot(code_q, ul_block_q[BLOCK_W-1:0]);
  assign issue_shift = phase_iter ? rel_shift : phase_sweep ? sweep_shift : unload_shift;


  // Read stream counters. The count two circulants ahead is kept beside the
  // count, so no adder precedes the column lookup.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_k_ahead_q <= CIRC_AFTER_NEXT;
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_iter_q <= {COUNT_W{1'b0}};
      rd_done_q <= 1'b0;
      ul_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else if (cgo_take || phase_load || phase_finish) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_k_ahead_q <= CIRC_AFTER_NEXT;
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_iter_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      rd_done_q <= 1'b0;
      ul_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else if (iter_finished || sweep_finished) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_k_ahead_q <= CIRC_AFTER_NEXT;
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_done_q <= 1'b0;
    end else if (iter_issue || sweep_issue) begin
      if (rd_last) begin
        rd_pos_q <= {CODE_DEG_W{1'b0}};
        if (rd_layer_q == last_layer) begin
          rd_layer_q <= {LAYER_W{1'b0}};
          rd_k_q <= {CODE_CIRC_W{1'b0}};
          rd_k_ahead_q <= CIRC_AFTER_NEXT;
          rd_iter_q <= rd_iter_q + 1'b1;
          if (sweep_issue || (rd_iter_q == {1'b0, budget})) begin
            rd_done_q <= 1'b1;
          end
        end else begin
          rd_layer_q <= rd_layer_q + 1'b1;
          rd_k_q <= rd_k_q + 1'b1;
          rd_k_ahead_q <= rd_k_ahead_q + 1'b1;
        end
      end else begin
        rd_pos_q <= rd_pos_q + 1'b1;
        rd_k_q <= rd_k_q + 1'b1;
        rd_k_ahead_q <= rd_k_ahead_q + 1'b1;
      end
    end else if (unload_issue) begin
      ul_block_q <= ul_block_q + 1'b1;
      if (ul_block_q[BLOCK_W-1:0] == (hard_unload ? last_info_block : LAST_BLOCK)) begin
        rd_done_q <= 1'b1;
      end
    end
  end

  // Columns of the current and the next circulant, looked up a cycle ahead so
  // that the table stays out of the path from the hazard check to the counters.
  // Outside the layer reads they hold the code's first two columns, and so does
  // the wrap of a sweep or an iteration. The choice rests on registers alone
  // and the late issue only enables the registers.
  assign col_reading = phase_iter || phase_sweep;
  assign col_restart = !col_reading || (rd_last && (rd_layer_q == last_layer));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_circ_col_q <= FIRST_CIRC_COL_A;
      rd_next_col_q <= SECOND_CIRC_COL_A;
    end else if (iter_issue || sweep_issue || !col_reading) begin
      rd_circ_col_q <= col_restart ? first_circ_col : rd_next_col_q;
      rd_next_col_q <= col_restart ? second_circ_col : circ_col(code_q, rd_k_ahead_q);
    end
  end

  // The check state slot flips at every layer issued and runs on across the
  // iteration wrap, because with an odd layer count the last layer and the
  // next iteration's first would otherwise share a slot.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slot_q <= 1'b0;
    end else if (cgo_take) begin
      rd_slot_q <= 1'b0;
    end else if (iter_issue && rd_last) begin
      rd_slot_q <= !rd_slot_q;
    end
  end

  // stage 1 takes an issued read or a load response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= 5'b00000;
      post_re_q  <= 1'b0;
      sign_re_q  <= 1'b0;
    end else begin
      st_valid_q <= {st_valid_q[4:1], issue || load_take};
      post_re_q  <= issue;
      sign_re_q  <= iter_issue;
    end
  end

  always @(posedge clk) begin
    if (load_take) begin
      st_kind_q[1] <= KIND_LOAD;
      st_col_q[1]  <= load_col;
      s1_shift_q   <= col_pre_rot(code_q, load_col);
    end else begin
      st_kind_q[1] <= phase_iter ? KIND_ITER : phase_sweep ? KIND_SWEEP : KIND_UNLOAD;
      st_col_q[1]  <= issue_col;
      s1_shift_q   <= issue_shift;
    end
    st_k_q[1] <= rd_k_q;
    st_layer_q[1] <= rd_layer_q;
    st_pos_q[1] <= rd_pos_q;
    st_slot_q[1] <= rd_slot_q;
    st_first_q[1] <= rd_first;
    st_last_q[1] <= rd_last;
    st_iter_q[1] <= rd_iter_q;
    st_kind_q[2] <= st_kind_q[1];
    st_kind_q[3] <= st_kind_q[2];
    st_kind_q[4] <= st_kind_q[3];
    st_kind_q[5] <= st_kind_q[4];
    st_col_q[2] <= st_col_q[1];
    st_col_q[3] <= st_col_q[2];
    st_col_q[4] <= st_col_q[3];
    s4_last_info_q <= (st_col_q[3] == last_info_block);
    st_k_q[2] <= st_k_q[1];
    st_k_q[3] <= st_k_q[2];
    st_k_q[4] <= st_k_q[3];
    st_k_q[5] <= st_k_q[4];
    st_layer_q[2] <= st_layer_q[1];
    st_layer_q[3] <= st_layer_q[2];
    st_layer_q[4] <= st_layer_q[3];
    st_layer_q[5] <= st_layer_q[4];
    st_pos_q[2] <= st_pos_q[1];
    st_pos_q[3] <= st_pos_q[2];
    st_slot_q[5:2] <= st_slot_q[4:1];
    st_first_q[3:2] <= st_first_q[2:1];
    st_last_q[5:2] <= st_last_q[4:1];
    st_iter_q[2] <= st_iter_q[1];
    st_iter_q[3] <= st_iter_q[2];
    st_iter_q[4] <= st_iter_q[3];
    st_iter_q[5] <= st_iter_q[4];
  end

  assign st_busy = |st_valid_q;

  // The memory ports are registered here, so the posterior and the check signs
  // of a read are in the shifter's output register at stage 4.
  assign post_re = post_re_q;
  assign post_raddr = st_col_q[1];
  assign sign_re = sign_re_q;
  assign sign_raddr = st_k_q[1];

  // stage 2 rotates the word read or loaded
  assign shift_cmd[SHIFT_WORD_LSB+:LLRS_W] = load_data;
  assign shift_cmd[SHIFT_AMOUNT_LSB+:CODE_SHIFT_W] = s1_shift_q;
  assign shift_cmd[SHIFT_LOAD_LSB] = (st_kind_q[1] == KIND_LOAD);

  mt_eb #(
      .WIDTH(SHIFT_CMD_W)
  ) u_shift_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(st_valid_q[1]),
      .in_stop(shift_in_stop),
      .in_data(shift_cmd),
      .out_valid(seq_shift_valid),
      .out_stop(seq_shift_stop),
      .out_data(seq_shift_data)
  );

  // stage 4 feeds the check node array, the syndrome and the unload
  assign s3_iter = st_valid_q[3] && (st_kind_q[3] == KIND_ITER);
  assign s3_sweep = st_valid_q[3] && (st_kind_q[3] == KIND_SWEEP);

  assign check_tags[CHECK_POS_LSB+:CODE_DEG_W] = st_pos_q[3];
  assign check_tags[CHECK_FIRST_LSB] = st_first_q[3];
  assign check_tags[CHECK_LAST_LSB] = st_last_q[3];
  assign check_tags[CHECK_SLOT_LSB] = st_slot_q[3];
  assign check_tags[CHECK_FRESH_LSB] = (st_iter_q[3] == {{(COUNT_W - 1) {1'b0}}, 1'b1});

  mt_eb #(
      .WIDTH(CHECK_W)
  ) u_check_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s3_iter),
      .in_stop(check_in_stop),
      .in_data(check_tags),
      .out_valid(seq_check_valid),
      .out_stop(seq_check_stop),
      .out_data(seq_check_data)
  );

  // a go starts the syndrome, and no read is in flight then
  assign synd_tags[SYND_START_LSB] = cgo_take;
  assign synd_tags[SYND_FIRST_LSB] = st_first_q[3];
  assign synd_tags[SYND_LAST_LSB]  = st_last_q[3];
  assign synd_tags[SYND_SWEEP_LSB] = s3_sweep;
  assign synd_tags[SYND_SET_LSB]   = st_iter_q[3][0];
  assign synd_tags[SYND_END_LSB]   = s3_sweep && st_last_q[3] && (st_layer_q[3] == last_layer);

  mt_eb #(
      .WIDTH(SYND_W)
  ) u_synd_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cgo_take || s3_iter || s3_sweep),
      .in_stop(synd_in_stop),
      .in_data(synd_tags),
      .out_valid(seq_synd_valid),
      .out_stop(seq_synd_stop),
      .out_data(seq_synd_data)
  );

  assign load_next = st_valid_q[3] && (st_kind_q[3] == KIND_LOAD);
  assign load_next_col = st_col_q[3];
  assign s4_check_last = st_valid_q[4] && (st_kind_q[4] == KIND_ITER) && st_last_q[4];
  assign s4_slot = st_slot_q[4];
  assign s4_unload = st_valid_q[4] && (st_kind_q[4] == KIND_UNLOAD);
  assign s4_col = st_col_q[4];
  assign s4_last_info = s4_last_info_q;

  // stage 5 stores the q signs and finalizes a layer's check state
  assign sign_waddr = st_k_q[5];
  assign finalize = st_valid_q[5] && (st_kind_q[5] == KIND_ITER) && st_last_q[5];
  assign finalize_slot = st_slot_q[5];
  assign finalize_layer = st_layer_q[5];
  assign finalize_iter = st_iter_q[5];

  // Hazard scoreboard. A layer write clears its bit one cycle before it reaches
  // the memory, since a read reaches the memory one cycle after its issue.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {BLOCKS{1'b0}};
    end else begin
      if (iter_issue) begin
        pending_q[rd_col] <= 1'b1;
      end
      if (w2_valid) begin
        pending_q[w2_col] <= 1'b0;
      end
    end
  end

endmodule

`default_nettype wire
