module rh_ram_1p #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  if (Depth < 2) begin : gen_bad_depth
    $error("rh_ram_1p needs Depth >= 2");
  end

  logic [Width-1:0] storage_q[Depth];

  // a write leaves the read register unchanged
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        storage_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= storage_q[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Depth)
  else $error("rh_ram_1p: address out of range");
`endif

endmodule
