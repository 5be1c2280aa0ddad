module rh_mtree_select #(
    parameter int unsigned Lanes = 4,
    parameter int unsigned KeyW  = 80
) (
    input  logic [          Lanes-1:0][KeyW-1:0] a_keys_i,
    input  logic [          Lanes-1:0][KeyW-1:0] b_keys_i,
    output logic [$clog2(Lanes+1)-1:0]           take_a_o,
    output logic [          Lanes-1:0]           a_first_o
);

  localparam int unsigned TakeW = $clog2(Lanes + 1);

  // one rank of cross compares
  for (genvar i = 0; i < Lanes; i++) begin : gen_compare
    assign a_first_o[i] = a_keys_i[i] < b_keys_i[Lanes-1-i];
  end

  // the compare vector is a thermometer, so the first zero is the count
  always_comb begin
    take_a_o = TakeW'(Lanes);
    for (int i = Lanes - 1; i >= 0; i--) begin
      if (!a_first_o[i]) begin
        take_a_o = TakeW'(i);
      end
    end
  end

endmodule
