`default_nettype none
`timescale 1ns / 1ps

module tb_gls_reset;

  `include "mt_params.vh"

  localparam int IN_DATA_W = READERS * 8 * SAMPLE_W;
  localparam int IN_USER_W = 1 + READERS * 8;
  localparam int OUT_DATA_W = 128;
  localparam int OUT_KEEP_W = OUT_DATA_W / 8;
  localparam int ENC_DATA_W = 64;
  localparam int ENC_KEEP_W = ENC_DATA_W / 8;

  localparam realtime HALF_PERIOD = 1.0415ns;
  localparam int RESET_CYCLES = 4;
  localparam int SYNC_CYCLES = 2;
  localparam int IDLE_CYCLES = 64;

  logic                   clk;
  logic                   rst_n;
  logic [           11:0] paddr;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  wire  [           31:0] prdata;
  wire                    pready;
  wire                    pslverr;
  wire                    irq;
  logic                   s_axis_tvalid;
  wire                    s_axis_tready;
  logic [  IN_DATA_W-1:0] s_axis_tdata;
  logic [  IN_USER_W-1:0] s_axis_tuser;
  logic [      TAG_W-1:0] s_axis_tid;
  logic                   s_axis_tlast;
  wire                    m_axis_tvalid;
  logic                   m_axis_tready;
  wire  [ OUT_DATA_W-1:0] m_axis_tdata;
  wire  [ OUT_KEEP_W-1:0] m_axis_tkeep;
  wire                    m_axis_tlast;
  wire  [OUT_TUSER_W-1:0] m_axis_tuser;
  logic                   s_axis_enc_tvalid;
  wire                    s_axis_enc_tready;
  logic [ ENC_DATA_W-1:0] s_axis_enc_tdata;
  logic [ ENC_KEEP_W-1:0] s_axis_enc_tkeep;
  logic                   s_axis_enc_tlast;
  wire                    m_axis_enc_tvalid;
  logic                   m_axis_enc_tready;
  wire  [ ENC_DATA_W-1:0] m_axis_enc_tdata;
  wire  [ ENC_KEEP_W-1:0] m_axis_enc_tkeep;
  wire                    m_axis_enc_tlast;

  int                     failures;
  int                     checks;

  mt_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tid(s_axis_tid),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .s_axis_enc_tvalid(s_axis_enc_tvalid),
      .s_axis_enc_tready(s_axis_enc_tready),
      .s_axis_enc_tdata(s_axis_enc_tdata),
      .s_axis_enc_tkeep(s_axis_enc_tkeep),
      .s_axis_enc_tlast(s_axis_enc_tlast),
      .m_axis_enc_tvalid(m_axis_enc_tvalid),
      .m_axis_enc_tready(m_axis_enc_tready),
      .m_axis_enc_tdata(m_axis_enc_tdata),
      .m_axis_enc_tkeep(m_axis_enc_tkeep),
      .m_axis_enc_tlast(m_axis_enc_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // control outputs, one line each
  function automatic int check_output(string name, bit unknown, string value, bit show);
    if (show) $display("gls-reset: %s %s", name, value);
    return int'(unknown);
  endfunction

  task automatic check_outputs(string when, bit show);
    int unknown;
    unknown = 0;
    unknown += check_output("s_axis_tready", $isunknown(s_axis_tready), $sformatf("%b", s_axis_tready), show);
    unknown += check_output("m_axis_tvalid", $isunknown(m_axis_tvalid), $sformatf("%b", m_axis_tvalid), show);
    unknown += check_output("m_axis_tlast", $isunknown(m_axis_tlast), $sformatf("%b", m_axis_tlast), show);
    unknown += check_output("m_axis_tuser", $isunknown(m_axis_tuser), $sformatf("%b", m_axis_tuser), show);
    unknown += check_output("pready", $isunknown(pready), $sformatf("%b", pready), show);
    unknown += check_output("pslverr", $isunknown(pslverr), $sformatf("%b", pslverr), show);
    unknown += check_output("irq", $isunknown(irq), $sformatf("%b", irq), show);
    unknown += check_output("s_axis_enc_tready", $isunknown(s_axis_enc_tready), $sformatf("%b", s_axis_enc_tready),
                            show);
    unknown += check_output("m_axis_enc_tvalid", $isunknown(m_axis_enc_tvalid), $sformatf("%b", m_axis_enc_tvalid),
                            show);
    unknown += check_output("m_axis_enc_tlast", $isunknown(m_axis_enc_tlast), $sformatf("%b", m_axis_enc_tlast),
                            show);
    checks += 1;
    if (unknown != 0) begin
      failures += 1;
      $error("gls-reset: %0d control outputs unknown %s", unknown, when);
    end
  endtask

  initial begin
    $timeformat(-9, 3, " ns", 0);
    failures = 0;
    checks = 0;

    // inputs known and idle, reset low from the start
    rst_n = 1'b0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '1;
    pprot = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tid = '0;
    s_axis_tlast = 1'b0;
    m_axis_tready = 1'b0;
    s_axis_enc_tvalid = 1'b0;
    s_axis_enc_tdata = '0;
    s_axis_enc_tkeep = '0;
    s_axis_enc_tlast = 1'b0;
    m_axis_enc_tready = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // the synchronizer releases the block on the second edge
    repeat (SYNC_CYCLES) @(posedge clk);
    @(negedge clk);
    check_outputs("after reset", 1'b1);

    // idle outputs must stay known while the block waits
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_outputs($sformatf("at %t in the idle cycles after reset", $realtime), 1'b0);
    end

    if (failures == 0 && checks == IDLE_CYCLES + 1) begin
      $display("gls-reset: every control output known after reset and for %0d idle cycles", IDLE_CYCLES);
    end else begin
      check_outputs("at the end", 1'b1);
      $fatal(1, "gls-reset: control outputs unknown on %0d of %0d checks", failures, checks);
    end
    $finish;
  end

endmodule

`default_nettype wire
