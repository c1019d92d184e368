`default_nettype none

// queue, done, publish and answer bookkeeping of the adaptation unit
module mt_lms_chk (
    input wire clk,
    input wire rst_n,

    input wire        sch_lms_go_valid,
    input wire        sch_lms_go_stop,
    input wire [84:0] sch_lms_go_data,
    input wire        lms_done_valid,
    input wire        lms_done_stop,
    input wire [ 2:0] lms_done_data,
    input wire        lms_place_free,
    input wire        lms_training,

    input wire         lms_smp_req_valid,
    input wire         lms_smp_req_stop,
    input wire [ 13:0] lms_smp_req_data,
    input wire         sbf_lsmp_rsp_valid,
    input wire         sbf_lsmp_rsp_stop,
    input wire [447:0] sbf_lsmp_rsp_data,
    input wire         lms_hd_req_valid,
    input wire         lms_hd_req_stop,
    input wire [ 10:0] lms_hd_req_data,
    input wire         sbf_lhd_rsp_valid,
    input wire         sbf_lhd_rsp_stop,
    input wire [255:0] sbf_lhd_rsp_data,

    input wire         lms_pub_valid,
    input wire         lms_pub_stop,
    input wire [177:0] lms_pub_data,
    input wire         reg_lan_valid,
    input wire         reg_lan_stop,
    input wire [163:0] reg_lan_data,

    input wire [1:0] queue_count,
    input wire commit
);

  `include "mt_params.vh"

  localparam int HELD_MAX = LMS_PLACES;

  wire go_xfer = sch_lms_go_valid && !sch_lms_go_stop;
  wire done_xfer = lms_done_valid && !lms_done_stop;
  wire pub_xfer = lms_pub_valid && !lms_pub_stop;
  wire lan_answer = reg_lan_valid && reg_lan_data[LAN_KIND_LSB] == LAN_KIND_ANSWER;

  // sectors held from the accepted go to the taken done, slots in go order
  logic [2:0] held_q;
  logic [SLOT_W-1:0] slot_q[0:7];
  logic [2:0] slot_count_q;
  logic answer_wait_q;
  logic [2:0] answers_q;
  logic done_xfer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      done_xfer_q <= 1'b0;
      slot_count_q <= '0;
      answer_wait_q <= 1'b0;
      answers_q <= '0;
    end else begin
      held_q <= held_q + 3'(go_xfer) - 3'(done_xfer);
      done_xfer_q <= done_xfer;
      if (done_xfer) begin
        for (int i = 0; i < 7; i++) begin
          slot_q[i] <= slot_q[i+1];
        end
      end
      if (go_xfer) begin
        slot_q[slot_count_q-3'(done_xfer)] <= sch_lms_go_data[LGO_SLOT_LSB+:SLOT_W];
      end
      slot_count_q <= slot_count_q + 3'(go_xfer) - 3'(done_xfer);
      if (pub_xfer) begin
        answer_wait_q <= 1'b1;
      end else if (lan_answer) begin
        answer_wait_q <= 1'b0;
      end
      answers_q <= answers_q + 3'(lan_answer) - 3'(done_xfer);
    end
  end

  // handshakes
  mt_chan_chk #(.WIDTH(LGO_W)) u_go_chk (
      .clk(clk), .rst_n(rst_n), .valid(sch_lms_go_valid), .stop(sch_lms_go_stop), .data(sch_lms_go_data));
  mt_chan_chk #(.WIDTH(LDN_W)) u_done_chk (
      .clk(clk), .rst_n(rst_n), .valid(lms_done_valid), .stop(lms_done_stop), .data(lms_done_data));
  mt_chan_chk #(.WIDTH(LSR_W)) u_smp_req_chk (
      .clk(clk), .rst_n(rst_n), .valid(lms_smp_req_valid), .stop(lms_smp_req_stop), .data(lms_smp_req_data));
  mt_chan_chk #(.WIDTH(SMP_WORD_W)) u_smp_rsp_chk (
      .clk(clk), .rst_n(rst_n), .valid(sbf_lsmp_rsp_valid), .stop(sbf_lsmp_rsp_stop), .data(sbf_lsmp_rsp_data));
  mt_chan_chk #(.WIDTH(HD_REQ_W)) u_hd_req_chk (
      .clk(clk), .rst_n(rst_n), .valid(lms_hd_req_valid), .stop(lms_hd_req_stop), .data(lms_hd_req_data));
  mt_chan_chk #(.WIDTH(HD_WORD_W)) u_hd_rsp_chk (
      .clk(clk), .rst_n(rst_n), .valid(sbf_lhd_rsp_valid), .stop(sbf_lhd_rsp_stop), .data(sbf_lhd_rsp_data));
  mt_chan_chk #(.WIDTH(LPB_W)) u_pub_chk (
      .clk(clk), .rst_n(rst_n), .valid(lms_pub_valid), .stop(lms_pub_stop), .data(lms_pub_data));
  mt_chan_chk #(.WIDTH(LAN_W)) u_lan_chk (
      .clk(clk), .rst_n(rst_n), .valid(reg_lan_valid), .stop(reg_lan_stop), .data(reg_lan_data));

  // queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= 3'(HELD_MAX))
  else $error("%m: %0d sectors held", held_q);

  // a place is free only once its done has been taken
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(queue_count) == held_q)
  else $error("%m: %0d places taken, %0d sectors held", queue_count, held_q);

  a_go_stop_full :
  assert property (@(posedge clk) disable iff (!rst_n) sch_lms_go_stop == (queue_count == LMS_PLACES))
  else $error("%m: go stopped with %0d places taken", queue_count);

  a_training_level :
  assert property (@(posedge clk) disable iff (!rst_n) lms_training == (held_q != 3'd0))
  else $error("%m: training is %b with %0d sectors held", lms_training, held_q);

  // LAN is taken in every cycle
  a_lan_never_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_lan_stop)
  else $error("%m: LAN stopped");

  // one done per go and answer, in go order, and the freed place a cycle after the done
  a_done_has_go :
  assert property (@(posedge clk) disable iff (!rst_n) lms_done_valid |-> held_q != 0)
  else $error("%m: done without a go");

  a_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lms_done_valid |-> lms_done_data == slot_q[0])
  else $error("%m: done for slot %0d, the oldest go was slot %0d", lms_done_data, slot_q[0]);

  a_place_free_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) lms_place_free == done_xfer_q)
  else $error("%m: lms_place_free %b after a done transfer %b", lms_place_free, done_xfer_q);

  a_done_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) lms_done_valid |-> answers_q != 0)
  else $error("%m: done without an answer");

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) answers_q <= 3'd1)
  else $error("%m: %0d answers without a done", answers_q);

  // publish and answer
  a_no_publish_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) lms_pub_valid |-> !answer_wait_q)
  else $error("%m: publish while an answer is pending");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lan_answer |-> answer_wait_q)
  else $error("%m: answer without a publish");

  a_commit_on_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> $past(lan_answer && reg_lan_data[LAN_LANDED_LSB] && answer_wait_q))
  else $error("%m: state committed without a landed answer");

  a_publish_readers :
  assert property (@(posedge clk) disable iff (!rst_n)
      lms_pub_valid |-> lms_pub_data[LPB_READERS_LSB+:READERS] != '0)
  else $error("%m: publish for no reader");

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == LMS_PLACES && sch_lms_go_valid);

  c_answer_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) lan_answer && !reg_lan_data[LAN_LANDED_LSB]);

endmodule

// the adaptation state changes only on a landing or a seed
module mt_lms_upd_chk #(
    parameter int Q_W = 13
) (
    input wire clk,
    input wire rst_n,
    input wire commit,
    input wire [1:0] commit_readers,
    input wire seed,
    input wire [1:0] seed_readers,
    input wire reading,
    input wire [2*8*Q_W-1:0] state1,
    input wire [2*8*Q_W-1:0] state2
);

  // The checker keeps its own copy of the state and of the permission, so
  // that the comparison does not depend on when the simulator samples the
  // state of a bound instance.
  for (genvar reader = 0; reader < 2; reader++) begin : g_reader
    wire [2*8*Q_W-1:0] coefficients = {state2[reader*8*Q_W+:8*Q_W], state1[reader*8*Q_W+:8*Q_W]};
    logic [2*8*Q_W-1:0] coefficients_q;
    logic allowed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coefficients_q <= '0;
        allowed_q <= 1'b0;
      end else begin
        coefficients_q <= coefficients;
        allowed_q <= commit && commit_readers[reader] || seed && seed_readers[reader];
      end
    end

    a_state_on_landing :
    assert property (@(posedge clk) disable iff (!rst_n) coefficients != coefficients_q |-> allowed_q)
    else $error("%m: state of reader %0d changed without a landing or a seed", reader);
  end

  a_commit_not_reading :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !reading)
  else $error("%m: landing while an update reads the state");

endmodule

`default_nettype wire
