`default_nettype none

module mt_ctl_chk #(
    parameter int NUM_SLOTS = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [2:0] slot_state[NUM_SLOTS],
    input wire [7:0] slot_tag[NUM_SLOTS],
    input wire [NUM_SLOTS-1:0] slot_bound,
    input wire [3:0] slot_kill_flight[NUM_SLOTS],

    input wire grant_valid,
    input wire grant_stop,
    input wire [2:0] grant_slot,
    input wire sev_valid,
    input wire sev_stop,
    input wire sev_kind,
    input wire [2:0] sev_slot,
    input wire dgo_valid,
    input wire dgo_stop,
    input wire [2:0] dgo_slot,
    input wire ddone_valid,
    input wire ddone_stop,
    input wire [2:0] ddone_slot,
    input wire cgo_valid,
    input wire cgo_stop,
    input wire [2:0] cgo_slot,
    input wire cdone_valid,
    input wire cdone_stop,
    input wire [2:0] cdone_slot,
    input wire cpl_valid,
    input wire cpl_stop,
    input wire [2:0] cpl_slot,
    input wire rel_valid,
    input wire rel_stop,
    input wire [2:0] rel_slot
);

  // slot states, as in the scheduler
  localparam logic [2:0] SS_FREE = 3'd0;
  localparam logic [2:0] SS_FILLING = 3'd1;
  localparam logic [2:0] SS_IN_DET = 3'd3;
  localparam logic [2:0] SS_IN_DEC = 3'd5;
  localparam logic [2:0] SS_DONE = 3'd6;
  localparam logic [2:0] SS_HELD = 3'd7;

  // slot number 7 marks a slotless record
  initial begin
    a_slots_fit :
    assert (NUM_SLOTS < 8)
    else $error("%m: NUM_SLOTS %0d leaves no slot number for slotless records", NUM_SLOTS);
  end

  wire grant_xfer = grant_valid && !grant_stop;
  wire filled_xfer = sev_valid && !sev_stop && sev_kind;
  wire dgo_xfer = dgo_valid && !dgo_stop;
  wire ddone_xfer = ddone_valid && !ddone_stop;
  wire cgo_xfer = cgo_valid && !cgo_stop;
  wire cdone_xfer = cdone_valid && !cdone_stop;
  wire cpl_xfer = cpl_valid && !cpl_stop;
  wire rel_xfer = rel_valid && !rel_stop;

  // tokens held by each unit, counted at the channel transfers
  logic [NUM_SLOTS-1:0] sbf_token;
  logic [NUM_SLOTS-1:0] det_token;
  logic [NUM_SLOTS-1:0] dec_token;
  logic [NUM_SLOTS-1:0] out_token;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbf_token <= '0;
      det_token <= '0;
      dec_token <= '0;
      out_token <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (grant_xfer && int'(grant_slot) == s) sbf_token[s] <= 1'b1;
        if (filled_xfer && int'(sev_slot) == s) sbf_token[s] <= 1'b0;
        if (dgo_xfer && int'(dgo_slot) == s) det_token[s] <= 1'b1;
        if (ddone_xfer && int'(ddone_slot) == s) det_token[s] <= 1'b0;
        if (cgo_xfer && int'(cgo_slot) == s) dec_token[s] <= 1'b1;
        if (cdone_xfer && int'(cdone_slot) == s) dec_token[s] <= 1'b0;
        if (cpl_xfer && int'(cpl_slot) == s) out_token[s] <= 1'b1;
        if (rel_xfer && int'(rel_slot) == s) out_token[s] <= 1'b0;
      end
    end
  end

  // each go and each completion is answered once
  a_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_xfer |-> int'(grant_slot) < NUM_SLOTS && !sbf_token[grant_slot])
  else $error("%m: slot %0d granted while sbuf holds it", grant_slot);

  a_filled_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    filled_xfer |-> int'(sev_slot) < NUM_SLOTS && sbf_token[sev_slot])
  else $error("%m: filled event for slot %0d that sbuf does not hold", sev_slot);

  a_dgo_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    dgo_xfer |-> int'(dgo_slot) < NUM_SLOTS && !det_token[dgo_slot] && det_token == '0)
  else $error("%m: detector go for slot %0d while the detector is busy", dgo_slot);

  a_ddone_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    ddone_xfer |-> int'(ddone_slot) < NUM_SLOTS && det_token[ddone_slot])
  else $error("%m: detector done for slot %0d without a go", ddone_slot);

  a_cgo_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cgo_xfer |-> int'(cgo_slot) < NUM_SLOTS && !dec_token[cgo_slot] && dec_token == '0)
  else $error("%m: decoder go for slot %0d while the decoder is busy", cgo_slot);

  a_cdone_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    cdone_xfer |-> int'(cdone_slot) < NUM_SLOTS && dec_token[cdone_slot])
  else $error("%m: decoder done for slot %0d without a go", cdone_slot);

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_xfer |-> int'(cpl_slot) < NUM_SLOTS && !out_token[cpl_slot])
  else $error("%m: second completion for slot %0d", cpl_slot);

  a_rel_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_xfer |-> int'(rel_slot) < NUM_SLOTS && out_token[rel_slot])
  else $error("%m: release of slot %0d without a completion", rel_slot);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    wire [3:0] owners = {sbf_token[s], det_token[s], dec_token[s], out_token[s]};

    // one owner, and the one the slot table names
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(owners) <= 1)
    else $error("%m: slot %0d held by several units (%b)", s, owners);

    a_sbf_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      sbf_token[s] |-> slot_state[s] == SS_FILLING)
    else $error("%m: sbuf holds slot %0d in state %0d", s, slot_state[s]);

    a_det_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      det_token[s] |-> slot_state[s] == SS_IN_DET)
    else $error("%m: detector holds slot %0d in state %0d", s, slot_state[s]);

    a_dec_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      dec_token[s] |-> slot_state[s] == SS_IN_DEC)
    else $error("%m: decoder holds slot %0d in state %0d", s, slot_state[s]);

    a_out_owner :
    assert property (@(posedge clk) disable iff (!rst_n) out_token[s] |-> slot_state[s] == SS_DONE)
    else $error("%m: output holds slot %0d in state %0d", s, slot_state[s]);

    // free or held only after every unit answered and every kill left
    a_free_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_state[s] == SS_FREE || slot_state[s] == SS_HELD |->
        owners == '0 && slot_kill_flight[s] == '0)
    else
      $error(
          "%m: slot %0d free or held with owners %b, kills in flight %b",
          s,
          owners,
          slot_kill_flight[s]
      );

    // tags of bound slots are unique
    for (genvar t = s + 1; t < NUM_SLOTS; t++) begin : g_pair
      a_tag_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
        slot_bound[s] && slot_bound[t] && slot_state[s] != SS_FREE &&
        slot_state[t] != SS_FREE |-> slot_tag[s] != slot_tag[t])
      else $error("%m: slots %0d and %0d both bound to tag %0d", s, t, slot_tag[s]);
    end

    c_held :
    cover property (@(posedge clk) disable iff (!rst_n) slot_state[s] == SS_HELD);
  end

endmodule

`default_nettype wire
