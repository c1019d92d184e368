`default_nettype none

module mt_sbuf_in (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tid,
    s_axis_tlast,
    cfg_pset_normal,
    cfg_lms_version,
    sch_grant_valid,
    sch_grant_stop,
    sch_grant_data,
    sbf_sev_valid,
    sbf_sev_stop,
    sbf_sev_data,
    sbf_bind_valid,
    sbf_bind_stop,
    sbf_bind_data,
    sch_kill_sbf_valid,
    sch_kill_sbf_stop,
    sch_kill_sbf_data,
    word_valid,
    word_data,
    word_take
);

  `include "mt_params.vh"

  localparam BEAT_SAMPLES = 8;
  localparam READER_DATA_W = BEAT_SAMPLES * SAMPLE_W;
  localparam TDATA_W = READERS * READER_DATA_W;
  localparam TUSER_W = 1 + READERS * BEAT_SAMPLES;
  localparam START_BIT = BEAT_SAMPLES;
  localparam CHUNK_W = BEAT_SAMPLES * SAMPLE_ERASED_W;
  localparam ASSEMBLE_W = 3 * CHUNK_W;
  localparam COUNT_W = 13;
  localparam [COUNT_W-1:0] LAST_INDEX = SECTOR_BEATS - 1;
  localparam ENTRIES = 8;

  // captured beat
  localparam BEAT_DATA_LSB = 0;
  localparam BEAT_USER_LSB = BEAT_DATA_LSB + TDATA_W;
  localparam BEAT_START_BIT = BEAT_USER_LSB + START_BIT;
  localparam BEAT_TAG_LSB = BEAT_USER_LSB + TUSER_W;
  localparam BEAT_LAST_BIT = BEAT_TAG_LSB + TAG_W;
  localparam BEAT_PSET_LSB = BEAT_LAST_BIT + 1;
  localparam BEAT_VERSION_LSB = BEAT_PSET_LSB + PSET_W;
  localparam BEAT_W = BEAT_VERSION_LSB + LMS_SHADOW_VERSION_W;

  // queue entry, a sample word or a sector event
  localparam ENTRY_EVENT_BIT = SW_W;
  localparam ENTRY_W = SW_W + 1;
  localparam LEVEL_W = $clog2(ENTRIES + 1);
  localparam PTR_W = $clog2(ENTRIES);
  localparam QUEUE_W = ENTRIES * ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [TDATA_W-1:0] s_axis_tdata;
  input wire [TUSER_W-1:0] s_axis_tuser;
  input wire [TAG_W-1:0] s_axis_tid;
  input wire s_axis_tlast;
  input wire [PSET_W-1:0] cfg_pset_normal;
  input wire [LMS_SHADOW_VERSION_W-1:0] cfg_lms_version;
  input wire sch_grant_valid;
  output wire sch_grant_stop;
  input wire [GRANT_W-1:0] sch_grant_data;
  output wire sbf_sev_valid;
  input wire sbf_sev_stop;
  output wire [SEV_W-1:0] sbf_sev_data;
  output wire sbf_bind_valid;
  input wire sbf_bind_stop;
  output wire [TAG_W-1:0] sbf_bind_data;
  input wire sch_kill_sbf_valid;
  output wire sch_kill_sbf_stop;
  input wire [KILL_W-1:0] sch_kill_sbf_data;
  output wire word_valid;
  output wire [SW_W-1:0] word_data;
  input wire word_take;

  reg                   next_valid_q;
  reg  [    SLOT_W-1:0] next_slot_q;
  reg                   open_q;
  reg  [    SLOT_W-1:0] open_slot_q;
  reg  [     TAG_W-1:0] open_tag_q;
  reg  [   COUNT_W-1:0] beat_count_q;
  reg  [ASSEMBLE_W-1:0] assemble_q        [0:READERS-1];

  wire                  accepting;
  wire                  beat_in_stop;
  wire                  bind_in_stop;
  wire                  beat_valid;
  wire                  beat_stop;
  wire [    BEAT_W-1:0] beat;
  wire                  beat_start;
  wire                  beat_last;
  wire [     TAG_W-1:0] beat_tag;
  wire [   CHUNK_W-1:0] chunk             [0:READERS-1];

  wire                  queue_room;
  wire                  kill_valid;
  wire                  kill_stop;
  wire [    KILL_W-1:0] kill_data;
  wire                  kill_hit;
  wire                  act;
  wire                  close_extra;
  wire                  begin_sector;
  wire                  take;
  wire                  drop;
  wire                  last_index;
  wire                  end_take;
  wire                  word_done;

  wire [    SLOT_W-1:0] filled_slot;
  wire [     TAG_W-1:0] filled_tag;
  wire [     SEV_W-1:0] filled_event;
  wire [     SEV_W-1:0] start_event;
  wire [      SW_W-1:0] word;
  wire [   ENTRY_W-1:0] filled_entry;
  wire [   ENTRY_W-1:0] start_entry;
  wire [   ENTRY_W-1:0] word_entry;
  wire                  first_valid;
  wire [   ENTRY_W-1:0] first_data;
  wire                  second_valid;
  wire                  queue_stop;
  wire [   LEVEL_W-1:0] queue_count;
  // verilator lint_off UNUSEDSIGNAL
  wire                  queue_second_stop;
  wire [     PTR_W-1:0] queue_head_index;
  wire                  queue_head_ahead;
  wire [   QUEUE_W-1:0] queue_entries;
  wire [   ENTRIES-1:0] queue_first_load;
  wire [   ENTRIES-1:0] queue_second_load;
  // verilator lint_on UNUSEDSIGNAL
  wire                  head_valid;
  wire [   ENTRY_W-1:0] head;
  wire                  head_event;
  wire                  sev_in_stop;
  wire                  head_pop;

  // stream input
  // The beat, the parameter set and the adaptation version are captured
  // together, so both are the ones standing on the edge that accepts the
  // start beat. The set changes
  // under a waiting beat, so the buffer sees the beat only while it can take
  // it.
  assign accepting     = next_valid_q || open_q;
  assign s_axis_tready = accepting && !beat_in_stop && !bind_in_stop;

  mt_eb #(
      .WIDTH(BEAT_W)
  ) u_beat_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_tvalid && s_axis_tready),
      .in_stop  (beat_in_stop),
      .in_data  ({
        cfg_lms_version, cfg_pset_normal, s_axis_tlast, s_axis_tid, s_axis_tuser, s_axis_tdata
      }),
      .out_valid(beat_valid),
      .out_stop (beat_stop),
      .out_data (beat)
  );

  // Every accepted start beat binds its tag at once, also one that waits
  // here for a slot.
  mt_eb #(
      .WIDTH(TAG_W)
  ) u_bind_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_tvalid && s_axis_tready && s_axis_tuser[START_BIT]),
      .in_stop  (bind_in_stop),
      .in_data  (s_axis_tid),
      .out_valid(sbf_bind_valid),
      .out_stop (sbf_bind_stop),
      .out_data (sbf_bind_data)
  );

  assign beat_start = beat[BEAT_START_BIT];
  assign beat_last  = beat[BEAT_LAST_BIT];
  assign beat_tag   = beat[BEAT_TAG_LSB+:TAG_W];

  // samples with their erasure flags, reader 1's flags above the start bit
  genvar reader;
  genvar sample;
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      localparam DATA_LSB = BEAT_DATA_LSB + reader * READER_DATA_W;
      localparam ERASE_LSB = BEAT_USER_LSB + reader * (BEAT_SAMPLES + 1);

      for (sample = 0; sample < BEAT_SAMPLES; sample = sample + 1) begin : g_sample
        assign chunk[reader][sample*SAMPLE_ERASED_W+:SAMPLE_ERASED_W] = {
          beat[ERASE_LSB+sample], beat[DATA_LSB+sample*SAMPLE_W+:SAMPLE_W]
        };
      end
    end
  endgenerate

  // The kill is registered before it reaches the framing decisions, which
  // fan out to every queue entry.
  mt_eb #(
      .WIDTH(KILL_W)
  ) u_kill_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sch_kill_sbf_valid),
      .in_stop  (sch_kill_sbf_stop),
      .in_data  (sch_kill_sbf_data),
      .out_valid(kill_valid),
      .out_stop (kill_stop),
      .out_data (kill_data)
  );

  // framing decisions
  // A kill or a start beat inside a sector closes the sector on its own
  // cycle and leaves the beat for the next one, so at most two entries are
  // pushed a cycle.
  assign kill_stop = !queue_room;
  assign kill_hit = kill_valid && queue_room && open_q && (kill_data[SLOT_W-1:0] == open_slot_q);

  assign act = beat_valid && queue_room && !kill_hit;
  assign close_extra = act && beat_start && open_q;
  assign begin_sector = act && beat_start && !open_q && next_valid_q;
  assign take = act && !beat_start && open_q;
  assign drop = act && !beat_start && !open_q;
  assign beat_stop = !(begin_sector || take || drop);

  assign last_index = beat_count_q == LAST_INDEX;
  assign end_take = take && (beat_last || last_index);
  assign word_done = take && (beat_count_q[1:0] == 2'b11);

  // sector events
  assign filled_slot = begin_sector ? next_slot_q : open_slot_q;
  assign filled_tag = begin_sector ? beat_tag : open_tag_q;

  assign filled_event[SEV_KIND_LSB] = SEV_KIND_FILLED;
  assign filled_event[SEV_SLOT_LSB+:SLOT_W] = filled_slot;
  assign filled_event[SEV_TAG_LSB+:TAG_W] = filled_tag;
  assign filled_event[SEV_LEN_OK_LSB] = take && last_index && beat_last;
  assign filled_event[SEV_KILLED_LSB] = kill_hit;
  assign filled_event[SEV_PSET_LSB+:PSET_W] = {PSET_W{1'b0}};
  assign filled_event[SEV_VERSION_LSB+:LMS_SHADOW_VERSION_W] = {LMS_SHADOW_VERSION_W{1'b0}};

  assign start_event[SEV_KIND_LSB] = SEV_KIND_START;
  assign start_event[SEV_SLOT_LSB+:SLOT_W] = next_slot_q;
  assign start_event[SEV_TAG_LSB+:TAG_W] = beat_tag;
  assign start_event[SEV_LEN_OK_LSB] = 1'b0;
  assign start_event[SEV_KILLED_LSB] = 1'b0;
  assign start_event[SEV_PSET_LSB+:PSET_W] = beat[BEAT_PSET_LSB+:PSET_W];
  assign start_event[SEV_VERSION_LSB+:LMS_SHADOW_VERSION_W] =
      beat[BEAT_VERSION_LSB+:LMS_SHADOW_VERSION_W];

  // sample word of four beats
  assign word[SW_SLOT_LSB+:SLOT_W] = open_slot_q;
  assign word[SW_BLOCK_LSB+:BLOCK_W] = beat_count_q[COUNT_W-1:5];
  assign word[SW_GROUP_LSB+:BANK_W] = beat_count_q[4:2];
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_word
      assign word[SW_DATA_LSB+reader*SMP_READER_W+:SMP_READER_W] = {
        chunk[reader], assemble_q[reader]
      };
    end
  endgenerate

  assign filled_entry = {1'b1, {(SW_W - SEV_W) {1'b0}}, filled_event};
  assign start_entry  = {1'b1, {(SW_W - SEV_W) {1'b0}}, start_event};
  assign word_entry   = {1'b0, word};

  assign first_valid  = kill_hit || close_extra || begin_sector || word_done || end_take;
  assign first_data   = begin_sector ? start_entry : (word_done ? word_entry : filled_entry);
  assign second_valid = (begin_sector && beat_last) || (word_done && end_take);

  // framing state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_slot_q  <= {SLOT_W{1'b0}};
      open_q       <= 1'b0;
      open_slot_q  <= {SLOT_W{1'b0}};
      open_tag_q   <= {TAG_W{1'b0}};
      beat_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (sch_grant_valid && !next_valid_q) begin
        next_valid_q <= 1'b1;
        next_slot_q  <= sch_grant_data[SLOT_W-1:0];
      end else if (begin_sector) begin
        next_valid_q <= 1'b0;
      end

      if (kill_hit || close_extra || end_take) begin
        open_q <= 1'b0;
      end else if (begin_sector) begin
        open_q <= !beat_last;
      end

      if (begin_sector) begin
        open_slot_q  <= next_slot_q;
        open_tag_q   <= beat_tag;
        beat_count_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (take) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
    end
  end

  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_assemble
      always @(posedge clk) begin
        if (begin_sector || take) begin
          assemble_q[reader] <= {chunk[reader], assemble_q[reader][ASSEMBLE_W-1:CHUNK_W]};
        end
      end
    end
  endgenerate

  assign sch_grant_stop = next_valid_q;

  // words and events in arrival order
  // A sector's FILLED event leaves only after every word queued ahead of it
  // has been written.
  mt_sbuf_queue #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (ENTRIES),
      .PORTS  (2),
      .AHEAD_W(1)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (first_valid),
      .first_stop  (queue_stop),
      .first_data  (first_data),
      .first_ahead (1'b0),
      .second_valid(second_valid),
      .second_stop (queue_second_stop),
      .second_data (filled_entry),
      .second_ahead(1'b0),
      .count       (queue_count),
      .head_index  (queue_head_index),
      .head        (head),
      .head_ahead  (queue_head_ahead),
      .entries     (queue_entries),
      .first_load  (queue_first_load),
      .second_load (queue_second_load),
      .ahead_step  (1'b0),
      .pop         (head_pop)
  );

  assign queue_room = !queue_stop;
  assign head_valid = queue_count != {LEVEL_W{1'b0}};
  assign head_event = head[ENTRY_EVENT_BIT];
  assign head_pop   = head_event ? !sev_in_stop : word_take;
  assign word_valid = head_valid && !head_event;
  assign word_data  = head[SW_W-1:0];

  mt_eb #(
      .WIDTH(SEV_W)
  ) u_sev_eb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_valid && head_event),
      .in_stop  (sev_in_stop),
      .in_data  (head[SEV_W-1:0]),
      .out_valid(sbf_sev_valid),
      .out_stop (sbf_sev_stop),
      .out_data (sbf_sev_data)
  );

endmodule

`default_nettype wire
