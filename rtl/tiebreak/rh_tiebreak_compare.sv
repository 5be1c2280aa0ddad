module rh_tiebreak_compare #(
    parameter int unsigned Width = 12
) (
    input  logic [     31:0]       a_i,
    input  logic [Width-1:0][31:0] b_i,
    output logic [Width-1:0]       less_o,
    output logic [Width-1:0]       differ_o
);

  for (genvar j = 0; j < Width; j++) begin : gen_pair
    assign less_o[j]   = a_i < b_i[j];
    assign differ_o[j] = a_i != b_i[j];
  end

endmodule
