module rh_gated_reg #(
    parameter type T = logic
) (
    input logic clk_i,

    input  logic enable_i,
    input  T     data_i,
    output T     data_o
);

`ifdef RH_ASAP7_MACROS
  // the integrated gate is on the platform's dont-use list, which keeps synthesis from choosing
  // it but leaves this instance in place
  logic gated_clk;

  ICGx1_ASAP7_75t_R u_gate (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );

  always_ff @(posedge gated_clk) begin
    data_o <= data_i;
  end
`else
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      data_o <= data_i;
    end
  end
`endif

endmodule
