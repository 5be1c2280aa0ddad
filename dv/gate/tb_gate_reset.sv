`timescale 1ns / 1ps

// Every flop of the netlist starts at X. Inputs are held at known values while the reset is
// applied, and every control output must be known from the second edge in reset onwards.
module tb_gate_reset;

  parameter int ResetCycles = 8;
  parameter int RunCycles = 200;

  reg  clk_i = 1'b0;
  reg  rst_ni = 1'b0;

  // register port
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;

  // memory master
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire irq_o;

  always #1.25 clk_i = ~clk_i;

  rh_top_flat u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_axil_awaddr (12'd0),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (12'd0),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (),
      .s_axil_rresp  (),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     ('0),
      .m_axi_bresp   (2'd0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   (2'd0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .irq_o         (irq_o)
  );

  wire [10:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq_o
  };

  integer cycle = 0;
  integer unknown_cycles = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle >= 2 && ^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      if (unknown_cycles <= 10) begin
        $display("cycle %0d reset %b: control outputs %b", cycle, rst_ni, control);
      end
    end
  end

  initial begin
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (RunCycles) @(posedge clk_i);

    $display("control outputs after reset: %b", control);
    if (unknown_cycles != 0) begin
      $display("FAIL tb_gate_reset: control outputs unknown in %0d cycles", unknown_cycles);
      $fatal(1);
    end
    // idle after reset: no request or response, no interrupt, and both response readies high
    if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || s_axil_bvalid || s_axil_rvalid ||
        irq_o || !m_axi_bready || !m_axi_rready) begin
      $display("FAIL tb_gate_reset: control outputs %b are not those of an idle block", control);
      $fatal(1);
    end
    $display("PASS tb_gate_reset: control outputs known from cycle 2 in reset to cycle %0d", cycle);
    $finish;
  end

endmodule
