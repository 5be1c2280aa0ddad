// stands in for rh_top in the gate-level build, so the top-level testbench drives the
// synthesized rh_top_flat through its own struct ports
module rh_top
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic,
    parameter type axil_req_t = logic,
    parameter type axil_rsp_t = logic
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axil_req_t reg_req_i,
    output axil_rsp_t reg_rsp_o,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i,
    output logic      irq_o
);

  rh_top_flat u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_axil_awaddr (reg_req_i.aw.addr),
      .s_axil_awprot (reg_req_i.aw.prot),
      .s_axil_awvalid(reg_req_i.aw_valid),
      .s_axil_awready(reg_rsp_o.aw_ready),
      .s_axil_wdata  (reg_req_i.w.data),
      .s_axil_wstrb  (reg_req_i.w.strb),
      .s_axil_wvalid (reg_req_i.w_valid),
      .s_axil_wready (reg_rsp_o.w_ready),
      .s_axil_bresp  (reg_rsp_o.b_resp),
      .s_axil_bvalid (reg_rsp_o.b_valid),
      .s_axil_bready (reg_req_i.b_ready),
      .s_axil_araddr (reg_req_i.ar.addr),
      .s_axil_arprot (reg_req_i.ar.prot),
      .s_axil_arvalid(reg_req_i.ar_valid),
      .s_axil_arready(reg_rsp_o.ar_ready),
      .s_axil_rdata  (reg_rsp_o.r_data),
      .s_axil_rresp  (reg_rsp_o.r_resp),
      .s_axil_rvalid (reg_rsp_o.r_valid),
      .s_axil_rready (reg_req_i.r_ready),
      .m_axi_awid    (axi_req_o.aw.id),
      .m_axi_awaddr  (axi_req_o.aw.addr),
      .m_axi_awlen   (axi_req_o.aw.len),
      .m_axi_awsize  (axi_req_o.aw.size),
      .m_axi_awburst (axi_req_o.aw.burst),
      .m_axi_awcache (axi_req_o.aw.cache),
      .m_axi_awprot  (axi_req_o.aw.prot),
      .m_axi_awvalid (axi_req_o.aw_valid),
      .m_axi_awready (axi_rsp_i.aw_ready),
      .m_axi_wdata   (axi_req_o.w.data),
      .m_axi_wstrb   (axi_req_o.w.strb),
      .m_axi_wlast   (axi_req_o.w.last),
      .m_axi_wvalid  (axi_req_o.w_valid),
      .m_axi_wready  (axi_rsp_i.w_ready),
      .m_axi_bid     (axi_rsp_i.b.id),
      .m_axi_bresp   (axi_rsp_i.b.resp),
      .m_axi_bvalid  (axi_rsp_i.b_valid),
      .m_axi_bready  (axi_req_o.b_ready),
      .m_axi_arid    (axi_req_o.ar.id),
      .m_axi_araddr  (axi_req_o.ar.addr),
      .m_axi_arlen   (axi_req_o.ar.len),
      .m_axi_arsize  (axi_req_o.ar.size),
      .m_axi_arburst (axi_req_o.ar.burst),
      .m_axi_arcache (axi_req_o.ar.cache),
      .m_axi_arprot  (axi_req_o.ar.prot),
      .m_axi_arvalid (axi_req_o.ar_valid),
      .m_axi_arready (axi_rsp_i.ar_ready),
      .m_axi_rid     (axi_rsp_i.r.id),
      .m_axi_rdata   (axi_rsp_i.r.data),
      .m_axi_rresp   (axi_rsp_i.r.resp),
      .m_axi_rlast   (axi_rsp_i.r.last),
      .m_axi_rvalid  (axi_rsp_i.r_valid),
      .m_axi_rready  (axi_req_o.r_ready),
      .irq_o         (irq_o)
  );

endmodule
