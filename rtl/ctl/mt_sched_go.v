`default_nettype none

module mt_sched_go #(
    parameter NUM_SLOTS = 6
) (
    clk,
    rst_n,
    slot_state_bus,
    slot_killed,
    slot_seq_bus,
    slot_pset_bus,
    slot_ewin_bus,
    slot_pass_bus,
    slot_iters_bus,
    slot_code_bus,
    det_ddone_valid,
    dec_cdone_valid,
    sch_dgo_valid,
    sch_dgo_stop,
    sch_dgo_data,
    sch_cgo_valid,
    sch_cgo_stop,
    sch_cgo_data,
    ev_dgo,
    ev_cgo,
    cgo_final
);

  `include "mt_params.vh"
  `include "mt_sched_states.vh"

  input wire clk;
  input wire rst_n;

  input wire [NUM_SLOTS*SLOT_STATE_W-1:0] slot_state_bus;
  input wire [NUM_SLOTS-1:0] slot_killed;
  input wire [NUM_SLOTS*SEQ_W-1:0] slot_seq_bus;
  input wire [NUM_SLOTS*PSET_W-1:0] slot_pset_bus;
  input wire [NUM_SLOTS*EWIN_W-1:0] slot_ewin_bus;
  input wire [NUM_SLOTS*PASS_W-1:0] slot_pass_bus;
  input wire [NUM_SLOTS*ITER_W-1:0] slot_iters_bus;
  input wire [NUM_SLOTS*CODE_SEL_W-1:0] slot_code_bus;

  input wire det_ddone_valid;
  input wire dec_cdone_valid;

  output wire sch_dgo_valid;
  input wire sch_dgo_stop;
  output wire [DGO_W-1:0] sch_dgo_data;

  output wire sch_cgo_valid;
  input wire sch_cgo_stop;
  output wire [CGO_W-1:0] sch_cgo_data;

  output reg [NUM_SLOTS-1:0] ev_dgo;
  output reg [NUM_SLOTS-1:0] ev_cgo;
  output wire cgo_final;

  localparam SLOT_INDEX_W = NUM_SLOTS > 2 ? $clog2(NUM_SLOTS) : 1;

  integer i;
  integer j;
  genvar s;

  // slot table fields
  wire [SLOT_STATE_W-1:0] slot_state[0:NUM_SLOTS-1];
  wire [SEQ_W-1:0] slot_seq[0:NUM_SLOTS-1];
  wire [PSET_W-1:0] slot_pset[0:NUM_SLOTS-1];
  wire [EWIN_W-1:0] slot_ewin[0:NUM_SLOTS-1];
  wire [PASS_W-1:0] slot_pass[0:NUM_SLOTS-1];
  wire [ITER_W-1:0] slot_iters[0:NUM_SLOTS-1];
  wire [CODE_SEL_W-1:0] slot_code[0:NUM_SLOTS-1];
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_field
      assign slot_state[s] = slot_state_bus[s*SLOT_STATE_W+:SLOT_STATE_W];
      assign slot_seq[s]   = slot_seq_bus[s*SEQ_W+:SEQ_W];
      assign slot_pset[s]  = slot_pset_bus[s*PSET_W+:PSET_W];
      assign slot_ewin[s]  = slot_ewin_bus[s*EWIN_W+:EWIN_W];
      assign slot_pass[s]  = slot_pass_bus[s*PASS_W+:PASS_W];
      assign slot_iters[s] = slot_iters_bus[s*ITER_W+:ITER_W];
      assign slot_code[s]  = slot_code_bus[s*CODE_SEL_W+:CODE_SEL_W];
    end
  endgenerate

  // sequence age, a before b, over a window of half the number space
  function older;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] diff;
    begin
      diff  = a - b;
      older = diff[SEQ_W-1];
    end
  endfunction

  // a zero cap or budget field counts as one
  function [ITER_W-1:0] at_least_one;
    input [ITER_W-1:0] value;
    begin
      at_least_one = value == {ITER_W{1'b0}} ? {{(ITER_W - 1) {1'b0}}, 1'b1} : value;
    end
  endfunction

  // oldest waiting slot for the detector and for the decoder
  reg [NUM_SLOTS-1:0] wait_det;
  reg [NUM_SLOTS-1:0] wait_dec;
  reg [NUM_SLOTS-1:0] oldest_det;
  reg [NUM_SLOTS-1:0] oldest_dec;
  reg ahead;
  always @* begin
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      wait_det[i] = slot_state[i] == SS_WAIT_DET && !slot_killed[i];
      wait_dec[i] = slot_state[i] == SS_WAIT_DEC && !slot_killed[i];
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      oldest_det[i] = wait_det[i];
      oldest_dec[i] = wait_dec[i];
      for (j = 0; j < NUM_SLOTS; j = j + 1) begin
        ahead = older(slot_seq[j], slot_seq[i]) || slot_seq[j] == slot_seq[i] && j < i;
        if (j != i && wait_det[j] && ahead) begin
          oldest_det[i] = 1'b0;
        end
        if (j != i && wait_dec[j] && ahead) begin
          oldest_dec[i] = 1'b0;
        end
      end
    end
  end

  // No slot is oldest when the waiting numbers lie more than half the space
  // apart. The lowest waiting slot is taken then, to keep the unit going.
  reg [SLOT_W-1:0] oldest_det_slot;
  reg [SLOT_W-1:0] oldest_dec_slot;
  always @* begin
    oldest_det_slot = {SLOT_W{1'b0}};
    oldest_dec_slot = {SLOT_W{1'b0}};
    for (i = NUM_SLOTS - 1; i >= 0; i = i - 1) begin
      if (wait_det[i]) begin
        oldest_det_slot = i[SLOT_W-1:0];
      end
      if (wait_dec[i]) begin
        oldest_dec_slot = i[SLOT_W-1:0];
      end
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      if (oldest_det[i]) begin
        oldest_det_slot = i[SLOT_W-1:0];
      end
      if (oldest_dec[i]) begin
        oldest_dec_slot = i[SLOT_W-1:0];
      end
    end
  end

  // The pick is registered and checked again before the go, since the slot
  // may have been aborted in between.
  reg det_busy_q;
  reg det_pick_q;
  reg [SLOT_W-1:0] det_pick_slot_q;
  reg dec_busy_q;
  reg dec_pick_q;
  reg [SLOT_W-1:0] dec_pick_slot_q;
  wire dgo_in_stop;
  wire cgo_in_stop;
  wire [SLOT_INDEX_W-1:0] det_pick = det_pick_slot_q[SLOT_INDEX_W-1:0];
  wire [SLOT_INDEX_W-1:0] dec_pick = dec_pick_slot_q[SLOT_INDEX_W-1:0];

  // reads by slot index stop at the last slot
  wire det_pick_live = det_pick < NUM_SLOTS ? slot_state[det_pick] == SS_WAIT_DET &&
      !slot_killed[det_pick] : 1'b0;
  wire dec_pick_live = dec_pick < NUM_SLOTS ? slot_state[dec_pick] == SS_WAIT_DEC &&
      !slot_killed[dec_pick] : 1'b0;
  wire dgo_push = det_pick_q && det_pick_live && !dgo_in_stop;
  wire cgo_push = dec_pick_q && dec_pick_live && !cgo_in_stop;

  // detector go
  wire [DET_PARAM_W-1:0] det_param = det_pick < NUM_SLOTS ?
      slot_pset[det_pick][DET_PARAM_W-1:0] : {DET_PARAM_W{1'b0}};
  wire [PASS_W-1:0] det_pass = det_pick < NUM_SLOTS ? slot_pass[det_pick] + 1'b1 : {PASS_W{1'b0}};
  wire [EWIN_W-1:0] det_ewin = det_pick < NUM_SLOTS ? slot_ewin[det_pick] : {EWIN_W{1'b0}};

  reg [DGO_W-1:0] dgo_data;
  always @* begin
    dgo_data = {DGO_W{1'b0}};
    dgo_data[DGO_SLOT_LSB+:SLOT_W] = det_pick_slot_q;
    dgo_data[DGO_PASS_LSB+:PASS_W] = det_pass;
    dgo_data[DGO_PARAM_LSB+:DET_PARAM_W] = det_param;
    dgo_data[DGO_EWIN_LSB+:EWIN_W] = det_ewin;
  end

  // decoder go
  wire [PSET_W-DET_PARAM_W-1:0] dec_pset = dec_pick < NUM_SLOTS ?
      slot_pset[dec_pick][PSET_W-1:DET_PARAM_W] : {(PSET_W - DET_PARAM_W) {1'b0}};
  wire [PASS_W-1:0] dec_pass = dec_pick < NUM_SLOTS ? slot_pass[dec_pick] : {PASS_W{1'b0}};
  wire [ITER_W-1:0] dec_iters = dec_pick < NUM_SLOTS ? slot_iters[dec_pick] : {ITER_W{1'b0}};
  wire [PASS_W-1:0] pass_field = dec_pset[PS_PASS_CAP_LSB-DET_PARAM_W+:PASS_W];
  wire [PASS_W-1:0] pass_cap = pass_field == {PASS_W{1'b0}} ? {{(PASS_W - 1) {1'b0}}, 1'b1} :
      pass_field;
  wire [ITER_W-1:0] iter_cap = at_least_one(dec_pset[PS_ITER_CAP_LSB-DET_PARAM_W+:ITER_W]);
  wire [ITER_W-1:0] budget_cap = at_least_one(dec_pset[PS_BUDGET_LSB-DET_PARAM_W+:ITER_W]);
  wire [ITER_W-1:0] iters_left = iter_cap - dec_iters;
  wire budget_covers = budget_cap >= iters_left;
  wire [ITER_W-1:0] dec_budget = budget_covers ? iters_left : budget_cap;
  wire dec_final = dec_pass == pass_cap || budget_covers;

  // the offset of the sector's code
  wire [CODE_SEL_W-1:0] dec_code = dec_pick < NUM_SLOTS ? slot_code[dec_pick] : CODE_SEL_A;
  wire [OFFSET_W-1:0] dec_offset = dec_code == CODE_SEL_B ?
      dec_pset[PS_OFFSET_B_LSB-DET_PARAM_W+:OFFSET_W] : dec_pset[PS_OFFSET_LSB-DET_PARAM_W+:OFFSET_W];
  wire [CGO_W-1:0] cgo_data = {dec_code, dec_offset, dec_final, dec_budget, dec_pass, dec_pick_slot_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_busy_q <= 1'b0;
      det_pick_q <= 1'b0;
      det_pick_slot_q <= {SLOT_W{1'b0}};
      dec_busy_q <= 1'b0;
      dec_pick_q <= 1'b0;
      dec_pick_slot_q <= {SLOT_W{1'b0}};
    end else begin
      if (det_pick_q && (dgo_push || !det_pick_live)) begin
        det_pick_q <= 1'b0;
      end else if (!det_pick_q && !det_busy_q && |wait_det) begin
        det_pick_q <= 1'b1;
        det_pick_slot_q <= oldest_det_slot;
      end
      if (dgo_push) begin
        det_busy_q <= 1'b1;
      end else if (det_ddone_valid) begin
        det_busy_q <= 1'b0;
      end

      if (dec_pick_q && (cgo_push || !dec_pick_live)) begin
        dec_pick_q <= 1'b0;
      end else if (!dec_pick_q && !dec_busy_q && |wait_dec) begin
        dec_pick_q <= 1'b1;
        dec_pick_slot_q <= oldest_dec_slot;
      end
      if (cgo_push) begin
        dec_busy_q <= 1'b1;
      end else if (dec_cdone_valid) begin
        dec_busy_q <= 1'b0;
      end
    end
  end

  mt_eb #(
      .WIDTH(DGO_W)
  ) u_dgo_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(det_pick_q && det_pick_live),
      .in_stop(dgo_in_stop),
      .in_data(dgo_data),
      .out_valid(sch_dgo_valid),
      .out_stop(sch_dgo_stop),
      .out_data(sch_dgo_data)
  );

  mt_eb #(
      .WIDTH(CGO_W)
  ) u_cgo_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dec_pick_q && dec_pick_live),
      .in_stop(cgo_in_stop),
      .in_data(cgo_data),
      .out_valid(sch_cgo_valid),
      .out_stop(sch_cgo_stop),
      .out_data(sch_cgo_data)
  );

  assign cgo_final = dec_final;

  always @* begin
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      ev_dgo[i] = dgo_push && det_pick_slot_q == i[SLOT_W-1:0];
      ev_cgo[i] = cgo_push && dec_pick_slot_q == i[SLOT_W-1:0];
    end
  end

endmodule

`default_nettype wire
