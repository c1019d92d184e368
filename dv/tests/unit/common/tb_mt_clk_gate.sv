`default_nettype none
`timescale 1ps / 1ps

module tb_mt_clk_gate;

  localparam int RANDOM_CYCLES = 3000;
  localparam int TEST_CYCLES = 1000;
  localparam int REGISTER_CYCLES = 2000;
  localparam int FORCED_CYCLES = 500;
  localparam int PHASE_MIN_PS = 200;
  localparam int PHASE_MAX_PS = 6000;
  localparam int CHANGES_MAX = 4;

  // how the enable is driven
  localparam int MODE_RANDOM = 0;
  localparam int MODE_REGISTER = 1;

  logic         clk;
  logic         en;
  logic         test_en;
  logic         gclk;

  int           mode;
  logic         en_random;
  logic         en_register;
  logic         test_en_random;

  // the running cycle, written before each clk edge
  longint       rise_time;
  longint       fall_time;
  longint       high_ps;
  logic         pulse_expected;
  logic         started;

  int           rises;
  int           falls;
  longint       gclk_rise_time;

  logic   [7:0] source;
  logic   [7:0] captured;
  logic   [7:0] captured_expected;

  // coverage of the stimulus
  int           cycles;
  int           pulses;
  int           gated_cycles;
  int           forced_pulses;
  int           falls_in_pulse;
  int           rises_in_gap;
  int           last_picosecond_changes;
  int           edge_changes;
  int           captures;

  assign en = (mode == MODE_REGISTER) ? en_register : en_random;
  assign test_en = test_en_random;

  mt_clk_gate u_dut (
      .clk(clk),
      .en(en),
      .test_en(test_en),
      .gclk(gclk)
  );

  // a register on clk feeding a register on the gated clock
  always @(posedge clk) begin
    source <= 8'($urandom);
    if (mode == MODE_REGISTER) begin
      en_register <= ($urandom_range(99) < 50);
    end
  end

  always @(posedge gclk) begin
    captured <= source;
  end

  always @(posedge clk) begin
    if (pulse_expected) begin
      captured_expected <= source;
    end
  end

  // every gclk edge against the clk edge of its cycle
  always @(gclk) begin
    if (started) begin
      if ($isunknown(gclk)) begin
        $error("gclk unknown at %0d ps", $time);
      end else if (gclk) begin
        rises++;
        gclk_rise_time = $time;
        if ($time != rise_time) begin
          $error("gclk rose at %0d ps, clk rose at %0d ps", $time, rise_time);
        end
        if (!pulse_expected) begin
          $error("gclk rose at %0d ps in a cycle whose enable was low", $time);
        end
      end else begin
        falls++;
        if ($time != fall_time) begin
          $error("gclk fell at %0d ps, clk fell at %0d ps", $time, fall_time);
        end
        if ($time - gclk_rise_time != high_ps) begin
          $error("gated pulse of %0d ps ending at %0d ps, clk high for %0d ps",
                 $time - gclk_rise_time, $time, high_ps);
        end
      end
    end
  end

  // Random change times strictly inside a phase, in order. A fifth of them
  // fall a picosecond from either edge.
  task automatic draw_times(input longint length, output longint times[$]);
    int count;
    count = $urandom_range(CHANGES_MAX);
    times.delete();
    for (int index = 0; index < count; index++) begin
      case ($urandom_range(
          9
      ))
        0: times.push_back(1);
        1: times.push_back(length - 1);
        default: times.push_back(longint'($urandom_range(int'(length) - 1, 1)));
      endcase
    end
    times.sort();
  endtask

  task automatic change_inputs(input logic high_phase, input logic change_test);
    logic was_enabled;
    was_enabled = en | test_en;
    if (mode == MODE_RANDOM) begin
      en_random = ~en_random;
    end
    if (change_test && $urandom_range(1) == 1) begin
      test_en_random = ~test_en_random;
    end
    #0;
    if (high_phase && pulse_expected && was_enabled && !(en | test_en)) begin
      falls_in_pulse++;
    end
    if (high_phase && !pulse_expected && !was_enabled && (en | test_en)) begin
      rises_in_gap++;
    end
  endtask

  // one clock cycle, low phase first, with the enable changing in both phases
  task automatic run_cycle(input logic change_test);
    longint low_ps;
    longint times[$];
    longint elapsed;

    low_ps = longint'($urandom_range(PHASE_MAX_PS, PHASE_MIN_PS));
    draw_times(low_ps, times);
    elapsed = 0;
    foreach (times[index]) begin
      #(times[index] - elapsed);
      elapsed = times[index];
      change_inputs(1'b0, change_test);
      if (times[index] == low_ps - 1) begin
        last_picosecond_changes++;
      end
    end
    #(low_ps - elapsed);

    // the cycle that ends here
    if (started) begin
      if (rises != int'(pulse_expected) || falls != int'(pulse_expected)) begin
        $error("cycle ending at %0d ps: %0d gclk rises and %0d falls, expected %0d", $time, rises,
               falls, pulse_expected);
      end
      if (captured !== captured_expected) begin
        $error("register on gclk holds %h, expected %h", captured, captured_expected);
      end
    end
    rises = 0;
    falls = 0;

    // the enable seen at the end of the low phase decides this pulse
    pulse_expected = en | test_en;
    high_ps = longint'($urandom_range(PHASE_MAX_PS, PHASE_MIN_PS));
    rise_time = $time;
    fall_time = $time + high_ps;
    cycles++;
    if (pulse_expected) begin
      pulses++;
      if (!en) begin
        forced_pulses++;
      end
    end else begin
      gated_cycles++;
    end
    if (started && pulse_expected) begin
      captures++;
    end
    started = 1'b1;
    clk = 1'b1;

    draw_times(high_ps, times);
    elapsed = 0;
    foreach (times[index]) begin
      #(times[index] - elapsed);
      elapsed = times[index];
      change_inputs(1'b1, change_test);
    end
    #(high_ps - elapsed);

    // a register changed the enable at the edge that this pulse started with
    if (mode == MODE_REGISTER && en != pulse_expected) begin
      edge_changes++;
    end
    clk = 1'b0;
  endtask

  initial begin
    clk = 1'b0;
    mode = MODE_RANDOM;
    en_random = 1'b0;
    en_register = 1'b0;
    test_en_random = 1'b0;
    rise_time = -1;
    fall_time = -1;
    high_ps = 0;
    pulse_expected = 1'b0;
    started = 1'b0;
    rises = 0;
    falls = 0;
    source = '0;
    captured = '0;
    captured_expected = '0;
    cycles = 0;
    pulses = 0;
    gated_cycles = 0;
    forced_pulses = 0;
    falls_in_pulse = 0;
    rises_in_gap = 0;
    last_picosecond_changes = 0;
    edge_changes = 0;
    captures = 0;

    // enable at random times, test_en low
    repeat (RANDOM_CYCLES) run_cycle(1'b0);

    // test_en at random times too
    repeat (TEST_CYCLES) run_cycle(1'b1);

    // enable from a register on clk, as at the instances
    test_en_random = 1'b0;
    mode = MODE_REGISTER;
    repeat (REGISTER_CYCLES) run_cycle(1'b0);

    // test_en forces the clock on
    mode = MODE_RANDOM;
    test_en_random = 1'b1;
    repeat (FORCED_CYCLES) run_cycle(1'b0);
    test_en_random = 1'b0;
    run_cycle(1'b0);
    run_cycle(1'b0);

    if (pulses < 2000 || gated_cycles < 2000 || forced_pulses < 300 || falls_in_pulse < 500
        || rises_in_gap < 500 || last_picosecond_changes < 100 || edge_changes < 500
        || captures < 2000) begin
      $error(
          "too little seen: %0d pulses, %0d gated cycles, %0d forced pulses, %0d enable falls in a pulse, %0d enable rises in a gap, %0d changes a picosecond before the edge, %0d changes at the edge, %0d captures",
          pulses, gated_cycles, forced_pulses, falls_in_pulse, rises_in_gap,
          last_picosecond_changes, edge_changes, captures);
    end
`ifdef MT_USE_MACROS
    $display("tb_mt_clk_gate: gate cell model");
`else
    $display("tb_mt_clk_gate: behavioural gate");
`endif
    $display(
        "tb_mt_clk_gate: %0d cycles, %0d pulses, %0d gated, %0d forced by test_en, %0d enable falls in a pulse, %0d enable rises in a gap, %0d changes at the edge, %0d captures",
        cycles, pulses, gated_cycles, forced_pulses, falls_in_pulse, rises_in_gap, edge_changes,
        captures);
    $finish;
  end

endmodule

`default_nettype wire
