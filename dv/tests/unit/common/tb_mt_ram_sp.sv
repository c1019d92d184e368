`default_nettype none
`timescale 1ns / 1ps

module tb_mt_ram_sp;

  localparam int SHAPES = 8;
  localparam int CYCLE_LIMIT = 100000;

  // depth and width of each memory under test
  localparam int DEPTHS[SHAPES] = '{64, 864, 864, 792, 12, 256, 1500, 864};
  localparam int WIDTHS[SHAPES] = '{32, 224, 192, 256, 4352, 32, 70, 448};

  logic clk;
  int cycles;
  logic done[SHAPES];
  int errors[SHAPES];
  int compared[SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar i = 0; i < SHAPES; i++) begin : g_shape
    mt_ram_sp_tester #(
        .WIDTH(WIDTHS[i]),
        .DEPTH(DEPTHS[i])
    ) u_tester (
        .clk(clk),
        .done(done[i]),
        .errors(errors[i]),
        .compared(compared[i])
    );
  end

  initial begin
    cycles = 0;
    while (cycles < CYCLE_LIMIT && done.and() !== 1'b1) begin
      @(posedge clk);
      cycles++;
    end

    if (done.and() === 1'b1) begin
      for (int i = 0; i < SHAPES; i++) begin
        $display("tb_mt_ram_sp: %0d x %0d: %0d reads compared, %0d errors", DEPTHS[i], WIDTHS[i],
                 compared[i], errors[i]);
      end
    end else begin
      $error("watchdog: no finish after %0d cycles", cycles);
    end
    $finish;
  end

endmodule

`default_nettype wire
