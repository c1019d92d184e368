`default_nettype none

module mt_sched_lms_chk #(
    parameter int NUM_SLOTS = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [3:0] slot_state[NUM_SLOTS],
    input wire [NUM_SLOTS-1:0] slot_bound,
    input wire [NUM_SLOTS-1:0] slot_killed,
    input wire [NUM_SLOTS-1:0] slot_cpl_pend,
    input wire [NUM_SLOTS-1:0] slot_recovery,
    input wire [3:0] slot_kill_pend[NUM_SLOTS],
    input wire [3:0] slot_kill_flight[NUM_SLOTS],
    input wire [7:0] busy_map,
    input wire [7:0] held_map,

    input wire sev_valid,
    input wire sev_stop,
    input wire sev_kind,
    input wire [2:0] sev_slot,
    input wire [1:0] sev_mode,
    input wire [7:0] sev_version,
    input wire cpl_valid,
    input wire cpl_stop,
    input wire [2:0] cpl_slot,
    input wire [7:0] cpl_version,
    input wire cpl_normal,
    input wire [1:0] cpl_mode,
    input wire rel_valid,
    input wire rel_stop,
    input wire [25:0] rel_data,
    input wire go_valid,
    input wire go_stop,
    input wire [83:0] go_data,
    input wire done_valid,
    input wire done_stop,
    input wire [2:0] done_slot
);

  localparam logic [3:0] SS_FREE = 4'd0;
  localparam logic [3:0] SS_DONE = 4'd6;
  localparam logic [3:0] SS_TRAIN = 4'd8;

  // field views of the release and the go
  wire [2:0] rel_slot = rel_data[2:0];
  wire rel_train = rel_data[3];
  wire [20:0] rel_fields = rel_data[24:4];
  wire [2:0] go_slot = go_data[2:0];
  wire [20:0] go_fields = go_data[23:3];

  wire start_xfer = sev_valid && !sev_stop && !sev_kind;
  wire cpl_xfer = cpl_valid && !cpl_stop;
  wire rel_xfer = rel_valid && !rel_stop;
  wire go_xfer = go_valid && !go_stop;
  wire done_xfer = done_valid && !done_stop;

  // releases that train, with their fields, and the gos held by mt_lms
  logic [NUM_SLOTS-1:0] train_released;
  logic [20:0] train_fields[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] lms_token;
  logic [7:0] shadow_version[NUM_SLOTS];
  logic [1:0] shadow_mode[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_released <= '0;
      lms_token <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (rel_xfer && int'(rel_slot) == s) train_released[s] <= rel_train;
        if (go_xfer && int'(go_slot) == s) begin
          train_released[s] <= 1'b0;
          lms_token[s] <= 1'b1;
        end
        if (done_xfer && int'(done_slot) == s) lms_token[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (rel_xfer && int'(rel_slot) == s) train_fields[s] <= rel_fields;
      if (start_xfer && int'(sev_slot) == s) begin
        shadow_version[s] <= sev_version;
        shadow_mode[s] <= sev_mode;
      end
    end
  end

  a_done_stop_low :
  assert property (@(posedge clk) disable iff (!rst_n) !done_stop)
  else $error("%m: the done channel of mt_lms was stopped");

  a_go_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    go_xfer |-> int'(go_slot) < NUM_SLOTS && train_released[go_slot] && !lms_token[go_slot] &&
      slot_state[go_slot] == SS_TRAIN)
  else $error("%m: go to mt_lms for slot %0d without a release that trains", go_slot);

  a_go_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    go_xfer && int'(go_slot) < NUM_SLOTS |-> go_fields == train_fields[go_slot])
  else $error("%m: go of slot %0d carries other readers, step or epoch than its release", go_slot);

  a_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_xfer |-> int'(done_slot) < NUM_SLOTS && lms_token[done_slot])
  else $error("%m: done from mt_lms for slot %0d without a go", done_slot);

  a_cpl_not_training :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_xfer |-> int'(cpl_slot) < NUM_SLOTS && slot_state[cpl_slot] != SS_TRAIN &&
      !lms_token[cpl_slot])
  else $error("%m: completion of slot %0d while it trains", cpl_slot);

  // the shadow's version and mode, none for a recovery job
  a_cpl_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_xfer && int'(cpl_slot) < NUM_SLOTS |->
      cpl_normal == !slot_recovery[cpl_slot] &&
      cpl_version == (slot_recovery[cpl_slot] ? 8'd0 : shadow_version[cpl_slot]) &&
      (slot_recovery[cpl_slot] || cpl_mode == shadow_mode[cpl_slot]))
  else $error("%m: completion of slot %0d with version %0d, normal %b, mode %0d",
              cpl_slot, cpl_version, cpl_normal, cpl_mode);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    wire training = slot_state[s] == SS_TRAIN;
    wire done_state = slot_state[s] == SS_DONE;
    wire free_state = slot_state[s] == SS_FREE;

    // the state and the done of the cycle before
    logic was_training;
    logic was_done;
    logic done_seen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        was_training <= 1'b0;
        was_done <= 1'b0;
        done_seen <= 1'b0;
      end else begin
        was_training <= training;
        was_done <= done_state;
        done_seen <= done_xfer && int'(done_slot) == s;
      end
    end

    // no completion, kill, killed bit or tag while training
    a_train_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      training |-> !slot_cpl_pend[s] && !slot_killed[s] && !slot_bound[s] &&
        slot_kill_pend[s] == '0 && slot_kill_flight[s] == '0)
    else $error("%m: slot %0d trains with a completion, a kill or a tag", s);

    a_train_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      training && !was_training |-> was_done && train_released[s])
    else $error("%m: slot %0d entered training without a release that trains", s);

    a_train_left_on_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      !training && was_training |-> done_seen && free_state)
    else $error("%m: slot %0d left training without a done", s);

    a_train_released :
    assert property (@(posedge clk) disable iff (!rst_n)
      training |-> train_released[s] || lms_token[s])
    else $error("%m: slot %0d trains with no release that trains and no go", s);

    a_lms_owner :
    assert property (@(posedge clk) disable iff (!rst_n) lms_token[s] |-> training)
    else $error("%m: mt_lms holds slot %0d in state %0d", s, slot_state[s]);

    a_train_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      train_released[s] |-> slot_state[s] == SS_DONE || training)
    else $error("%m: slot %0d released to train left for state %0d", s, slot_state[s]);

    // STATUS shows training as busy and not held
    a_train_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      was_training |-> busy_map[s] && !held_map[s])
    else $error("%m: slot %0d in training not shown busy", s);

    c_training :
    cover property (@(posedge clk) disable iff (!rst_n) was_training && free_state);
  end

endmodule

`default_nettype wire
