`default_nettype none

module mt_out_oec (
    clk,
    rst_n,
    col_push,
    col_full,
    col_beat,
    out_col_valid,
    out_col_stop,
    out_col_data,
    oec_rcp_valid,
    oec_rcp_stop,
    oec_rcp_data,
    rcp_valid,
    rcp_take,
    rcp_data,
    oec_rbt_valid,
    oec_rbt_stop,
    oec_rbt_data,
    beat_valid,
    beat_take,
    beat_data,
    reg_rkill_valid,
    reg_rkill_tag,
    kill_valid,
    kill_tag,
    kill_pause_tag,
    kill_pause,
    rbd_start,
    rbd_start_tag,
    rbd_start_beats,
    rbd_sending,
    rbd_left,
    rbd_busy,
    rec_take,
    rec_tag,
    out_rdone
);

  `include "mt_params.vh"

  // A kill of the tag whose rebuild has just ended is dropped for this many
  // cycles after both the done pulse and its record. mt_reg may still route an
  // ABORT of the tag as a kill until it has taken the record, and a kill of a
  // new rebuild under the same tag cannot come sooner than this.
  localparam LATE_CYCLES = 4;
  localparam LATE_W = 3;

  input wire clk;
  input wire rst_n;

  input wire col_push;
  output wire col_full;
  input wire [COL_W-1:0] col_beat;

  output wire out_col_valid;
  input wire out_col_stop;
  output wire [COL_W-1:0] out_col_data;

  input wire oec_rcp_valid;
  output wire oec_rcp_stop;
  input wire [RCP_W-1:0] oec_rcp_data;

  output wire rcp_valid;
  input wire rcp_take;
  output wire [RCP_W-1:0] rcp_data;

  input wire oec_rbt_valid;
  output wire oec_rbt_stop;
  input wire [RBT_W-1:0] oec_rbt_data;

  output wire beat_valid;
  input wire beat_take;
  output wire [OEC_BEAT_W-1:0] beat_data;

  input wire reg_rkill_valid;
  input wire [TAG_W-1:0] reg_rkill_tag;

  output wire kill_valid;
  output wire [TAG_W-1:0] kill_tag;
  input wire [TAG_W-1:0] kill_pause_tag;
  output wire kill_pause;

  input wire rbd_start;
  input wire [TAG_W-1:0] rbd_start_tag;
  input wire rbd_start_beats;
  input wire rbd_sending;
  input wire rbd_left;
  output wire rbd_busy;

  input wire rec_take;
  input wire [TAG_W-1:0] rec_tag;

  output wire out_rdone;

  // collection beats, taken one a cycle
  mt_eb #(
      .WIDTH(COL_W),
      .EAGER_LOAD(1)
  ) u_col_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(col_push),
      .in_stop(col_full),
      .in_data(col_beat),
      .out_valid(out_col_valid),
      .out_stop(out_col_stop),
      .out_data(out_col_data)
  );

  // rebuilt completions
  mt_eb #(
      .WIDTH(RCP_W)
  ) u_rcp_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(oec_rcp_valid),
      .in_stop(oec_rcp_stop),
      .in_data(oec_rcp_data),
      .out_valid(rcp_valid),
      .out_stop(!rcp_take),
      .out_data(rcp_data)
  );

  // rebuilt beats
  reg owed_q;
  wire rbt_valid;
  wire [RBT_W-1:0] rbt_data;
  wire drop = owed_q && !rbd_sending;
  wire rbt_pop = rbt_valid && (beat_take || drop);
  wire rbt_last = rbt_pop && rbt_data[RBT_LAST_LSB];

  mt_eb #(
      .WIDTH(RBT_W),
      .EAGER_LOAD(1)
  ) u_rbt_eb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(oec_rbt_valid),
      .in_stop(oec_rbt_stop),
      .in_data(oec_rbt_data),
      .out_valid(rbt_valid),
      .out_stop(!rbt_pop),
      .out_data(rbt_data)
  );

  assign beat_valid = rbt_valid;
  assign beat_data = rbt_data[RBT_DATA_LSB+:OEC_BEAT_W];

  // rebuild in progress at the output
  reg wait_q;
  reg left_q;
  reg [TAG_W-1:0] tag_q;
  reg rdone_q;
  wire done = wait_q && left_q && !owed_q;

  assign rbd_busy = wait_q;
  assign out_rdone = rdone_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= 1'b0;
      left_q  <= 1'b0;
      owed_q  <= 1'b0;
      tag_q   <= {TAG_W{1'b0}};
      rdone_q <= 1'b0;
    end else begin
      rdone_q <= done;
      if (done) begin
        wait_q <= 1'b0;
      end
      if (rbd_left) begin
        left_q <= 1'b1;
      end
      if (rbt_last) begin
        owed_q <= 1'b0;
      end
      if (rbd_start) begin
        wait_q <= 1'b1;
        left_q <= 1'b0;
        owed_q <= rbd_start_beats;
        tag_q  <= rbd_start_tag;
      end
    end
  end

  // late kills of the ended rebuild
  reg late_q;
  reg record_q;
  reg [LATE_W-1:0] late_count_q;
  wire late = late_q && (record_q || late_count_q != {LATE_W{1'b0}});
  wire stale = reg_rkill_tag == tag_q && (done || late);
  wire kill_new = reg_rkill_valid && !stale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
      record_q <= 1'b0;
      late_count_q <= {LATE_W{1'b0}};
    end else begin
      if (rbd_left) begin
        record_q <= 1'b1;
      end else if (rec_take && rec_tag == tag_q) begin
        record_q <= 1'b0;
      end
      if (done || record_q) begin
        late_count_q <= LATE_CYCLES[LATE_W-1:0];
      end else if (late_count_q != {LATE_W{1'b0}}) begin
        late_count_q <= late_count_q - 1'b1;
      end
      if (done) begin
        late_q <= 1'b1;
      end else if (rbd_start || !late) begin
        late_q <= 1'b0;
      end
    end
  end

  // kept kill, until the rebuild of its tag is done
  reg kept_q;
  reg [TAG_W-1:0] kept_tag_q;

  assign kill_valid = kept_q || kill_new;
  assign kill_tag = kill_new ? reg_rkill_tag : kept_tag_q;

  // Any kill pulse pauses a rebuilt packet for its cycle, which keeps the tag
  // compares out of the beat enables. A pulse that turns out stale costs a cycle.
  assign kill_pause = reg_rkill_valid || kept_q && kept_tag_q == kill_pause_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= 1'b0;
      kept_tag_q <= {TAG_W{1'b0}};
    end else if (kill_new) begin
      kept_q <= 1'b1;
      kept_tag_q <= reg_rkill_tag;
    end else if (done && kept_tag_q == tag_q) begin
      kept_q <= 1'b0;
    end
  end

endmodule

`default_nettype wire
