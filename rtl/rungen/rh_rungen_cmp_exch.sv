module rh_rungen_cmp_exch #(
    parameter type rec_t = logic
) (
    input logic clk_i,

    input  rec_t a_i,
    input  rec_t b_i,
    output rec_t low_o,
    output rec_t high_o
);

  localparam int unsigned RecW = $bits(rec_t);
  localparam int unsigned LowW = RecW / 2;
  localparam int unsigned HighW = RecW - LowW;

  logic upper_greater_q;
  logic upper_equal_q;
  logic lower_greater_q;
  logic swap;

  // the inputs hold for two cycles, so the halves are compared first and swapped next
  always_ff @(posedge clk_i) begin
    upper_greater_q <= a_i[RecW-1-:HighW] > b_i[RecW-1-:HighW];
    upper_equal_q   <= a_i[RecW-1-:HighW] == b_i[RecW-1-:HighW];
    lower_greater_q <= a_i[LowW-1:0] > b_i[LowW-1:0];
  end

  assign swap   = upper_greater_q || (upper_equal_q && lower_greater_q);
  assign low_o  = swap ? b_i : a_i;
  assign high_o = swap ? a_i : b_i;

endmodule
