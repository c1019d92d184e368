`default_nettype none

module tb_mt_det (
    engine_clocks_on,
    sch_dgo_valid,
    sch_dgo_stop,
    sch_dgo_data,
    det_ddone_valid,
    det_ddone_stop,
    det_ddone_data,
    sch_kill_det_valid,
    sch_kill_det_stop,
    sch_kill_det_data,
    det_srd_req_valid,
    det_srd_req_stop,
    det_srd_req_data,
    sbf_srd_rsp_valid,
    sbf_srd_rsp_stop,
    sbf_srd_rsp_data,
    det_lrd_req_valid,
    det_lrd_req_stop,
    det_lrd_req_data,
    sbf_dlrd_rsp_valid,
    sbf_dlrd_rsp_stop,
    sbf_dlrd_rsp_data,
    det_lwr_valid,
    det_lwr_stop,
    det_lwr_data
);

  `include "mt_params.vh"

  input wire engine_clocks_on;
  input wire sch_dgo_valid;
  output wire sch_dgo_stop;
  input wire [DGO_W-1:0] sch_dgo_data;
  output wire det_ddone_valid;
  input wire det_ddone_stop;
  output wire [DDONE_W-1:0] det_ddone_data;
  input wire sch_kill_det_valid;
  output wire sch_kill_det_stop;
  input wire [KILL_W-1:0] sch_kill_det_data;
  output wire det_srd_req_valid;
  input wire det_srd_req_stop;
  output wire [BA_REQ_W-1:0] det_srd_req_data;
  input wire sbf_srd_rsp_valid;
  output wire sbf_srd_rsp_stop;
  input wire [SMP_BANKS_W-1:0] sbf_srd_rsp_data;
  output wire det_lrd_req_valid;
  input wire det_lrd_req_stop;
  output wire [BA_REQ_W-1:0] det_lrd_req_data;
  input wire sbf_dlrd_rsp_valid;
  output wire sbf_dlrd_rsp_stop;
  input wire [LLR_BANKS_W-1:0] sbf_dlrd_rsp_data;
  output wire det_lwr_valid;
  input wire det_lwr_stop;
  output wire [BA_LLR_WR_W-1:0] det_lwr_data;

  // Clock and reset start from known values, so that the randomized first
  // evaluation cannot show a clock edge with reset released.
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  mt_det u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .engine_clocks_on(engine_clocks_on),
      .sch_dgo_valid(sch_dgo_valid),
      .sch_dgo_stop(sch_dgo_stop),
      .sch_dgo_data(sch_dgo_data),
      .det_ddone_valid(det_ddone_valid),
      .det_ddone_stop(det_ddone_stop),
      .det_ddone_data(det_ddone_data),
      .sch_kill_det_valid(sch_kill_det_valid),
      .sch_kill_det_stop(sch_kill_det_stop),
      .sch_kill_det_data(sch_kill_det_data),
      .det_srd_req_valid(det_srd_req_valid),
      .det_srd_req_stop(det_srd_req_stop),
      .det_srd_req_data(det_srd_req_data),
      .sbf_srd_rsp_valid(sbf_srd_rsp_valid),
      .sbf_srd_rsp_stop(sbf_srd_rsp_stop),
      .sbf_srd_rsp_data(sbf_srd_rsp_data),
      .det_lrd_req_valid(det_lrd_req_valid),
      .det_lrd_req_stop(det_lrd_req_stop),
      .det_lrd_req_data(det_lrd_req_data),
      .sbf_dlrd_rsp_valid(sbf_dlrd_rsp_valid),
      .sbf_dlrd_rsp_stop(sbf_dlrd_rsp_stop),
      .sbf_dlrd_rsp_data(sbf_dlrd_rsp_data),
      .det_lwr_valid(det_lwr_valid),
      .det_lwr_stop(det_lwr_stop),
      .det_lwr_data(det_lwr_data)
  );

endmodule

`default_nettype wire
