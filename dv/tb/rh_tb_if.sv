interface rh_tb_if
  import rh_tb_pkg::*;
(
    input logic clk
);

  logic rst_n;
  rh_axil_req_t req;
  rh_axil_rsp_t rsp;
  logic irq;

  clocking cb @(posedge clk);
    default input #1step output #0;
    input rsp;
    input irq;
    output req;
  endclocking

endinterface
