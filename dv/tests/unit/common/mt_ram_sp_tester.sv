`default_nettype none

module mt_ram_sp_tester #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int OPERATIONS = 4000
) (
    input  wire  clk,
    output logic done,
    output int   errors,
    output int   compared
);

  localparam int AW = $clog2(DEPTH);
  localparam int HOT_ADDRESSES = 8;

  logic             ce;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model          [int];
  logic [   AW-1:0] hot            [HOT_ADDRESSES];
  logic             read_known;
  logic             read_undefined;
  logic [WIDTH-1:0] read_expected;

  // The four-state macro models must show X wherever read data is undefined.
`ifdef MT_USE_MACROS
`ifndef VERILATOR
  localparam bit CHECK_UNDEFINED = WIDTH * DEPTH > 4096;
`else
  localparam bit CHECK_UNDEFINED = 1'b0;
`endif
`else
  localparam bit CHECK_UNDEFINED = 1'b0;
`endif

  mt_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

`ifdef MT_USE_MACROS
  if (WIDTH * DEPTH > 4096) begin : g_report
    initial
      $display(
          "%m: %0d x %0d tiled as %0d banks x %0d slices of %0d x %0d",
          DEPTH,
          WIDTH,
          u_dut.g_macro.BANKS,
          u_dut.g_macro.SLICES,
          u_dut.g_macro.MD,
          u_dut.g_macro.MW
      );
  end
`endif

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [AW-1:0] random_address();
    if ($urandom_range(1) == 0) begin
      return hot[$urandom_range(HOT_ADDRESSES-1)];
    end
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    done           = 1'b0;
    errors         = 0;
    compared       = 0;
    read_known     = 1'b0;
    read_undefined = 1'b0;
    ce             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    hot[0]         = '0;
    hot[1]         = AW'(DEPTH - 1);
    for (int i = 2; i < HOT_ADDRESSES; i++) begin
      hot[i] = AW'($urandom_range(DEPTH - 1));
    end

    for (int op = 0; op <= OPERATIONS; op++) begin
      @(negedge clk);

      // read data, defined only in the cycle after a read
      if (read_known) begin
        compared++;
        if (rdata !== read_expected) begin
          errors++;
          $error("%m: rdata %h, expected %h", rdata, read_expected);
        end
      end
      if (CHECK_UNDEFINED && read_undefined && !$isunknown(rdata)) begin
        errors++;
        $error("%m: rdata %h where the macros give no read data", rdata);
      end

      ce = ($urandom_range(99) < 80) && (op < OPERATIONS);
      we = ($urandom_range(99) < 40);
      addr = random_address();
      wdata = random_word();
      read_known = 1'b0;
      read_undefined = !ce || we;
      if (ce && we) begin
        model[addr] = wdata;
      end else if (ce) begin
        read_known = model.exists(addr);
        if (read_known) begin
          read_expected = model[addr];
        end
      end
    end

    if (compared < OPERATIONS / 4) begin
      errors++;
      $error("%m: only %0d reads compared", compared);
    end
    done = 1'b1;
  end

endmodule

`default_nettype wire
