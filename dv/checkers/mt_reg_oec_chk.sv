`default_nettype none

module mt_reg_oec_chk #(
    parameter int NUM_SLOTS = 6,
    parameter int MB_W = 22,
    parameter int OPN_W = 25,
    parameter int RBC_W = 23,
    parameter int EGR_W = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire setup_write,
    input wire write_abort,
    input wire tag_in_use,
    input wire abort_other,
    input wire abort_unknown,
    input wire lkp_job,
    input wire rec_take,
    input wire [7:0] rec_tag,
    input wire oec_rbd_busy,

    input wire reg_open_valid,
    input wire [OPN_W-1:0] reg_open_data,
    input wire reg_rbc_valid,
    input wire [RBC_W-1:0] reg_rbc_data,
    input wire reg_rkill_valid,
    input wire [7:0] reg_rkill_tag,
    input wire [EGR_W-1:0] cfg_enc_group,
    input wire cfg_enc_group_write,
    input wire [NUM_SLOTS*MB_W-1:0] reg_member_map
);

  // A rebuild as seen from the pulses: from its command until the record of
  // its tag, and whether its kill has gone out.
  logic busy_q;
  logic killed_q;
  logic [7:0] tag_q;

  // the cycle before, for the commands decided on the setup edge
  logic open_setup_q;
  logic rbc_setup_q;
  logic abort_q;
  logic busy_before_q;
  logic oec_busy_q;
  logic tag_in_use_q;
  logic lkp_job_q;
  logic [31:0] pwdata_q;
  logic [EGR_W-1:0] enc_group_q;
  logic [NUM_SLOTS*MB_W-1:0] member_map_q;

  always_ff @(posedge clk) begin
    open_setup_q <= setup_write && paddr == 12'h304;
    rbc_setup_q <= setup_write && paddr == 12'h308;
    abort_q <= write_abort;
    busy_before_q <= busy_q;
    oec_busy_q <= oec_rbd_busy;
    tag_in_use_q <= tag_in_use;
    lkp_job_q <= lkp_job;
    pwdata_q <= pwdata;
    enc_group_q <= cfg_enc_group;
    member_map_q <= reg_member_map;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      killed_q <= 1'b0;
      tag_q <= '0;
    end else begin
      if (busy_q && rec_take && rec_tag == tag_q) begin
        busy_q <= 1'b0;
      end
      if (reg_rbc_valid) begin
        busy_q <= 1'b1;
        killed_q <= 1'b0;
        tag_q <= reg_rbc_data[7:0];
      end
      if (reg_rkill_valid) begin
        killed_q <= 1'b1;
      end
    end
  end

  // every command and setting change is a single-cycle pulse
  a_open_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_open_valid |=> !reg_open_valid)
  else $error("%m: open command held for two cycles");

  a_rbc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rbc_valid |=> !reg_rbc_valid)
  else $error("%m: rebuild command held for two cycles");

  a_kill_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rkill_valid |=> !reg_rkill_valid)
  else $error("%m: kill held for two cycles");

  a_enc_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_enc_group_write |=> !cfg_enc_group_write)
  else $error("%m: write group pulse held for two cycles");

  // the commands leave on the edge that ends the setup phase, with its data
  a_open_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_open_valid |-> open_setup_q &&
    reg_open_data == {pwdata_q[31], pwdata_q[29:28], pwdata_q[25:24], pwdata_q[21:16], pwdata_q[14:0]})
  else $error("%m: open command without its setup phase or with other data");

  a_rbc_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rbc_valid |-> rbc_setup_q &&
    reg_rbc_data == {pwdata_q[31], pwdata_q[29:24], pwdata_q[21:16], pwdata_q[9:8], pwdata_q[7:0]})
  else $error("%m: rebuild command without its setup phase or with other data");

  // one rebuild at a time, with a free tag
  a_rbc_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rbc_valid |-> !busy_before_q && !oec_busy_q && !tag_in_use_q)
  else $error("%m: rebuild accepted while one is in progress or its tag is in use");

  // the kill goes out once per rebuild, for its tag, after an ABORT of it
  a_kill_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rkill_valid |-> busy_q && !killed_q && reg_rkill_tag == tag_q)
  else $error("%m: kill of tag %0d outside a rebuild or after its first kill", reg_rkill_tag);

  a_kill_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rkill_valid |-> abort_q && pwdata_q[7:0] == reg_rkill_tag)
  else $error("%m: kill without an ABORT of its tag");

  // an ABORT of the rebuild's tag never reaches the tag bookkeeping
  a_abort_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_abort && busy_q && pwdata[7:0] == tag_q && !(rec_take && rec_tag == tag_q) |->
    !abort_other && (abort_unknown == killed_q))
  else $error("%m: ABORT of the rebuild's tag routed to the tag bookkeeping");

  a_abort_other :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_abort && !(busy_q && pwdata[7:0] == tag_q) |-> abort_other && !abort_unknown)
  else $error("%m: ABORT of another tag kept from the tag bookkeeping");

  // settings change only with their pulses
  a_enc_group_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_enc_group != enc_group_q |-> cfg_enc_group_write)
  else $error("%m: write group changed without its pulse");

  a_member_map :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_member_map != member_map_q |-> lkp_job_q)
  else $error("%m: membership changed without a job answer");

  c_kill :
  cover property (@(posedge clk) disable iff (!rst_n) reg_rkill_valid);

  c_second_abort :
  cover property (@(posedge clk) disable iff (!rst_n) abort_unknown && killed_q);

endmodule

`default_nettype wire
