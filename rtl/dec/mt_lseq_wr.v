`default_nettype none

module mt_lseq_wr (
    clk,
    rst_n,
    cgo_take,
    cgo_code,
    killed,
    converged,
    decided_iter,
    load_next,
    load_next_col,
    finalize,
    finalize_slot,
    finalize_layer,
    finalize_iter,
    wr_active,
    wr_ptr,
    write_busy,
    seq_write_valid,
    seq_write_stop,
    seq_write_data,
    post_load,
    post_waddr,
    w2_valid,
    w2_col,
    seq_wtag_valid,
    seq_wtag_stop,
    seq_wtag_data,
    syn_verdict_valid,
    syn_verdict_stop,
    syn_verdict_data,
    decide,
    decide_converged,
    decide_iter
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam LAYER_W = CODE_ROW_W;
  localparam COUNT_W = ITER_W + 1;

  localparam integer LAST_LAYER_A_INDEX = CODE_ROWS - 1;
  localparam integer LAST_LAYER_B_INDEX = CODE_B_ROWS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER_A = LAST_LAYER_A_INDEX[LAYER_W-1:0];
  localparam [LAYER_W-1:0] LAST_LAYER_B = LAST_LAYER_B_INDEX[LAYER_W-1:0];

  // write command to the check node array
  localparam WRITE_POS_LSB = 0;
  localparam WRITE_SLOT_LSB = CODE_DEG_W;
  localparam WRITE_W = CODE_DEG_W + 1;

  // write tags to the syndrome
  localparam WTAG_SET_LSB = 0;
  localparam WTAG_END_LSB = 1;
  localparam WTAG_W = 2;

  input wire clk;
  input wire rst_n;
  input wire cgo_take;
  input wire cgo_code;
  input wire killed;
  input wire converged;
  input wire [COUNT_W-1:0] decided_iter;
  input wire load_next;
  input wire [BLOCK_W-1:0] load_next_col;
  input wire finalize;
  input wire finalize_slot;
  input wire [LAYER_W-1:0] finalize_layer;
  input wire [COUNT_W-1:0] finalize_iter;
  output wire [1:0] wr_active;
  output wire [2*CODE_DEG_W-1:0] wr_ptr;
  output wire write_busy;
  output wire seq_write_valid;
  input wire seq_write_stop;
  output wire [WRITE_W-1:0] seq_write_data;
  output wire post_load;
  output wire [BLOCK_W-1:0] post_waddr;
  output wire w2_valid;
  output wire [BLOCK_W-1:0] w2_col;
  output wire seq_wtag_valid;
  input wire seq_wtag_stop;
  output wire [WTAG_W-1:0] seq_wtag_data;
  input wire syn_verdict_valid;
  output wire syn_verdict_stop;
  input wire syn_verdict_data;
  output wire decide;
  output wire decide_converged;
  output wire [COUNT_W-1:0] decide_iter;

  // code tables padded to a power of two, code B's above code A's
  localparam CIRC_SLOTS = 1 << CODE_CIRC_W;
  localparam LAYER_SLOTS = 1 << LAYER_W;
  localparam [2*CIRC_SLOTS*CODE_COL_W-1:0] CIRC_COL_TABLE = {
    {((CIRC_SLOTS - CODE_B_CIRCS) * CODE_COL_W) {1'b0}}, CODE_B_CIRC_COL,
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_COL_W) {1'b0}}, CODE_CIRC_COL
  };
  localparam [2*LAYER_SLOTS*CODE_CIRC_W-1:0] LAYER_START_TABLE = {
    {((LAYER_SLOTS - CODE_B_ROWS) * CODE_CIRC_W) {1'b0}}, CODE_B_LAYER_START,
    {((LAYER_SLOTS - CODE_ROWS) * CODE_CIRC_W) {1'b0}}, CODE_LAYER_START
  };
  localparam [2*LAYER_SLOTS*CODE_DEG_W-1:0] LAYER_DEG_TABLE = {
    {((LAYER_SLOTS - CODE_B_ROWS) * CODE_DEG_W) {1'b0}}, CODE_B_LAYER_DEG,
    {((LAYER_SLOTS - CODE_ROWS) * CODE_DEG_W) {1'b0}}, CODE_LAYER_DEG
  };

  // table lookups
  function [CODE_COL_W-1:0] circ_col;
    input code;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_col = CIRC_COL_TABLE[{code, k}*CODE_COL_W+:CODE_COL_W];
    end
  endfunction

  function [CODE_CIRC_W-1:0] layer_start;
    input code;
    input [LAYER_W-1:0] layer;
    begin
      layer_start = LAYER_START_TABLE[{code, layer}*CODE_CIRC_W+:CODE_CIRC_W];
    end
  endfunction

  function [CODE_DEG_W-1:0] layer_last_pos;
    input code;
    input [LAYER_W-1:0] layer;
    begin
      layer_last_pos = LAYER_DEG_TABLE[{code, layer}*CODE_DEG_W+:CODE_DEG_W] - 1'b1;
    end
  endfunction

  // code of the invocation
  reg code_q;
  wire [LAYER_W-1:0] last_layer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= 1'b0;
    end else if (cgo_take) begin
      code_q <= cgo_code;
    end
  end

  assign last_layer = code_q ? LAST_LAYER_B : LAST_LAYER_A;

  // write phase, one writer per slot
  reg [1:0] wr_active_q;
  reg [LAYER_W-1:0] wr_layer_q[0:1];
  reg [COUNT_W-1:0] wr_iter_q[0:1];
  reg [CODE_DEG_W-1:0] wr_ptr_q[0:1];
  reg [CODE_CIRC_W-1:0] wr_k_q[0:1];
  reg wr_slot_q;
  reg [5:1] wp_valid_q;
  reg [2:1] wp_drop_q;
  reg [2:1] wp_iter_end_q;
  reg [COUNT_W-1:0] wp_iter_q[1:5];
  reg [CODE_CIRC_W-1:0] w1_k_q;
  reg [BLOCK_W-1:0] w2_col_q;
  reg post_load_q;
  reg [BLOCK_W-1:0] post_waddr_q;

  wire writer_held;
  wire w0_go;
  wire w0_drop;
  wire w0_end;
  wire w0_valid;
  wire [WRITE_W-1:0] write_cmd;
  wire [WTAG_W-1:0] write_tags;

  // The consumers never stop these channels, so the buffers never fill and
  // their input stops are not read.
  // verilator lint_off UNUSEDSIGNAL
  wire write_in_stop;
  wire wtag_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  assign wr_active = wr_active_q;
  assign wr_ptr = {wr_ptr_q[1], wr_ptr_q[0]};

  // write phase
  assign writer_held = (wr_ptr_q[wr_slot_q] == {CODE_DEG_W{1'b0}}) &&
      (wr_iter_q[wr_slot_q] > decided_iter + 1'b1);
  assign w0_drop = killed || converged;
  assign w0_go = wr_active_q[wr_slot_q] && (w0_drop || !writer_held);
  assign w0_end = (wr_ptr_q[wr_slot_q] == layer_last_pos(code_q, wr_layer_q[wr_slot_q]));
  assign w0_valid = w0_go && !w0_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q <= 2'b00;
      wr_slot_q <= 1'b0;
      wr_layer_q[0] <= {LAYER_W{1'b0}};
      wr_layer_q[1] <= {LAYER_W{1'b0}};
      wr_iter_q[0] <= {COUNT_W{1'b0}};
      wr_iter_q[1] <= {COUNT_W{1'b0}};
      wr_ptr_q[0] <= {CODE_DEG_W{1'b0}};
      wr_ptr_q[1] <= {CODE_DEG_W{1'b0}};
      wr_k_q[0] <= {CODE_CIRC_W{1'b0}};
      wr_k_q[1] <= {CODE_CIRC_W{1'b0}};
    end else if (cgo_take) begin
      wr_active_q <= 2'b00;
      wr_slot_q   <= 1'b0;
    end else begin
      if (w0_go) begin
        wr_ptr_q[wr_slot_q] <= wr_ptr_q[wr_slot_q] + 1'b1;
        wr_k_q[wr_slot_q]   <= wr_k_q[wr_slot_q] + 1'b1;
        if (w0_end) begin
          wr_active_q[wr_slot_q] <= 1'b0;
          wr_slot_q <= !wr_slot_q;
        end
      end
      if (finalize) begin
        wr_active_q[finalize_slot] <= 1'b1;
        wr_layer_q[finalize_slot] <= finalize_layer;
        wr_iter_q[finalize_slot] <= finalize_iter;
        wr_ptr_q[finalize_slot] <= {CODE_DEG_W{1'b0}};
        wr_k_q[finalize_slot] <= layer_start(code_q, finalize_layer);
      end
    end
  end

  // the check node array reads the q buffer at w1 and sends p_new at w3
  assign write_cmd[WRITE_POS_LSB+:CODE_DEG_W] = wr_ptr_q[wr_slot_q];
  assign write_cmd[WRITE_SLOT_LSB] = wr_slot_q;

  mt_eb #(
      .WIDTH(WRITE_W)
  ) u_write_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w0_valid),
      .in_stop(write_in_stop),
      .in_data(write_cmd),
      .out_valid(seq_write_valid),
      .out_stop(seq_write_stop),
      .out_data(seq_write_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_valid_q <= 5'b00000;
      wp_drop_q <= 2'b00;
      wp_iter_end_q <= 2'b00;
    end else begin
      wp_valid_q <= {wp_valid_q[4:1], w0_go};
      wp_drop_q <= {wp_drop_q[1], w0_drop};
      wp_iter_end_q <= {wp_iter_end_q[1], w0_go && w0_end && (wr_layer_q[wr_slot_q] == last_layer)};
    end
  end

  always @(posedge clk) begin
    w1_k_q <= wr_k_q[wr_slot_q];
    wp_iter_q[1] <= wr_iter_q[wr_slot_q];
    wp_iter_q[2] <= wp_iter_q[1];
    wp_iter_q[3] <= wp_iter_q[2];
    wp_iter_q[4] <= wp_iter_q[3];
    wp_iter_q[5] <= wp_iter_q[4];
    w2_col_q <= circ_col(code_q, w1_k_q);
  end

  assign write_busy = |wr_active_q || |wp_valid_q;

  // posterior write address: a load at stage 4, a layer update at w3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_load_q  <= 1'b0;
      post_waddr_q <= {BLOCK_W{1'b0}};
    end else begin
      post_load_q  <= load_next;
      post_waddr_q <= load_next ? load_next_col : w2_col_q;
    end
  end

  assign post_load = post_load_q;
  assign post_waddr = post_waddr_q;
  assign w2_valid = wp_valid_q[2];
  assign w2_col = w2_col_q;

  assign write_tags[WTAG_SET_LSB] = wp_iter_q[2][0];
  assign write_tags[WTAG_END_LSB] = wp_iter_end_q[2];

  mt_eb #(
      .WIDTH(WTAG_W)
  ) u_wtag_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wp_valid_q[2] && !wp_drop_q[2]),
      .in_stop(wtag_in_stop),
      .in_data(write_tags),
      .out_valid(seq_wtag_valid),
      .out_stop(seq_wtag_stop),
      .out_data(seq_wtag_data)
  );

  // the syndrome answers an iteration's last write at w5
  assign syn_verdict_stop = 1'b0;
  assign decide = syn_verdict_valid;
  assign decide_converged = syn_verdict_data;
  assign decide_iter = wp_iter_q[5];

endmodule

`default_nettype wire
