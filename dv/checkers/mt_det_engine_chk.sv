`default_nettype none

module mt_det_engine_chk (
    clk,
    rst_n,
    alpha_re,
    alpha_raddr,
    alpha_we,
    alpha_waddr,
    alpha_use,
    mode,
    reader_enable,
    metric_busy,
    clock_en,
    empty,
    empty_next,
    valids,
    inputs_valid,
    issue_inputs_valid,
    output_taken,
    static_inputs,
    copy_sources
);

  `include "mt_params.vh"

  parameter int ADDRESS_W = 7;
  parameter int VALIDS = 1;
  parameter int STATIC_W = 1;
  parameter int COPY_SOURCE_W = 1;

  input wire clk;
  input wire rst_n;
  input wire alpha_re;
  input wire [ADDRESS_W-1:0] alpha_raddr;
  input wire alpha_we;
  input wire [ADDRESS_W-1:0] alpha_waddr;
  input wire alpha_use;
  input wire [MODE_W-1:0] mode;
  input wire [READERS-1:0] reader_enable;
  input wire metric_busy;
  input wire clock_en;
  input wire empty;
  input wire empty_next;
  input wire [VALIDS-1:0] valids;
  input wire inputs_valid;
  input wire issue_inputs_valid;
  input wire output_taken;
  input wire [STATIC_W-1:0] static_inputs;
  input wire [COPY_SOURCE_W-1:0] copy_sources;

  logic [READERS-1:0] expected_enable;
  logic gate_open_q;
  logic [STATIC_W-1:0] static_inputs_q;
  logic [COPY_SOURCE_W-1:0] copy_sources_q;
  logic inputs_fresh_q;
  logic copies_fresh_q;
  logic inputs_fresh;
  logic copies_fresh;
  logic holds_work;

  // The register file gives no data for a read of the word written on the same
  // edge, and read data only in the cycle after a read.
  a_alpha_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      alpha_re && alpha_we |-> alpha_raddr != alpha_waddr)
  else $error("%m: alpha store read and write of address %0d in one cycle", alpha_raddr);

  a_alpha_read_use :
  assert property (@(posedge clk) disable iff (!rst_n) alpha_use |-> $past(alpha_re))
  else $error("%m: alpha read data used without a read in the cycle before");

  // Branch metrics in flight take the readers of the pass mode, and mode 3
  // acts as reader 0 alone.
  assign expected_enable = (mode == MODE_READER1) ? 2'b10 : (mode == MODE_JOINT) ? 2'b11 : 2'b01;

  a_mode_readers :
  assert property (@(posedge clk) disable iff (!rst_n)
      metric_busy |-> reader_enable == expected_enable)
  else $error("%m: readers %b in the branch metric, mode %0d", reader_enable, mode);

  a_mode_steady :
  assert property (@(posedge clk) disable iff (!rst_n) metric_busy |-> $stable(mode))
  else $error("%m: mode changed while branch metrics were in flight");

  // The gate latches clock_en while the clock is low, so clock_en in a cycle
  // opens or closes the gate at the edge that ends it.
  assign holds_work = |valids;

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == !holds_work)
  else $error("%m: empty %b with valid bits %b", empty, valids);

  a_empty_next_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(issue_inputs_valid) |-> empty == $past(empty_next))
  else $error("%m: empty %b, one cycle after empty_next %b", empty, $past(empty_next));

  a_issue_fills :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(issue_inputs_valid) |-> !empty)
  else $error("%m: empty one cycle after an issue input");

  a_no_input_gated :
  assert property (@(posedge clk) disable iff (!rst_n) inputs_valid |-> clock_en)
  else $error("%m: engine input valid in a cycle whose edge is gated");

  a_no_output_gated :
  assert property (@(posedge clk) disable iff (!rst_n) output_taken |-> clock_en)
  else $error("%m: sub-window taken in a cycle whose edge is gated");

  a_gate_closes_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !clock_en |-> !holds_work)
  else $error("%m: gate closed with valid bits %b", valids);

  // Each local copy of a quasi-static value is fresh once a gated edge has
  // passed since the value last changed. The engine inputs are copied into the
  // engine, and some of those copies again into its units.
  assign inputs_fresh = (static_inputs == static_inputs_q) && (gate_open_q || inputs_fresh_q);
  assign copies_fresh = (copy_sources == copy_sources_q) && (gate_open_q || copies_fresh_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_open_q <= 1'b0;
      static_inputs_q <= '0;
      copy_sources_q <= '0;
      inputs_fresh_q <= 1'b0;
      copies_fresh_q <= 1'b0;
    end else begin
      gate_open_q <= clock_en;
      static_inputs_q <= static_inputs;
      copy_sources_q <= copy_sources;
      inputs_fresh_q <= inputs_fresh;
      copies_fresh_q <= copies_fresh;
    end
  end

  a_copies_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) holds_work |-> inputs_fresh && copies_fresh)
  else
    $error(
        "%m: pass parameters in use before their copies saw a gated edge (inputs %b, units %b)",
        inputs_fresh,
        copies_fresh
    );

endmodule

`default_nettype wire
