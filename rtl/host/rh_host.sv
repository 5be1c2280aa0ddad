module rh_host
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type axil_req_t = logic,
    parameter type axil_rsp_t = logic,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    localparam int unsigned BeatBytes = rh_beat_bytes(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  axil_req_t reg_req_i,
    output axil_rsp_t reg_rsp_o,
    output logic      irq_o,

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

  localparam int unsigned IndexW = 16;

  logic [                         1:0]              ring_enable;
  logic [                         1:0][RhAddrW-1:0] ring_base;
  logic [                         1:0][ IndexW-1:0] ring_head;
  logic [                         1:0][ IndexW-1:0] ring_tail;
  logic [                         1:0]              ring_advance;
  logic [                         1:0]              ring_stop;
  logic                                             cring_enable;
  logic [RhAddrW-1:$clog2(RhCplBytes)]              cring_base;
  logic [                  IndexW-1:0]              cring_tail;
  logic                                             cring_full;
  logic                                             cring_advance;
  logic                                             cring_stop;
  logic                                             cring_attempt;
  logic [                         1:0]              ring_reading;
  logic                                             ring_busy;
  logic                                             cpl_busy;

  rh_host_regs #(
      .Cfg       (Cfg),
      .IndexW    (IndexW),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) i_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .irq_o          (irq_o),
      .ring_enable_o  (ring_enable),
      .ring_base_o    (ring_base),
      .ring_head_o    (ring_head),
      .ring_tail_o    (ring_tail),
      .ring_advance_i (ring_advance),
      .ring_stop_i    (ring_stop),
      .cring_enable_o (cring_enable),
      .cring_base_o   (cring_base),
      .cring_tail_o   (cring_tail),
      .cring_full_o   (cring_full),
      .cring_advance_i(cring_advance),
      .cring_stop_i   (cring_stop),
      .cring_attempt_i(cring_attempt),
      .ring_reading_i (ring_reading),
      .abort_valid_o  (abort_valid_o),
      .abort_tag_o    (abort_tag_o),
      .abort_miss_i   (abort_miss_i),
      .global_o       (global_o),
      .slots_busy_i   (slots_busy_i),
      .mem_idle_i     (mem_idle_i),
      .engine_busy_i  (ring_busy || cpl_busy),
      .perf_records_i (perf_records_i),
      .perf_wr_idle_i (perf_wr_idle_i)
  );

  rh_host_ring #(
      .Cfg   (Cfg),
      .IndexW(IndexW)
  ) i_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_enable_i (ring_enable),
      .ring_base_i   (ring_base),
      .ring_head_i   (ring_head),
      .ring_tail_i   (ring_tail),
      .ring_advance_o(ring_advance),
      .ring_stop_o   (ring_stop),
      .ring_reading_o(ring_reading),
      .slot_free_i   (slot_free_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .rd_data_i     (rd_data_i),
      .desc_valid_o  (desc_valid_o),
      .desc_ready_i  (desc_ready_i),
      .desc_o        (desc_o),
      .busy_o        (ring_busy)
  );

  rh_host_cpl #(
      .Cfg   (Cfg),
      .IndexW(IndexW)
  ) i_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cring_enable_i (cring_enable),
      .cring_base_i   (cring_base),
      .cring_tail_i   (cring_tail),
      .cring_full_i   (cring_full),
      .cring_advance_o(cring_advance),
      .cring_stop_o   (cring_stop),
      .cring_attempt_o(cring_attempt),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_ready_o    (cpl_ready_o),
      .cpl_i          (cpl_i),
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
      .busy_o         (cpl_busy)
  );

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) !rst_ni |-> !rd_req_valid_o && !wr_req_valid_o &&
                                               !wr_data_valid_o && !desc_valid_o &&
                                               !cpl_ready_o && !abort_valid_o)
  else $error("rh_host: handshake output high in reset");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
