`include "rh_axi_typedef.svh"

// rh_axi_rd_mux alone with the AXI types and the slot hold of rh_top bound for its configuration.
// Only the read channels are ports, because the write channels of the structs are tied off or
// unread. The structs are declared inside because they follow the bus width, and the channel ports
// are vectors of their widths.
module rh_syn_axi_rd_mux
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    // channel widths of RH_AXI_TYPEDEF
    localparam int unsigned ArBits = RhAxiIdW + RhAddrW + 20,
    localparam int unsigned RBits = RhAxiIdW + BeatBits + 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [3:0] req_valid_i,
    output logic        [3:0] req_ready_o,
    input  rh_mem_req_t [3:0] req_i,

    output logic       [         3:0] rsp_valid_o,
    output rh_rd_rsp_t                rsp_o,
    output logic       [BeatBits-1:0] rsp_data_o,

    input rh_slot_windows_t [RhSlots-1:0] windows_i,

    output logic               fault_valid_o,
    output logic [RhSlotW-1:0] fault_slot_o,
    output logic [        3:0] fault_unit_o,

    output logic [ArBits-1:0] ar_o,
    output logic              ar_valid_o,
    input  logic              ar_ready_i,
    input  logic [ RBits-1:0] r_i,
    input  logic              r_valid_i,
    output logic              r_ready_o,

    output logic               idle_o,
    output logic [RhSlots-1:0] slot_pending_o
);

  `RH_AXI_TYPEDEF(syn_rd_axi, RhAddrW, RhAxiIdW, BeatBits)

  // port widths against the structs
  if ($bits(syn_rd_axi_ax_t) != ArBits) begin : gen_ar_width_error
    $error("ar_o is not as wide as its struct");
  end
  if ($bits(syn_rd_axi_r_t) != RBits) begin : gen_r_width_error
    $error("r_i is not as wide as its struct");
  end

  syn_rd_axi_req_t axi_req;
  syn_rd_axi_rsp_t axi_rsp;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.r        = r_i;
    axi_rsp.r_valid  = r_valid_i;
  end

  rh_axi_rd_mux #(
      .Cfg      (Cfg),
      .axi_req_t(syn_rd_axi_req_t),
      .axi_rsp_t(syn_rd_axi_rsp_t),
      .SlotHold (~(4'b0001 << RdClientFetch))
  ) u_rd_mux (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready_o),
      .req_i         (req_i),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .rsp_data_o    (rsp_data_o),
      .windows_i     (windows_i),
      .fault_valid_o (fault_valid_o),
      .fault_slot_o  (fault_slot_o),
      .fault_unit_o  (fault_unit_o),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .idle_o        (idle_o),
      .slot_pending_o(slot_pending_o)
  );

  assign ar_o       = axi_req.ar;
  assign ar_valid_o = axi_req.ar_valid;
  assign r_ready_o  = axi_req.r_ready;

endmodule
