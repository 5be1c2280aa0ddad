module extract_lint_top
  import rh_pkg::*;
#(
    parameter int unsigned Lanes  = 4,
    parameter int unsigned MaxKey = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            cmd_valid_i,
    output logic            cmd_ready_o,
    input  rh_extract_cmd_t cmd_i,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output rh_mem_req_t rd_req_o,

    input logic                       rd_rsp_valid_i,
    input rh_rd_rsp_t                 rd_rsp_i,
    input logic       [Lanes*128-1:0] rd_data_i,

    output logic                      key_valid_o,
    input  logic                      key_ready_i,
    output rh_key_rec_t [  Lanes-1:0] key_recs_o,
    output logic        [  Lanes-1:0] key_mask_o,
    output logic        [RhSlotW-1:0] key_slot_o,
    output logic                      key_last_o,

    output logic               rpt_valid_o,
    output rh_extract_report_t rpt_o,

    input logic               kill_valid_i,
    input logic [RhSlotW-1:0] kill_slot_i,

    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: Lanes, max_key: MaxKey};

  rh_extract #(
      .Cfg(Cfg)
  ) u_extract (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .rd_data_i     (rd_data_i),
      .key_valid_o   (key_valid_o),
      .key_ready_i   (key_ready_i),
      .key_recs_o    (key_recs_o),
      .key_mask_o    (key_mask_o),
      .key_slot_o    (key_slot_o),
      .key_last_o    (key_last_o),
      .rpt_valid_o   (rpt_valid_o),
      .rpt_o         (rpt_o),
      .kill_valid_i  (kill_valid_i),
      .kill_slot_i   (kill_slot_i),
      .quiet_valid_o (quiet_valid_o),
      .quiet_slot_o  (quiet_slot_o)
  );

endmodule
