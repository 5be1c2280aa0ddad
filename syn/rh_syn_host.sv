`include "rh_axi_typedef.svh"

`RH_AXI_TYPEDEF(syn_axi, rh_pkg::RhAddrW, rh_pkg::RhAxiIdW, 512)
`RH_AXIL_TYPEDEF(syn_axil, 12)

// rh_host and the two AXI multiplexers at the default bus width, side by side, with the
// struct types of rh_top_flat bound so that synthesis keeps every port bit
module rh_syn_host
  import rh_pkg::*;
#(
    localparam rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    localparam int unsigned BeatBytes = rh_beat_bytes(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // host
    input  syn_axil_req_t reg_req_i,
    output syn_axil_rsp_t reg_rsp_o,
    output logic          irq_o,

    output logic        host_rd_req_valid_o,
    input  logic        host_rd_req_ready_i,
    output rh_mem_req_t host_rd_req_o,

    input logic                      host_rd_rsp_valid_i,
    input rh_rd_rsp_t                host_rd_rsp_i,
    input logic       [BeatBits-1:0] host_rd_data_i,

    output logic        host_wr_req_valid_o,
    input  logic        host_wr_req_ready_i,
    output rh_mem_req_t host_wr_req_o,

    output logic                 host_wr_data_valid_o,
    input  logic                 host_wr_data_ready_i,
    output logic [ BeatBits-1:0] host_wr_data_o,
    output logic [BeatBytes-1:0] host_wr_strb_o,
    output logic                 host_wr_data_last_o,

    input logic       host_wr_rsp_valid_i,
    input rh_wr_rsp_t host_wr_rsp_i,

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
    input logic               perf_wr_idle_i,

    // read multiplexer
    input  logic        [3:0] rd_req_valid_i,
    output logic        [3:0] rd_req_ready_o,
    input  rh_mem_req_t [3:0] rd_req_i,

    output logic       [         3:0] rd_rsp_valid_o,
    output rh_rd_rsp_t                rd_rsp_o,
    output logic       [BeatBits-1:0] rd_rsp_data_o,

    output logic               rd_fault_valid_o,
    output logic [RhSlotW-1:0] rd_fault_slot_o,
    output logic [        3:0] rd_fault_unit_o,
    output logic               rd_idle_o,
    output logic [RhSlots-1:0] rd_pending_o,

    // write multiplexer
    input  logic        [3:0] wr_req_valid_i,
    output logic        [3:0] wr_req_ready_o,
    input  rh_mem_req_t [3:0] wr_req_i,

    input  logic [3:0]                wr_data_valid_i,
    output logic [3:0]                wr_data_ready_o,
    input  logic [3:0][ BeatBits-1:0] wr_data_i,
    input  logic [3:0][BeatBytes-1:0] wr_strb_i,
    input  logic [3:0]                wr_last_i,

    output logic       [3:0] wr_rsp_valid_o,
    output rh_wr_rsp_t       wr_rsp_o,

    output logic               wr_fault_valid_o,
    output logic [RhSlotW-1:0] wr_fault_slot_o,
    output logic [        3:0] wr_fault_unit_o,
    output logic               wr_idle_o,

    // shared
    input rh_slot_windows_t [RhSlots-1:0] windows_i,

    output syn_axi_req_t axi_req_o,
    input  syn_axi_rsp_t axi_rsp_i
);

  syn_axi_req_t rd_axi_req;
  syn_axi_req_t wr_axi_req;

  rh_host #(
      .Cfg       (Cfg),
      .axil_req_t(syn_axil_req_t),
      .axil_rsp_t(syn_axil_rsp_t)
  ) u_host (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .irq_o          (irq_o),
      .rd_req_valid_o (host_rd_req_valid_o),
      .rd_req_ready_i (host_rd_req_ready_i),
      .rd_req_o       (host_rd_req_o),
      .rd_rsp_valid_i (host_rd_rsp_valid_i),
      .rd_rsp_i       (host_rd_rsp_i),
      .rd_data_i      (host_rd_data_i),
      .wr_req_valid_o (host_wr_req_valid_o),
      .wr_req_ready_i (host_wr_req_ready_i),
      .wr_req_o       (host_wr_req_o),
      .wr_data_valid_o(host_wr_data_valid_o),
      .wr_data_ready_i(host_wr_data_ready_i),
      .wr_data_o      (host_wr_data_o),
      .wr_strb_o      (host_wr_strb_o),
      .wr_data_last_o (host_wr_data_last_o),
      .wr_rsp_valid_i (host_wr_rsp_valid_i),
      .wr_rsp_i       (host_wr_rsp_i),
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

  rh_axi_rd_mux #(
      .Cfg      (Cfg),
      .axi_req_t(syn_axi_req_t),
      .axi_rsp_t(syn_axi_rsp_t)
  ) u_rd_mux (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (rd_req_valid_i),
      .req_ready_o   (rd_req_ready_o),
      .req_i         (rd_req_i),
      .rsp_valid_o   (rd_rsp_valid_o),
      .rsp_o         (rd_rsp_o),
      .rsp_data_o    (rd_rsp_data_o),
      .windows_i     (windows_i),
      .fault_valid_o (rd_fault_valid_o),
      .fault_slot_o  (rd_fault_slot_o),
      .fault_unit_o  (rd_fault_unit_o),
      .axi_req_o     (rd_axi_req),
      .axi_rsp_i     (axi_rsp_i),
      .idle_o        (rd_idle_o),
      .slot_pending_o(rd_pending_o)
  );

  rh_axi_wr_mux #(
      .Cfg      (Cfg),
      .axi_req_t(syn_axi_req_t),
      .axi_rsp_t(syn_axi_rsp_t)
  ) u_wr_mux (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (wr_req_valid_i),
      .req_ready_o  (wr_req_ready_o),
      .req_i        (wr_req_i),
      .data_valid_i (wr_data_valid_i),
      .data_ready_o (wr_data_ready_o),
      .data_i       (wr_data_i),
      .strb_i       (wr_strb_i),
      .last_i       (wr_last_i),
      .rsp_valid_o  (wr_rsp_valid_o),
      .rsp_o        (wr_rsp_o),
      .windows_i    (windows_i),
      .fault_valid_o(wr_fault_valid_o),
      .fault_slot_o (wr_fault_slot_o),
      .fault_unit_o (wr_fault_unit_o),
      .axi_req_o    (wr_axi_req),
      .axi_rsp_i    (axi_rsp_i),
      .idle_o       (wr_idle_o)
  );

  // each multiplexer drives only its own channels
  always_comb begin
    axi_req_o          = wr_axi_req;
    axi_req_o.ar       = rd_axi_req.ar;
    axi_req_o.ar_valid = rd_axi_req.ar_valid;
    axi_req_o.r_ready  = rd_axi_req.r_ready;
  end

endmodule
