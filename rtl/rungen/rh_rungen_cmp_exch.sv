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

  logic [RecW-1:0] a_q;
  logic [RecW-1:0] b_q;
  logic            upper_greater_q;
  logic            upper_equal_q;
  logic            lower_greater_q;
  logic            swap;

  // halves compared apart so the full compare spans two stages
  always_ff @(posedge clk_i) begin
    a_q             <= a_i;
    b_q             <= b_i;
    upper_greater_q <= a_i[RecW-1-:HighW] > b_i[RecW-1-:HighW];
    upper_equal_q   <= a_i[RecW-1-:HighW] == b_i[RecW-1-:HighW];
    lower_greater_q <= a_i[LowW-1:0] > b_i[LowW-1:0];
  end

  assign swap = upper_greater_q || (upper_equal_q && lower_greater_q);

  always_ff @(posedge clk_i) begin
    low_o  <= swap ? b_q : a_q;
    high_o <= swap ? a_q : b_q;
  end

endmodule
