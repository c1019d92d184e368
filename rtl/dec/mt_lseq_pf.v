`default_nettype none

module mt_lseq_pf (
    clk,
    rst_n,
    cgo_take,
    cgo_code,
    phase_iter,
    killed,
    converged,
    budget,
    iter_issue,
    rd_last,
    rd_slot,
    s4_check_last,
    s4_slot,
    finalize,
    finalize_layer,
    old_ready,
    mag_re,
    mag_addr,
    seq_load_valid,
    seq_load_stop,
    seq_load_data
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam MAG_ADDR_W = 4;
  localparam LAYER_W = CODE_ROW_W;
  localparam COUNT_W = ITER_W + 1;

  localparam integer LAST_LAYER_A_INDEX = CODE_ROWS - 1;
  localparam integer LAST_LAYER_B_INDEX = CODE_B_ROWS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER_A = LAST_LAYER_A_INDEX[LAYER_W-1:0];
  localparam [LAYER_W-1:0] LAST_LAYER_B = LAST_LAYER_B_INDEX[LAYER_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cgo_take;
  input wire cgo_code;
  input wire phase_iter;
  input wire killed;
  input wire converged;
  input wire [ITER_W-1:0] budget;
  input wire iter_issue;
  input wire rd_last;
  input wire rd_slot;
  input wire s4_check_last;
  input wire s4_slot;
  input wire finalize;
  input wire [LAYER_W-1:0] finalize_layer;
  output wire [1:0] old_ready;
  output wire mag_re;
  output wire [MAG_ADDR_W-1:0] mag_addr;
  output wire seq_load_valid;
  input wire seq_load_stop;
  output wire seq_load_data;

  // check state slots
  reg [1:0] old_free_q;
  reg [1:0] old_ready_q;
  reg code_q;
  reg [LAYER_W-1:0] pf_layer_q;
  reg pf_slot_q;
  reg [COUNT_W-1:0] pf_iter_q;
  reg pf_load_q;
  reg pf_load_slot_q;
  reg mag_re_q;
  reg [MAG_ADDR_W-1:0] mag_addr_q;

  wire pf_slot;
  wire pf_request;
  wire [LAYER_W-1:0] last_layer;

  // The consumer never stops this channel, so the buffer never fills and its
  // input stop is not read.
  // verilator lint_off UNUSEDSIGNAL
  wire load_in_stop;
  // verilator lint_on UNUSEDSIGNAL

  assign old_ready = old_ready_q;

  // Check state prefetch and write-back on the one-port store. The port is
  // registered, and a finalized layer's state arrives from the check node array
  // in the next cycle, so a finalize takes the port from the prefetch. The
  // prefetch follows the read stream's layers, so its slot flips at every
  // layer and runs on across the iteration wrap as the read stream's does.
  assign pf_slot = pf_slot_q;
  assign last_layer = code_q ? LAST_LAYER_B : LAST_LAYER_A;
  assign pf_request = !finalize && phase_iter && !killed && !converged &&
      (pf_iter_q <= {1'b0, budget}) && old_free_q[pf_slot] && !old_ready_q[pf_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_re_q   <= 1'b0;
      mag_addr_q <= {MAG_ADDR_W{1'b0}};
    end else begin
      mag_re_q   <= pf_request;
      mag_addr_q <= finalize ? finalize_layer : pf_layer_q;
    end
  end

  assign mag_re   = mag_re_q;
  assign mag_addr = mag_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= 1'b0;
    end else if (cgo_take) begin
      code_q <= cgo_code;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_layer_q <= {LAYER_W{1'b0}};
      pf_slot_q <= 1'b0;
      pf_iter_q <= {COUNT_W{1'b0}};
      pf_load_q <= 1'b0;
      pf_load_slot_q <= 1'b0;
      old_free_q <= 2'b11;
      old_ready_q <= 2'b00;
    end else if (cgo_take) begin
      pf_layer_q  <= {LAYER_W{1'b0}};
      pf_slot_q   <= 1'b0;
      pf_iter_q   <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      pf_load_q   <= 1'b0;
      old_free_q  <= 2'b11;
      old_ready_q <= 2'b00;
    end else begin
      pf_load_q <= pf_request;
      pf_load_slot_q <= pf_slot;
      if (pf_request) begin
        old_free_q[pf_slot] <= 1'b0;
        pf_slot_q <= !pf_slot_q;
        if (pf_layer_q == last_layer) begin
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
      if (s4_check_last) begin
        old_free_q[s4_slot] <= 1'b1;
      end
    end
  end

  // The store's read data is in the cycle after the port, so the check node
  // array takes it with the slot one cycle after pf_load_q. old_ready is set one
  // cycle before that, which is safe because a read reaches the array four
  // cycles after its issue.
  mt_eb #(
      .WIDTH(1)
  ) u_load_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pf_load_q),
      .in_stop(load_in_stop),
      .in_data(pf_load_slot_q),
      .out_valid(seq_load_valid),
      .out_stop(seq_load_stop),
      .out_data(seq_load_data)
  );

endmodule

`default_nettype wire
