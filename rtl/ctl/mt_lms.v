`default_nettype none

module mt_lms (
    clk,
    rst_n,
    sch_lms_go_valid,
    sch_lms_go_stop,
    sch_lms_go_data,
    lms_done_valid,
    lms_done_stop,
    lms_done_data,
    lms_place_free,
    lms_training,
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
    lms_pub_valid,
    lms_pub_stop,
    lms_pub_data,
    reg_lan_valid,
    reg_lan_stop,
    reg_lan_data
);

  `include "mt_params.vh"

  localparam PLACE_W = 2;
  localparam [PLACE_W-1:0] LAST_PLACE = LMS_PLACES - 1;
  localparam [LMS_PLACES_W-1:0] FULL = LMS_PLACES;
  localparam [BLOCK_W-1:0] LAST_BLOCK = INFO_BLOCKS - 1;
  localparam [BLOCK_W-1:0] LAST_BLOCK_B = INFO_BLOCKS_B - 1;
  localparam GROUP_W = 3;
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};
  localparam HALF_SAMPLES_W = LMS_LANES * SAMPLE_ERASED_W;
  localparam SET_W = 3;
  localparam SUM_W = 31;
  localparam SUM_SQUARE_W = 30;

  // The stream uses a sample word every two cycles and the sequencer asks for
  // one every cycle, so sixteen words ride out a 24-cycle wait at the sample
  // array and still refill before the next one. Twelve decision words cover
  // 176 cycles of streaming, more than the 142-cycle wait behind an unload.
  localparam SMP_DEPTH = 16;
  localparam HD_DEPTH = 12;
  localparam SMP_COUNT_W = $clog2(SMP_DEPTH + 1);
  localparam HD_COUNT_W = $clog2(HD_DEPTH + 1);
  localparam [SMP_COUNT_W-1:0] SMP_FULL = SMP_DEPTH;
  localparam [HD_COUNT_W-1:0] HD_FULL = HD_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire sch_lms_go_valid;
  output wire sch_lms_go_stop;
  input wire [LGO_W-1:0] sch_lms_go_data;
  output wire lms_done_valid;
  input wire lms_done_stop;
  output wire [LDN_W-1:0] lms_done_data;
  output wire lms_place_free;
  output wire lms_training;
  output wire lms_smp_req_valid;
  input wire lms_smp_req_stop;
  output wire [LSR_W-1:0] lms_smp_req_data;
  input wire sbf_lsmp_rsp_valid;
  output wire sbf_lsmp_rsp_stop;
  input wire [SMP_WORD_W-1:0] sbf_lsmp_rsp_data;
  output wire lms_hd_req_valid;
  input wire lms_hd_req_stop;
  output wire [HD_REQ_W-1:0] lms_hd_req_data;
  input wire sbf_lhd_rsp_valid;
  output wire sbf_lhd_rsp_stop;
  input wire [HD_WORD_W-1:0] sbf_lhd_rsp_data;
  output wire lms_pub_valid;
  input wire lms_pub_stop;
  output wire [LPB_W-1:0] lms_pub_data;
  input wire reg_lan_valid;
  output wire reg_lan_stop;
  input wire [LAN_W-1:0] reg_lan_data;

  // Training queue. The head moves on at the answer, but the place is kept
  // until the done is transferred, so mt_out never sees a free place whose
  // slot mt_sched still holds.
  reg [LGO_W-1:0] entry_q[0:LMS_PLACES-1];
  reg [PLACE_W-1:0] head_q;
  reg [PLACE_W-1:0] tail_q;
  reg [LMS_PLACES_W-1:0] count_q;
  reg training_q;

  // read sequencers
  reg [PLACE_W-1:0] hd_place_q;
  reg [LMS_PLACES_W-1:0] hd_waiting_q;
  reg hd_busy_q;
  reg [SLOT_W-1:0] hd_slot_q;
  reg [BLOCK_W-1:0] hd_block_q;
  reg hd_code_b_q;
  reg hd_req_valid_q;
  reg [HD_REQ_W-1:0] hd_req_data_q;
  reg [HD_COUNT_W-1:0] hd_credit_q;
  reg [PLACE_W-1:0] smp_place_q;
  reg [LMS_PLACES_W-1:0] smp_waiting_q;
  reg smp_busy_q;
  reg [SLOT_W-1:0] smp_slot_q;
  reg [BLOCK_W-1:0] smp_block_q;
  reg smp_code_b_q;
  reg [GROUP_W-1:0] smp_group_q;
  reg smp_req_valid_q;
  reg [LSR_W-1:0] smp_req_data_q;
  reg [SMP_COUNT_W-1:0] smp_credit_q;

  // stream into the paths
  reg [PLACE_W-1:0] stream_place_q;
  reg [LMS_PLACES_W-1:0] stream_waiting_q;
  reg stream_busy_q;
  reg [BLOCK_W-1:0] stream_block_q;
  reg stream_code_b_q;
  reg [GROUP_W-1:0] stream_group_q;
  reg stream_half_q;
  reg [READERS-1:0] stream_readers_q;
  reg [TARGET_W-1:0] taps0_q;
  reg [TARGET_W-1:0] taps1_q;
  reg s0_valid_q;
  reg s0_first_q;
  reg s0_last_q;
  reg [LMS_LANES-1:0] s0_bits_q;
  reg [READERS*HALF_SAMPLES_W-1:0] s0_samples_q;

  // sums, update, publish and answer
  reg sums_busy_q;
  reg sums_ready_q;
  reg update_busy_q;
  reg publish_wait_q;
  reg pub_valid_q;
  reg [LPB_W-1:0] pub_data_q;
  reg answer_wait_q;
  reg lan_valid_q;
  reg [LAN_W-1:0] lan_data_q;
  reg done_valid_q;
  reg [LDN_W-1:0] done_data_q;
  reg place_free_q;

  wire go_take;
  wire done_take;
  wire [LMS_PLACES_W-1:0] count_next;
  wire [LMS_PLACES*LGO_W-1:0] entries;
  // verilator lint_off UNUSEDSIGNAL
  wire [LGO_W-1:0] head_entry;
  wire [LGO_W-1:0] hd_entry;
  wire [LGO_W-1:0] smp_entry;
  wire [LGO_W-1:0] stream_entry;
  // verilator lint_on UNUSEDSIGNAL
  wire [SLOT_W-1:0] head_slot;
  wire [READERS-1:0] head_readers;
  wire [LMS_MU_W-1:0] head_mu;
  wire [LMS_EPOCH_W-1:0] head_epoch;

  wire hd_start;
  wire smp_start;
  wire hd_load;
  wire smp_load;
  wire hd_push;
  wire smp_push;
  wire hd_pop;
  wire smp_pop;
  wire [HD_WORD_W-1:0] hd_head;
  wire [SMP_WORD_W-1:0] smp_head;
  wire [HD_COUNT_W-1:0] hd_count;
  wire [SMP_COUNT_W-1:0] smp_count;

  wire stream_start;
  wire stream_step;
  wire stream_first;
  wire stream_last;
  wire hd_last_block;
  wire smp_last_block;
  wire stream_last_block;
  wire [HALF_SAMPLES_W-1:0] half0;
  wire [HALF_SAMPLES_W-1:0] half1;

  wire [READERS-1:0] sums_last;
  wire sums_reader;
  wire [SET_W-1:0] read_set;
  wire [READERS*SUM_W-1:0] path_r1;
  wire [READERS*SUM_W-1:0] path_r2;
  wire [READERS*SUM_SQUARE_W-1:0] path_s11;
  wire [READERS*SUM_W-1:0] path_s12;
  wire [READERS*SUM_SQUARE_W-1:0] path_s22;
  wire update_start;
  wire read_done;
  wire update_done;
  wire [READERS*NP_W-1:0] published;
  wire lan_answer;
  wire lan_control;
  wire commit;
  wire publish_load;

  genvar reader;
  genvar entry;

  // a place past the last reads place 0, so no read is undefined
  function [LGO_W-1:0] entry_at;
    input [LMS_PLACES*LGO_W-1:0] words;
    input [PLACE_W-1:0] place;
    integer i;
    begin
      entry_at = words[0+:LGO_W];
      for (i = 1; i < LMS_PLACES; i = i + 1) begin
        if (place == i[PLACE_W-1:0]) begin
          entry_at = words[i*LGO_W+:LGO_W];
        end
      end
    end
  endfunction

  // a code-B sector ends at information block 128
  function is_last_block;
    input [BLOCK_W-1:0] block;
    input code_b;
    begin
      is_last_block = block == (code_b ? LAST_BLOCK_B : LAST_BLOCK);
    end
  endfunction

  function [PLACE_W-1:0] next_place;
    input [PLACE_W-1:0] place;
    begin
      next_place = (place == LAST_PLACE) ? {PLACE_W{1'b0}} : place + 1'b1;
    end
  endfunction

  // queue
  assign sch_lms_go_stop = (count_q == FULL);
  assign go_take = sch_lms_go_valid && !sch_lms_go_stop;
  assign done_take = done_valid_q && !lms_done_stop;
  assign count_next = count_q + {{(LMS_PLACES_W - 1) {1'b0}}, go_take} -
      {{(LMS_PLACES_W - 1) {1'b0}}, done_take};

  generate
    for (entry = 0; entry < LMS_PLACES; entry = entry + 1) begin : g_entry
      assign entries[entry*LGO_W+:LGO_W] = entry_q[entry];
    end
  endgenerate

  assign head_entry = entry_at(entries, head_q);
  assign hd_entry = entry_at(entries, hd_place_q);
  assign smp_entry = entry_at(entries, smp_place_q);
  assign stream_entry = entry_at(entries, stream_place_q);
  assign head_slot = head_entry[LGO_SLOT_LSB+:SLOT_W];
  assign head_readers = head_entry[LGO_READERS_LSB+:READERS];
  assign head_mu = head_entry[LGO_MU_LSB+:LMS_MU_W];
  assign head_epoch = head_entry[LGO_EPOCH_LSB+:LMS_EPOCH_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= {PLACE_W{1'b0}};
      tail_q     <= {PLACE_W{1'b0}};
      count_q    <= {LMS_PLACES_W{1'b0}};
      training_q <= 1'b0;
    end else begin
      if (go_take) begin
        tail_q <= next_place(tail_q);
      end
      if (lan_answer) begin
        head_q <= next_place(head_q);
      end
      count_q    <= count_next;
      training_q <= (count_next != {LMS_PLACES_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (go_take) begin
      entry_q[tail_q] <= sch_lms_go_data;
    end
  end

  assign lms_training = training_q;

  // Read sequencers, one decision word and eight sample words a block. The
  // two run apart, so the decision reads of the next sector start as soon as
  // the last of this one is asked for, which keeps the deep buffer full
  // across the change of sector.
  assign hd_start = !hd_busy_q && (hd_waiting_q != {LMS_PLACES_W{1'b0}});
  assign smp_start = !smp_busy_q && (smp_waiting_q != {LMS_PLACES_W{1'b0}});
  assign hd_last_block = is_last_block(hd_block_q, hd_code_b_q);
  assign smp_last_block = is_last_block(smp_block_q, smp_code_b_q);
  assign stream_last_block = is_last_block(stream_block_q, stream_code_b_q);
  assign hd_load = hd_busy_q && (!hd_req_valid_q || !lms_hd_req_stop) && (hd_credit_q != HD_FULL);
  assign smp_load = smp_busy_q && (!smp_req_valid_q || !lms_smp_req_stop) && (smp_credit_q != SMP_FULL);

  // decision reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_place_q     <= {PLACE_W{1'b0}};
      hd_waiting_q   <= {LMS_PLACES_W{1'b0}};
      hd_busy_q      <= 1'b0;
      hd_slot_q      <= {SLOT_W{1'b0}};
      hd_block_q     <= {BLOCK_W{1'b0}};
      hd_code_b_q    <= 1'b0;
      hd_req_valid_q <= 1'b0;
      hd_req_data_q  <= {HD_REQ_W{1'b0}};
      hd_credit_q    <= {HD_COUNT_W{1'b0}};
    end else begin
      hd_waiting_q <= hd_waiting_q + {{(LMS_PLACES_W - 1) {1'b0}}, go_take} -
          {{(LMS_PLACES_W - 1) {1'b0}}, hd_start};

      if (hd_start) begin
        hd_busy_q   <= 1'b1;
        hd_place_q  <= next_place(hd_place_q);
        hd_slot_q   <= hd_entry[LGO_SLOT_LSB+:SLOT_W];
        hd_block_q  <= {BLOCK_W{1'b0}};
        hd_code_b_q <= hd_entry[LGO_CODE_LSB+:CODE_SEL_W] == CODE_SEL_B;
      end

      if (hd_load) begin
        hd_req_valid_q <= 1'b1;
        hd_req_data_q  <= {hd_block_q, hd_slot_q};
        hd_block_q     <= hd_block_q + 1'b1;
        if (hd_last_block) begin
          hd_busy_q <= 1'b0;
        end
      end else if (!lms_hd_req_stop) begin
        hd_req_valid_q <= 1'b0;
      end

      // a credit is a word asked for and not yet used
      hd_credit_q <= hd_credit_q + {{(HD_COUNT_W - 1) {1'b0}}, hd_load} - {{(HD_COUNT_W - 1) {1'b0}}, hd_pop};
    end
  end

  // sample reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_place_q     <= {PLACE_W{1'b0}};
      smp_waiting_q   <= {LMS_PLACES_W{1'b0}};
      smp_busy_q      <= 1'b0;
      smp_slot_q      <= {SLOT_W{1'b0}};
      smp_block_q     <= {BLOCK_W{1'b0}};
      smp_code_b_q    <= 1'b0;
      smp_group_q     <= {GROUP_W{1'b0}};
      smp_req_valid_q <= 1'b0;
      smp_req_data_q  <= {LSR_W{1'b0}};
      smp_credit_q    <= {SMP_COUNT_W{1'b0}};
    end else begin
      smp_waiting_q <= smp_waiting_q + {{(LMS_PLACES_W - 1) {1'b0}}, go_take} -
          {{(LMS_PLACES_W - 1) {1'b0}}, smp_start};

      if (smp_start) begin
        smp_busy_q   <= 1'b1;
        smp_place_q  <= next_place(smp_place_q);
        smp_slot_q   <= smp_entry[LGO_SLOT_LSB+:SLOT_W];
        smp_block_q  <= {BLOCK_W{1'b0}};
        smp_code_b_q <= smp_entry[LGO_CODE_LSB+:CODE_SEL_W] == CODE_SEL_B;
        smp_group_q  <= {GROUP_W{1'b0}};
      end

      if (smp_load) begin
        smp_req_valid_q <= 1'b1;
        smp_req_data_q  <= {smp_group_q, smp_block_q, smp_slot_q};
        smp_group_q     <= smp_group_q + 1'b1;
        if (smp_group_q == LAST_GROUP) begin
          smp_block_q <= smp_block_q + 1'b1;
          if (smp_last_block) begin
            smp_busy_q <= 1'b0;
          end
        end
      end else if (!lms_smp_req_stop) begin
        smp_req_valid_q <= 1'b0;
      end

      smp_credit_q <= smp_credit_q + {{(SMP_COUNT_W - 1) {1'b0}}, smp_load} -
          {{(SMP_COUNT_W - 1) {1'b0}}, smp_pop};
    end
  end

  assign lms_hd_req_valid  = hd_req_valid_q;
  assign lms_hd_req_data   = hd_req_data_q;
  assign lms_smp_req_valid = smp_req_valid_q;
  assign lms_smp_req_data  = smp_req_data_q;

  // answers in request order
  assign sbf_lhd_rsp_stop  = (hd_count == HD_FULL);
  assign sbf_lsmp_rsp_stop = (smp_count == SMP_FULL);
  assign hd_push = sbf_lhd_rsp_valid && !sbf_lhd_rsp_stop;
  assign smp_push = sbf_lsmp_rsp_valid && !sbf_lsmp_rsp_stop;

  mt_lms_fifo #(
      .WIDTH(HD_WORD_W),
      .DEPTH(HD_DEPTH)
  ) u_hd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hd_push),
      .push_data(sbf_lhd_rsp_data),
      .pop      (hd_pop),
      .head_data(hd_head),
      .count    (hd_count)
  );

  mt_lms_fifo #(
      .WIDTH(SMP_WORD_W),
      .DEPTH(SMP_DEPTH),
      .PARTS(READERS)
  ) u_smp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (smp_push),
      .push_data(sbf_lsmp_rsp_data),
      .pop      (smp_pop),
      .head_data(smp_head),
      .count    (smp_count)
  );

  // Stream, 16 bits a cycle. A sector starts only once the update has read
  // the sums of the one before, because the first cycle restarts them.
  assign stream_start = !stream_busy_q && (stream_waiting_q != {LMS_PLACES_W{1'b0}}) && !sums_busy_q;
  assign stream_step = stream_busy_q && (hd_count != {HD_COUNT_W{1'b0}}) && (smp_count != {SMP_COUNT_W{1'b0}});
  assign stream_first = (stream_block_q == {BLOCK_W{1'b0}}) && (stream_group_q == {GROUP_W{1'b0}}) && !stream_half_q;
  assign stream_last = stream_last_block && (stream_group_q == LAST_GROUP) && stream_half_q;
  assign smp_pop = stream_step && stream_half_q;
  assign hd_pop = smp_pop && (stream_group_q == LAST_GROUP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_place_q   <= {PLACE_W{1'b0}};
      stream_waiting_q <= {LMS_PLACES_W{1'b0}};
      stream_busy_q    <= 1'b0;
      stream_block_q   <= {BLOCK_W{1'b0}};
      stream_code_b_q  <= 1'b0;
      stream_group_q   <= {GROUP_W{1'b0}};
      stream_half_q    <= 1'b0;
      stream_readers_q <= {READERS{1'b0}};
      taps0_q          <= {TARGET_W{1'b0}};
      taps1_q          <= {TARGET_W{1'b0}};
      s0_valid_q       <= 1'b0;
      s0_first_q       <= 1'b0;
      s0_last_q        <= 1'b0;
    end else begin
      stream_waiting_q <= stream_waiting_q + {{(LMS_PLACES_W - 1) {1'b0}}, go_take} -
          {{(LMS_PLACES_W - 1) {1'b0}}, stream_start};

      if (stream_start) begin
        stream_busy_q    <= 1'b1;
        stream_place_q   <= next_place(stream_place_q);
        stream_block_q   <= {BLOCK_W{1'b0}};
        stream_code_b_q  <= stream_entry[LGO_CODE_LSB+:CODE_SEL_W] == CODE_SEL_B;
        stream_group_q   <= {GROUP_W{1'b0}};
        stream_half_q    <= 1'b0;
        stream_readers_q <= stream_entry[LGO_READERS_LSB+:READERS];
        taps0_q          <= stream_entry[LGO_TAPS0_LSB+:TARGET_W];
        taps1_q          <= stream_entry[LGO_TAPS1_LSB+:TARGET_W];
      end else if (stream_step) begin
        stream_half_q <= !stream_half_q;
        if (stream_half_q) begin
          stream_group_q <= stream_group_q + 1'b1;
          if (stream_group_q == LAST_GROUP) begin
            stream_block_q <= stream_block_q + 1'b1;
          end
        end
        if (stream_last) begin
          stream_busy_q <= 1'b0;
        end
      end

      s0_valid_q <= stream_step;
      s0_first_q <= stream_step && stream_first;
      s0_last_q  <= stream_step && stream_last;
    end
  end

  assign half0 = stream_half_q ? smp_head[LMS_LANES*SAMPLE_ERASED_W+:HALF_SAMPLES_W] :
      smp_head[0+:HALF_SAMPLES_W];
  assign half1 = stream_half_q ? smp_head[SMP_READER_W+LMS_LANES*SAMPLE_ERASED_W+:HALF_SAMPLES_W] :
      smp_head[SMP_READER_W+:HALF_SAMPLES_W];

  always @(posedge clk) begin
    if (stream_step) begin
      s0_bits_q    <= hd_head[{stream_group_q, stream_half_q}*LMS_LANES+:LMS_LANES];
      s0_samples_q <= {half1, half0};
    end
  end

  // one statistics path a reader
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_path
      mt_lms_path u_path (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (s0_valid_q && stream_readers_q[reader]),
          .in_first  (s0_first_q),
          .in_last   (s0_last_q),
          .in_bits   (s0_bits_q),
          .in_samples(s0_samples_q[reader*HALF_SAMPLES_W+:HALF_SAMPLES_W]),
          .taps      ((reader == 0) ? taps0_q : taps1_q),
          .sums_last (sums_last[reader]),
          .read_set  (read_set),
          .read_r1   (path_r1[reader*SUM_W+:SUM_W]),
          .read_r2   (path_r2[reader*SUM_W+:SUM_W]),
          .read_s11  (path_s11[reader*SUM_SQUARE_W+:SUM_SQUARE_W]),
          .read_s12  (path_s12[reader*SUM_W+:SUM_W]),
          .read_s22  (path_s22[reader*SUM_SQUARE_W+:SUM_SQUARE_W])
      );
    end
  endgenerate

  // One update at a time, from the sums of the head entry, and not before
  // the previous answer.
  assign update_start = (sums_ready_q || (|sums_last)) && !update_busy_q;

  mt_lms_upd u_upd (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (update_start),
      .start_mu       (head_mu),
      .sums_reader    (sums_reader),
      .read_set       (read_set),
      .read_r1        (path_r1[sums_reader*SUM_W+:SUM_W]),
      .read_r2        (path_r2[sums_reader*SUM_W+:SUM_W]),
      .read_s11       (path_s11[sums_reader*SUM_SQUARE_W+:SUM_SQUARE_W]),
      .read_s12       (path_s12[sums_reader*SUM_W+:SUM_W]),
      .read_s22       (path_s22[sums_reader*SUM_SQUARE_W+:SUM_SQUARE_W]),
      .read_done      (read_done),
      .done           (update_done),
      .published      (published),
      .commit         (commit),
      .commit_readers (head_readers),
      .seed           (lan_control),
      .seed_readers   (lan_data_q[LAN_SEED_LSB+:READERS]),
      .seed_predictors({lan_data_q[LAN_NP1_LSB+:NP_W], lan_data_q[LAN_NP0_LSB+:NP_W]})
  );

  // landing answers and control events, taken in order and never stopped
  assign reg_lan_stop = 1'b0;
  assign lan_answer = lan_valid_q && (lan_data_q[LAN_KIND_LSB] == LAN_KIND_ANSWER) && answer_wait_q;
  assign lan_control = lan_valid_q && (lan_data_q[LAN_KIND_LSB] == LAN_KIND_CONTROL);
  assign commit = lan_answer && lan_data_q[LAN_LANDED_LSB];
  assign publish_load = (update_done || publish_wait_q) && !done_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lan_valid_q <= 1'b0;
      lan_data_q  <= {LAN_W{1'b0}};
    end else begin
      lan_valid_q <= reg_lan_valid;
      if (reg_lan_valid) begin
        lan_data_q <= reg_lan_data;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_busy_q    <= 1'b0;
      sums_ready_q   <= 1'b0;
      update_busy_q  <= 1'b0;
      publish_wait_q <= 1'b0;
      pub_valid_q    <= 1'b0;
      pub_data_q     <= {LPB_W{1'b0}};
      answer_wait_q  <= 1'b0;
      done_valid_q   <= 1'b0;
      done_data_q    <= {LDN_W{1'b0}};
      place_free_q   <= 1'b0;
    end else begin
      if (stream_start) begin
        sums_busy_q <= 1'b1;
      end else if (read_done) begin
        sums_busy_q <= 1'b0;
      end

      if (update_start) begin
        sums_ready_q <= 1'b0;
      end else if (|sums_last) begin
        sums_ready_q <= 1'b1;
      end

      if (update_start) begin
        update_busy_q <= 1'b1;
      end else if (lan_answer) begin
        update_busy_q <= 1'b0;
      end

      // publish, held back while the done of the sector before is offered
      if (publish_load) begin
        publish_wait_q <= 1'b0;
      end else if (update_done) begin
        publish_wait_q <= 1'b1;
      end

      if (publish_load) begin
        pub_valid_q <= 1'b1;
        pub_data_q[LPB_READERS_LSB+:READERS] <= head_readers;
        pub_data_q[LPB_EPOCH_LSB+:LMS_EPOCH_W] <= head_epoch;
        pub_data_q[LPB_NP0_LSB+:NP_W] <= head_readers[0] ? published[0+:NP_W] : {NP_W{1'b0}};
        pub_data_q[LPB_NP1_LSB+:NP_W] <= head_readers[1] ? published[NP_W+:NP_W] : {NP_W{1'b0}};
      end else if (!lms_pub_stop) begin
        pub_valid_q <= 1'b0;
      end

      if (pub_valid_q && !lms_pub_stop) begin
        answer_wait_q <= 1'b1;
      end else if (lan_answer) begin
        answer_wait_q <= 1'b0;
      end

      // done to the scheduler, and the freed place to the output a cycle later
      place_free_q <= done_take;
      if (lan_answer) begin
        done_valid_q <= 1'b1;
        done_data_q  <= head_slot;
      end else if (!lms_done_stop) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  assign lms_pub_valid  = pub_valid_q;
  assign lms_pub_data   = pub_data_q;
  assign lms_done_valid = done_valid_q;
  assign lms_done_data  = done_data_q;
  assign lms_place_free = place_free_q;

endmodule

`default_nettype wire
