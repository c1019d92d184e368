`default_nettype none

module mt_reg_lms (
    clk,
    rst_n,
    paddr,
    pwdata,
    setup_write,
    hit_readable,
    hit_writable,
    read_data,
    active_np0,
    active_np1,
    apply_keep,
    land,
    land_readers,
    land_np0,
    land_np1,
    cfg_lms,
    cfg_lms_version,
    out_lms_places,
    lms_training,
    lms_pub_valid,
    lms_pub_stop,
    lms_pub_data,
    reg_lan_valid,
    reg_lan_stop,
    reg_lan_data
);

  `include "mt_params.vh"

  // register map
  localparam [11:0] ADDR_LMS_CTRL = 12'h018;
  localparam [11:0] ADDR_LMS_STATUS = 12'h01C;

  localparam LAN_DEPTH = 2;
  localparam LAN_COUNT_W = 2;

  input wire clk;
  input wire rst_n;

  input wire [11:0] paddr;
  // reserved bits of LMS_CTRL are dropped
  // verilator lint_off UNUSEDSIGNAL
  input wire [31:0] pwdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire setup_write;

  output wire hit_readable;
  output wire hit_writable;
  output reg [31:0] read_data;

  input wire [NP_W-1:0] active_np0;
  input wire [NP_W-1:0] active_np1;
  output wire [READERS-1:0] apply_keep;
  output wire land;
  output wire [READERS-1:0] land_readers;
  output wire [NP_W-1:0] land_np0;
  output wire [NP_W-1:0] land_np1;

  output wire [LCF_W-1:0] cfg_lms;
  output wire [LMS_SHADOW_VERSION_W-1:0] cfg_lms_version;
  input wire [LMS_PLACES_W-1:0] out_lms_places;
  input wire lms_training;

  input wire lms_pub_valid;
  output wire lms_pub_stop;
  input wire [LPB_W-1:0] lms_pub_data;

  output wire reg_lan_valid;
  input wire reg_lan_stop;
  output wire [LAN_W-1:0] reg_lan_data;

  // address decode
  wire hit_ctrl = paddr == ADDR_LMS_CTRL;
  wire hit_status = paddr == ADDR_LMS_STATUS;

  assign hit_readable = hit_ctrl || hit_status;
  assign hit_writable = hit_ctrl;

  // LMS_CTRL, taken on the edge that ends the access phase
  reg ctrl_write_q;
  reg [READERS-1:0] enable_q;
  reg [LMS_MU_W-1:0] mu_q;
  reg [LMS_EPOCH_W-1:0] epoch_q;
  reg [LMS_VERSION_W-1:0] version_q;

  wire ctrl_write = ctrl_write_q;
  wire [READERS-1:0] new_enable = pwdata[READERS-1:0];
  wire [READERS-1:0] seed = ctrl_write ? new_enable & ~enable_q : {READERS{1'b0}};

  // landing of a published update
  wire [LMS_EPOCH_W-1:0] pub_epoch = lms_pub_data[LPB_EPOCH_LSB+:LMS_EPOCH_W];
  assign lms_pub_stop = 1'b0;
  assign land = lms_pub_valid && pub_epoch == epoch_q && !ctrl_write;
  assign land_readers = lms_pub_data[LPB_READERS_LSB+:READERS];
  assign land_np0 = lms_pub_data[LPB_NP0_LSB+:NP_W];
  assign land_np1 = lms_pub_data[LPB_NP1_LSB+:NP_W];

  assign apply_keep = enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_write_q <= 1'b0;
      enable_q <= {READERS{1'b0}};
      mu_q <= LMS_MU_RESET[LMS_MU_W-1:0];
      epoch_q <= {LMS_EPOCH_W{1'b0}};
      version_q <= {LMS_VERSION_W{1'b0}};
    end else begin
      ctrl_write_q <= setup_write && hit_ctrl;
      if (ctrl_write) begin
        enable_q <= new_enable;
        mu_q <= pwdata[4+:LMS_MU_W];
        epoch_q <= epoch_q + 1'b1;
      end
      if (land) begin
        version_q <= version_q + 1'b1;
      end
    end
  end

  assign cfg_lms[LCF_EN_LSB+:READERS] = enable_q;
  assign cfg_lms[LCF_MU_LSB+:LMS_MU_W] = mu_q;
  assign cfg_lms[LCF_EPOCH_LSB+:LMS_EPOCH_W] = epoch_q;
  assign cfg_lms_version = version_q[LMS_SHADOW_VERSION_W-1:0];

  // answer and control entries, the answer first on a shared edge
  reg [LAN_W-1:0] answer;
  reg [LAN_W-1:0] control;
  always @* begin
    answer = {LAN_W{1'b0}};
    answer[LAN_KIND_LSB] = LAN_KIND_ANSWER;
    answer[LAN_LANDED_LSB] = land;
    control = {LAN_W{1'b0}};
    control[LAN_KIND_LSB] = LAN_KIND_CONTROL;
    control[LAN_SEED_LSB+:READERS] = seed;
    control[LAN_NP0_LSB+:NP_W] = active_np0;
    control[LAN_NP1_LSB+:NP_W] = active_np1;
  end

  wire push_answer = lms_pub_valid;
  wire push_control = |seed;
  wire push_first = push_answer || push_control;
  wire push_second = push_answer && push_control;
  wire [LAN_W-1:0] first_entry = push_answer ? answer : control;

  // two entries cover the one edge with both, as mt_lms never stops the channel
  reg [LAN_W-1:0] lan_q[0:LAN_DEPTH-1];
  reg lan_head_q;
  reg lan_tail_q;
  reg [LAN_COUNT_W-1:0] lan_count_q;

  wire lan_pop = reg_lan_valid && !reg_lan_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lan_head_q <= 1'b0;
      lan_tail_q <= 1'b0;
      lan_count_q <= {LAN_COUNT_W{1'b0}};
    end else begin
      lan_head_q <= lan_head_q ^ lan_pop;
      lan_tail_q <= lan_tail_q ^ push_first ^ push_second;
      lan_count_q <= lan_count_q + {1'b0, push_first} + {1'b0, push_second} - {1'b0, lan_pop};
    end
  end

  always @(posedge clk) begin
    if (push_first) begin
      lan_q[lan_tail_q] <= first_entry;
    end
    if (push_second) begin
      lan_q[!lan_tail_q] <= control;
    end
  end

  assign reg_lan_valid = lan_count_q != {LAN_COUNT_W{1'b0}};
  assign reg_lan_data = lan_q[lan_head_q];

  // read data
  always @* begin
    read_data = 32'd0;
    if (hit_ctrl) begin
      read_data[READERS-1:0] = enable_q;
      read_data[4+:LMS_MU_W] = mu_q;
    end
    if (hit_status) begin
      read_data[LMS_VERSION_W-1:0] = version_q;
      read_data[16] = lms_training;
      read_data[17+:LMS_PLACES_W] = out_lms_places;
    end
  end

endmodule

`default_nettype wire
