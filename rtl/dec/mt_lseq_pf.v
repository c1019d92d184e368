`default_nettype none

module mt_lseq_pf (
    clk,
    rst_n,
    cgo_take,
    phase_iter,
    killed,
    converged,
    budget,
    iter_issue,
    rd_last,
    rd_slot,
    cnu_s3_valid,
    s3_last,
    s3_slot,
    s4_finalize,
    s4_layer,
    old_ready,
    mag_ce,
    mag_we,
    mag_addr,
    mag_write_slot,
    mag_load,
    mag_load_slot
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam MAG_ADDR_W = 4;
  localparam LAYER_W = CODE_ROW_W;
  localparam COUNT_W = ITER_W + 1;

  localparam integer LAST_LAYER_INDEX = CODE_ROWS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INDEX[LAYER_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cgo_take;
  input wire phase_iter;
  input wire killed;
  input wire converged;
  input wire [ITER_W-1:0] budget;
  input wire iter_issue;
  input wire rd_last;
  input wire rd_slot;
  input wire cnu_s3_valid;
  input wire s3_last;
  input wire s3_slot;
  input wire s4_finalize;
  input wire [LAYER_W-1:0] s4_layer;
  output wire [1:0] old_ready;
  output wire mag_ce;
  output wire mag_we;
  output wire [MAG_ADDR_W-1:0] mag_addr;
  output wire mag_write_slot;
  output wire mag_load;
  output wire mag_load_slot;

  // check state slots
  reg [1:0] old_free_q;
  reg [1:0] old_ready_q;
  reg [LAYER_W-1:0] pf_layer_q;
  reg [COUNT_W-1:0] pf_iter_q;
  reg pf_load_q;
  reg pf_load_slot_q;
  reg [1:0] mag_write_pending_q;
  reg [LAYER_W-1:0] mag_write_layer_q[0:1];

  wire pf_slot;
  wire pf_request;
  wire mag_write_go;
  wire mag_write_sel;

  assign old_ready = old_ready_q;

  // check state prefetch and write-back on the one-port store
  assign pf_slot = pf_layer_q[0];
  assign mag_write_go = |mag_write_pending_q;
  assign mag_write_sel = !mag_write_pending_q[0];
  assign pf_request = !mag_write_go && phase_iter && !killed && !converged &&
      (pf_iter_q <= {1'b0, budget}) && old_free_q[pf_slot] && !old_ready_q[pf_slot];

  assign mag_ce = mag_write_go || pf_request;
  assign mag_we = mag_write_go;
  assign mag_addr = mag_write_go ? mag_write_layer_q[mag_write_sel] : pf_layer_q;
  assign mag_write_slot = mag_write_sel;
  assign mag_load = pf_load_q;
  assign mag_load_slot = pf_load_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_layer_q <= {LAYER_W{1'b0}};
      pf_iter_q <= {COUNT_W{1'b0}};
      pf_load_q <= 1'b0;
      pf_load_slot_q <= 1'b0;
      old_free_q <= 2'b11;
      old_ready_q <= 2'b00;
      mag_write_pending_q <= 2'b00;
      mag_write_layer_q[0] <= {LAYER_W{1'b0}};
      mag_write_layer_q[1] <= {LAYER_W{1'b0}};
    end else if (cgo_take) begin
      pf_layer_q <= {LAYER_W{1'b0}};
      pf_iter_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      pf_load_q <= 1'b0;
      old_free_q <= 2'b11;
      old_ready_q <= 2'b00;
      mag_write_pending_q <= 2'b00;
    end else begin
      pf_load_q <= pf_request;
      pf_load_slot_q <= pf_slot;
      if (pf_request) begin
        old_free_q[pf_slot] <= 1'b0;
        if (pf_layer_q == LAST_LAYER) begin
          pf_layer_q <= {LAYER_W{1'b0}};
          pf_iter_q  <= pf_iter_q + 1'b1;
        end else begin
          pf_layer_q <= pf_layer_q + 1'b1;
        end
      end
      if (pf_load_q) begin
        old_ready_q[pf_load_slot_q] <= 1'b1;
      end
      if (iter_issue && rd_last) begin
        old_ready_q[rd_slot] <= 1'b0;
      end
      if (cnu_s3_valid && s3_last) begin
        old_free_q[s3_slot] <= 1'b1;
      end
      if (mag_write_go) begin
        mag_write_pending_q[mag_write_sel] <= 1'b0;
      end
      if (s4_finalize) begin
        mag_write_pending_q[s4_layer[0]] <= 1'b1;
        mag_write_layer_q[s4_layer[0]]   <= s4_layer;
      end
    end
  end

endmodule

`default_nettype wire
