`default_nettype none
`timescale 1ns / 1ps

module tb_gls_test;

  `include "mt_params.vh"
  `include "gls_vectors.svh"

  localparam int BEAT_SAMPLES = 8;
  localparam int IN_DATA_W = READERS * BEAT_SAMPLES * SAMPLE_W;
  localparam int IN_USER_W = 1 + READERS * BEAT_SAMPLES;
  localparam int OUT_DATA_W = 128;
  localparam int OUT_KEEP_W = OUT_DATA_W / 8;
  localparam int ENC_DATA_W = 64;
  localparam int ENC_KEEP_W = ENC_DATA_W / 8;
  localparam int PACKET_W = OUT_TUSER_W + OUT_DATA_W;
  localparam int PROGRAM_W = 128;
  localparam int BEAT_W = 128;
  localparam int TAG_LINE_W = 84;

  localparam realtime HALF_PERIOD = 1.0415ns;
  localparam realtime SAMPLE_DELAY = 0.5ns;
  localparam int RESET_CYCLES = 4;
  localparam int SYNC_CYCLES = 2;
  localparam int SETTLE_CYCLES = 64;
  localparam int MAX_ERRORS = 20;
  localparam int PROGRESS_CYCLES = 1000;

  // bus operations, as vectors.py numbers them
  localparam int OP_END = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;
  localparam int OP_RANGE = 3;
  localparam int OP_IDLE = 4;
  localparam int OP_STREAM = 5;
  localparam int OP_QUIESCE = 6;
  localparam int OP_IRQ = 7;
  localparam int OP_RECORD = 8;
  localparam int OP_STATUS = 9;

  localparam int REC0_ADDR = 'h120;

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

  // vectors from the model
  logic [  PROGRAM_W-1:0] program_mem       [           VEC_PROGRAM_LINES];
  logic [     BEAT_W-1:0] input_mem         [             VEC_INPUT_BEATS];
  logic [   PACKET_W-1:0] packet_mem        [VEC_SECTORS*VEC_PACKET_BEATS];
  logic [ TAG_LINE_W-1:0] tag_mem           [                 VEC_SECTORS];

  int                     errors;
  int                     cycle;
  int                     last_progress;
  int                     beats_sent;
  int                     beats_checked;
  int                     packets_done;
  int                     reads_done;
  int                     stream_limit;
  bit                     in_reset;
  int                     delivered         [                 VEC_SECTORS];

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

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [TAG_W-1:0] slot_tag(int slot);
    return tag_mem[slot][71:64];
  endfunction

  // packet length of the sector's code
  function automatic int slot_beats(int slot);
    return int'(tag_mem[slot][83:72]);
  endfunction

  function automatic void fail(string text);
    errors += 1;
    $error("gls-test: cycle %0d: %s", cycle, text);
    if (errors >= MAX_ERRORS) $fatal(1, "gls-test: %0d errors, stopping", errors);
  endfunction

  // Inputs change on the falling edge and outputs are sampled shortly before
  // the rising edge, so a transfer decided at the sample takes place on the
  // next rising edge.
  task automatic to_drive();
    @(negedge clk);
  endtask

  task automatic to_sample();
    #(SAMPLE_DELAY);
  endtask

  // register bus

  task automatic apb_access(input logic [11:0] addr, input bit write, input logic [31:0] data,
                            output logic [31:0] rdata, output logic slverr);
    to_drive();
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? data : 32'h0;
    psel    = 1'b1;
    penable = 1'b0;
    to_drive();
    penable = 1'b1;
    forever begin
      to_sample();
      if ($isunknown(pready)) fail($sformatf("pready unknown in the access phase at 0x%03h", addr));
      if (pready === 1'b1) break;
      to_drive();
    end
    rdata  = prdata;
    slverr = pslverr;
    if ($isunknown(slverr)) fail($sformatf("pslverr unknown at 0x%03h", addr));
    if (!write && $isunknown(rdata)) fail($sformatf("prdata %h unknown at 0x%03h", rdata, addr));
    to_drive();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic run_program();
    logic [PROGRAM_W-1:0] line;
    logic [7:0] op;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] high;
    logic expected_error;
    logic [31:0] rdata;
    logic slverr;
    logic [31:0] expected;
    int waited;
    int order;
    int slot;

    for (int index = 0; index < VEC_PROGRAM_LINES; index++) begin
      line = program_mem[index];
      op = line[7:0];
      addr = line[19:8];
      data = line[55:24];
      mask = line[87:56];
      high = line[119:88];
      expected_error = line[120];

      case (op)
        OP_END: begin
          return;
        end

        OP_WRITE: begin
          apb_access(addr, 1'b1, data, rdata, slverr);
          if (slverr !== expected_error)
            fail($sformatf("write 0x%03h data 0x%08h PSLVERR %b, expected %b", addr, data, slverr, expected_error));
        end

        OP_READ, OP_STATUS: begin
          apb_access(addr, 1'b0, 32'h0, rdata, slverr);
          reads_done += 1;
          if (slverr !== expected_error)
            fail($sformatf("read 0x%03h PSLVERR %b, expected %b", addr, slverr, expected_error));
          if ((rdata & mask) !== (data & mask))
            fail($sformatf("read 0x%03h returned 0x%08h, expected 0x%08h under mask 0x%08h", addr, rdata, data, mask));
          // one slot may be granted ahead of the next start beat and show as busy
          if (op == OP_STATUS && $countones(rdata[15:8]) > 1)
            fail($sformatf("STATUS 0x%08h shows more than one busy slot with nothing in flight", rdata));
        end

        OP_RANGE: begin
          apb_access(addr, 1'b0, 32'h0, rdata, slverr);
          reads_done += 1;
          if (slverr !== expected_error)
            fail($sformatf("read 0x%03h PSLVERR %b, expected %b", addr, slverr, expected_error));
          if ($isunknown(rdata) || rdata < data || rdata > high)
            fail($sformatf("read 0x%03h returned %0d, expected %0d to %0d", addr, rdata, data, high));
        end

        OP_RECORD: begin
          order = int'(data);
          slot  = order < packets_done ? delivered[order] : -1;
          apb_access(addr, 1'b0, 32'h0, rdata, slverr);
          reads_done += 1;
          if (slot < 0) begin
            fail($sformatf("record %0d read with only %0d packets delivered", order, packets_done));
          end else begin
            expected = addr == REC0_ADDR ? tag_mem[slot][63:32] : tag_mem[slot][31:0];
            if (slverr !== 1'b0 || rdata !== expected)
              fail($sformatf(
                   "record %0d read 0x%03h returned 0x%08h PSLVERR %b, expected 0x%08h",
                   order,
                   addr,
                   rdata,
                   slverr,
                   expected
                   ));
          end
        end

        OP_IDLE: begin
          repeat (data) to_drive();
        end

        // the stream runs up to the beat that the line names, and stops there until the next one
        OP_STREAM: begin
          if (int'(data) > VEC_INPUT_BEATS) $fatal(1, "gls-test: stream to beat %0d of %0d", data, VEC_INPUT_BEATS);
          stream_limit = int'(data);
        end

        OP_QUIESCE: begin
          waited = 0;
          while (!(beats_sent == stream_limit && packets_done == int'(mask) && m_axis_tvalid === 1'b0)) begin
            to_drive();
            waited += 1;
            if (cycle - last_progress > int'(data))
              $fatal(
                  1,
                  "gls-test: no transfer for %0d cycles at cycle %0d, %0d beats sent, %0d packets delivered",
                  data,
                  cycle,
                  beats_sent,
                  packets_done
              );
          end
          repeat (SETTLE_CYCLES) to_drive();
          $display("gls-test: idle at cycle %0d, after waiting %0d cycles", cycle, waited);
        end

        OP_IRQ: begin
          to_sample();
          if (irq !== data[0]) fail($sformatf("irq is %b, expected %b", irq, data[0]));
        end

        default: begin
          $fatal(1, "gls-test: program line %0d has operation %0d", index, op);
        end
      endcase
    end
    $fatal(1, "gls-test: the program has no end");
  endtask

  // sample stream at the full rate, up to the limit of the program

  initial begin
    logic [BEAT_W-1:0] beat;
    bit accepted;
    int index;

    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tid = '0;
    s_axis_tlast = 1'b0;
    index = 0;
    accepted = 1'b0;
    forever begin
      to_drive();
      if (accepted) begin
        index += 1;
        beats_sent = index;
        last_progress = cycle;
      end
      if (index < stream_limit) begin
        beat = input_mem[index];
        s_axis_tdata = beat[IN_DATA_W-1:0];
        s_axis_tuser = beat[96+:IN_USER_W];
        s_axis_tid = beat[116+:TAG_W];
        s_axis_tlast = beat[124];
        s_axis_tvalid = 1'b1;
      end else begin
        s_axis_tvalid = 1'b0;
        s_axis_tlast  = 1'b0;
      end
      to_sample();
      if ($isunknown(s_axis_tready)) fail("s_axis_tready unknown");
      accepted = s_axis_tvalid && s_axis_tready === 1'b1;
    end
  end

  // packets, matched to the expected ones by tag

  initial begin
    int slot;
    int beat;
    logic [PACKET_W-1:0] expected;

    slot = -1;
    beat = 0;
    m_axis_tready = 1'b0;
    wait (!in_reset);
    forever begin
      to_drive();
      m_axis_tready = 1'b1;
      to_sample();
      if ($isunknown(m_axis_tvalid)) fail("m_axis_tvalid unknown");
      if (m_axis_tvalid === 1'b1) begin
        last_progress = cycle;
        if ($isunknown({m_axis_tdata, m_axis_tuser, m_axis_tkeep, m_axis_tlast}))
          fail($sformatf(
               "unknown bits in beat %0d: TDATA %h TUSER %h TKEEP %h TLAST %b",
               beat,
               m_axis_tdata,
               m_axis_tuser,
               m_axis_tkeep,
               m_axis_tlast
               ));
        if (slot < 0) begin
          for (int candidate = 0; candidate < VEC_SECTORS; candidate++)
          if (slot_tag(candidate) === m_axis_tuser[7:0]) slot = candidate;
          for (int order = 0; order < packets_done; order++) if (delivered[order] == slot) slot = -2;
          if (slot == -1) $fatal(1, "gls-test: packet with TUSER %h has no expected tag", m_axis_tuser);
          if (slot == -2) $fatal(1, "gls-test: second packet of tag %0d", m_axis_tuser[7:0]);
          beat = 0;
        end
        expected = packet_mem[slot*VEC_PACKET_BEATS+beat];
        if (m_axis_tdata !== expected[OUT_DATA_W-1:0])
          fail($sformatf(
               "tag %0d beat %0d TDATA %h, expected %h", slot_tag(slot), beat, m_axis_tdata, expected[OUT_DATA_W-1:0]));
        if (m_axis_tuser !== expected[OUT_DATA_W+:OUT_TUSER_W])
          fail($sformatf(
               "tag %0d beat %0d TUSER %h, expected %h",
               slot_tag(
                   slot
               ),
               beat,
               m_axis_tuser,
               expected[OUT_DATA_W+:OUT_TUSER_W]
               ));
        if (m_axis_tkeep !== {OUT_KEEP_W{1'b1}})
          fail($sformatf("tag %0d beat %0d TKEEP %h", slot_tag(slot), beat, m_axis_tkeep));
        if (m_axis_tlast !== (beat == slot_beats(slot) - 1))
          fail($sformatf("tag %0d beat %0d TLAST %b", slot_tag(slot), beat, m_axis_tlast));
        beats_checked += 1;
        beat += 1;
        if (beat == slot_beats(slot) || m_axis_tlast === 1'b1) begin
          $display("gls-test: packet of tag %0d, %0d beats, ended at cycle %0d", slot_tag(slot), beat, cycle + 1);
          delivered[packets_done] = slot;
          packets_done += 1;
          slot = -1;
        end
      end
    end
  end

  // control outputs stay known out of reset
  initial begin
    wait (!in_reset);
    forever begin
      to_drive();
      to_sample();
      if ($isunknown({pready, pslverr, irq, s_axis_enc_tready, m_axis_enc_tvalid}))
        fail($sformatf(
             "control output unknown: pready %b pslverr %b irq %b s_axis_enc_tready %b m_axis_enc_tvalid %b",
             pready,
             pslverr,
             irq,
             s_axis_enc_tready,
             m_axis_enc_tvalid
             ));
      if (m_axis_enc_tvalid === 1'b1) fail("the encoder sent a beat with no payload given");
      if (cycle % 2000 == 0)
        $display(
            "gls-test: cycle %0d, %0d beats sent, %0d packet beats checked at %0t",
            cycle,
            beats_sent,
            beats_checked,
            $realtime
        );
    end
  end

  initial begin
    $timeformat(-9, 3, " ns", 0);
    $readmemh(VEC_PROGRAM_FILE, program_mem);
    $readmemh(VEC_INPUT_FILE, input_mem);
    $readmemh(VEC_PACKET_FILE, packet_mem);
    $readmemh(VEC_TAG_FILE, tag_mem);
    if ($isunknown(tag_mem[VEC_SECTORS-1]))
      $fatal(1, "gls-test: the tag file is shorter than gls_vectors.svh says");
    for (int slot = 0; slot < VEC_SECTORS; slot++)
      if (slot_beats(slot) < 1 || slot_beats(slot) > VEC_PACKET_BEATS)
        $fatal(1, "gls-test: sector %0d has a packet of %0d beats", slot, slot_beats(slot));
    if ($isunknown(
            program_mem[VEC_PROGRAM_LINES-1]
        ) || $isunknown(
            input_mem[VEC_INPUT_BEATS-1]
        ) || $isunknown(
            packet_mem[(VEC_SECTORS-1)*VEC_PACKET_BEATS+slot_beats(VEC_SECTORS-1)-1]
        ))
      $fatal(1, "gls-test: the vector files are shorter than gls_vectors.svh says");

    errors = 0;
    cycle = 0;
    last_progress = 0;
    beats_sent = 0;
    beats_checked = 0;
    packets_done = 0;
    reads_done = 0;
    stream_limit = 0;
    in_reset = 1'b1;

    // idle inputs, reset from the start
    rst_n = 1'b0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '1;
    pprot = '0;
    s_axis_enc_tvalid = 1'b0;
    s_axis_enc_tdata = '0;
    s_axis_enc_tkeep = '0;
    s_axis_enc_tlast = 1'b0;
    m_axis_enc_tready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // the synchronizer releases the block on the second edge
    repeat (SYNC_CYCLES) @(posedge clk);
    in_reset = 1'b0;

    run_program();

    if (packets_done != VEC_SECTORS) fail($sformatf("%0d packets delivered, expected %0d", packets_done, VEC_SECTORS));
    if (beats_checked != VEC_PACKET_TOTAL)
      fail($sformatf("%0d packet beats checked, expected %0d", beats_checked, VEC_PACKET_TOTAL));
    if (reads_done != VEC_READS) fail($sformatf("%0d register reads, expected %0d", reads_done, VEC_READS));
    if (errors != 0) $fatal(1, "gls-test: %0d errors", errors);
    $display("gls-test: seed %0d passed: %0d packets with %0d beats checked, %0d register reads, %0d cycles",
             VEC_SEED, packets_done, beats_checked, reads_done, cycle);
    $finish;
  end

endmodule

`default_nettype wire
