`default_nettype none

module mt_det_engine (
    clk,
    rst_n,
    clock_en,
    first_engine,
    last_engine,
    fill_sample_valid,
    fill_sample_history,
    fill_sample_slot,
    fill_sample_half,
    fill_sample_word,
    fill_llr_valid,
    fill_llr_slot,
    fill_llr_half,
    fill_llr_word,
    history_copy,
    history_slot,
    forward_valid,
    forward_init_all,
    forward_init_first,
    forward_slot,
    forward_position,
    warmup_valid,
    warmup_slot,
    backward_valid,
    backward_slot,
    reverse_position,
    period_first,
    backward_edge,
    edge_capture,
    alpha_bank,
    ideal_0,
    ideal_1,
    ideal_2,
    coef_1,
    coef_2,
    dshift,
    ashift,
    oshift,
    oscale,
    mode,
    llr_words,
    subwindow_done,
    empty,
    empty_next
);

  `include "mt_params.vh"

  localparam BRANCHES = 32;
  localparam STATES = 16;
  localparam SLOTS = 4;
  localparam SLOT_INDEX_W = 2;
  localparam SUB_BITS = 64;
  localparam POSITION_W = 6;
  localparam HISTORY = 2;
  localparam IDEAL_W = 10;
  localparam GAMMA_W = 15;
  localparam DIFFERENCE_W = GAMMA_W + 1;
  localparam AMETRIC_W = 14;
  localparam VECTOR_W = STATES * METRIC_W;
  localparam SLOT_SAMPLES_W = SUB_BITS * SAMPLE_ERASED_W;
  localparam SLOT_LLR_W = SUB_BITS * LLR_W;
  localparam HISTORY_W = HISTORY * SAMPLE_ERASED_W;
  localparam EXTENDED_W = SLOT_SAMPLES_W + HISTORY_W;
  localparam TAPS_W = (HISTORY + 1) * SAMPLE_ERASED_W;
  localparam SETS2 = 8;
  localparam READER_IDEAL0_W = BRANCHES * IDEAL_W;
  localparam READER_IDEAL1_W = STATES * IDEAL_W;
  localparam READER_IDEAL2_W = SETS2 * IDEAL_W;
  localparam READER_COEF_W = NP_SETS * COEF_W;
  localparam READER_TAPS_W = READERS * TAPS_W;
  localparam BM_LATENCY = 7;
  localparam ISSUE_LATENCY = BM_LATENCY + 1;
  localparam ALPHA_ADDRESS_W = POSITION_W + 1;
  localparam ISSUE_VALIDS = 4;
  localparam CONTROL_W = 1 + ALPHA_ADDRESS_W;
  localparam START_W = 3;
  localparam START_GROUPS = 3 * STATES;
  localparam START_GROUP_W = VECTOR_W / START_GROUPS;

  input wire clk;
  input wire rst_n;
  input wire clock_en;
  input wire first_engine;
  input wire last_engine;
  input wire fill_sample_valid;
  input wire fill_sample_history;
  input wire [SLOT_INDEX_W-1:0] fill_sample_slot;
  input wire fill_sample_half;
  input wire [SMP_WORD_W-1:0] fill_sample_word;
  input wire fill_llr_valid;
  input wire [SLOT_INDEX_W-1:0] fill_llr_slot;
  input wire fill_llr_half;
  input wire [LLR_WORD_W-1:0] fill_llr_word;
  input wire history_copy;
  input wire [SLOT_INDEX_W-1:0] history_slot;
  input wire forward_valid;
  input wire forward_init_all;
  input wire forward_init_first;
  input wire [SLOT_INDEX_W-1:0] forward_slot;
  input wire [POSITION_W-1:0] forward_position;
  input wire warmup_valid;
  input wire [SLOT_INDEX_W-1:0] warmup_slot;
  input wire backward_valid;
  input wire [SLOT_INDEX_W-1:0] backward_slot;
  input wire [POSITION_W-1:0] reverse_position;
  input wire period_first;
  input wire backward_edge;
  input wire edge_capture;
  input wire alpha_bank;
  input wire [READERS*READER_IDEAL0_W-1:0] ideal_0;
  input wire [READERS*READER_IDEAL1_W-1:0] ideal_1;
  input wire [READERS*READER_IDEAL2_W-1:0] ideal_2;
  input wire [READERS*READER_COEF_W-1:0] coef_1;
  input wire [READERS*READER_COEF_W-1:0] coef_2;
  input wire [READERS*SHIFT_W-1:0] dshift;
  input wire [SHIFT_W-1:0] ashift;
  input wire [OSHIFT_W-1:0] oshift;
  input wire [OSCALE_W-1:0] oscale;
  input wire [MODE_W-1:0] mode;
  output wire [SLOT_LLR_W-1:0] llr_words;
  output wire subwindow_done;
  output wire empty;
  output wire empty_next;

  wire engine_clk;

  (* keep *) reg history_copy_q;
  (* keep *) reg [SLOT_INDEX_W-1:0] history_slot_q;
  (* keep *) reg forward_valid_q;
  (* keep *) reg forward_init_q;
  (* keep *) reg [SLOT_INDEX_W-1:0] forward_slot_q;
  (* keep *) reg [POSITION_W-1:0] forward_position_q;
  (* keep *) reg warmup_valid_q;
  (* keep *) reg [SLOT_INDEX_W-1:0] warmup_slot_q;
  (* keep *) reg backward_valid_q;
  (* keep *) reg [SLOT_INDEX_W-1:0] backward_slot_q;
  (* keep *) reg [POSITION_W-1:0] reverse_position_q;
  (* keep *) reg period_first_q;
  (* keep *) reg backward_edge_q;
  (* keep *) reg edge_capture_q;
  (* keep *) reg alpha_bank_q;
  (* keep *) reg [READERS*READER_IDEAL0_W-1:0] ideal_0_q;
  (* keep *) reg [READERS*READER_IDEAL1_W-1:0] ideal_1_q;
  (* keep *) reg [READERS*READER_IDEAL2_W-1:0] ideal_2_q;
  (* keep *) reg [READERS*READER_COEF_W-1:0] coef_1_q;
  (* keep *) reg [READERS*READER_COEF_W-1:0] coef_2_q;
  (* keep *) reg [READERS*SHIFT_W-1:0] dshift_q;
  (* keep *) reg [SHIFT_W-1:0] ashift_q;
  (* keep *) reg [OSHIFT_W-1:0] oshift_q;
  (* keep *) reg [OSCALE_W-1:0] oscale_q;
  (* keep *) reg [READERS-1:0] reader_enable_q;

  reg [SLOT_LLR_W-1:0] llr_q[0:SLOTS-1];

  wire [READER_TAPS_W-1:0] forward_taps;
  wire [READER_TAPS_W-1:0] warmup_taps;
  wire [READER_TAPS_W-1:0] backward_taps;
  reg [LLR_W-1:0] forward_apriori_q;
  reg [LLR_W-1:0] warmup_apriori_q;
  reg [LLR_W-1:0] backward_apriori_q;

  reg [VECTOR_W-1:0] edge_q;
  (* keep *) reg [START_GROUPS-1:0] forward_init_copy_q;
  (* keep *) reg [START_GROUPS-1:0] warmup_first_copy_q;
  (* keep *) reg [START_GROUPS-1:0] first_copy_q;
  (* keep *) reg [START_GROUPS-1:0] edge_copy_q;
  reg [VECTOR_W-1:0] beta_l0_q;
  reg [BRANCHES*GAMMA_W-1:0] gamma_l0_q;
  reg [AMETRIC_W-1:0] ametric_l0_q;
  reg valid_l0_q;
  reg last_l0_q;
  reg [POSITION_W-1:0] position_l0_q;

  reg [SLOT_LLR_W-1:0] collect_q;
  reg done_q;

  reg [ISSUE_VALIDS-1:0] issue_valid_q[0:ISSUE_LATENCY-1];
  wire [ISSUE_VALIDS-1:0] issue_valid;
  wire [ISSUE_VALIDS-1:0] acs_valid;
  reg issue_busy;
  reg issue_busy_next;
  integer stage;
  integer busy_stage;
  wire [CONTROL_W-1:0] issue_tag;
  wire [CONTROL_W-1:0] acs_tag;
  wire [START_W-1:0] issue_start;
  wire [START_W-1:0] start_tag;
  wire acs_forward_valid;
  wire acs_warmup_valid;
  wire acs_backward_valid;
  wire acs_capture;
  wire acs_last;
  wire [ALPHA_ADDRESS_W-1:0] alpha_write_address;
  wire [ALPHA_ADDRESS_W-1:0] alpha_read_address;
  wire [POSITION_W-1:0] acs_position;

  wire [BRANCHES*GAMMA_W-1:0] forward_gamma;
  wire [BRANCHES*GAMMA_W-1:0] warmup_gamma;
  wire [BRANCHES*GAMMA_W-1:0] backward_gamma;
  wire [STATES*DIFFERENCE_W-1:0] forward_difference;
  wire [STATES*DIFFERENCE_W-1:0] warmup_difference;
  wire [STATES*DIFFERENCE_W-1:0] backward_difference;
  wire [LLR_W-1:0] backward_apriori;

  wire [VECTOR_W-1:0] alpha_in;
  wire [VECTOR_W-1:0] alpha_state;
  wire [VECTOR_W-1:0] warmup_in;
  wire [VECTOR_W-1:0] warmup_state;
  wire [VECTOR_W-1:0] beta_in;
  wire [VECTOR_W-1:0] beta_state;
  wire [VECTOR_W-1:0] alpha_read;

  wire llr_valid;
  wire llr_busy;
  wire llr_busy_next;
  wire llr_last;
  wire [POSITION_W-1:0] llr_position;
  wire [LLR_W-1:0] llr_value;

  // the sample of every reader at one age, 0 for bit k, from a read stream
  function [READERS*SAMPLE_ERASED_W-1:0] tap_of;
    input [READER_TAPS_W-1:0] taps;
    input integer age;
    integer reader;
    begin
      for (reader = 0; reader < READERS; reader = reader + 1) begin
        tap_of[reader*SAMPLE_ERASED_W+:SAMPLE_ERASED_W] =
            taps[reader*TAPS_W+(HISTORY-age)*SAMPLE_ERASED_W+:SAMPLE_ERASED_W];
      end
    end
  endfunction

  // clock gate, the root of every register and macro below
  mt_clk_gate u_clock_gate (
      .clk(clk),
      .en(clock_en),
      .test_en(1'b0),
      .gclk(engine_clk)
  );

  // Local copies of the broadcast controls and parameters keep the fanout of
  // the sequencer and parameter registers off the buffer read paths. They are
  // kept, because synthesis would otherwise merge the copies of all engines.
  always @(posedge engine_clk or negedge rst_n) begin
    if (!rst_n) begin
      history_copy_q   <= 1'b0;
      forward_valid_q  <= 1'b0;
      forward_init_q   <= 1'b0;
      warmup_valid_q   <= 1'b0;
      backward_valid_q <= 1'b0;
      period_first_q   <= 1'b0;
      backward_edge_q  <= 1'b0;
      edge_capture_q   <= 1'b0;
    end else begin
      history_copy_q   <= history_copy;
      forward_valid_q  <= forward_valid;
      // engine 0 has no forward warm-up and restarts at bit 0
      forward_init_q   <= forward_init_all || (first_engine && forward_init_first);
      warmup_valid_q   <= warmup_valid;
      backward_valid_q <= backward_valid;
      period_first_q   <= period_first;
      backward_edge_q  <= backward_edge;
      edge_capture_q   <= edge_capture;
    end
  end

  always @(posedge engine_clk) begin
    history_slot_q <= history_slot;
    forward_slot_q <= forward_slot;
    forward_position_q <= forward_position;
    warmup_slot_q <= warmup_slot;
    backward_slot_q <= backward_slot;
    reverse_position_q <= reverse_position;
    alpha_bank_q <= alpha_bank;
    ideal_0_q <= ideal_0;
    ideal_1_q <= ideal_1;
    ideal_2_q <= ideal_2;
    coef_1_q <= coef_1;
    coef_2_q <= coef_2;
    dshift_q <= dshift;
    ashift_q <= ashift;
    oshift_q <= oshift;
    oscale_q <= oscale;
  end

  // readers that the mode adds to the branch metric, mode 3 as reader 0 alone
  always @(posedge engine_clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_enable_q <= {{(READERS - 1) {1'b0}}, 1'b1};
    end else begin
      reader_enable_q[0] <= mode != MODE_READER1;
      reader_enable_q[1] <= (mode == MODE_READER1) || (mode == MODE_JOINT);
    end
  end

  // sub-window buffers, the samples of each reader with the two before them
  genvar r;
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_reader
      reg [SLOT_SAMPLES_W-1:0] sample_q[0:SLOTS-1];
      reg [HISTORY_W-1:0] history_q[0:SLOTS-1];
      reg [TAPS_W-1:0] forward_taps_q;
      reg [TAPS_W-1:0] warmup_taps_q;
      reg [TAPS_W-1:0] backward_taps_q;

      wire [SMP_READER_W-1:0] fill_word;
      wire [EXTENDED_W-1:0] forward_extended;
      wire [EXTENDED_W-1:0] warmup_extended;
      wire [EXTENDED_W-1:0] backward_extended;

      assign fill_word = fill_sample_word[r*SMP_READER_W+:SMP_READER_W];

      always @(posedge engine_clk) begin
        if (fill_sample_valid) begin
          if (fill_sample_history) begin
            history_q[fill_sample_slot] <= fill_word[SMP_READER_W-HISTORY_W+:HISTORY_W];
          end else begin
            sample_q[fill_sample_slot][fill_sample_half*SMP_READER_W+:SMP_READER_W] <= fill_word;
          end
        end
        if (history_copy_q) begin
          history_q[history_slot_q] <=
              sample_q[history_slot_q-1'b1][SLOT_SAMPLES_W-HISTORY_W+:HISTORY_W];
        end
      end

      // three read streams
      assign forward_extended  = {sample_q[forward_slot_q], history_q[forward_slot_q]};
      assign warmup_extended   = {sample_q[warmup_slot_q], history_q[warmup_slot_q]};
      assign backward_extended = {sample_q[backward_slot_q], history_q[backward_slot_q]};

      always @(posedge engine_clk) begin
        forward_taps_q  <= forward_extended[forward_position_q*SAMPLE_ERASED_W+:TAPS_W];
        warmup_taps_q   <= warmup_extended[reverse_position_q*SAMPLE_ERASED_W+:TAPS_W];
        backward_taps_q <= backward_extended[reverse_position_q*SAMPLE_ERASED_W+:TAPS_W];
      end

      assign forward_taps[r*TAPS_W+:TAPS_W]  = forward_taps_q;
      assign warmup_taps[r*TAPS_W+:TAPS_W]   = warmup_taps_q;
      assign backward_taps[r*TAPS_W+:TAPS_W] = backward_taps_q;
    end
  endgenerate

  // a-priori buffers
  always @(posedge engine_clk) begin
    if (fill_llr_valid) begin
      llr_q[fill_llr_slot][fill_llr_half*LLR_WORD_W+:LLR_WORD_W] <= fill_llr_word;
    end
  end

  always @(posedge engine_clk) begin
    forward_apriori_q  <= llr_q[forward_slot_q][forward_position_q*LLR_W+:LLR_W];
    warmup_apriori_q   <= llr_q[warmup_slot_q][reverse_position_q*LLR_W+:LLR_W];
    backward_apriori_q <= llr_q[backward_slot_q][reverse_position_q*LLR_W+:LLR_W];
  end

  // control travels alongside the branch metrics
  assign issue_valid = {forward_valid_q, warmup_valid_q, backward_valid_q, edge_capture_q};
  assign issue_tag   = {alpha_bank_q, forward_position_q, forward_position_q == {POSITION_W{1'b1}}};

  always @(posedge engine_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < ISSUE_LATENCY; stage = stage + 1) begin
        issue_valid_q[stage] <= {ISSUE_VALIDS{1'b0}};
      end
    end else begin
      issue_valid_q[0] <= issue_valid;
      for (stage = 1; stage < ISSUE_LATENCY; stage = stage + 1) begin
        issue_valid_q[stage] <= issue_valid_q[stage-1];
      end
    end
  end

  mt_det_delay #(
      .WIDTH(CONTROL_W),
      .DEPTH(ISSUE_LATENCY)
  ) u_tag_delay (
      .clk(engine_clk),
      .rst_n(rst_n),
      .in_data(issue_tag),
      .out_data(acs_tag)
  );

  assign acs_valid = issue_valid_q[ISSUE_LATENCY-1];
  assign acs_forward_valid = acs_valid[3];
  assign acs_warmup_valid = acs_valid[2];
  assign acs_backward_valid = acs_valid[1];
  assign acs_capture = acs_valid[0];
  assign alpha_write_address = acs_tag[ALPHA_ADDRESS_W:1];
  assign alpha_read_address = ~alpha_write_address;
  assign acs_position = alpha_read_address[POSITION_W-1:0];
  assign acs_last = acs_tag[0];

  // branch metrics
  mt_det_bm #(
      .FORWARD(1)
  ) u_forward_bm (
      .clk(engine_clk),
      .sample(tap_of(forward_taps, 0)),
      .sample_1(tap_of(forward_taps, 1)),
      .sample_2(tap_of(forward_taps, 2)),
      .apriori(forward_apriori_q),
      .ideal_0(ideal_0_q),
      .ideal_1(ideal_1_q),
      .ideal_2(ideal_2_q),
      .coef_1(coef_1_q),
      .coef_2(coef_2_q),
      .dshift(dshift_q),
      .reader_enable(reader_enable_q),
      .ashift(ashift_q),
      .gamma(forward_gamma),
      .gamma_difference(forward_difference)
  );

  mt_det_bm #(
      .FORWARD(0)
  ) u_warmup_bm (
      .clk(engine_clk),
      .sample(tap_of(warmup_taps, 0)),
      .sample_1(tap_of(warmup_taps, 1)),
      .sample_2(tap_of(warmup_taps, 2)),
      .apriori(warmup_apriori_q),
      .ideal_0(ideal_0_q),
      .ideal_1(ideal_1_q),
      .ideal_2(ideal_2_q),
      .coef_1(coef_1_q),
      .coef_2(coef_2_q),
      .dshift(dshift_q),
      .reader_enable(reader_enable_q),
      .ashift(ashift_q),
      .gamma(warmup_gamma),
      .gamma_difference(warmup_difference)
  );

  mt_det_bm #(
      .FORWARD(0)
  ) u_backward_bm (
      .clk(engine_clk),
      .sample(tap_of(backward_taps, 0)),
      .sample_1(tap_of(backward_taps, 1)),
      .sample_2(tap_of(backward_taps, 2)),
      .apriori(backward_apriori_q),
      .ideal_0(ideal_0_q),
      .ideal_1(ideal_1_q),
      .ideal_2(ideal_2_q),
      .coef_1(coef_1_q),
      .coef_2(coef_2_q),
      .dshift(dshift_q),
      .reader_enable(reader_enable_q),
      .ashift(ashift_q),
      .gamma(backward_gamma),
      .gamma_difference(backward_difference)
  );

  mt_det_delay #(
      .WIDTH(LLR_W),
      .DEPTH(BM_LATENCY)
  ) u_apriori_delay (
      .clk(engine_clk),
      .rst_n(rst_n),
      .in_data(backward_apriori_q),
      .out_data(backward_apriori)
  );

  // The restart selects sit inside the recursions, so every six bits of a
  // state metric get their own copy of them, which keeps the select off the
  // critical path with a light load. Keep stops synthesis from merging the
  // copies, and those of the other engines, back into one register.
  assign issue_start = {forward_init_q, period_first_q, backward_edge_q};

  mt_det_delay #(
      .WIDTH(START_W),
      .DEPTH(ISSUE_LATENCY - 1)
  ) u_start_delay (
      .clk(engine_clk),
      .rst_n(rst_n),
      .in_data(issue_start),
      .out_data(start_tag)
  );

  always @(posedge engine_clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_init_copy_q <= {START_GROUPS{1'b0}};
      warmup_first_copy_q <= {START_GROUPS{1'b0}};
      first_copy_q <= {START_GROUPS{1'b0}};
      edge_copy_q <= {START_GROUPS{1'b0}};
    end else begin
      forward_init_copy_q <= {START_GROUPS{start_tag[2]}};
      warmup_first_copy_q <= {START_GROUPS{start_tag[1]}};
      first_copy_q <= {START_GROUPS{start_tag[1]}};
      edge_copy_q <= {START_GROUPS{start_tag[0]}};
    end
  end

  // recursions, each starting from its own initial metrics
  genvar g;
  generate
    for (g = 0; g < START_GROUPS; g = g + 1) begin : g_start
      wire [START_GROUP_W-1:0] alpha_state_g;
      wire [START_GROUP_W-1:0] warmup_state_g;
      wire [START_GROUP_W-1:0] beta_state_g;
      wire [START_GROUP_W-1:0] edge_g;

      assign alpha_state_g = alpha_state[g*START_GROUP_W+:START_GROUP_W];
      assign warmup_state_g = warmup_state[g*START_GROUP_W+:START_GROUP_W];
      assign beta_state_g = beta_state[g*START_GROUP_W+:START_GROUP_W];
      assign edge_g = edge_q[g*START_GROUP_W+:START_GROUP_W];

      assign alpha_in[g*START_GROUP_W+:START_GROUP_W] = forward_init_copy_q[g] ?
          {START_GROUP_W{1'b0}} : alpha_state_g;
      assign warmup_in[g*START_GROUP_W+:START_GROUP_W] = warmup_first_copy_q[g] ?
          {START_GROUP_W{1'b0}} : warmup_state_g;
      assign beta_in[g*START_GROUP_W+:START_GROUP_W] = !first_copy_q[g] ? beta_state_g :
          edge_copy_q[g] ? edge_g : warmup_state_g;
    end
  endgenerate

  mt_det_acs #(
      .FORWARD(1)
  ) u_forward_acs (
      .clk(engine_clk),
      .enable(acs_forward_valid),
      .metric_in(alpha_in),
      .gamma(forward_gamma),
      .gamma_difference(forward_difference),
      .metric(alpha_state)
  );

  mt_det_acs #(
      .FORWARD(0)
  ) u_warmup_acs (
      .clk(engine_clk),
      .enable(acs_warmup_valid),
      .metric_in(warmup_in),
      .gamma(warmup_gamma),
      .gamma_difference(warmup_difference),
      .metric(warmup_state)
  );

  mt_det_acs #(
      .FORWARD(0)
  ) u_backward_acs (
      .clk(engine_clk),
      .enable(acs_backward_valid),
      .metric_in(beta_in),
      .gamma(backward_gamma),
      .gamma_difference(backward_difference),
      .metric(beta_state)
  );

  // The right-edge warm-up of period 0 is kept for the last sub-window, because
  // by then the neighbour has overwritten the a-priori values it read.
  always @(posedge engine_clk) begin
    if (acs_capture) begin
      edge_q <= last_engine ? {VECTOR_W{1'b0}} : warmup_state;
    end
  end

  // Sub-windows alternate between two banks of the alpha store, so the
  // backward read never meets the forward write of the same cycle.
  mt_ram_1r1w #(
      .WIDTH(VECTOR_W),
      .DEPTH(2 * SUB_BITS)
  ) u_alpha_store (
      .clk(engine_clk),
      .re(acs_backward_valid),
      .raddr(alpha_read_address),
      .rdata(alpha_read),
      .we(acs_forward_valid),
      .waddr(alpha_write_address),
      .wdata(alpha_in)
  );

  // soft output
  always @(posedge engine_clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l0_q <= 1'b0;
    end else begin
      valid_l0_q <= acs_backward_valid;
    end
  end

  always @(posedge engine_clk) begin
    beta_l0_q <= beta_in;
    gamma_l0_q <= backward_gamma;
    ametric_l0_q <= $signed(
        {{(AMETRIC_W - LLR_W) {backward_apriori[LLR_W-1]}}, backward_apriori}
    ) <<< ashift_q;
    last_l0_q <= acs_last;
    position_l0_q <= acs_position;
  end

  mt_det_llr u_llr (
      .clk(engine_clk),
      .rst_n(rst_n),
      .oshift(oshift_q),
      .oscale(oscale_q),
      .in_valid(valid_l0_q),
      .in_last(last_l0_q),
      .in_position(position_l0_q),
      .alpha(alpha_read),
      .beta(beta_l0_q),
      .gamma(gamma_l0_q),
      .apriori_metric(ametric_l0_q),
      .out_valid(llr_valid),
      .out_last(llr_last),
      .busy(llr_busy),
      .busy_next(llr_busy_next),
      .out_position(llr_position),
      .out_llr(llr_value)
  );

  // sub-window collection
  always @(posedge engine_clk) begin
    if (llr_valid) begin
      collect_q[llr_position*LLR_W+:LLR_W] <= llr_value;
    end
  end

  always @(posedge engine_clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= llr_valid && llr_last;
    end
  end

  assign llr_words = collect_q;
  assign subwindow_done = done_q;

  // Valid bits of every pipeline now and after the coming edge. The last issue
  // stage is the alpha-store write, so no write is left pending when empty.
  always @(*) begin
    issue_busy = 1'b0;
    issue_busy_next = |issue_valid;
    for (busy_stage = 0; busy_stage < ISSUE_LATENCY; busy_stage = busy_stage + 1) begin
      issue_busy = issue_busy || (|issue_valid_q[busy_stage]);
      if (busy_stage < ISSUE_LATENCY - 1) begin
        issue_busy_next = issue_busy_next || (|issue_valid_q[busy_stage]);
      end
    end
  end

  assign empty = !(issue_busy || (|issue_valid) || history_copy_q || valid_l0_q || llr_busy ||
      done_q);
  // Input valids are left out, so no path runs from an input to this output.
  // mt_det issues inputs only while it runs, when it keeps every enable set.
  assign empty_next = !(issue_busy_next || acs_backward_valid || valid_l0_q || llr_busy_next ||
      (llr_valid && llr_last));

endmodule

`default_nettype wire
