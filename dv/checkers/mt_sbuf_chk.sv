`default_nettype none

module mt_sbuf_chk (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tid,
    s_axis_tlast,
    sch_grant_valid,
    sch_grant_stop,
    sch_grant_data,
    sbf_sev_valid,
    sbf_sev_stop,
    sbf_sev_data,
    sch_kill_sbf_valid,
    sch_kill_sbf_stop,
    sch_kill_sbf_data,
    det_srd_req_valid,
    det_srd_req_stop,
    det_srd_req_data,
    sbf_srd_rsp_valid,
    sbf_srd_rsp_stop,
    sbf_srd_rsp_data,
    det_lrd_req_valid,
    det_lrd_req_stop,
    det_lrd_req_data,
    sbf_dlrd_rsp_valid,
    sbf_dlrd_rsp_stop,
    sbf_dlrd_rsp_data,
    det_lwr_valid,
    det_lwr_stop,
    det_lwr_data,
    dec_lrd_req_valid,
    dec_lrd_req_stop,
    dec_lrd_req_data,
    sbf_clrd_rsp_valid,
    sbf_clrd_rsp_stop,
    sbf_clrd_rsp_data,
    dec_lwr_valid,
    dec_lwr_stop,
    dec_lwr_data,
    dec_hwr_valid,
    dec_hwr_stop,
    dec_hwr_data,
    out_hrd_req_valid,
    out_hrd_req_stop,
    out_hrd_req_data,
    sbf_hrd_rsp_valid,
    sbf_hrd_rsp_stop,
    sbf_hrd_rsp_data,
    lms_smp_req_valid,
    lms_smp_req_stop,
    lms_smp_req_data,
    sbf_lsmp_rsp_valid,
    sbf_lsmp_rsp_stop,
    sbf_lsmp_rsp_data,
    lms_hd_req_valid,
    lms_hd_req_stop,
    lms_hd_req_data,
    sbf_lhd_rsp_valid,
    sbf_lhd_rsp_stop,
    sbf_lhd_rsp_data,
    smp_det_enable,
    smp_word_valid,
    smp_word_bank,
    smp_word_take,
    smp_lms_read,
    smp_lms_bank,
    hd_lms_read,
    lms_rsp_overrun,
    queue_count,
    queue_first_valid,
    queue_second_valid,
    smp_rsp_overrun,
    llr_rsp_overrun,
    hd_rsp_overrun,
    llr_det_level,
    llr_dec_level,
    llr_det_ahead,
    llr_busy,
    llr_det_held,
    llr_pointers,
    hd_write_level,
    hd_read_level,
    hd_write_ahead,
    hd_busy
);

  parameter int NUM_SLOTS = 6;
  parameter int QUEUE_DEPTH_SBUF = 8;
  parameter int LLR_QUEUE_DEPTH = 3;
  parameter int HD_QUEUE_DEPTH = 2;

  `include "mt_params.vh"

  localparam int LLR_LEVEL_W = $clog2(LLR_QUEUE_DEPTH + 1);
  localparam int HD_LEVEL_W = $clog2(HD_QUEUE_DEPTH + 1);
  localparam int LLR_PTR_W = $clog2(LLR_QUEUE_DEPTH);
  localparam int STOPS = 12;
  localparam int LMS_OUTSTANDING = 4;
  localparam int BEAT_SAMPLES = 8;
  localparam int IN_DATA_W = READERS * BEAT_SAMPLES * SAMPLE_W;
  localparam int IN_USER_W = 1 + READERS * BEAT_SAMPLES;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire s_axis_tready;
  input wire [IN_DATA_W-1:0] s_axis_tdata;
  input wire [IN_USER_W-1:0] s_axis_tuser;
  input wire [TAG_W-1:0] s_axis_tid;
  input wire s_axis_tlast;
  input wire sch_grant_valid;
  input wire sch_grant_stop;
  input wire [GRANT_W-1:0] sch_grant_data;
  input wire sbf_sev_valid;
  input wire sbf_sev_stop;
  input wire [SEV_W-1:0] sbf_sev_data;
  input wire sch_kill_sbf_valid;
  input wire sch_kill_sbf_stop;
  input wire [KILL_W-1:0] sch_kill_sbf_data;
  input wire det_srd_req_valid;
  input wire det_srd_req_stop;
  input wire [BA_REQ_W-1:0] det_srd_req_data;
  input wire sbf_srd_rsp_valid;
  input wire sbf_srd_rsp_stop;
  input wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  input wire det_lrd_req_valid;
  input wire det_lrd_req_stop;
  input wire [BA_REQ_W-1:0] det_lrd_req_data;
  input wire sbf_dlrd_rsp_valid;
  input wire sbf_dlrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_dlrd_rsp_data;
  input wire det_lwr_valid;
  input wire det_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] det_lwr_data;
  input wire dec_lrd_req_valid;
  input wire dec_lrd_req_stop;
  input wire [BA_REQ_W-1:0] dec_lrd_req_data;
  input wire sbf_clrd_rsp_valid;
  input wire sbf_clrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  input wire dec_lwr_valid;
  input wire dec_lwr_stop;
  input wire [BA_LLR_WR_W-1:0] dec_lwr_data;
  input wire dec_hwr_valid;
  input wire dec_hwr_stop;
  input wire [HD_WR_W-1:0] dec_hwr_data;
  input wire out_hrd_req_valid;
  input wire out_hrd_req_stop;
  input wire [HD_REQ_W-1:0] out_hrd_req_data;
  input wire sbf_hrd_rsp_valid;
  input wire sbf_hrd_rsp_stop;
  input wire [HD_WORD_W-1:0] sbf_hrd_rsp_data;
  input wire lms_smp_req_valid;
  input wire lms_smp_req_stop;
  input wire [LSR_W-1:0] lms_smp_req_data;
  input wire sbf_lsmp_rsp_valid;
  input wire sbf_lsmp_rsp_stop;
  input wire [SMP_WORD_W-1:0] sbf_lsmp_rsp_data;
  input wire lms_hd_req_valid;
  input wire lms_hd_req_stop;
  input wire [HD_REQ_W-1:0] lms_hd_req_data;
  input wire sbf_lhd_rsp_valid;
  input wire sbf_lhd_rsp_stop;
  input wire [HD_WORD_W-1:0] sbf_lhd_rsp_data;
  input wire [NUM_BANKS-1:0] smp_det_enable;
  input wire smp_word_valid;
  input wire [BANK_W-1:0] smp_word_bank;
  input wire smp_word_take;
  input wire smp_lms_read;
  input wire [BANK_W-1:0] smp_lms_bank;
  input wire hd_lms_read;
  input wire lms_rsp_overrun;
  input wire [$clog2(QUEUE_DEPTH_SBUF):0] queue_count;
  input wire queue_first_valid;
  input wire queue_second_valid;
  input wire smp_rsp_overrun;
  input wire llr_rsp_overrun;
  input wire hd_rsp_overrun;
  input wire [LLR_LEVEL_W-1:0] llr_det_level;
  input wire [LLR_LEVEL_W-1:0] llr_dec_level;
  input wire [LLR_LEVEL_W-1:0] llr_det_ahead;
  input wire llr_busy;
  input wire llr_det_held;
  input wire [4*LLR_PTR_W-1:0] llr_pointers;
  input wire [HD_LEVEL_W-1:0] hd_write_level;
  input wire [HD_LEVEL_W-1:0] hd_read_level;
  input wire [HD_LEVEL_W-1:0] hd_write_ahead;
  input wire hd_busy;

  logic [        STOPS-1:0] stops;
  logic [        STOPS-1:0] stops_low_q;
  logic                     low_seen_q;
  logic [NUM_SLOTS_MAX-1:0] filling_q;
  logic                     sev_transfer;
  logic [       SLOT_W-1:0] sev_slot;

  function automatic bit slot_ok(input logic [SLOT_W-1:0] slot);
    return int'(slot) < NUM_SLOTS;
  endfunction

  function automatic bit blocks_ok(input logic [BA_REQ_W-1:0] request);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (request[BA_EN_LSB+bank] &&
          int'(request[BA_BLOCKS_LSB+bank*BLOCK_W+:BLOCK_W]) >= BLOCKS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // channel rules
  mt_chan_chk #(
      .WIDTH(GRANT_W)
  ) u_grant_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sch_grant_valid),
      .stop (sch_grant_stop),
      .data (sch_grant_data)
  );

  mt_chan_chk #(
      .WIDTH(SEV_W)
  ) u_sev_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_sev_valid),
      .stop (sbf_sev_stop),
      .data (sbf_sev_data)
  );

  mt_chan_chk #(
      .WIDTH(KILL_W)
  ) u_kill_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sch_kill_sbf_valid),
      .stop (sch_kill_sbf_stop),
      .data (sch_kill_sbf_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_REQ_W)
  ) u_srd_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(det_srd_req_valid),
      .stop (det_srd_req_stop),
      .data (det_srd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(SMP_BANKS_W),
      .DATA_KNOWN(1'b0)
  ) u_srd_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_srd_rsp_valid),
      .stop (sbf_srd_rsp_stop),
      .data (sbf_srd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_REQ_W)
  ) u_dlrd_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(det_lrd_req_valid),
      .stop (det_lrd_req_stop),
      .data (det_lrd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(LLR_BANKS_W),
      .DATA_KNOWN(1'b0)
  ) u_dlrd_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_dlrd_rsp_valid),
      .stop (sbf_dlrd_rsp_stop),
      .data (sbf_dlrd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_LLR_WR_W)
  ) u_dlwr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(det_lwr_valid),
      .stop (det_lwr_stop),
      .data (det_lwr_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_REQ_W)
  ) u_clrd_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dec_lrd_req_valid),
      .stop (dec_lrd_req_stop),
      .data (dec_lrd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(LLR_BANKS_W),
      .DATA_KNOWN(1'b0)
  ) u_clrd_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_clrd_rsp_valid),
      .stop (sbf_clrd_rsp_stop),
      .data (sbf_clrd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(BA_LLR_WR_W)
  ) u_clwr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dec_lwr_valid),
      .stop (dec_lwr_stop),
      .data (dec_lwr_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_WR_W)
  ) u_hwr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dec_hwr_valid),
      .stop (dec_hwr_stop),
      .data (dec_hwr_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_REQ_W)
  ) u_hrd_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_hrd_req_valid),
      .stop (out_hrd_req_stop),
      .data (out_hrd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_WORD_W),
      .DATA_KNOWN(1'b0)
  ) u_hrd_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_hrd_rsp_valid),
      .stop (sbf_hrd_rsp_stop),
      .data (sbf_hrd_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(LSR_W)
  ) u_lsmp_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(lms_smp_req_valid),
      .stop (lms_smp_req_stop),
      .data (lms_smp_req_data)
  );

  mt_chan_chk #(
      .WIDTH(SMP_WORD_W),
      .DATA_KNOWN(1'b0)
  ) u_lsmp_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_lsmp_rsp_valid),
      .stop (sbf_lsmp_rsp_stop),
      .data (sbf_lsmp_rsp_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_REQ_W)
  ) u_lhd_req_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(lms_hd_req_valid),
      .stop (lms_hd_req_stop),
      .data (lms_hd_req_data)
  );

  mt_chan_chk #(
      .WIDTH(HD_WORD_W),
      .DATA_KNOWN(1'b0)
  ) u_lhd_rsp_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sbf_lhd_rsp_valid),
      .stop (sbf_lhd_rsp_stop),
      .data (sbf_lhd_rsp_data)
  );

  // requesters hold room for every response
  a_srd_rsp_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sbf_srd_rsp_valid |-> !sbf_srd_rsp_stop)
  else $error("%m: sample read response stopped");

  a_dlrd_rsp_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sbf_dlrd_rsp_valid |-> !sbf_dlrd_rsp_stop)
  else $error("%m: detector LLR response stopped");

  a_clrd_rsp_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sbf_clrd_rsp_valid |-> !sbf_clrd_rsp_stop)
  else $error("%m: decoder LLR response stopped");

  a_hrd_rsp_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sbf_hrd_rsp_valid |-> !sbf_hrd_rsp_stop)
  else $error("%m: hard-decision response stopped");

  a_rsp_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(smp_rsp_overrun || llr_rsp_overrun || hd_rsp_overrun))
  else $error("%m: a read response met a full buffer");

  // Every stop comes straight from a flop. A stop sampled in the low phase,
  // after the requesters have changed their inputs, must equal the value
  // held just after the rising edge, which a combinational stop would miss.
  assign stops = {
    s_axis_tready,
    sch_grant_stop,
    sch_kill_sbf_stop,
    det_srd_req_stop,
    det_lrd_req_stop,
    det_lwr_stop,
    dec_lrd_req_stop,
    dec_lwr_stop,
    dec_hwr_stop,
    out_hrd_req_stop,
    lms_smp_req_stop,
    lms_hd_req_stop
  };

  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_seen_q  <= 1'b0;
      stops_low_q <= '0;
    end else begin
      low_seen_q  <= 1'b1;
      stops_low_q <= stops;
    end
  end

  a_stops_registered :
  assert property (@(posedge clk) disable iff (!rst_n) low_seen_q |-> stops == stops_low_q)
  else $error("%m: a stop changed between clock edges (%b, then %b)", stops_low_q, stops);

  // request queues of the LLR and hard-decision arrays
  a_llr_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(llr_det_level) <= LLR_QUEUE_DEPTH && int'(llr_dec_level) <= LLR_QUEUE_DEPTH)
  else $error("%m: LLR request queue past its depth");

  // the queues read their head with a pointer that must stay below the depth
  a_llr_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(llr_pointers[0+:LLR_PTR_W]) < LLR_QUEUE_DEPTH &&
      int'(llr_pointers[LLR_PTR_W+:LLR_PTR_W]) < LLR_QUEUE_DEPTH &&
      int'(llr_pointers[2*LLR_PTR_W+:LLR_PTR_W]) < LLR_QUEUE_DEPTH &&
      int'(llr_pointers[3*LLR_PTR_W+:LLR_PTR_W]) < LLR_QUEUE_DEPTH)
  else $error("%m: LLR queue pointer past the last entry (%h)", llr_pointers);

  a_llr_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_det_level != '0 |-> llr_det_ahead <= llr_dec_level)
  else $error("%m: detector access waits for more decoder accesses than are queued");

  a_llr_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_det_level != '0 || llr_dec_level != '0 |-> llr_busy)
  else $error("%m: LLR array idle with an access queued");

  a_hd_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(hd_write_level) <= HD_QUEUE_DEPTH && int'(hd_read_level) <= HD_QUEUE_DEPTH)
  else $error("%m: hard-decision request queue past its depth");

  a_hd_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_write_level != '0 |-> hd_write_ahead <= hd_read_level)
  else $error("%m: hard-decision write waits for more reads than are queued");

  a_hd_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_write_level != '0 || hd_read_level != '0 |-> hd_busy)
  else $error("%m: hard-decision array idle with an access queued");

  c_llr_detector_held :
  cover property (@(posedge clk) disable iff (!rst_n) llr_det_held);

  // Training reads take what the other ports leave. The input writes its
  // word whenever the detector leaves its bank, and a training read never
  // uses a bank that the detector or the input wants in its cycle.
  a_lms_smp_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_lms_read |-> !smp_det_enable[smp_lms_bank] &&
      !(smp_word_valid && smp_word_bank == smp_lms_bank))
  else $error("%m: training read of sample bank %0d taken from another port", smp_lms_bank);

  a_input_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_word_take == (smp_word_valid && !smp_det_enable[smp_word_bank]))
  else $error("%m: input word held although the detector leaves its bank");

  a_lms_hd_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_lms_read |-> hd_write_level == '0 && hd_read_level == '0)
  else $error("%m: training read of the hard-decision array with an access queued");

  a_lms_rsp_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !lms_rsp_overrun)
  else $error("%m: a training word met a full buffer");

  // training responses, one a request and in order
  int lsmp_open;
  int lhd_open;
  wire lsmp_request = lms_smp_req_valid && !lms_smp_req_stop;
  wire lsmp_response = sbf_lsmp_rsp_valid && !sbf_lsmp_rsp_stop;
  wire lhd_request = lms_hd_req_valid && !lms_hd_req_stop;
  wire lhd_response = sbf_lhd_rsp_valid && !sbf_lhd_rsp_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsmp_open <= 0;
      lhd_open <= 0;
    end else begin
      lsmp_open <= lsmp_open + int'(lsmp_request) - int'(lsmp_response);
      lhd_open <= lhd_open + int'(lhd_request) - int'(lhd_response);
    end
  end

  a_lsmp_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      sbf_lsmp_rsp_valid |-> lsmp_open > 0 && lsmp_open <= LMS_OUTSTANDING)
  else $error("%m: training sample word without a request (%0d open)", lsmp_open);

  a_lhd_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      sbf_lhd_rsp_valid |-> lhd_open > 0 && lhd_open <= LMS_OUTSTANDING)
  else $error("%m: training decision word without a request (%0d open)", lhd_open);

  a_lms_request_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!lms_smp_req_valid || slot_ok(lms_smp_req_data[LSR_SLOT_LSB+:SLOT_W]) &&
       int'(lms_smp_req_data[LSR_BLOCK_LSB+:BLOCK_W]) < BLOCKS) &&
      (!lms_hd_req_valid || slot_ok(lms_hd_req_data[HD_SLOT_LSB+:SLOT_W]) &&
       int'(lms_hd_req_data[HD_BLOCK_LSB+:BLOCK_W]) < INFO_BLOCKS))
  else $error("%m: training read past the slots or the blocks");

  c_lms_smp_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      lsmp_open > 0 && smp_det_enable == '1 && !smp_lms_read);

  // slots in range
  a_grant_slot :
  assert property (@(posedge clk) disable iff (!rst_n) sch_grant_valid |-> slot_ok(sch_grant_data))
  else $error("%m: grant of slot %0d", sch_grant_data);

  a_request_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (!det_srd_req_valid || slot_ok(
      det_srd_req_data[BA_SLOT_LSB+:SLOT_W]
  )) && (!det_lrd_req_valid || slot_ok(
      det_lrd_req_data[BA_SLOT_LSB+:SLOT_W]
  )) && (!det_lwr_valid || slot_ok(
      det_lwr_data[BA_SLOT_LSB+:SLOT_W]
  )) && (!dec_lrd_req_valid || slot_ok(
      dec_lrd_req_data[BA_SLOT_LSB+:SLOT_W]
  )) && (!dec_lwr_valid || slot_ok(
      dec_lwr_data[BA_SLOT_LSB+:SLOT_W]
  )) && (!dec_hwr_valid || slot_ok(
      dec_hwr_data[HD_SLOT_LSB+:SLOT_W]
  )) && (!out_hrd_req_valid || slot_ok(
      out_hrd_req_data[HD_SLOT_LSB+:SLOT_W]
  )))
  else $error("%m: request for a slot past NUM_SLOTS");

  a_bank_block_range :
  assert property (@(posedge clk) disable iff (!rst_n) (!det_srd_req_valid || blocks_ok(
      det_srd_req_data
  )) && (!det_lrd_req_valid || blocks_ok(
      det_lrd_req_data
  )) && (!det_lwr_valid || blocks_ok(
      det_lwr_data[BA_REQ_W-1:0]
  )) && (!dec_lrd_req_valid || blocks_ok(
      dec_lrd_req_data
  )) && (!dec_lwr_valid || blocks_ok(
      dec_lwr_data[BA_REQ_W-1:0]
  )))
  else $error("%m: bank access to a block past the sector");

  a_block_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!dec_hwr_valid || int'(dec_hwr_data[HD_BLOCK_LSB+:BLOCK_W]) < INFO_BLOCKS) &&
      (!out_hrd_req_valid || int'(out_hrd_req_data[HD_BLOCK_LSB+:BLOCK_W]) < INFO_BLOCKS))
  else $error("%m: hard-decision block past the information blocks");

  // stream input
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("%m: s_axis_tready high in reset");

  a_tready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready))
  else $error("%m: s_axis_tready unknown");

  a_source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid &&
      $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tid, s_axis_tlast}
  ))
  else $error("%m: stream source dropped or changed a waiting beat");

  c_reader1_erased_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && s_axis_tuser[BEAT_SAMPLES-1:0] == '0 &&
      s_axis_tuser[IN_USER_W-1:BEAT_SAMPLES+1] != '0);

  // input queue
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_first_valid |-> int'(queue_count) <= QUEUE_DEPTH_SBUF - (queue_second_valid ? 2 : 1))
  else $error("%m: input queue overflow");

  a_queue_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) queue_second_valid |-> queue_first_valid)
  else $error("%m: second push without a first");

  // every START is followed by exactly one FILLED of its slot
  assign sev_transfer = sbf_sev_valid && !sbf_sev_stop;
  assign sev_slot = sbf_sev_data[SEV_SLOT_LSB+:SLOT_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling_q <= '0;
    end else if (sev_transfer) begin
      filling_q[sev_slot] <= sbf_sev_data[SEV_KIND_LSB] == SEV_KIND_START;
    end
  end

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sev_transfer && sbf_sev_data[SEV_KIND_LSB] == SEV_KIND_START |-> !filling_q[sev_slot])
  else $error("%m: START of slot %0d before its FILLED", sev_slot);

  a_filled_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sev_transfer && sbf_sev_data[SEV_KIND_LSB] == SEV_KIND_FILLED |-> filling_q[sev_slot])
  else $error("%m: FILLED of slot %0d without a START", sev_slot);

  a_filled_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      sev_transfer && sbf_sev_data[SEV_KIND_LSB] == SEV_KIND_FILLED |->
      !(sbf_sev_data[SEV_LEN_OK_LSB] && sbf_sev_data[SEV_KILLED_LSB]))
  else $error("%m: FILLED both length ok and killed");

  a_event_slot :
  assert property (@(posedge clk) disable iff (!rst_n) sbf_sev_valid |-> slot_ok(sev_slot))
  else $error("%m: sector event for slot %0d", sev_slot);

  c_back_to_back_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      sev_transfer && sbf_sev_data[SEV_KIND_LSB] == SEV_KIND_START && filling_q != '0);

  c_killed :
  cover property (@(posedge clk) disable iff (!rst_n)
      sev_transfer && sbf_sev_data[SEV_KIND_LSB] == SEV_KIND_FILLED &&
      sbf_sev_data[SEV_KILLED_LSB]);

endmodule

// LLR array: the clash table against the addresses it stands for
module mt_sbuf_llr_chk #(
    parameter int NUM_BANKS = 8,
    parameter int ADDR_W    = 10,
    parameter int ENTRY_W   = 90,
    parameter int DEC_DEPTH = 3,
    parameter int PTR_W     = 2,
    parameter int AHEAD_W   = 2
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         det_pending,
    input wire [          ENTRY_W-1:0] det_head,
    input wire [DEC_DEPTH*ENTRY_W-1:0] dec_entries,
    input wire [            PTR_W-1:0] dec_head_index,
    input wire [          AHEAD_W-1:0] det_ahead,
    input wire                         det_blocked
);

  localparam int WRITE_BIT = NUM_BANKS + NUM_BANKS * ADDR_W;

  // Two accesses keep their order when a bank that both use holds the same
  // address and one of them writes.
  function automatic bit same_word(input logic [ENTRY_W-1:0] first,
                                   input logic [ENTRY_W-1:0] second);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (first[bank] && second[bank] &&
          first[NUM_BANKS+bank*ADDR_W+:ADDR_W] == second[NUM_BANKS+bank*ADDR_W+:ADDR_W]) begin
        return first[WRITE_BIT] || second[WRITE_BIT];
      end
    end
    return 1'b0;
  endfunction

  // the decoder entries older than the detector head, compared in full
  function automatic bit blocked_by_compare();
    for (int position = 0; position < DEC_DEPTH; position++) begin
      automatic int rank = (position - int'(dec_head_index) + DEC_DEPTH) % DEC_DEPTH;
      if (rank < int'(det_ahead) &&
          same_word(det_head, dec_entries[position*ENTRY_W+:ENTRY_W])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  a_clash_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_pending |-> det_blocked == blocked_by_compare())
  else $error("%m: detector head held %b, the addresses give %b", det_blocked,
              blocked_by_compare());

  c_clash_held :
  cover property (@(posedge clk) disable iff (!rst_n) det_pending && det_blocked);

endmodule

`default_nettype wire
