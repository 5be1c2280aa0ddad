module rh_fetch_row_select #(
    parameter int unsigned Leaves = 32,
    parameter int unsigned Width  = 512
) (
    input logic clk_i,

    input logic [$clog2(Leaves)-1:0] leaf_i,
    input logic                      parity_i,

    input  logic [Leaves-1:0][1:0][Width-1:0] rows_i,
    output logic [ Width-1:0]                 row_o
);

  localparam int unsigned LeafW = $clog2(Leaves);

  // source, decoded one-hot in the grant cycle
  logic [Leaves-1:0][1:0] pick_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Leaves; i++) begin
      for (int unsigned q = 0; q < 2; q++) begin
        pick_q[i][q] <= leaf_i == LeafW'(i) && parity_i == q[0];
      end
    end
  end

  // and-or select of the row read in the cycle after the grant
  logic [Width-1:0] row;

  always_comb begin
    row = '0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      for (int unsigned q = 0; q < 2; q++) begin
        row = row | {Width{pick_q[i][q]}} & rows_i[i][q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_o <= row;
  end

endmodule
