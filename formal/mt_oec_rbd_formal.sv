`default_nettype none

module mt_oec_rbd_formal #(
    parameter int WORDS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire reg_rbc_valid,
    input wire [22:0] reg_rbc_data,
    input wire [1:0] rbc_e,
    input wire rbc_code,
    input wire reg_rkill_valid,
    input wire [7:0] reg_rkill_tag,
    input wire out_rdone,
    input wire [255:0] rbd_read_data,
    input wire oec_rcp_stop,
    input wire oec_rbt_stop
);

  `include "mt_params.vh"

  wire rbd_read;
  wire [$clog2(WORDS)-1:0] rbd_read_word;
  wire rbd_freeze;
  wire [OEC_CTX_W-1:0] rbd_ctx;
  wire rbd_busy;
  wire oec_rcp_valid;
  wire [RCP_W-1:0] oec_rcp_data;
  wire oec_rbt_valid;
  wire [RBT_W-1:0] oec_rbt_data;

  mt_oec_rbd #(
      .WORDS(WORDS)
  ) u_rbd (
      .clk(clk),
      .rst_n(rst_n),
      .reg_rbc_valid(reg_rbc_valid),
      .reg_rbc_data(reg_rbc_data),
      .rbc_e(rbc_e),
      .rbc_code(rbc_code),
      .reg_rkill_valid(reg_rkill_valid),
      .reg_rkill_tag(reg_rkill_tag),
      .out_rdone(out_rdone),
      .rbd_read(rbd_read),
      .rbd_read_word(rbd_read_word),
      .rbd_read_data(rbd_read_data),
      .rbd_freeze(rbd_freeze),
      .rbd_ctx(rbd_ctx),
      .rbd_busy(rbd_busy),
      .oec_rcp_valid(oec_rcp_valid),
      .oec_rcp_stop(oec_rcp_stop),
      .oec_rcp_data(oec_rcp_data),
      .oec_rbt_valid(oec_rbt_valid),
      .oec_rbt_stop(oec_rbt_stop),
      .oec_rbt_data(oec_rbt_data)
  );

  // reset in the first cycle
  logic started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Output unit model: out_rdone once the completion was taken and, for a data
  // completion, its beats up to the first marked last. Kills come with any tag
  // at any time, which covers late and repeated ones.
  logic cpl_taken_q;
  logic status_only_q;
  logic last_taken_q;
  logic rdone_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_taken_q <= 1'b0;
      status_only_q <= 1'b0;
      last_taken_q <= 1'b0;
      rdone_sent_q <= 1'b0;
    end else if (reg_rbc_valid) begin
      cpl_taken_q <= 1'b0;
      status_only_q <= 1'b0;
      last_taken_q <= 1'b0;
      rdone_sent_q <= 1'b0;
    end else begin
      if (oec_rcp_valid && !oec_rcp_stop) begin
        cpl_taken_q <= 1'b1;
        status_only_q <= oec_rcp_data[RCP_STATUS_ONLY_LSB];
      end
      if (oec_rbt_valid && !oec_rbt_stop && oec_rbt_data[RBT_LAST_LSB]) begin
        last_taken_q <= 1'b1;
      end
      if (out_rdone) begin
        rdone_sent_q <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (started_q && rst_n) begin
      assume (!reg_rbc_valid || !rbd_busy);
      assume (!out_rdone || rbd_busy && cpl_taken_q && !rdone_sent_q && (status_only_q || last_taken_q));
    end
  end

  mt_oec_rbd_chk #(
      .WORDS(WORDS)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(reg_rbc_valid),
      .cmd_data(reg_rbc_data),
      .kill_valid(reg_rkill_valid),
      .kill_tag(reg_rkill_tag),
      .rdone(out_rdone),
      .busy(u_rbd.busy_q),
      .freeze(u_rbd.freeze_q),
      .read(rbd_read),
      .hand_valid(u_rbd.rcp_in_valid),
      .hand_stop(u_rbd.rcp_in_stop),
      .rcp_valid(oec_rcp_valid),
      .rcp_stop(oec_rcp_stop),
      .rcp_data(oec_rcp_data),
      .rbt_valid(oec_rbt_valid),
      .rbt_stop(oec_rbt_stop),
      .rbt_data(oec_rbt_data)
  );

endmodule

`default_nettype wire
