`default_nettype none
`timescale 1ns / 1ps

module tb_mt_eb;

  localparam int WIDTH = 16;
  localparam int CYCLE_LIMIT = 100000;
  localparam int PHASE_CYCLES = 2000;
  localparam int THROUGHPUT_CYCLES = 1000;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_stop;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_stop;
  logic [WIDTH-1:0] out_data;
  logic             eager_in_stop;
  logic             eager_out_valid;
  logic [WIDTH-1:0] eager_out_data;

  logic [WIDTH-1:0] expected        [$];
  logic             in_retry;
  int               cycles;
  int               compared;
  int               eager_compared;
  int               in_count;
  int               out_count;
  int               stop_count;
  int               valid_percent;
  int               stop_percent;

  mt_eb #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_stop(in_stop),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_stop(out_stop),
      .out_data(out_data)
  );

  // The same stimulus drives a buffer that loads eagerly, which must match the
  // first in every handshake and in every word it passes on.
  mt_eb #(
      .WIDTH(WIDTH),
      .EAGER_LOAD(1)
  ) u_eager (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_stop(eager_in_stop),
      .in_data(in_data),
      .out_valid(eager_out_valid),
      .out_stop(out_stop),
      .out_data(eager_out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $error("watchdog: no finish after %0d cycles", cycles);
      $finish;
    end
  end

  // reference queue
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && !out_stop) begin
        out_count <= out_count + 1;
        if (expected.size() == 0) begin
          $error("output transfer %h with nothing sent", out_data);
        end else begin
          if (out_data !== expected[0]) begin
            $error("out_data %h, expected %h", out_data, expected[0]);
          end
          void'(expected.pop_front());
          compared <= compared + 1;
        end
      end
      if (in_valid && !in_stop) begin
        expected.push_back(in_data);
        in_count <= in_count + 1;
      end
      if (in_stop) begin
        stop_count <= stop_count + 1;
      end
      in_retry <= in_valid && in_stop;

      // eager buffer against the first
      if (eager_in_stop !== in_stop || eager_out_valid !== out_valid) begin
        $error("eager buffer in_stop=%b out_valid=%b, expected %b %b", eager_in_stop,
               eager_out_valid, in_stop, out_valid);
      end else if (out_valid && !out_stop) begin
        if (eager_out_data !== out_data) begin
          $error("eager buffer out_data %h, expected %h", eager_out_data, out_data);
        end
        eager_compared <= eager_compared + 1;
      end
    end else begin
      in_retry <= 1'b0;
    end
  end

  // sender and receiver, driven away from the clock edge
  task automatic drive_random();
    @(negedge clk);
    if (!in_retry) begin
      in_valid = ($urandom_range(99) < valid_percent);
      in_data  = WIDTH'($urandom);
    end
    out_stop = ($urandom_range(99) < stop_percent);
  endtask

  task automatic run_phase(input int valid_pct, input int stop_pct, input int length);
    valid_percent = valid_pct;
    stop_percent  = stop_pct;
    repeat (length) drive_random();
  endtask

  task automatic drain();
    valid_percent = 0;
    stop_percent  = 0;
    while (expected.size() != 0 || in_retry) drive_random();
    drive_random();
  endtask

  task automatic apply_reset(input int length);
    #2 rst_n = 1'b0;
    expected.delete();
    #1;
    if (out_valid !== 1'b0 || in_stop !== 1'b0 || eager_out_valid !== 1'b0 ||
        eager_in_stop !== 1'b0) begin
      $error("reset did not clear out_valid=%b in_stop=%b (eager %b %b)", out_valid, in_stop,
             eager_out_valid, eager_in_stop);
    end
    repeat (length) @(negedge clk);
    in_valid = 1'b1;
    in_data  = WIDTH'($urandom);
    out_stop = 1'b0;
    rst_n    = 1'b1;
  endtask

  initial begin
    int in_start;
    int out_start;

    cycles         = 0;
    compared       = 0;
    eager_compared = 0;
    in_count       = 0;
    out_count      = 0;
    stop_count     = 0;
    in_retry       = 1'b0;
    rst_n          = 1'b0;
    in_valid       = 1'b0;
    in_data        = '0;
    out_stop       = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random traffic
    run_phase(90, 10, PHASE_CYCLES);
    run_phase(50, 50, PHASE_CYCLES);
    run_phase(100, 70, PHASE_CYCLES);
    run_phase(30, 0, PHASE_CYCLES);
    run_phase(10, 90, PHASE_CYCLES);
    run_phase(100, 100, 20);
    drain();

    // reset under traffic, with a word offered in the first cycle after it
    run_phase(80, 40, 500);
    apply_reset(3);
    @(posedge clk);
    #1;
    if (expected.size() != 1) begin
      $error("first word after reset not taken (%0d queued)", expected.size());
    end
    run_phase(80, 40, 500);
    drain();

    // full throughput
    in_start = in_count;
    out_start = out_count;
    valid_percent = 100;
    stop_percent = 0;
    repeat (THROUGHPUT_CYCLES) drive_random();
    @(posedge clk);
    #1;
    if (in_count - in_start != THROUGHPUT_CYCLES) begin
      $error("throughput: %0d words in over %0d cycles", in_count - in_start, THROUGHPUT_CYCLES);
    end
    if (out_count - out_start < THROUGHPUT_CYCLES - 1) begin
      $error("throughput: %0d words out over %0d cycles", out_count - out_start, THROUGHPUT_CYCLES);
    end
    drain();

    if (compared < 5000 || eager_compared != compared || stop_count == 0) begin
      $error("too little checked: %0d words compared, %0d by the eager buffer, %0d stop cycles",
             compared, eager_compared, stop_count);
    end
    $display("tb_mt_eb: %0d words compared, %0d by the eager buffer, %0d stop cycles, %0d cycles",
             compared, eager_compared, stop_count, cycles);
    $finish;
  end

endmodule

`default_nettype wire
