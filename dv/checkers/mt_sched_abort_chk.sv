`default_nettype none

module mt_sched_abort_chk #(
    parameter int NUM_SLOTS = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [7:0] slot_tag[NUM_SLOTS],
    input wire [NUM_SLOTS-1:0] slot_killed,
    input wire [NUM_SLOTS-1:0] ev_abort,
    input wire cmd_valid,
    input wire cmd_stop,
    input wire [1:0] cmd_kind,
    input wire [7:0] cmd_tag,
    input wire rel_valid,
    input wire rel_stop,
    input wire [2:0] rel_slot,
    input wire rel_aborted
);

  localparam logic [1:0] CMD_ABORT = 2'd2;

  wire cmd_abort = cmd_valid && !cmd_stop && cmd_kind == CMD_ABORT;
  wire rel_xfer = rel_valid && !rel_stop;

  // The output cuts a packet by the tag of an ABORT, so its slot can be
  // released and taken again before the abort command reaches the table. Such
  // a slot waits for the command of its old tag, which must not hit it.
  logic [NUM_SLOTS-1:0] cut_free_q;
  logic [7:0] cut_tag_q[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_free_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        cut_tag_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (cmd_abort && cmd_tag == cut_tag_q[s]) begin
          cut_free_q[s] <= 1'b0;
        end
        if (rel_xfer && rel_slot == s && rel_aborted && !slot_killed[s] &&
            !(cmd_abort && cmd_tag == slot_tag[s])) begin
          cut_free_q[s] <= 1'b1;
          cut_tag_q[s]  <= slot_tag[s];
        end
      end
    end
  end

  a_late_abort :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_abort & cut_free_q) == '0);

endmodule

`default_nettype wire
