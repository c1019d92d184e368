`default_nettype none

module mt_lseq_rd (
    clk,
    rst_n,
    cgo_take,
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
    s1_load,
    s1_shift,
    cnu_s3_valid,
    s3_pos,
    s3_first,
    s3_last,
    s3_slot,
    s3_fresh,
    synd_s3_valid,
    s3_sweep,
    s3_parity_set,
    s3_load,
    s3_unload,
    s3_col,
    sign_we,
    sign_waddr,
    s4_finalize,
    s4_layer,
    s4_iter
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam LAYER_W = CODE_ROW_W;
  localparam COUNT_W = ITER_W + 1;

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_ITER = 2'd0;
  localparam [KIND_W-1:0] KIND_SWEEP = 2'd1;
  localparam [KIND_W-1:0] KIND_UNLOAD = 2'd2;
  localparam [KIND_W-1:0] KIND_LOAD = 2'd3;

  localparam [BLOCK_W-1:0] LAST_BLOCK = BLOCKS - 1;
  localparam [BLOCK_W-1:0] LAST_INFO_BLOCK = INFO_BLOCKS - 1;
  localparam integer LAST_LAYER_INDEX = CODE_ROWS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INDEX[LAYER_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cgo_take;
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
  output wire s1_load;
  output wire [CODE_SHIFT_W-1:0] s1_shift;
  output wire cnu_s3_valid;
  output wire [CODE_DEG_W-1:0] s3_pos;
  output wire s3_first;
  output wire s3_last;
  output wire s3_slot;
  output wire s3_fresh;
  output wire synd_s3_valid;
  output wire s3_sweep;
  output wire s3_parity_set;
  output wire s3_load;
  output wire s3_unload;
  output wire [BLOCK_W-1:0] s3_col;
  output wire sign_we;
  output wire [CODE_CIRC_W-1:0] sign_waddr;
  output wire s4_finalize;
  output wire [LAYER_W-1:0] s4_layer;
  output wire [COUNT_W-1:0] s4_iter;

  // code tables padded to a power of two, so no index reads past their end
  localparam CIRC_SLOTS = 1 << CODE_CIRC_W;
  localparam COL_SLOTS = 1 << BLOCK_W;
  localparam LAYER_SLOTS = 1 << LAYER_W;
  localparam [CIRC_SLOTS*CODE_COL_W-1:0] CIRC_COL_TABLE = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_COL_W) {1'b0}}, CODE_CIRC_COL
  };
  localparam [CIRC_SLOTS*CODE_SHIFT_W-1:0] CIRC_REL_SHIFT_TABLE = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_SHIFT_W) {1'b0}}, CODE_CIRC_REL_SHIFT
  };
  localparam [CIRC_SLOTS*CODE_SHIFT_W-1:0] CIRC_SWEEP_SHIFT_TABLE = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_SHIFT_W) {1'b0}}, CODE_CIRC_SWEEP_SHIFT
  };
  localparam [COL_SLOTS*CODE_SHIFT_W-1:0] COL_PRE_ROT_TABLE = {
    {((COL_SLOTS - CODE_COLS) * CODE_SHIFT_W) {1'b0}}, CODE_COL_PRE_ROT
  };
  localparam [LAYER_SLOTS*CODE_DEG_W-1:0] LAYER_DEG_TABLE = {
    {((LAYER_SLOTS - CODE_ROWS) * CODE_DEG_W) {1'b0}}, CODE_LAYER_DEG
  };

  // table lookups
  function [CODE_COL_W-1:0] circ_col;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_col = CIRC_COL_TABLE[k*CODE_COL_W+:CODE_COL_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] circ_rel_shift;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_rel_shift = CIRC_REL_SHIFT_TABLE[k*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] circ_sweep_shift;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_sweep_shift = CIRC_SWEEP_SHIFT_TABLE[k*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] col_pre_rot;
    input [BLOCK_W-1:0] col;
    begin
      col_pre_rot = COL_PRE_ROT_TABLE[col*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_DEG_W-1:0] layer_last_pos;
    input [LAYER_W-1:0] layer;
    begin
      layer_last_pos = LAYER_DEG_TABLE[layer*CODE_DEG_W+:CODE_DEG_W] - 1'b1;
    end
  endfunction

  // read stream
  reg [CODE_CIRC_W-1:0] rd_k_q;
  reg [LAYER_W-1:0] rd_layer_q;
  reg [CODE_DEG_W-1:0] rd_pos_q;
  reg [COUNT_W-1:0] rd_iter_q;
  reg [BLOCK_W:0] ul_block_q;

  // pipeline stages
  reg [4:1] st_valid_q;
  reg [KIND_W-1:0] st_kind_q[1:4];
  reg [BLOCK_W-1:0] st_col_q[1:4];
  reg [CODE_CIRC_W-1:0] st_k_q[1:4];
  reg [LAYER_W-1:0] st_layer_q[1:4];
  reg [CODE_DEG_W-1:0] st_pos_q[1:4];
  reg [3:1] st_first_q;
  reg [4:1] st_last_q;
  reg [COUNT_W-1:0] st_iter_q[1:4];
  reg [CODE_SHIFT_W-1:0] s1_shift_q;

  // hazard scoreboard
  reg [BLOCKS-1:0] pending_q;
  wire [COL_SLOTS-1:0] pending_padded;

  wire [BLOCK_W-1:0] rd_col;
  wire sweep_issue;
  wire [CODE_DEG_W-1:0] rd_wr_ptr;
  wire issue;
  wire [CODE_SHIFT_W-1:0] rel_shift;
  wire [CODE_SHIFT_W-1:0] sweep_shift;
  wire [CODE_SHIFT_W-1:0] unload_shift;
  wire [CODE_SHIFT_W-1:0] issue_shift;
  wire [BLOCK_W-1:0] issue_col;

  // read stream candidates
  assign rd_col = phase_unload ? ul_block_q[BLOCK_W-1:0] : circ_col(rd_k_q);
  assign rd_slot = rd_layer_q[0];
  assign rd_first = (rd_pos_q == {CODE_DEG_W{1'b0}});
  assign rd_last = (rd_pos_q == layer_last_pos(rd_layer_q));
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
  assign rel_shift = circ_rel_shift(rd_k_q);
  assign sweep_shift = circ_sweep_shift(rd_k_q);
  assign unload_shift = -col_pre_rot(rd_col);
  assign issue_shift = phase_iter ? rel_shift : phase_sweep ? sweep_shift : unload_shift;

  assign post_re = issue;
  assign post_raddr = issue_col;
  assign sign_re = iter_issue;
  assign sign_raddr = rd_k_q;

  // read stream counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_iter_q <= {COUNT_W{1'b0}};
      rd_done_q <= 1'b0;
      ul_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else if (cgo_take || phase_load || phase_finish) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_iter_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      rd_done_q <= 1'b0;
      ul_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else if (iter_finished || sweep_finished) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_done_q <= 1'b0;
    end else if (iter_issue || sweep_issue) begin
      if (rd_last) begin
        rd_pos_q <= {CODE_DEG_W{1'b0}};
        if (rd_layer_q == LAST_LAYER) begin
          rd_layer_q <= {LAYER_W{1'b0}};
          rd_k_q <= {CODE_CIRC_W{1'b0}};
          rd_iter_q <= rd_iter_q + 1'b1;
          if (sweep_issue || (rd_iter_q == {1'b0, budget})) begin
            rd_done_q <= 1'b1;
          end
        end else begin
          rd_layer_q <= rd_layer_q + 1'b1;
          rd_k_q <= rd_k_q + 1'b1;
        end
      end else begin
        rd_pos_q <= rd_pos_q + 1'b1;
        rd_k_q   <= rd_k_q + 1'b1;
      end
    end else if (unload_issue) begin
      ul_block_q <= ul_block_q + 1'b1;
      if (ul_block_q[BLOCK_W-1:0] == (hard_unload ? LAST_INFO_BLOCK : LAST_BLOCK)) begin
        rd_done_q <= 1'b1;
      end
    end
  end

  // stage 1 takes an issued read or a load response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= 4'b0000;
    end else begin
      st_valid_q <= {st_valid_q[3:1], issue || load_take};
    end
  end

  always @(posedge clk) begin
    if (load_take) begin
      st_kind_q[1] <= KIND_LOAD;
      st_col_q[1]  <= load_col;
      s1_shift_q   <= col_pre_rot(load_col);
    end else begin
      st_kind_q[1] <= phase_iter ? KIND_ITER : phase_sweep ? KIND_SWEEP : KIND_UNLOAD;
      st_col_q[1] <= issue_col;
      s1_shift_q <= issue_shift;
    end
    st_k_q[1] <= rd_k_q;
    st_layer_q[1] <= rd_layer_q;
    st_pos_q[1] <= rd_pos_q;
    st_first_q[1] <= rd_first;
    st_last_q[1] <= rd_last;
    st_iter_q[1] <= rd_iter_q;
    st_kind_q[2] <= st_kind_q[1];
    st_kind_q[3] <= st_kind_q[2];
    st_kind_q[4] <= st_kind_q[3];
    st_col_q[2] <= st_col_q[1];
    st_col_q[3] <= st_col_q[2];
    st_col_q[4] <= st_col_q[3];
    st_k_q[2] <= st_k_q[1];
    st_k_q[3] <= st_k_q[2];
    st_k_q[4] <= st_k_q[3];
    st_layer_q[2] <= st_layer_q[1];
    st_layer_q[3] <= st_layer_q[2];
    st_layer_q[4] <= st_layer_q[3];
    st_pos_q[2] <= st_pos_q[1];
    st_pos_q[3] <= st_pos_q[2];
    st_pos_q[4] <= st_pos_q[3];
    st_first_q[3:2] <= st_first_q[2:1];
    st_last_q[4:2] <= st_last_q[3:1];
    st_iter_q[2] <= st_iter_q[1];
    st_iter_q[3] <= st_iter_q[2];
    st_iter_q[4] <= st_iter_q[3];
  end

  assign st_busy = |st_valid_q;
  assign s1_load = (st_kind_q[1] == KIND_LOAD);
  assign s1_shift = s1_shift_q;

  // stage 3 feeds the check node array, the syndrome and the unload
  assign cnu_s3_valid = st_valid_q[3] && (st_kind_q[3] == KIND_ITER);
  assign s3_pos = st_pos_q[3];
  assign s3_first = st_first_q[3];
  assign s3_last = st_last_q[3];
  assign s3_slot = st_layer_q[3][0];
  assign s3_fresh = (st_iter_q[3] == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign synd_s3_valid = st_valid_q[3] &&
      ((st_kind_q[3] == KIND_ITER) || (st_kind_q[3] == KIND_SWEEP));
  assign s3_sweep = (st_kind_q[3] == KIND_SWEEP);
  assign s3_parity_set = st_iter_q[3][0];
  assign s3_load = st_valid_q[3] && (st_kind_q[3] == KIND_LOAD);
  assign s3_unload = st_valid_q[3] && (st_kind_q[3] == KIND_UNLOAD);
  assign s3_col = st_col_q[3];

  // stage 4 stores the q signs and finalizes a layer's check state
  assign sign_we = st_valid_q[4] && (st_kind_q[4] == KIND_ITER);
  assign sign_waddr = st_k_q[4];
  assign s4_finalize = st_valid_q[4] && (st_kind_q[4] == KIND_ITER) && st_last_q[4];
  assign s4_layer = st_layer_q[4];
  assign s4_iter = st_iter_q[4];

  // hazard scoreboard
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
