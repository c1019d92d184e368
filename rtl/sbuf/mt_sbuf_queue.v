`default_nettype none

module mt_sbuf_queue #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter PORTS   = 2,
    parameter AHEAD_W = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       first_valid,
    output wire                       first_stop,
    input  wire [          WIDTH-1:0] first_data,
    input  wire [        AHEAD_W-1:0] first_ahead,
    input  wire                       second_valid,
    output wire                       second_stop,
    input  wire [          WIDTH-1:0] second_data,
    input  wire [        AHEAD_W-1:0] second_ahead,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire [  $clog2(DEPTH)-1:0] head_index,
    output wire [          WIDTH-1:0] head,
    output wire [        AHEAD_W-1:0] head_ahead,
    output wire [    DEPTH*WIDTH-1:0] entries,
    output wire [          DEPTH-1:0] first_load,
    output wire [          DEPTH-1:0] second_load,
    input  wire                       ahead_step,
    input  wire                       pop
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] ROOM_LIMIT = DEPTH - PORTS;
  localparam [PTR_W+1:0] WRAP = DEPTH;

  reg  [  WIDTH-1:0] entry_q     [0:DEPTH-1];
  reg  [AHEAD_W-1:0] ahead_q     [0:DEPTH-1];
  reg  [  PTR_W-1:0] write_ptr_q;
  reg  [  PTR_W-1:0] read_ptr_q;
  reg  [COUNT_W-1:0] count_q;
  reg                stop_q;

  wire               first_push;
  wire               second_push;
  wire               popped;
  wire [  PTR_W-1:0] second_ptr;
  wire [COUNT_W-1:0] count_next;

  function [PTR_W-1:0] advance;
    input [PTR_W-1:0] ptr;
    input [1:0] step;
    reg [PTR_W+1:0] sum;
    // verilator lint_off UNUSEDSIGNAL
    reg [PTR_W+1:0] wrapped;
    // verilator lint_on UNUSEDSIGNAL
    begin
      sum = {2'b00, ptr} + {{PTR_W{1'b0}}, step};
      wrapped = (sum >= WRAP) ? sum - WRAP : sum;
      advance = wrapped[PTR_W-1:0];
    end
  endfunction

  // Both stops are one flop, set when a push on every port could overflow,
  // so a stop never depends on the requests of its own cycle.
  assign first_stop = stop_q;
  assign second_stop = stop_q;
  assign count = count_q;
  assign head_index = read_ptr_q;

  // A depth that is not a power of two leaves pointer values past the last
  // entry. The pointers never take them, and the guard keeps the read in range.
  generate
    if (DEPTH == (1 << PTR_W)) begin : g_full
      assign head = entry_q[read_ptr_q];
      assign head_ahead = ahead_q[read_ptr_q];
    end else begin : g_partial
      localparam [PTR_W:0] LIMIT = DEPTH[PTR_W:0];

      assign head = ({1'b0, read_ptr_q} < LIMIT) ? entry_q[read_ptr_q] : entry_q[DEPTH-1];
      assign head_ahead = ({1'b0, read_ptr_q} < LIMIT) ? ahead_q[read_ptr_q] : ahead_q[DEPTH-1];
    end
  endgenerate

  assign first_push = first_valid && !stop_q;
  assign second_push = second_valid && !stop_q;
  assign popped = pop && (count_q != {COUNT_W{1'b0}});
  assign second_ptr = advance(write_ptr_q, {1'b0, first_push});
  assign count_next = count_q - {{(COUNT_W - 1) {1'b0}}, popped} +
      {{(COUNT_W - 1) {1'b0}}, first_push} + {{(COUNT_W - 1) {1'b0}}, second_push};

  // pointers, count and stop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q  <= {PTR_W{1'b0}};
      count_q     <= {COUNT_W{1'b0}};
      stop_q      <= 1'b0;
    end else begin
      write_ptr_q <= advance(write_ptr_q, {1'b0, first_push} + {1'b0, second_push});
      read_ptr_q  <= advance(read_ptr_q, {1'b0, popped});
      count_q     <= count_next;
      stop_q      <= count_next > ROOM_LIMIT;
    end
  end

  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_entry
      localparam [PTR_W-1:0] POSITION = index;

      // entries loaded from each port
      assign first_load[index]  = first_push && (write_ptr_q == POSITION);
      assign second_load[index] = second_push && (second_ptr == POSITION);

      always @(posedge clk) begin
        if (first_load[index]) begin
          entry_q[index] <= first_data;
        end else if (second_load[index]) begin
          entry_q[index] <= second_data;
        end
      end

      // older entries of the other queue still waiting
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ahead_q[index] <= {AHEAD_W{1'b0}};
        end else if (first_load[index]) begin
          ahead_q[index] <= first_ahead;
        end else if (second_load[index]) begin
          ahead_q[index] <= second_ahead;
        end else if (ahead_step && (ahead_q[index] != {AHEAD_W{1'b0}})) begin
          ahead_q[index] <= ahead_q[index] - 1'b1;
        end
      end

      assign entries[index*WIDTH+:WIDTH] = entry_q[index];
    end
  endgenerate

endmodule

`default_nettype wire
