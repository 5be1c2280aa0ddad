module gather_lint_top
  import rh_pkg::*;
#(
    parameter int unsigned Lanes = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  rh_gather_cmd_t cmd_i,

    output logic                        rd_req_valid_o,
    input  logic                        rd_req_ready_i,
    output rh_mem_req_t                 rd_req_o,
    input  logic                        rd_rsp_valid_i,
    input  rh_rd_rsp_t                  rd_rsp_i,
    input  logic        [Lanes*128-1:0] rd_data_i,

    output logic                        wr_req_valid_o,
    input  logic                        wr_req_ready_i,
    output rh_mem_req_t                 wr_req_o,
    output logic                        wr_data_valid_o,
    input  logic                        wr_data_ready_i,
    output logic        [Lanes*128-1:0] wr_data_o,
    output logic        [ Lanes*16-1:0] wr_strb_o,
    output logic                        wr_data_last_o,
    input  logic                        wr_rsp_valid_i,
    input  rh_wr_rsp_t                  wr_rsp_i,

    output logic       rpt_valid_o,
    output rh_report_t rpt_o,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: Lanes, max_key: 40};

  rh_gather #(
      .Cfg(Cfg)
  ) u_gather (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_rsp_valid_i (rd_rsp_valid_i),
      .rd_rsp_i       (rd_rsp_i),
      .rd_data_i      (rd_data_i),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_strb_o      (wr_strb_o),
      .wr_data_last_o (wr_data_last_o),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_i       (wr_rsp_i),
      .rpt_valid_o    (rpt_valid_o),
      .rpt_o          (rpt_o),
      .kill_valid_i   (kill_valid_i),
      .kill_slot_i    (kill_slot_i),
      .quiet_valid_o  (quiet_valid_o),
      .quiet_slot_o   (quiet_slot_o)
  );

endmodule
