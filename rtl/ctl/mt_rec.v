`default_nettype none

module mt_rec (
    clk,
    rst_n,
    reg_rcmd_valid,
    reg_rcmd_stop,
    reg_rcmd_data,
    rec_rjob_valid,
    rec_rjob_stop,
    rec_rjob_data,
    sch_dgo_valid,
    sch_dgo_stop,
    sch_dgo_data,
    rec_dgo_valid,
    rec_dgo_stop,
    rec_dgo_data,
    det_srd_req_valid,
    det_srd_req_stop,
    det_srd_req_data,
    rec_srd_req_valid,
    rec_srd_req_stop,
    rec_srd_req_data,
    sbf_srd_rsp_valid,
    sbf_srd_rsp_stop,
    sbf_srd_rsp_data,
    rec_srd_rsp_valid,
    rec_srd_rsp_stop,
    rec_srd_rsp_data
);

  `include "mt_params.vh"

  localparam WINDOWS = 2;
  localparam PENDING_DEPTH = 8;
  localparam PENDING_PTR_W = 3;
  localparam PENDING_EPOCH_LSB = BANK_BLOCKS_W + NUM_BANKS;
  localparam PENDING_W = PENDING_EPOCH_LSB + 1;
  localparam DIFF_W = POS_W + 1;
  localparam LANE_INDEX_W = 5;
  localparam RANGE_ACTIVE_BIT = 2 * LANE_INDEX_W;
  localparam RANGE_READERS_LSB = RANGE_ACTIVE_BIT + 1;
  localparam RANGE_W = RANGE_READERS_LSB + READERS;
  localparam RANGES_W = NUM_BANKS * WINDOWS * RANGE_W;
  localparam FLAG_BIT = SAMPLE_ERASED_W - 1;
  localparam [LANE_INDEX_W-1:0] LAST_LANE = {LANE_INDEX_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire reg_rcmd_valid;
  output wire reg_rcmd_stop;
  input wire [RC_W-1:0] reg_rcmd_data;
  output wire rec_rjob_valid;
  input wire rec_rjob_stop;
  output wire [RJ_W-1:0] rec_rjob_data;
  input wire sch_dgo_valid;
  output wire sch_dgo_stop;
  input wire [DGO_W-1:0] sch_dgo_data;
  output wire rec_dgo_valid;
  input wire rec_dgo_stop;
  output wire [DGO_W-1:0] rec_dgo_data;
  input wire det_srd_req_valid;
  output wire det_srd_req_stop;
  input wire [BA_REQ_W-1:0] det_srd_req_data;
  output wire rec_srd_req_valid;
  input wire rec_srd_req_stop;
  output wire [BA_REQ_W-1:0] rec_srd_req_data;
  input wire sbf_srd_rsp_valid;
  output wire sbf_srd_rsp_stop;
  input wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  output wire rec_srd_rsp_valid;
  input wire rec_srd_rsp_stop;
  output wire [SMP_BANKS_W-1:0] rec_srd_rsp_data;

  reg     [       EWIN_W-1:0] window_q       [              0:1];
  reg                         epoch_q;
  reg     [    PENDING_W-1:0] pending_q      [0:PENDING_DEPTH-1];
  reg     [PENDING_PTR_W-1:0] write_ptr_q;
  reg     [PENDING_PTR_W-1:0] read_ptr_q;
  reg                         stage_valid_q;
  reg     [  SMP_BANKS_W-1:0] stage_data_q;
  reg     [     RANGES_W-1:0] stage_range_q;

  wire    [         RJ_W-1:0] rjob_data;
  wire                        go_taken;
  wire                        request_taken;
  wire                        response_taken;
  wire                        stage_advance;
  wire                        rsp_in_stop;
  wire    [    PENDING_W-1:0] head;
  wire    [       EWIN_W-1:0] head_window;
  wire    [     RANGES_W-1:0] range;
  wire    [  SMP_BANKS_W-1:0] gated_data;
  integer                     index;

  // recovery job
  assign rjob_data[RJ_SLOT_LSB+:SLOT_W] = reg_rcmd_data[RC_SLOT_LSB+:SLOT_W];
  assign rjob_data[RJ_TAG_LSB+:TAG_W]   = reg_rcmd_data[RC_TAG_LSB+:TAG_W];
  assign rjob_data[RJ_EWIN_LSB+:EWIN_W] = reg_rcmd_data[RC_EWIN_LSB+:EWIN_W];
  assign rjob_data[RJ_PSET_LSB+:PSET_W] = reg_rcmd_data[RC_PSET_LSB+:PSET_W];

  mt_eb #(
      .WIDTH(RJ_W)
  ) u_rjob_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reg_rcmd_valid),
      .in_stop  (reg_rcmd_stop),
      .in_data  (rjob_data),
      .out_valid(rec_rjob_valid),
      .out_stop (rec_rjob_stop),
      .out_data (rec_rjob_data)
  );

  // detector go
  mt_eb #(
      .WIDTH(DGO_W)
  ) u_dgo_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sch_dgo_valid),
      .in_stop  (sch_dgo_stop),
      .in_data  (sch_dgo_data),
      .out_valid(rec_dgo_valid),
      .out_stop (rec_dgo_stop),
      .out_data (rec_dgo_data)
  );

  // The windows of a pass are taken when the detector accepts its go, not
  // when the go enters the buffer, because words of the previous pass can
  // still be in flight then. Two window sets alternate, and every request
  // records the set in force, so late words of a pass keep their windows.
  assign go_taken = rec_dgo_valid && !rec_dgo_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q[0] <= {EWIN_W{1'b0}};
      window_q[1] <= {EWIN_W{1'b0}};
      epoch_q     <= 1'b0;
    end else if (go_taken) begin
      window_q[!epoch_q] <= rec_dgo_data[DGO_EWIN_LSB+:EWIN_W];
      epoch_q            <= !epoch_q;
    end
  end

  // sample read request
  mt_eb #(
      .WIDTH(BA_REQ_W)
  ) u_req_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (det_srd_req_valid),
      .in_stop  (det_srd_req_stop),
      .in_data  (det_srd_req_data),
      .out_valid(rec_srd_req_valid),
      .out_stop (rec_srd_req_stop),
      .out_data (rec_srd_req_data)
  );

  // pending requests, popped as their responses arrive
  assign request_taken  = det_srd_req_valid && !det_srd_req_stop;
  assign response_taken = sbf_srd_rsp_valid && !sbf_srd_rsp_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {PENDING_PTR_W{1'b0}};
      read_ptr_q  <= {PENDING_PTR_W{1'b0}};
    end else begin
      if (request_taken) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (response_taken) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < PENDING_DEPTH; index = index + 1) begin
      if (request_taken && (write_ptr_q == index[PENDING_PTR_W-1:0])) begin
        pending_q[index] <= {
          epoch_q,
          det_srd_req_data[BA_EN_LSB+:NUM_BANKS],
          det_srd_req_data[BA_BLOCKS_LSB+:BANK_BLOCKS_W]
        };
      end
    end
  end

  assign head = pending_q[read_ptr_q];
  assign head_window = window_q[head[PENDING_EPOCH_LSB]];

  // Window test, first stage: the offsets of first and last sample from
  // the word's first sample, reduced to a lane range of the word.
  genvar bank;
  genvar window;
  genvar lane;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = bank;
      wire [BLOCK_W-1:0] block;
      wire [ BANK_W-1:0] group;
      wire [  POS_W-1:0] base;

      assign block = head[bank*BLOCK_W+:BLOCK_W];
      assign group = BANK - block[BANK_W-1:0];
      assign base  = {block, group, {LANE_INDEX_W{1'b0}}};

      for (window = 0; window < WINDOWS; window = window + 1) begin : g_window
        localparam RANGE_LSB = (bank * WINDOWS + window) * RANGE_W;
        wire enable;
        wire [READERS-1:0] readers;
        wire [POS_W-1:0] first;
        wire [POS_W-1:0] last;
        wire [DIFF_W-1:0] first_offset;
        wire [DIFF_W-1:0] last_offset;
        wire starts_after;
        wire ends_before;
        wire ends_after;
        wire [LANE_INDEX_W-1:0] first_lane;
        wire [LANE_INDEX_W-1:0] last_lane;

        assign enable = head_window[window*EW_ONE_W+EW_EN_LSB];
        assign readers = head_window[window*EW_ONE_W+EW_READERS_LSB+:READERS];
        assign first = head_window[window*EW_ONE_W+EW_FIRST_LSB+:POS_W];
        assign last = head_window[window*EW_ONE_W+EW_LAST_LSB+:POS_W];
        assign first_offset = {1'b0, first} - {1'b0, base};
        assign last_offset = {1'b0, last} - {1'b0, base};

        // offsets are signed, the top bit set means before the word
        assign starts_after = !first_offset[DIFF_W-1] &&
            (first_offset[DIFF_W-2:LANE_INDEX_W] != {(DIFF_W - 1 - LANE_INDEX_W) {1'b0}});
        assign ends_before = last_offset[DIFF_W-1];
        assign ends_after = !last_offset[DIFF_W-1] &&
            (last_offset[DIFF_W-2:LANE_INDEX_W] != {(DIFF_W - 1 - LANE_INDEX_W) {1'b0}});
        assign first_lane = first_offset[DIFF_W-1] ? {LANE_INDEX_W{1'b0}} :
            first_offset[LANE_INDEX_W-1:0];
        assign last_lane = ends_after ? LAST_LANE : last_offset[LANE_INDEX_W-1:0];

        assign range[RANGE_LSB+:RANGE_W] = {
          readers,
          head[BANK_BLOCKS_W+bank] && enable && !starts_after && !ends_before,
          last_lane,
          first_lane
        };
      end
    end
  endgenerate

  // The detector never stops its responses, so the stage moves every cycle
  // in practice. It still stalls with the buffer to stay elastic.
  assign stage_advance    = !rsp_in_stop;
  assign sbf_srd_rsp_stop = rsp_in_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (stage_advance) begin
      stage_valid_q <= sbf_srd_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (response_taken) begin
      stage_data_q  <= sbf_srd_rsp_data;
      stage_range_q <= range;
    end
  end

  // second stage: lane masks and flags, a window erasing only the readers
  // of its mask
  genvar reader;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_gate
      wire [WINDOWS*GROUP_LANES-1:0] window_mask;
      wire [WINDOWS*READERS-1:0] window_readers;

      for (window = 0; window < WINDOWS; window = window + 1) begin : g_window
        localparam RANGE_LSB = (bank * WINDOWS + window) * RANGE_W;
        wire active;
        wire [LANE_INDEX_W-1:0] first_lane;
        wire [LANE_INDEX_W-1:0] last_lane;
        wire [GROUP_LANES-1:0] from_first;
        wire [GROUP_LANES-1:0] to_last;

        assign first_lane = stage_range_q[RANGE_LSB+:LANE_INDEX_W];
        assign last_lane = stage_range_q[RANGE_LSB+LANE_INDEX_W+:LANE_INDEX_W];
        assign active = stage_range_q[RANGE_LSB+RANGE_ACTIVE_BIT];
        assign window_readers[window*READERS+:READERS] =
            stage_range_q[RANGE_LSB+RANGE_READERS_LSB+:READERS];
        assign from_first = {GROUP_LANES{1'b1}} << first_lane;
        assign to_last = {GROUP_LANES{1'b1}} >> (LAST_LANE - last_lane);
        assign window_mask[window*GROUP_LANES+:GROUP_LANES] = active ? from_first & to_last :
            {GROUP_LANES{1'b0}};
      end

      for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
        wire [GROUP_LANES-1:0] mask;

        assign mask = (window_readers[reader] ? window_mask[0+:GROUP_LANES] :
            {GROUP_LANES{1'b0}}) | (window_readers[READERS+reader] ?
            window_mask[GROUP_LANES+:GROUP_LANES] : {GROUP_LANES{1'b0}});

        for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin : g_lane
          localparam SAMPLE_LSB = bank * SMP_WORD_W + reader * SMP_READER_W +
              lane * SAMPLE_ERASED_W;
          assign gated_data[SAMPLE_LSB+:SAMPLE_W] = stage_data_q[SAMPLE_LSB+:SAMPLE_W];
          assign gated_data[SAMPLE_LSB+FLAG_BIT]  = stage_data_q[SAMPLE_LSB+FLAG_BIT] || mask[lane];
        end
      end
    end
  endgenerate

  mt_eb #(
      .WIDTH(SMP_BANKS_W)
  ) u_rsp_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q),
      .in_stop  (rsp_in_stop),
      .in_data  (gated_data),
      .out_valid(rec_srd_rsp_valid),
      .out_stop (rec_srd_rsp_stop),
      .out_data (rec_srd_rsp_data)
  );

endmodule

`default_nettype wire
