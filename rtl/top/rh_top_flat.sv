`include "rh_axi_typedef.svh"

module rh_top_flat
  import rh_pkg::*;
#(
    parameter  int unsigned FanIn  = 32,
    parameter  int unsigned Lanes  = 4,
    parameter  int unsigned MaxKey = 40,
    localparam int unsigned DataW  = Lanes * 128,
    localparam int unsigned StrbW  = Lanes * 16
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // register port
    input  logic [        11:0] s_axil_awaddr,
    input  logic [         2:0] s_axil_awprot,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [        31:0] s_axil_wdata,
    input  logic [         3:0] s_axil_wstrb,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    output logic [         1:0] s_axil_bresp,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    input  logic [        11:0] s_axil_araddr,
    input  logic [         2:0] s_axil_arprot,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    output logic [        31:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    // memory master, write channels
    output logic [RhAxiIdW-1:0] m_axi_awid,
    output logic [ RhAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [   DataW-1:0] m_axi_wdata,
    output logic [   StrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [RhAxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    // memory master, read channels
    output logic [RhAxiIdW-1:0] m_axi_arid,
    output logic [ RhAddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [RhAxiIdW-1:0] m_axi_rid,
    input  logic [   DataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    output logic                irq_o
);

  localparam rh_cfg_t Cfg = '{fan_in: FanIn, lanes: Lanes, max_key: MaxKey};

  `RH_AXI_TYPEDEF(flat_axi, RhAddrW, RhAxiIdW, DataW)
  `RH_AXIL_TYPEDEF(flat_axil, 12)

  flat_axi_req_t  axi_req;
  flat_axi_rsp_t  axi_rsp;
  flat_axil_req_t reg_req;
  flat_axil_rsp_t reg_rsp;

  // register port
  assign reg_req.aw.addr  = s_axil_awaddr;
  assign reg_req.aw.prot  = s_axil_awprot;
  assign reg_req.aw_valid = s_axil_awvalid;
  assign reg_req.w.data   = s_axil_wdata;
  assign reg_req.w.strb   = s_axil_wstrb;
  assign reg_req.w_valid  = s_axil_wvalid;
  assign reg_req.b_ready  = s_axil_bready;
  assign reg_req.ar.addr  = s_axil_araddr;
  assign reg_req.ar.prot  = s_axil_arprot;
  assign reg_req.ar_valid = s_axil_arvalid;
  assign reg_req.r_ready  = s_axil_rready;
  assign s_axil_awready   = reg_rsp.aw_ready;
  assign s_axil_wready    = reg_rsp.w_ready;
  assign s_axil_bresp     = reg_rsp.b_resp;
  assign s_axil_bvalid    = reg_rsp.b_valid;
  assign s_axil_arready   = reg_rsp.ar_ready;
  assign s_axil_rdata     = reg_rsp.r_data;
  assign s_axil_rresp     = reg_rsp.r_resp;
  assign s_axil_rvalid    = reg_rsp.r_valid;

  // write channels
  assign m_axi_awid       = axi_req.aw.id;
  assign m_axi_awaddr     = axi_req.aw.addr;
  assign m_axi_awlen      = axi_req.aw.len;
  assign m_axi_awsize     = axi_req.aw.size;
  assign m_axi_awburst    = axi_req.aw.burst;
  assign m_axi_awcache    = axi_req.aw.cache;
  assign m_axi_awprot     = axi_req.aw.prot;
  assign m_axi_awvalid    = axi_req.aw_valid;
  assign m_axi_wdata      = axi_req.w.data;
  assign m_axi_wstrb      = axi_req.w.strb;
  assign m_axi_wlast      = axi_req.w.last;
  assign m_axi_wvalid     = axi_req.w_valid;
  assign m_axi_bready     = axi_req.b_ready;
  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready  = m_axi_wready;
  assign axi_rsp.b.id     = m_axi_bid;
  assign axi_rsp.b.resp   = m_axi_bresp;
  assign axi_rsp.b_valid  = m_axi_bvalid;

  // read channels
  assign m_axi_arid       = axi_req.ar.id;
  assign m_axi_araddr     = axi_req.ar.addr;
  assign m_axi_arlen      = axi_req.ar.len;
  assign m_axi_arsize     = axi_req.ar.size;
  assign m_axi_arburst    = axi_req.ar.burst;
  assign m_axi_arcache    = axi_req.ar.cache;
  assign m_axi_arprot     = axi_req.ar.prot;
  assign m_axi_arvalid    = axi_req.ar_valid;
  assign m_axi_rready     = axi_req.r_ready;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r.id     = m_axi_rid;
  assign axi_rsp.r.data   = m_axi_rdata;
  assign axi_rsp.r.resp   = m_axi_rresp;
  assign axi_rsp.r.last   = m_axi_rlast;
  assign axi_rsp.r_valid  = m_axi_rvalid;

  rh_top #(
      .Cfg       (Cfg),
      .axi_req_t (flat_axi_req_t),
      .axi_rsp_t (flat_axi_rsp_t),
      .axil_req_t(flat_axil_req_t),
      .axil_rsp_t(flat_axil_rsp_t)
  ) u_top (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq_o)
  );

endmodule
