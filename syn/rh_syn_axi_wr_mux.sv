`include "rh_axi_typedef.svh"

// rh_axi_wr_mux alone with the AXI types and the slot hold of rh_top bound for its configuration.
// Only the write channels are ports, because the read channels of the structs are tied off or
// unread. The structs are declared inside because they follow the bus width, and the channel ports
// are vectors of their widths.
module rh_syn_axi_wr_mux
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    localparam int unsigned BeatBytes = rh_beat_bytes(Cfg),
    // channel widths of RH_AXI_TYPEDEF
    localparam int unsigned AwBits = RhAxiIdW + RhAddrW + 20,
    localparam int unsigned WBits = BeatBits + BeatBytes + 1,
    localparam int unsigned BBits = RhAxiIdW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [3:0] req_valid_i,
    output logic        [3:0] req_ready_o,
    input  rh_mem_req_t [3:0] req_i,

    input  logic [3:0]                data_valid_i,
    output logic [3:0]                data_ready_o,
    input  logic [3:0][ BeatBits-1:0] data_i,
    input  logic [3:0][BeatBytes-1:0] strb_i,
    input  logic [3:0]                last_i,

    output logic       [3:0] rsp_valid_o,
    output rh_wr_rsp_t       rsp_o,

    input rh_slot_windows_t [RhSlots-1:0] windows_i,

    output logic               fault_valid_o,
    output logic [RhSlotW-1:0] fault_slot_o,
    output logic [        3:0] fault_unit_o,

    output logic [AwBits-1:0] aw_o,
    output logic              aw_valid_o,
    input  logic              aw_ready_i,
    output logic [ WBits-1:0] w_o,
    output logic              w_valid_o,
    input  logic              w_ready_i,
    input  logic [ BBits-1:0] b_i,
    input  logic              b_valid_i,
    output logic              b_ready_o,

    output logic idle_o
);

  `RH_AXI_TYPEDEF(syn_wr_axi, RhAddrW, RhAxiIdW, BeatBits)

  // port widths against the structs
  if ($bits(syn_wr_axi_ax_t) != AwBits) begin : gen_aw_width_error
    $error("aw_o is not as wide as its struct");
  end
  if ($bits(syn_wr_axi_w_t) != WBits) begin : gen_w_width_error
    $error("w_o is not as wide as its struct");
  end
  if ($bits(syn_wr_axi_b_t) != BBits) begin : gen_b_width_error
    $error("b_i is not as wide as its struct");
  end

  syn_wr_axi_req_t axi_req;
  syn_wr_axi_rsp_t axi_rsp;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready  = w_ready_i;
    axi_rsp.b        = b_i;
    axi_rsp.b_valid  = b_valid_i;
  end

  rh_axi_wr_mux #(
      .Cfg      (Cfg),
      .axi_req_t(syn_wr_axi_req_t),
      .axi_rsp_t(syn_wr_axi_rsp_t),
      .SlotHold (~(4'b0001 << WrClientWrite))
  ) u_wr_mux (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .data_valid_i (data_valid_i),
      .data_ready_o (data_ready_o),
      .data_i       (data_i),
      .strb_i       (strb_i),
      .last_i       (last_i),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o),
      .windows_i    (windows_i),
      .fault_valid_o(fault_valid_o),
      .fault_slot_o (fault_slot_o),
      .fault_unit_o (fault_unit_o),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .idle_o       (idle_o)
  );

  assign aw_o       = axi_req.aw;
  assign aw_valid_o = axi_req.aw_valid;
  assign w_o        = axi_req.w;
  assign w_valid_o  = axi_req.w_valid;
  assign b_ready_o  = axi_req.b_ready;

endmodule
