`include "rh_axi_typedef.svh"

`RH_AXIL_TYPEDEF(syn_host_axil, 12)

// rh_host alone with the register port type of rh_top_flat bound, which does not depend on the
// configuration
module rh_syn_host_unit
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    localparam int unsigned BeatBytes = rh_beat_bytes(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  syn_host_axil_req_t reg_req_i,
    output syn_host_axil_rsp_t reg_rsp_o,
    output logic               irq_o,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output rh_mem_req_t rd_req_o,

    input logic                      rd_rsp_valid_i,
    input rh_rd_rsp_t                rd_rsp_i,
    input logic       [BeatBits-1:0] rd_data_i,

    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output rh_mem_req_t wr_req_o,

    output logic                 wr_data_valid_o,
    input  logic                 wr_data_ready_i,
    output logic [ BeatBits-1:0] wr_data_o,
    output logic [BeatBytes-1:0] wr_strb_o,
    output logic                 wr_data_last_o,

    input logic       wr_rsp_valid_i,
    input rh_wr_rsp_t wr_rsp_i,

    output logic     desc_valid_o,
    input  logic     desc_ready_i,
    output rh_desc_t desc_o,
    input  logic     slot_free_i,

    input  logic    cpl_valid_i,
    output logic    cpl_ready_o,
    input  rh_cpl_t cpl_i,

    output logic        abort_valid_o,
    output logic [31:0] abort_tag_o,
    input  logic        abort_miss_i,

    output rh_global_t global_o,

    input logic [RhSlots-1:0] slots_busy_i,
    input logic               mem_idle_i,
    input logic [        7:0] perf_records_i,
    input logic               perf_wr_idle_i
);

  rh_host #(
      .Cfg       (Cfg),
      .axil_req_t(syn_host_axil_req_t),
      .axil_rsp_t(syn_host_axil_rsp_t)
  ) u_host (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .irq_o          (irq_o),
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
      .desc_valid_o   (desc_valid_o),
      .desc_ready_i   (desc_ready_i),
      .desc_o         (desc_o),
      .slot_free_i    (slot_free_i),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_ready_o    (cpl_ready_o),
      .cpl_i          (cpl_i),
      .abort_valid_o  (abort_valid_o),
      .abort_tag_o    (abort_tag_o),
      .abort_miss_i   (abort_miss_i),
      .global_o       (global_o),
      .slots_busy_i   (slots_busy_i),
      .mem_idle_i     (mem_idle_i),
      .perf_records_i (perf_records_i),
      .perf_wr_idle_i (perf_wr_idle_i)
  );

endmodule
