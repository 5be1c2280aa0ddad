module rh_rungen_bank #(
    parameter  int unsigned Width = 128,
    parameter  int unsigned Depth = 16,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk_i,

    input logic             we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,

    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  typedef logic [Width-1:0] row_t;

  row_t [Depth-1:0] row_q;

  // rows written in place through a clock gate each, so a stored bit needs no hold path
  for (genvar row = 0; row < Depth; row++) begin : gen_row
    rh_gated_reg #(
        .T(row_t)
    ) u_row (
        .clk_i   (clk_i),
        .enable_i(we_i && waddr_i == AddrW'(row)),
        .data_i  (wdata_i),
        .data_o  (row_q[row])
    );
  end

  // read data registered and held until the next read, as behind rh_ram_1r1w
  rh_gated_reg #(
      .T(row_t)
  ) u_read (
      .clk_i   (clk_i),
      .enable_i(re_i),
      .data_i  (row_q[raddr_i]),
      .data_o  (rdata_o)
  );

endmodule
