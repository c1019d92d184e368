`default_nettype none

module mt_reg_lms_chk (
    input wire clk,
    input wire rst_n,

    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire pslverr,

    input wire [259:0] cfg_pset_normal,
    input wire [20:0] cfg_lms,
    input wire [7:0] cfg_lms_version,

    input wire lms_pub_valid,
    input wire lms_pub_stop,
    input wire [177:0] lms_pub_data,
    input wire reg_lan_valid,
    input wire reg_lan_stop,
    input wire [163:0] reg_lan_data
);

  `include "mt_params.vh"

  localparam logic [11:0] ADDR_LMS_CTRL = 12'h018;
  localparam logic [11:0] ADDR_APPLY = 12'h0C0;

  // writes as the bus shows them, on the edge that ends the access phase
  wire access_end = psel && penable && !pslverr;
  wire ctrl_edge = access_end && pwrite && paddr == ADDR_LMS_CTRL;
  wire apply_normal = access_end && pwrite && paddr == ADDR_APPLY && pwdata[0];

  logic [READERS-1:0] enable_q;
  logic [LMS_MU_W-1:0] mu_q;
  logic [LMS_EPOCH_W-1:0] epoch_q;
  logic [LMS_VERSION_W-1:0] version_q;
  logic [1:0] lan_count_q;

  wire [READERS-1:0] pub_readers = lms_pub_data[LPB_READERS_LSB+:READERS];
  wire [LMS_EPOCH_W-1:0] pub_epoch = lms_pub_data[LPB_EPOCH_LSB+:LMS_EPOCH_W];
  wire [NP_W-1:0] pub_np0 = lms_pub_data[LPB_NP0_LSB+:NP_W];
  wire [NP_W-1:0] pub_np1 = lms_pub_data[LPB_NP1_LSB+:NP_W];
  wire land = lms_pub_valid && pub_epoch == epoch_q && !ctrl_edge;

  wire [NP_W-1:0] np0 = cfg_pset_normal[PS_NP_LSB+:NP_W];
  wire [NP_W-1:0] np1 = cfg_pset_normal[PS_NP1_LSB+:NP_W];

  // entries to mt_lms: an answer per publish, a control entry per new enable
  wire seed_push = ctrl_edge && |(pwdata[READERS-1:0] & ~enable_q);
  wire [1:0] lan_pushes = {1'b0, lms_pub_valid} + {1'b0, seed_push};
  wire lan_pop = reg_lan_valid && !reg_lan_stop;
  wire [2:0] lan_next = {1'b0, lan_count_q} + {1'b0, lan_pushes} - {2'b0, lan_pop};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      mu_q <= LMS_MU_RESET[LMS_MU_W-1:0];
      epoch_q <= '0;
      version_q <= '0;
      lan_count_q <= '0;
    end else begin
      if (ctrl_edge) begin
        enable_q <= pwdata[READERS-1:0];
        mu_q <= pwdata[4+:LMS_MU_W];
        epoch_q <= epoch_q + 1'b1;
      end
      if (land) begin
        version_q <= version_q + 1'b1;
      end
      lan_count_q <= lan_next[1:0];
    end
  end

  // settings as written
  a_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_lms == {epoch_q, mu_q, enable_q} && cfg_lms_version == version_q[LMS_SHADOW_VERSION_W-1:0]);

  // a reader's predictors change only on its landing or on an APPLY that does not keep them
  a_np0_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(land && pub_readers[0]) && !(apply_normal && !enable_q[0]) |=> $stable(np0));
  a_np1_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(land && pub_readers[1]) && !(apply_normal && !enable_q[1]) |=> $stable(np1));

  a_np0_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    land && pub_readers[0] |=> np0 == $past(pub_np0));
  a_np1_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    land && pub_readers[1] |=> np1 == $past(pub_np1));

  // The seed of a control entry is taken before its edge. That holds because no
  // landing and no APPLY meet a control write.
  a_ctrl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_edge |=> $stable(np0) && $stable(np1));

  // publishes and answers are never stopped
  a_pub_stop :
  assert property (@(posedge clk) disable iff (!rst_n) !lms_pub_stop);
  a_lan_stop :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_lan_valid && reg_lan_stop));

  // the two entries of the buffer suffice
  a_lan_room :
  assert property (@(posedge clk) disable iff (!rst_n) lan_next <= 3'd2);
  a_lan_valid :
  assert property (@(posedge clk) disable iff (!rst_n) reg_lan_valid == (lan_count_q != 2'd0));
  a_lan_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reg_lan_valid || reg_lan_data[LAN_KIND_LSB] == LAN_KIND_ANSWER && reg_lan_data[LAN_SEED_LSB+:READERS] == '0 ||
    reg_lan_data[LAN_KIND_LSB] == LAN_KIND_CONTROL && reg_lan_data[LAN_SEED_LSB+:READERS] != '0);

endmodule

`default_nettype wire
