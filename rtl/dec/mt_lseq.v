`default_nettype none

module mt_lseq (
    clk,
    rst_n,
    sch_cgo_valid,
    sch_cgo_stop,
    sch_cgo_data,
    dec_cdone_valid,
    dec_cdone_stop,
    dec_cdone_data,
    sch_kill_dec_valid,
    sch_kill_dec_stop,
    sch_kill_dec_data,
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
    post_re,
    post_raddr,
    post_we,
    post_wsel_load,
    post_waddr,
    s1_load,
    load_data,
    s1_shift,
    s3_post,
    sign_re,
    sign_raddr,
    sign_we,
    sign_waddr,
    mag_ce,
    mag_we,
    mag_addr,
    offset,
    cnu_s3_valid,
    s3_pos,
    s3_first,
    s3_last,
    s3_slot,
    s3_fresh,
    mag_load,
    mag_load_slot,
    mag_write_slot,
    w0_valid,
    w0_pos,
    w0_slot,
    synd_start,
    synd_s3_valid,
    s3_sweep,
    s3_parity_set,
    synd_w2_valid,
    w2_parity_set,
    clear_valid,
    clear_parity_set,
    unsat_any,
    changed_any,
    sweep_count,
    sweep_busy,
    crc_valid,
    crc_block,
    crc_hd,
    crc_done,
    crc_ok
);

  `include "mt_params.vh"
  `include "mt_code.vh"

  localparam POSTS_W = LANES * POST_W;
  localparam LLRS_W = LANES * LLR_W;
  localparam MAG_ADDR_W = 4;
  localparam LAYER_W = CODE_ROW_W;
  localparam COUNT_W = ITER_W + 1;
  localparam PERF_W = 32;

  // output queues and the channel llr buffer, in elastic buffers of two
  localparam OUT_STAGES = 3;
  localparam OUT_CAP = 2 * OUT_STAGES;
  localparam LC_STAGES = 2;
  localparam LC_CAP = 2 * LC_STAGES;
  localparam CREDIT_W = 4;

  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PH_LOAD = 3'd1;
  localparam [PHASE_W-1:0] PH_ITER = 3'd2;
  localparam [PHASE_W-1:0] PH_SWEEP = 3'd3;
  localparam [PHASE_W-1:0] PH_UNLOAD = 3'd4;
  localparam [PHASE_W-1:0] PH_FINISH = 3'd5;

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_ITER = 2'd0;
  localparam [KIND_W-1:0] KIND_SWEEP = 2'd1;
  localparam [KIND_W-1:0] KIND_UNLOAD = 2'd2;
  localparam [KIND_W-1:0] KIND_LOAD = 2'd3;

  localparam [BLOCK_W-1:0] LAST_BLOCK = BLOCKS - 1;
  localparam [BLOCK_W-1:0] LAST_INFO_BLOCK = INFO_BLOCKS - 1;
  localparam integer LAST_LAYER_INDEX = CODE_ROWS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INDEX[LAYER_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire sch_cgo_valid;
  output wire sch_cgo_stop;
  input wire [CGO_W-1:0] sch_cgo_data;
  output wire dec_cdone_valid;
  input wire dec_cdone_stop;
  output wire [CDONE_W-1:0] dec_cdone_data;
  input wire sch_kill_dec_valid;
  output wire sch_kill_dec_stop;
  input wire [KILL_W-1:0] sch_kill_dec_data;
  output wire dec_lrd_req_valid;
  input wire dec_lrd_req_stop;
  output wire [BA_REQ_W-1:0] dec_lrd_req_data;
  input wire sbf_clrd_rsp_valid;
  output wire sbf_clrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_clrd_rsp_data;
  output wire dec_lwr_valid;
  input wire dec_lwr_stop;
  output wire [BA_LLR_WR_W-1:0] dec_lwr_data;
  output wire dec_hwr_valid;
  input wire dec_hwr_stop;
  output wire [HD_WR_W-1:0] dec_hwr_data;
  output wire post_re;
  output wire [BLOCK_W-1:0] post_raddr;
  output wire post_we;
  output wire post_wsel_load;
  output wire [BLOCK_W-1:0] post_waddr;
  output wire s1_load;
  output wire [POSTS_W-1:0] load_data;
  output wire [CODE_SHIFT_W-1:0] s1_shift;
  input wire [POSTS_W-1:0] s3_post;
  output wire sign_re;
  output wire [CODE_CIRC_W-1:0] sign_raddr;
  output wire sign_we;
  output wire [CODE_CIRC_W-1:0] sign_waddr;
  output wire mag_ce;
  output wire mag_we;
  output wire [MAG_ADDR_W-1:0] mag_addr;
  output wire [OFFSET_W-1:0] offset;
  output wire cnu_s3_valid;
  output wire [CODE_DEG_W-1:0] s3_pos;
  output wire s3_first;
  output wire s3_last;
  output wire s3_slot;
  output wire s3_fresh;
  output wire mag_load;
  output wire mag_load_slot;
  output wire mag_write_slot;
  output wire w0_valid;
  output wire [CODE_DEG_W-1:0] w0_pos;
  output wire w0_slot;
  output wire synd_start;
  output wire synd_s3_valid;
  output wire s3_sweep;
  output wire s3_parity_set;
  output wire synd_w2_valid;
  output wire w2_parity_set;
  output wire clear_valid;
  output wire clear_parity_set;
  input wire [1:0] unsat_any;
  input wire [1:0] changed_any;
  input wire [UNSAT_W-1:0] sweep_count;
  input wire sweep_busy;
  output wire crc_valid;
  output wire [BLOCK_W-1:0] crc_block;
  output wire [LANES-1:0] crc_hd;
  input wire crc_done;
  input wire crc_ok;

  // code tables padded to a power of two, so no index reads past their end
  localparam CIRC_SLOTS = 1 << CODE_CIRC_W;
  localparam COL_SLOTS = 1 << BLOCK_W;
  localparam LAYER_SLOTS = 1 << LAYER_W;
  localparam [CIRC_SLOTS*CODE_COL_W-1:0] CIRC_COL_TABLE = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_COL_W) {1'b0}}, CODE_CIRC_COL
  };
  localparam [CIRC_SLOTS*CODE_SHIFT_W-1:0] CIRC_REL_SHIFT_TABLE = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_SHIFT_W) {1'b0}}, CODE_CIRC_REL_SHIFT
  };
  localparam [CIRC_SLOTS*CODE_SHIFT_W-1:0] CIRC_SWEEP_SHIFT_TABLE = {
    {((CIRC_SLOTS - CODE_CIRCS) * CODE_SHIFT_W) {1'b0}}, CODE_CIRC_SWEEP_SHIFT
  };
  localparam [COL_SLOTS*CODE_SHIFT_W-1:0] COL_PRE_ROT_TABLE = {
    {((COL_SLOTS - CODE_COLS) * CODE_SHIFT_W) {1'b0}}, CODE_COL_PRE_ROT
  };
  localparam [LAYER_SLOTS*CODE_CIRC_W-1:0] LAYER_START_TABLE = {
    {((LAYER_SLOTS - CODE_ROWS) * CODE_CIRC_W) {1'b0}}, CODE_LAYER_START
  };
  localparam [LAYER_SLOTS*CODE_DEG_W-1:0] LAYER_DEG_TABLE = {
    {((LAYER_SLOTS - CODE_ROWS) * CODE_DEG_W) {1'b0}}, CODE_LAYER_DEG
  };

  // table lookups
  function [CODE_COL_W-1:0] circ_col;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_col = CIRC_COL_TABLE[k*CODE_COL_W+:CODE_COL_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] circ_rel_shift;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_rel_shift = CIRC_REL_SHIFT_TABLE[k*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] circ_sweep_shift;
    input [CODE_CIRC_W-1:0] k;
    begin
      circ_sweep_shift = CIRC_SWEEP_SHIFT_TABLE[k*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_SHIFT_W-1:0] col_pre_rot;
    input [BLOCK_W-1:0] col;
    begin
      col_pre_rot = COL_PRE_ROT_TABLE[col*CODE_SHIFT_W+:CODE_SHIFT_W];
    end
  endfunction

  function [CODE_CIRC_W-1:0] layer_start;
    input [LAYER_W-1:0] layer;
    begin
      layer_start = LAYER_START_TABLE[layer*CODE_CIRC_W+:CODE_CIRC_W];
    end
  endfunction

  function [CODE_DEG_W-1:0] layer_last_pos;
    input [LAYER_W-1:0] layer;
    begin
      layer_last_pos = LAYER_DEG_TABLE[layer*CODE_DEG_W+:CODE_DEG_W] - 1'b1;
    end
  endfunction

  // bank b of block c holds lane group (b - c) mod 8
  function [LLRS_W-1:0] banks_to_lanes;
    input [LLR_BANKS_W-1:0] banks;
    input [BANK_W-1:0] rotation;
    begin
      banks_to_lanes = (banks >> (rotation * LLR_WORD_W)) |
          (banks << (LLR_BANKS_W - rotation * LLR_WORD_W));
    end
  endfunction

  function [LLR_BANKS_W-1:0] lanes_to_banks;
    input [LLRS_W-1:0] lanes;
    input [BANK_W-1:0] rotation;
    reg [BANK_W-1:0] back;
    begin
      back = -rotation;
      lanes_to_banks = (lanes >> (back * LLR_WORD_W)) | (lanes << (LLRS_W - back * LLR_WORD_W));
    end
  endfunction

  integer lane;

  // go and invocation registers
  reg [PHASE_W-1:0] phase_q;
  reg [SLOT_W-1:0] slot_q;
  reg [ITER_W-1:0] budget_q;
  reg final_q;
  reg [OFFSET_W-1:0] offset_q;
  reg killed_q;
  reg converged_q;
  reg stopped_q;
  reg [ITER_W-1:0] stop_iter_q;
  reg iter_done_q;
  reg hard_unload_q;
  reg [UNSAT_W-1:0] unsat_q;

  // llr array requests
  reg [BLOCK_W:0] req_block_q;
  reg [BLOCK_W:0] rsp_block_q;
  reg [CREDIT_W-1:0] outstanding_q;
  reg [CREDIT_W-1:0] lc_count_q;

  // read stream
  reg [CODE_CIRC_W-1:0] rd_k_q;
  reg [LAYER_W-1:0] rd_layer_q;
  reg [CODE_DEG_W-1:0] rd_pos_q;
  reg [COUNT_W-1:0] rd_iter_q;
  reg rd_done_q;
  reg [BLOCK_W:0] ul_block_q;
  reg [CREDIT_W-1:0] ul_lc_inflight_q;
  reg [CREDIT_W-1:0] out_credit_q;

  // pipeline stages
  reg [4:1] st_valid_q;
  reg [KIND_W-1:0] st_kind_q[1:4];
  reg [BLOCK_W-1:0] st_col_q[1:4];
  reg [CODE_CIRC_W-1:0] st_k_q[1:4];
  reg [LAYER_W-1:0] st_layer_q[1:4];
  reg [CODE_DEG_W-1:0] st_pos_q[1:4];
  reg [3:1] st_first_q;
  reg [4:1] st_last_q;
  reg [COUNT_W-1:0] st_iter_q[1:4];
  reg [CODE_SHIFT_W-1:0] s1_shift_q;
  reg [POSTS_W-1:0] load_data_q;

  // unload output stage
  reg ul_valid_q;
  reg [BLOCK_W-1:0] ul_col_q;
  reg [LANES-1:0] ul_hard_q;
  reg [LLR_BANKS_W-1:0] ul_le_q;
  reg [LLRS_W-1:0] ul_channel;
  reg [LLRS_W-1:0] ul_extrinsic;
  reg [LANES-1:0] ul_hard;
  reg signed [POST_W:0] ul_difference;

  // hazard scoreboard and check state slots
  reg [BLOCKS-1:0] pending_q;
  wire [COL_SLOTS-1:0] pending_padded;
  reg [1:0] old_free_q;
  reg [1:0] old_ready_q;
  reg [LAYER_W-1:0] pf_layer_q;
  reg [COUNT_W-1:0] pf_iter_q;
  reg pf_load_q;
  reg pf_load_slot_q;
  reg [1:0] mag_write_pending_q;
  reg [LAYER_W-1:0] mag_write_layer_q[0:1];

  // write phase, one writer per slot
  reg [1:0] wr_active_q;
  reg [LAYER_W-1:0] wr_layer_q[0:1];
  reg [COUNT_W-1:0] wr_iter_q[0:1];
  reg [CODE_DEG_W-1:0] wr_ptr_q[0:1];
  reg [CODE_CIRC_W-1:0] wr_k_q[0:1];
  reg wr_slot_q;
  reg [COUNT_W-1:0] decided_iter_q;
  reg [3:1] wp_valid_q;
  reg [3:1] wp_drop_q;
  reg [3:1] wp_iter_end_q;
  reg [COUNT_W-1:0] wp_iter_q[1:3];
  reg [CODE_CIRC_W-1:0] w1_k_q;
  reg [BLOCK_W-1:0] w2_col_q;

  // cycles per layer
  reg [PERF_W-1:0] perf_layer_cycles_q;
  reg [PERF_W-1:0] perf_layers_q;
  reg [PERF_W-1:0] perf_gap_q;
  reg perf_started_q;

  wire cgo_take;
  wire kill_hit;
  wire req_in_stop;
  wire req_push;
  wire rsp_take;
  wire [LLRS_W-1:0] rsp_lanes;
  wire lc_in_stop;
  wire lc_out_valid;
  wire [LLR_BANKS_W-1:0] lc_out_data;
  wire lc_pop;
  wire ext_unload_s3;
  wire lwr_in_stop;
  wire hwr_in_stop;
  wire out_leave;
  wire done_in_stop;
  wire done_push;
  wire [CDONE_W-1:0] done_word;

  wire [BLOCK_W-1:0] rd_col;
  wire rd_slot;
  wire rd_first;
  wire rd_last;
  wire iter_issue;
  wire sweep_issue;
  wire unload_issue;
  wire issue;
  wire [CODE_SHIFT_W-1:0] rel_shift;
  wire [CODE_SHIFT_W-1:0] sweep_shift;
  wire [CODE_SHIFT_W-1:0] unload_shift;
  wire [CODE_SHIFT_W-1:0] issue_shift;
  wire [BLOCK_W-1:0] issue_col;
  wire pf_slot;
  wire pf_request;
  wire mag_write_go;
  wire mag_write_sel;
  wire writer_held;
  wire w0_go;
  wire w0_drop;
  wire w0_end;
  wire decide;
  wire decide_converged;
  wire pipe_busy;
  wire write_busy;
  wire load_finished;
  wire iter_finished;
  wire sweep_finished;
  wire unload_finished;
  wire outputs_idle;
  wire finish_ready;

  // go and kill
  assign sch_cgo_stop = (phase_q != PH_IDLE);
  assign cgo_take = sch_cgo_valid && (phase_q == PH_IDLE);
  assign sch_kill_dec_stop = 1'b0;
  assign kill_hit = sch_kill_dec_valid && (phase_q != PH_IDLE) && !finish_ready &&
      (sch_kill_dec_data == slot_q);
  assign synd_start = cgo_take;
  assign offset = offset_q;

  // llr array read requests, for the load and the extrinsic unload
  assign req_push = !killed_q && !req_in_stop && !lc_in_stop && (req_block_q < BLOCKS) &&
      ((phase_q == PH_LOAD) ||
       ((phase_q == PH_UNLOAD) && !hard_unload_q && (outstanding_q + lc_count_q < LC_CAP)));

  mt_eb #(
      .WIDTH(BA_REQ_W)
  ) u_req_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_push),
      .in_stop(req_in_stop),
      .in_data({{NUM_BANKS{req_block_q[BLOCK_W-1:0]}}, {NUM_BANKS{1'b1}}, slot_q}),
      .out_valid(dec_lrd_req_valid),
      .out_stop(dec_lrd_req_stop),
      .out_data(dec_lrd_req_data)
  );

  // responses are never stopped
  assign sbf_clrd_rsp_stop = 1'b0;
  assign rsp_take = sbf_clrd_rsp_valid;
  assign rsp_lanes = banks_to_lanes(sbf_clrd_rsp_data, rsp_block_q[BANK_W-1:0]);

  always @(posedge clk) begin
    if (rsp_take) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        load_data_q[lane*POST_W+:POST_W] <= {
          {(POST_W - LLR_W) {rsp_lanes[lane*LLR_W+LLR_W-1]}}, rsp_lanes[lane*LLR_W+:LLR_W]
        };
      end
    end
  end

  // channel llrs waiting for the extrinsic unload
  mt_dec_queue #(
      .WIDTH (LLR_BANKS_W),
      .STAGES(LC_STAGES)
  ) u_lc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_take && (phase_q != PH_LOAD)),
      .in_stop(lc_in_stop),
      .in_data(sbf_clrd_rsp_data),
      .out_valid(lc_out_valid),
      .out_stop(!lc_pop),
      .out_data(lc_out_data)
  );

  assign ext_unload_s3 = st_valid_q[3] && (st_kind_q[3] == KIND_UNLOAD) && !hard_unload_q;
  assign lc_pop = lc_out_valid && (ext_unload_s3 || killed_q);

  // read stream candidates
  assign rd_col = (phase_q == PH_UNLOAD) ? ul_block_q[BLOCK_W-1:0] : circ_col(rd_k_q);
  assign rd_slot = rd_layer_q[0];
  assign rd_first = (rd_pos_q == {CODE_DEG_W{1'b0}});
  assign rd_last = (rd_pos_q == layer_last_pos(rd_layer_q));

  // After a stop the current layer still reads to its end. Its writes then drop and clear
  // their pending bits, which a layer cut short would leave set.
  assign pending_padded = {{(COL_SLOTS - BLOCKS) {1'b0}}, pending_q};

  assign iter_issue = (phase_q == PH_ITER) && !rd_done_q &&
      (!(killed_q || converged_q) || !rd_first) &&
      !pending_padded[rd_col] && old_ready_q[rd_slot] &&
      (!wr_active_q[rd_slot] || (wr_ptr_q[rd_slot] > rd_pos_q));

  assign sweep_issue = (phase_q == PH_SWEEP) && !killed_q && !rd_done_q && !pending_padded[rd_col];

  assign unload_issue = (phase_q == PH_UNLOAD) && !killed_q && !rd_done_q &&
      (out_credit_q < OUT_CAP) && !(hard_unload_q ? hwr_in_stop : lwr_in_stop) &&
      (hard_unload_q || (lc_count_q > ul_lc_inflight_q));

  assign issue = iter_issue || sweep_issue || unload_issue;
  assign issue_col = rd_col;
  assign rel_shift = circ_rel_shift(rd_k_q);
  assign sweep_shift = circ_sweep_shift(rd_k_q);
  assign unload_shift = -col_pre_rot(rd_col);
  assign issue_shift = (phase_q == PH_ITER) ? rel_shift :
      (phase_q == PH_SWEEP) ? sweep_shift : unload_shift;

  assign post_re = issue;
  assign post_raddr = issue_col;
  assign sign_re = iter_issue;
  assign sign_raddr = rd_k_q;

  // read stream counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_iter_q <= {COUNT_W{1'b0}};
      rd_done_q <= 1'b0;
      ul_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else if (cgo_take || (phase_q == PH_LOAD) || (phase_q == PH_FINISH)) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_iter_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      rd_done_q <= 1'b0;
      ul_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else if (iter_finished || sweep_finished) begin
      rd_k_q <= {CODE_CIRC_W{1'b0}};
      rd_layer_q <= {LAYER_W{1'b0}};
      rd_pos_q <= {CODE_DEG_W{1'b0}};
      rd_done_q <= 1'b0;
    end else if (iter_issue || sweep_issue) begin
      if (rd_last) begin
        rd_pos_q <= {CODE_DEG_W{1'b0}};
        if (rd_layer_q == LAST_LAYER) begin
          rd_layer_q <= {LAYER_W{1'b0}};
          rd_k_q <= {CODE_CIRC_W{1'b0}};
          rd_iter_q <= rd_iter_q + 1'b1;
          if (sweep_issue || (rd_iter_q == {1'b0, budget_q})) begin
            rd_done_q <= 1'b1;
          end
        end else begin
          rd_layer_q <= rd_layer_q + 1'b1;
          rd_k_q <= rd_k_q + 1'b1;
        end
      end else begin
        rd_pos_q <= rd_pos_q + 1'b1;
        rd_k_q   <= rd_k_q + 1'b1;
      end
    end else if (unload_issue) begin
      ul_block_q <= ul_block_q + 1'b1;
      if (ul_block_q[BLOCK_W-1:0] == (hard_unload_q ? LAST_INFO_BLOCK : LAST_BLOCK)) begin
        rd_done_q <= 1'b1;
      end
    end
  end

  // stage 1 takes an issued read or a load response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= 4'b0000;
    end else begin
      st_valid_q <= {st_valid_q[3:1], issue || (rsp_take && (phase_q == PH_LOAD))};
    end
  end

  always @(posedge clk) begin
    if (rsp_take && (phase_q == PH_LOAD)) begin
      st_kind_q[1] <= KIND_LOAD;
      st_col_q[1]  <= rsp_block_q[BLOCK_W-1:0];
      s1_shift_q   <= col_pre_rot(rsp_block_q[BLOCK_W-1:0]);
    end else begin
      st_kind_q[1] <= (phase_q == PH_ITER) ? KIND_ITER :
          (phase_q == PH_SWEEP) ? KIND_SWEEP : KIND_UNLOAD;
      st_col_q[1] <= issue_col;
      s1_shift_q <= issue_shift;
    end
    st_k_q[1] <= rd_k_q;
    st_layer_q[1] <= rd_layer_q;
    st_pos_q[1] <= rd_pos_q;
    st_first_q[1] <= rd_first;
    st_last_q[1] <= rd_last;
    st_iter_q[1] <= rd_iter_q;
    st_kind_q[2] <= st_kind_q[1];
    st_kind_q[3] <= st_kind_q[2];
    st_kind_q[4] <= st_kind_q[3];
    st_col_q[2] <= st_col_q[1];
    st_col_q[3] <= st_col_q[2];
    st_col_q[4] <= st_col_q[3];
    st_k_q[2] <= st_k_q[1];
    st_k_q[3] <= st_k_q[2];
    st_k_q[4] <= st_k_q[3];
    st_layer_q[2] <= st_layer_q[1];
    st_layer_q[3] <= st_layer_q[2];
    st_layer_q[4] <= st_layer_q[3];
    st_pos_q[2] <= st_pos_q[1];
    st_pos_q[3] <= st_pos_q[2];
    st_pos_q[4] <= st_pos_q[3];
    st_first_q[3:2] <= st_first_q[2:1];
    st_last_q[4:2] <= st_last_q[3:1];
    st_iter_q[2] <= st_iter_q[1];
    st_iter_q[3] <= st_iter_q[2];
    st_iter_q[4] <= st_iter_q[3];
  end

  assign s1_load = (st_kind_q[1] == KIND_LOAD);
  assign load_data = load_data_q;
  assign s1_shift = s1_shift_q;

  // stage 3 feeds the check node array and the syndrome
  assign cnu_s3_valid = st_valid_q[3] && (st_kind_q[3] == KIND_ITER);
  assign s3_pos = st_pos_q[3];
  assign s3_first = st_first_q[3];
  assign s3_last = st_last_q[3];
  assign s3_slot = st_layer_q[3][0];
  assign s3_fresh = (st_iter_q[3] == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign synd_s3_valid = st_valid_q[3] &&
      ((st_kind_q[3] == KIND_ITER) || (st_kind_q[3] == KIND_SWEEP));
  assign s3_sweep = (st_kind_q[3] == KIND_SWEEP);
  assign s3_parity_set = st_iter_q[3][0];

  // stage 4 stores the q signs
  assign sign_we = st_valid_q[4] && (st_kind_q[4] == KIND_ITER);
  assign sign_waddr = st_k_q[4];

  // unload results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_valid_q <= 1'b0;
    end else begin
      ul_valid_q <= st_valid_q[3] && (st_kind_q[3] == KIND_UNLOAD);
    end
  end

  always @(*) begin
    ul_channel = banks_to_lanes(lc_out_data, st_col_q[3][BANK_W-1:0]);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ul_difference = $signed({s3_post[lane*POST_W+POST_W-1], s3_post[lane*POST_W+:POST_W]}) -
          $signed({{(POST_W + 1 - LLR_W) {ul_channel[lane*LLR_W+LLR_W-1]}},
                   ul_channel[lane*LLR_W+:LLR_W]});
      if (ul_difference > LLR_MAX) begin
        ul_extrinsic[lane*LLR_W+:LLR_W] = LLR_MAX;
      end else if (ul_difference < -LLR_MAX) begin
        ul_extrinsic[lane*LLR_W+:LLR_W] = -LLR_MAX;
      end else begin
        ul_extrinsic[lane*LLR_W+:LLR_W] = ul_difference[LLR_W-1:0];
      end
      ul_hard[lane] = s3_post[lane*POST_W+POST_W-1];
    end
  end

  always @(posedge clk) begin
    ul_hard_q <= ul_hard;
    ul_le_q   <= lanes_to_banks(ul_extrinsic, st_col_q[3][BANK_W-1:0]);
    ul_col_q  <= st_col_q[3];
  end

  assign crc_valid = ul_valid_q && hard_unload_q;
  assign crc_block = ul_col_q;
  assign crc_hd = ul_hard_q;

  mt_dec_queue #(
      .WIDTH (BA_LLR_WR_W),
      .STAGES(OUT_STAGES)
  ) u_lwr_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ul_valid_q && !hard_unload_q),
      .in_stop(lwr_in_stop),
      .in_data({ul_le_q, {NUM_BANKS{ul_col_q}}, {NUM_BANKS{1'b1}}, slot_q}),
      .out_valid(dec_lwr_valid),
      .out_stop(dec_lwr_stop),
      .out_data(dec_lwr_data)
  );

  mt_dec_queue #(
      .WIDTH (HD_WR_W),
      .STAGES(OUT_STAGES)
  ) u_hwr_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ul_valid_q && hard_unload_q),
      .in_stop(hwr_in_stop),
      .in_data({ul_hard_q, ul_col_q, slot_q}),
      .out_valid(dec_hwr_valid),
      .out_stop(dec_hwr_stop),
      .out_data(dec_hwr_data)
  );

  assign out_leave = (dec_lwr_valid && !dec_lwr_stop) || (dec_hwr_valid && !dec_hwr_stop);

  // credits: llr reads in flight, queued channel llrs, unload words in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {CREDIT_W{1'b0}};
      lc_count_q <= {CREDIT_W{1'b0}};
      ul_lc_inflight_q <= {CREDIT_W{1'b0}};
      out_credit_q <= {CREDIT_W{1'b0}};
    end else begin
      outstanding_q <= outstanding_q + {{(CREDIT_W - 1) {1'b0}}, req_push} -
          {{(CREDIT_W - 1) {1'b0}}, rsp_take};
      lc_count_q <= lc_count_q + {{(CREDIT_W - 1) {1'b0}}, rsp_take && (phase_q != PH_LOAD)} -
          {{(CREDIT_W - 1) {1'b0}}, lc_pop};
      ul_lc_inflight_q <= ul_lc_inflight_q +
          {{(CREDIT_W - 1) {1'b0}}, unload_issue && !hard_unload_q} -
          {{(CREDIT_W - 1) {1'b0}}, ext_unload_s3};
      out_credit_q <= out_credit_q + {{(CREDIT_W - 1) {1'b0}}, unload_issue} -
          {{(CREDIT_W - 1) {1'b0}}, out_leave};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_block_q <= {(BLOCK_W + 1) {1'b0}};
      rsp_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else if (cgo_take || load_finished) begin
      req_block_q <= {(BLOCK_W + 1) {1'b0}};
      rsp_block_q <= {(BLOCK_W + 1) {1'b0}};
    end else begin
      if (req_push) begin
        req_block_q <= req_block_q + 1'b1;
      end
      if (rsp_take) begin
        rsp_block_q <= rsp_block_q + 1'b1;
      end
    end
  end

  // check state prefetch and write-back on the one-port store
  assign pf_slot = pf_layer_q[0];
  assign mag_write_go = |mag_write_pending_q;
  assign mag_write_sel = !mag_write_pending_q[0];
  assign pf_request = !mag_write_go && (phase_q == PH_ITER) && !killed_q && !converged_q &&
      (pf_iter_q <= {1'b0, budget_q}) && old_free_q[pf_slot] && !old_ready_q[pf_slot];

  assign mag_ce = mag_write_go || pf_request;
  assign mag_we = mag_write_go;
  assign mag_addr = mag_write_go ? mag_write_layer_q[mag_write_sel] : pf_layer_q;
  assign mag_write_slot = mag_write_sel;
  assign mag_load = pf_load_q;
  assign mag_load_slot = pf_load_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_layer_q <= {LAYER_W{1'b0}};
      pf_iter_q <= {COUNT_W{1'b0}};
      pf_load_q <= 1'b0;
      pf_load_slot_q <= 1'b0;
      old_free_q <= 2'b11;
      old_ready_q <= 2'b00;
      mag_write_pending_q <= 2'b00;
      mag_write_layer_q[0] <= {LAYER_W{1'b0}};
      mag_write_layer_q[1] <= {LAYER_W{1'b0}};
    end else if (cgo_take) begin
      pf_layer_q <= {LAYER_W{1'b0}};
      pf_iter_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      pf_load_q <= 1'b0;
      old_free_q <= 2'b11;
      old_ready_q <= 2'b00;
      mag_write_pending_q <= 2'b00;
    end else begin
      pf_load_q <= pf_request;
      pf_load_slot_q <= pf_slot;
      if (pf_request) begin
        old_free_q[pf_slot] <= 1'b0;
        if (pf_layer_q == LAST_LAYER) begin
          pf_layer_q <= {LAYER_W{1'b0}};
          pf_iter_q  <= pf_iter_q + 1'b1;
        end else begin
          pf_layer_q <= pf_layer_q + 1'b1;
        end
      end
      if (pf_load_q) begin
        old_ready_q[pf_load_slot_q] <= 1'b1;
      end
      if (iter_issue && rd_last) begin
        old_ready_q[rd_slot] <= 1'b0;
      end
      if (cnu_s3_valid && s3_last) begin
        old_free_q[s3_slot] <= 1'b1;
      end
      if (mag_write_go) begin
        mag_write_pending_q[mag_write_sel] <= 1'b0;
      end
      if (st_valid_q[4] && (st_kind_q[4] == KIND_ITER) && st_last_q[4]) begin
        mag_write_pending_q[st_layer_q[4][0]] <= 1'b1;
        mag_write_layer_q[st_layer_q[4][0]]   <= st_layer_q[4];
      end
    end
  end

  // write phase
  assign writer_held = (wr_ptr_q[wr_slot_q] == {CODE_DEG_W{1'b0}}) &&
      (wr_iter_q[wr_slot_q] > decided_iter_q + 1'b1);
  assign w0_drop = killed_q || converged_q;
  assign w0_go = wr_active_q[wr_slot_q] && (w0_drop || !writer_held);
  assign w0_end = (wr_ptr_q[wr_slot_q] == layer_last_pos(wr_layer_q[wr_slot_q]));
  assign w0_valid = w0_go && !w0_drop;
  assign w0_pos = wr_ptr_q[wr_slot_q];
  assign w0_slot = wr_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q <= 2'b00;
      wr_slot_q <= 1'b0;
      wr_layer_q[0] <= {LAYER_W{1'b0}};
      wr_layer_q[1] <= {LAYER_W{1'b0}};
      wr_iter_q[0] <= {COUNT_W{1'b0}};
      wr_iter_q[1] <= {COUNT_W{1'b0}};
      wr_ptr_q[0] <= {CODE_DEG_W{1'b0}};
      wr_ptr_q[1] <= {CODE_DEG_W{1'b0}};
      wr_k_q[0] <= {CODE_CIRC_W{1'b0}};
      wr_k_q[1] <= {CODE_CIRC_W{1'b0}};
    end else if (cgo_take) begin
      wr_active_q <= 2'b00;
      wr_slot_q   <= 1'b0;
    end else begin
      if (w0_go) begin
        wr_ptr_q[wr_slot_q] <= wr_ptr_q[wr_slot_q] + 1'b1;
        wr_k_q[wr_slot_q]   <= wr_k_q[wr_slot_q] + 1'b1;
        if (w0_end) begin
          wr_active_q[wr_slot_q] <= 1'b0;
          wr_slot_q <= !wr_slot_q;
        end
      end
      if (st_valid_q[4] && (st_kind_q[4] == KIND_ITER) && st_last_q[4]) begin
        wr_active_q[st_layer_q[4][0]] <= 1'b1;
        wr_layer_q[st_layer_q[4][0]] <= st_layer_q[4];
        wr_iter_q[st_layer_q[4][0]] <= st_iter_q[4];
        wr_ptr_q[st_layer_q[4][0]] <= {CODE_DEG_W{1'b0}};
        wr_k_q[st_layer_q[4][0]] <= layer_start(st_layer_q[4]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_valid_q <= 3'b000;
      wp_drop_q <= 3'b000;
      wp_iter_end_q <= 3'b000;
    end else begin
      wp_valid_q <= {wp_valid_q[2:1], w0_go};
      wp_drop_q <= {wp_drop_q[2:1], w0_drop};
      wp_iter_end_q <= {
        wp_iter_end_q[2:1], w0_go && w0_end && (wr_layer_q[wr_slot_q] == LAST_LAYER)
      };
    end
  end

  always @(posedge clk) begin
    w1_k_q <= wr_k_q[wr_slot_q];
    wp_iter_q[1] <= wr_iter_q[wr_slot_q];
    wp_iter_q[2] <= wp_iter_q[1];
    wp_iter_q[3] <= wp_iter_q[2];
    w2_col_q <= circ_col(w1_k_q);
  end

  // posterior writes: load at stage 3, layer updates at w2
  assign post_wsel_load = st_valid_q[3] && (st_kind_q[3] == KIND_LOAD);
  assign post_we = post_wsel_load || (wp_valid_q[2] && !wp_drop_q[2]);
  assign post_waddr = post_wsel_load ? st_col_q[3] : w2_col_q;
  assign synd_w2_valid = wp_valid_q[2] && !wp_drop_q[2];
  assign w2_parity_set = wp_iter_q[2][0];

  // convergence decision one cycle after an iteration's last write
  assign decide = wp_valid_q[3] && !wp_drop_q[3] && wp_iter_end_q[3];
  assign decide_converged = !unsat_any[wp_iter_q[3][0]] && !changed_any[wp_iter_q[3][0]];
  assign clear_valid = decide;
  assign clear_parity_set = wp_iter_q[3][0];

  // hazard scoreboard
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {BLOCKS{1'b0}};
    end else begin
      if (iter_issue) begin
        pending_q[rd_col] <= 1'b1;
      end
      if (wp_valid_q[2]) begin
        pending_q[w2_col_q] <= 1'b0;
      end
    end
  end

  // phase control
  assign pipe_busy = |st_valid_q || ul_valid_q;
  assign write_busy = |wr_active_q || |wp_valid_q;
  assign load_finished = (phase_q == PH_LOAD) && !killed_q && (rsp_block_q == BLOCKS) && !pipe_busy;
  assign iter_finished = (phase_q == PH_ITER) && (converged_q || iter_done_q || killed_q) &&
      (rd_first || rd_done_q) && !pipe_busy && !write_busy;
  assign sweep_finished = (phase_q == PH_SWEEP) && !killed_q && rd_done_q && !pipe_busy &&
      !sweep_busy;
  assign unload_finished = (phase_q == PH_UNLOAD) && !killed_q && rd_done_q && !pipe_busy;
  assign outputs_idle = (out_credit_q == {CREDIT_W{1'b0}}) && (outstanding_q == {CREDIT_W{1'b0}}) &&
      (lc_count_q == {CREDIT_W{1'b0}}) && !dec_lrd_req_valid;
  assign finish_ready = (phase_q == PH_FINISH) && outputs_idle && !pipe_busy &&
      !write_busy && (killed_q || !hard_unload_q || crc_done);

  assign done_push = finish_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      slot_q <= {SLOT_W{1'b0}};
      budget_q <= {ITER_W{1'b0}};
      final_q <= 1'b0;
      offset_q <= {OFFSET_W{1'b0}};
      killed_q <= 1'b0;
      converged_q <= 1'b0;
      stopped_q <= 1'b0;
      stop_iter_q <= {ITER_W{1'b0}};
      iter_done_q <= 1'b0;
      hard_unload_q <= 1'b0;
      unsat_q <= {UNSAT_W{1'b0}};
      decided_iter_q <= {COUNT_W{1'b0}};
    end else begin
      if (kill_hit) begin
        killed_q <= 1'b1;
        if ((phase_q != PH_ITER) && (phase_q != PH_FINISH)) begin
          phase_q <= PH_FINISH;
        end
      end
      if (decide) begin
        decided_iter_q <= wp_iter_q[3];
        if (decide_converged) begin
          converged_q <= 1'b1;
          stopped_q   <= 1'b1;
          stop_iter_q <= wp_iter_q[3][ITER_W-1:0];
        end else if (wp_iter_q[3] == {1'b0, budget_q}) begin
          iter_done_q <= 1'b1;
        end
      end
      case (phase_q)
        PH_IDLE: begin
          if (cgo_take) begin
            phase_q <= PH_LOAD;
            slot_q <= sch_cgo_data[CGO_SLOT_LSB+:SLOT_W];
            budget_q <= sch_cgo_data[CGO_BUDGET_LSB+:ITER_W];
            final_q <= sch_cgo_data[CGO_FINAL_LSB];
            offset_q <= sch_cgo_data[CGO_OFFSET_LSB+:OFFSET_W];
            killed_q <= 1'b0;
            converged_q <= 1'b0;
            stopped_q <= 1'b0;
            stop_iter_q <= {ITER_W{1'b0}};
            iter_done_q <= 1'b0;
            hard_unload_q <= 1'b0;
            unsat_q <= {UNSAT_W{1'b0}};
            decided_iter_q <= {COUNT_W{1'b0}};
          end
        end
        PH_LOAD: begin
          if (load_finished) begin
            if (budget_q != {ITER_W{1'b0}}) begin
              phase_q <= PH_ITER;
            end else if (final_q) begin
              phase_q <= PH_SWEEP;
            end else begin
              phase_q <= PH_UNLOAD;
            end
          end
        end
        PH_ITER: begin
          if (iter_finished) begin
            if (killed_q) begin
              phase_q <= PH_FINISH;
            end else if (converged_q) begin
              phase_q <= PH_UNLOAD;
              hard_unload_q <= 1'b1;
            end else if (final_q) begin
              phase_q <= PH_SWEEP;
            end else begin
              phase_q <= PH_UNLOAD;
            end
          end
        end
        PH_SWEEP: begin
          if (sweep_finished) begin
            phase_q <= PH_UNLOAD;
            hard_unload_q <= 1'b1;
            unsat_q <= sweep_count;
            if (sweep_count == {UNSAT_W{1'b0}}) begin
              converged_q <= 1'b1;
            end
          end
        end
        PH_UNLOAD: begin
          if (unload_finished) begin
            phase_q <= PH_FINISH;
          end
        end
        PH_FINISH: begin
          if (done_push && !done_in_stop) begin
            phase_q <= PH_IDLE;
          end
        end
        default: begin
          phase_q <= PH_IDLE;
        end
      endcase
    end
  end

  // done word
  assign done_word[CDONE_SLOT_LSB+:SLOT_W] = slot_q;
  assign done_word[CDONE_CONVERGED_LSB] = converged_q && !killed_q;
  assign done_word[CDONE_ITERS_LSB+:ITER_W] = killed_q ? {ITER_W{1'b0}} :
      stopped_q ? (stop_iter_q - 1'b1) : budget_q;
  assign done_word[CDONE_UNSAT_LSB+:UNSAT_W] = (killed_q || converged_q) ? {UNSAT_W{1'b0}} :
      unsat_q;
  assign done_word[CDONE_CRC_OK_LSB] = !killed_q && hard_unload_q && crc_ok;
  assign done_word[CDONE_KILLED_LSB] = killed_q;

  mt_eb #(
      .WIDTH(CDONE_W)
  ) u_done_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_stop(done_in_stop),
      .in_data(done_word),
      .out_valid(dec_cdone_valid),
      .out_stop(dec_cdone_stop),
      .out_data(dec_cdone_data)
  );

  // cycles between the first reads of consecutive layers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_layer_cycles_q <= {PERF_W{1'b0}};
      perf_layers_q <= {PERF_W{1'b0}};
      perf_gap_q <= {PERF_W{1'b0}};
      perf_started_q <= 1'b0;
    end else if (phase_q != PH_ITER) begin
      perf_gap_q <= {PERF_W{1'b0}};
      perf_started_q <= 1'b0;
    end else if (iter_issue && rd_first) begin
      perf_gap_q <= {{(PERF_W - 1) {1'b0}}, 1'b1};
      perf_started_q <= 1'b1;
      if (perf_started_q) begin
        perf_layer_cycles_q <= perf_layer_cycles_q + perf_gap_q;
        perf_layers_q <= perf_layers_q + 1'b1;
      end
    end else begin
      perf_gap_q <= perf_gap_q + 1'b1;
    end
  end

endmodule

`default_nettype wire
