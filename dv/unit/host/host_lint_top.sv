`include "rh_axi_typedef.svh"

module host_lint_top
  import rh_pkg::*;
#(
    parameter int unsigned Lanes = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: Lanes, max_key: 40};
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);

  `RH_AXI_TYPEDEF(axi, RhAddrW, RhAxiIdW, BeatBits)
  `RH_AXIL_TYPEDEF(axil, 12)

  // verilator lint_off UNDRIVEN
  // verilator lint_off UNUSEDSIGNAL
  // inputs stay undriven and outputs unread: this wrapper only elaborates the units
  rh_mem_req_t      [         3:0]                 rd_req;
  logic             [         3:0]                 rd_req_valid;
  logic             [         3:0]                 rd_req_ready;
  logic             [         3:0]                 rd_rsp_valid;
  rh_rd_rsp_t                                      rd_rsp;
  logic             [BeatBits-1:0]                 rd_data;
  rh_mem_req_t      [         3:0]                 wr_req;
  logic             [         3:0]                 wr_req_valid;
  logic             [         3:0]                 wr_req_ready;
  logic             [         3:0]                 wr_data_valid;
  logic             [         3:0]                 wr_data_ready;
  logic             [         3:0][  BeatBits-1:0] wr_data;
  logic             [         3:0][BeatBits/8-1:0] wr_strb;
  logic             [         3:0]                 wr_last;
  logic             [         3:0]                 wr_rsp_valid;
  rh_wr_rsp_t                                      wr_rsp;
  rh_slot_windows_t [ RhSlots-1:0]                 windows;
  logic             [         1:0]                 fault_valid;
  logic             [         1:0][   RhSlotW-1:0] fault_slot;
  logic             [         1:0][           3:0] fault_unit;
  logic             [ RhSlots-1:0]                 rd_pending;
  logic             [         1:0]                 idle;
  axi_req_t                                        rd_axi_req;
  axi_rsp_t                                        rd_axi_rsp;
  axi_req_t                                        wr_axi_req;
  axi_rsp_t                                        wr_axi_rsp;
  axil_req_t                                       reg_req;
  axil_rsp_t                                       reg_rsp;
  logic                                            irq;
  logic                                            desc_valid;
  logic                                            desc_ready;
  rh_desc_t                                        desc;
  logic                                            slot_free;
  logic                                            cpl_valid;
  logic                                            cpl_ready;
  rh_cpl_t                                         cpl;
  logic                                            abort_valid;
  logic             [        31:0]                 abort_tag;
  logic                                            abort_miss;
  rh_global_t                                      global_settings;
  logic             [ RhSlots-1:0]                 slots_busy;
  logic             [         7:0]                 perf_records;
  logic                                            perf_wr_idle;
  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL

  rh_host #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) i_host (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .irq_o          (irq),
      .rd_req_valid_o (rd_req_valid[0]),
      .rd_req_ready_i (rd_req_ready[0]),
      .rd_req_o       (rd_req[0]),
      .rd_rsp_valid_i (rd_rsp_valid[0]),
      .rd_rsp_i       (rd_rsp),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid[0]),
      .wr_req_ready_i (wr_req_ready[0]),
      .wr_req_o       (wr_req[0]),
      .wr_data_valid_o(wr_data_valid[0]),
      .wr_data_ready_i(wr_data_ready[0]),
      .wr_data_o      (wr_data[0]),
      .wr_strb_o      (wr_strb[0]),
      .wr_data_last_o (wr_last[0]),
      .wr_rsp_valid_i (wr_rsp_valid[0]),
      .wr_rsp_i       (wr_rsp),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .slot_free_i    (slot_free),
      .cpl_valid_i    (cpl_valid),
      .cpl_ready_o    (cpl_ready),
      .cpl_i          (cpl),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_miss_i   (abort_miss),
      .global_o       (global_settings),
      .slots_busy_i   (slots_busy),
      .mem_idle_i     (&idle),
      .perf_records_i (perf_records),
      .perf_wr_idle_i (perf_wr_idle)
  );

  rh_axi_rd_mux #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) i_rd_mux (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (rd_req_valid),
      .req_ready_o   (rd_req_ready),
      .req_i         (rd_req),
      .rsp_valid_o   (rd_rsp_valid),
      .rsp_o         (rd_rsp),
      .rsp_data_o    (rd_data),
      .windows_i     (windows),
      .fault_valid_o (fault_valid[0]),
      .fault_slot_o  (fault_slot[0]),
      .fault_unit_o  (fault_unit[0]),
      .axi_req_o     (rd_axi_req),
      .axi_rsp_i     (rd_axi_rsp),
      .idle_o        (idle[0]),
      .slot_pending_o(rd_pending)
  );

  rh_axi_wr_mux #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) i_wr_mux (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (wr_req_valid),
      .req_ready_o  (wr_req_ready),
      .req_i        (wr_req),
      .data_valid_i (wr_data_valid),
      .data_ready_o (wr_data_ready),
      .data_i       (wr_data),
      .strb_i       (wr_strb),
      .last_i       (wr_last),
      .rsp_valid_o  (wr_rsp_valid),
      .rsp_o        (wr_rsp),
      .windows_i    (windows),
      .fault_valid_o(fault_valid[1]),
      .fault_slot_o (fault_slot[1]),
      .fault_unit_o (fault_unit[1]),
      .axi_req_o    (wr_axi_req),
      .axi_rsp_i    (wr_axi_rsp),
      .idle_o       (idle[1])
  );

endmodule
