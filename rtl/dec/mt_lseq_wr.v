`default_nettype none

module mt_lseq_wr (
    clk,
    rst_n,
    cgo_take,
    killed,
    converged,
    decided_iter,
    s3_load,
    s3_col,
    s4_finalize,
    s4_layer,
    s4_iter,
    unsat_any,
    changed_any,
    wr_active,
    wr_ptr,
    write_busy,
    w0_valid,
    w0_pos,
    w0_slot,
    post_we,
    post_wsel_load,
    post_waddr,
    w2_valid,
    w2_col,
    synd_w2_valid,
    w2_parity_set,
    decide,
    decide_converged,
    decide_iter,
    clear_valid,
    clear_parity_set
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam LAYER_W = CODE_ROW_W;
  localparam COUNT_W = ITER_W + 1;

  localparam integer LAST_LAYER_INDEX = CODE_ROWS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INDEX[LAYER_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cgo_take;
  input wire killed;
  input wire converged;
  input wire [COUNT_W-1:0] decided_iter;
  input wire s3_load;
  input wire [BLOCK_W-1:0] s3_col;
  input wire s4_finalize;
  input wire [LAYER_W-1:0] s4_layer;
  input wire [COUNT_W-1:0] s4_iter;
  input wire [1:0] unsat_any;
  input wire [1:0] changed_any;
  output wire [1:0] wr_active;
  output wire [2*CODE_DEG_W-1:0] wr_ptr;
  output wire write_busy;
  output wire w0_valid;
  output wire [CODE_DEG_W-1:0] w0_pos;
  output wire w0_slot;
  output wire post_we;
  output wire post_wsel_load;
  output wire [BLOCK_W-1:0] post_waddr;
  output wire w2_valid;
  output wire [BLOCK_W-1:0] w2_col;
  output wire synd_w2_valid;
  output wire w2_parity_set;
  output wire decide;
  output wire decide_converged;
  output wire [COUNT_W-1:0] decide_iter;
  output wire clear_valid;
  output wire clear_parity_set;

  // code tables padded to a power of two, so no index reads past their end
  localparam CIRC_SLOTS = 1 << CODE_CIRC_W;
  localparam LAYER_SLOTS = 1 << LAYER_W;
  localparam [CIRC_SLOTS*CODE_COL_W-1:0] CIRC_COL_TABLE = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_COL_W) {1'b0}}, CODE_CIRC_COL
  };
  localparam [LAYER_SLOTS*CODE_CIRC_W-1:0] LAYER_START_TABLE = {
    {((LAYER_SLOTS - CODE_ROWS) * CODE_CIRC_W) {1'b0}}, CODE_LAYER_START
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

  function [CODE_CIRC_W-1:0] layer_start;
    input [LAYER_W-1:0] layer;
    begin
      layer_start = LAYER_START_TABLE[layer*CODE_CIRC_W+:CODE_CIRC_W];
    end
  endfunction

  function [CODE_DEG_W-1:0] layer_last_pos;
    input [LAYER_W-1:0] layer;
    begin
      layer_last_pos = LAYER_DEG_TABLE[layer*CODE_DEG_W+:CODE_DEG_W] - 1'b1;
    end
  endfunction

  // write phase, one writer per slot
  reg [1:0] wr_active_q;
  reg [LAYER_W-1:0] wr_layer_q[0:1];
  reg [COUNT_W-1:0] wr_iter_q[0:1];
  reg [CODE_DEG_W-1:0] wr_ptr_q[0:1];
  reg [CODE_CIRC_W-1:0] wr_k_q[0:1];
  reg wr_slot_q;
  reg [3:1] wp_valid_q;
  reg [3:1] wp_drop_q;
  reg [3:1] wp_iter_end_q;
  reg [COUNT_W-1:0] wp_iter_q[1:3];
  reg [CODE_CIRC_W-1:0] w1_k_q;
  reg [BLOCK_W-1:0] w2_col_q;

  wire writer_held;
  wire w0_go;
  wire w0_drop;
  wire w0_end;

  assign wr_active = wr_active_q;
  assign wr_ptr = {wr_ptr_q[1], wr_ptr_q[0]};

  // write phase
  assign writer_held = (wr_ptr_q[wr_slot_q] == {CODE_DEG_W{1'b0}}) &&
      (wr_iter_q[wr_slot_q] > decided_iter + 1'b1);
  assign w0_drop = killed || converged;
  assign w0_go = wr_active_q[wr_slot_q] && (w0_drop || !writer_held);
  assign w0_end = (wr_ptr_q[wr_slot_q] == layer_last_pos(wr_layer_q[wr_slot_q]));
  assign w0_valid = w0_go && !w0_drop;
  assign w0_pos = wr_ptr_q[wr_slot_q];
  assign w0_slot = wr_slot_q;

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
      if (s4_finalize) begin
        wr_active_q[s4_layer[0]] <= 1'b1;
        wr_layer_q[s4_layer[0]] <= s4_layer;
        wr_iter_q[s4_layer[0]] <= s4_iter;
        wr_ptr_q[s4_layer[0]] <= {CODE_DEG_W{1'b0}};
        wr_k_q[s4_layer[0]] <= layer_start(s4_layer);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_valid_q <= 3'b000;
      wp_drop_q <= 3'b000;
      wp_iter_end_q <= 3'b000;
    end else begin
      wp_valid_q <= {wp_valid_q[2:1], w0_go};
      wp_drop_q <= {wp_drop_q[2:1], w0_drop};
      wp_iter_end_q <= {
        wp_iter_end_q[2:1], w0_go && w0_end && (wr_layer_q[wr_slot_q] == LAST_LAYER)
      };
    end
  end

  always @(posedge clk) begin
    w1_k_q <= wr_k_q[wr_slot_q];
    wp_iter_q[1] <= wr_iter_q[wr_slot_q];
    wp_iter_q[2] <= wp_iter_q[1];
    wp_iter_q[3] <= wp_iter_q[2];
    w2_col_q <= circ_col(w1_k_q);
  end

  assign write_busy = |wr_active_q || |wp_valid_q;

  // posterior writes: load at stage 3, layer updates at w2
  assign post_wsel_load = s3_load;
  assign post_we = post_wsel_load || (wp_valid_q[2] && !wp_drop_q[2]);
  assign post_waddr = post_wsel_load ? s3_col : w2_col_q;
  assign w2_valid = wp_valid_q[2];
  assign w2_col = w2_col_q;
  assign synd_w2_valid = wp_valid_q[2] && !wp_drop_q[2];
  assign w2_parity_set = wp_iter_q[2][0];

  // convergence decision one cycle after an iteration's last write
  assign decide = wp_valid_q[3] && !wp_drop_q[3] && wp_iter_end_q[3];
  assign decide_converged = !unsat_any[wp_iter_q[3][0]] && !changed_any[wp_iter_q[3][0]];
  assign decide_iter = wp_iter_q[3];
  assign clear_valid = decide;
  assign clear_parity_set = wp_iter_q[3][0];

endmodule

`default_nettype wire
