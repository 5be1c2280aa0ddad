module rh_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64
) (
    input logic clk_i,

    input logic                     we_i,
    input logic [$clog2(Depth)-1:0] waddr_i,
    input logic [        Width-1:0] wdata_i,

    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  if (Depth < 2) begin : gen_bad_depth
    $error("rh_ram_1r1w needs Depth >= 2");
  end

  logic [Width-1:0] storage_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      storage_q[waddr_i] <= wdata_i;
    end
  end

  // a read of the address being written returns the old word
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= storage_q[raddr_i];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
  else $error("rh_ram_1r1w: write address out of range");

  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
  else $error("rh_ram_1r1w: read address out of range");
`endif

endmodule
