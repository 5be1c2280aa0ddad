module rungen_lint_top
  import rh_pkg::*;
#(
    parameter int unsigned Lanes  = 4,
    parameter int unsigned MaxKey = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  rh_rungen_cmd_t cmd_i,

    input  logic                      key_valid_i,
    output logic                      key_ready_o,
    input  rh_key_rec_t [  Lanes-1:0] key_recs_i,
    input  logic        [  Lanes-1:0] key_mask_i,
    input  logic        [RhSlotW-1:0] key_slot_i,
    input  logic                      key_last_i,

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

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: Lanes, max_key: MaxKey};

  rh_rungen #(
      .Cfg(Cfg)
  ) u_rungen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .key_valid_i    (key_valid_i),
      .key_ready_o    (key_ready_o),
      .key_recs_i     (key_recs_i),
      .key_mask_i     (key_mask_i),
      .key_slot_i     (key_slot_i),
      .key_last_i     (key_last_i),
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
