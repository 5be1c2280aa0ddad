module rh_jobseq_mul #(
    parameter int unsigned MultiplicandW = 32,
    parameter int unsigned MultiplierW   = 17
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                 start_i,
    input  logic [            MultiplicandW-1:0] multiplicand_i,
    input  logic [              MultiplierW-1:0] multiplier_i,
    output logic                                 done_o,
    output logic [MultiplicandW+MultiplierW-1:0] product_o
);

  localparam int unsigned ProductW = MultiplicandW + MultiplierW;

  logic                   busy_q;
  logic                   done_q;
  logic [   ProductW-1:0] addend_q;
  logic [MultiplierW-1:0] bits_q;
  logic [   ProductW-1:0] product_q;

  assign done_o    = done_q;
  assign product_o = product_q;

  // one multiplier bit per cycle, stops once the remaining bits are zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      addend_q  <= '0;
      bits_q    <= '0;
      product_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q    <= 1'b1;
        addend_q  <= ProductW'(multiplicand_i);
        bits_q    <= multiplier_i;
        product_q <= '0;
      end else if (busy_q) begin
        if (bits_q == '0) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end else begin
          if (bits_q[0]) begin
            product_q <= product_q + addend_q;
          end
          addend_q <= addend_q << 1;
          bits_q   <= bits_q >> 1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q)
  else $error("rh_jobseq_mul: start while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !busy_q)
  else $error("rh_jobseq_mul: done while busy");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
