module rh_rungen_cmp_exch #(
    parameter int unsigned WordW = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             valid_i,
    input  logic             first_i,
    input  logic [WordW-1:0] a_i,
    input  logic [WordW-1:0] b_i,
    output logic [WordW-1:0] low_o,
    output logic [WordW-1:0] high_o
);

  logic decided_q;
  logic swap_q;
  logic open;
  logic swap;

  // words arrive most significant first, so the pair is ordered by the first word that differs
  // and every word before it is equal on both sides
  assign open   = first_i || !decided_q;
  assign swap   = open ? a_i > b_i : swap_q;
  assign low_o  = swap ? b_i : a_i;
  assign high_o = swap ? a_i : b_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= 1'b0;
      swap_q    <= 1'b0;
    end else if (valid_i && open) begin
      decided_q <= a_i != b_i;
      swap_q    <= a_i > b_i;
    end
  end

endmodule
