module rh_mtree_shift #(
    parameter type T = logic,
    parameter int unsigned Count = 2,
    parameter int unsigned AmountW = 1,
    parameter bit Up = 1'b0,
    parameter int unsigned OutCount = Count
) (
    input  T     [   Count-1:0] data_i,
    input  logic [ AmountW-1:0] amount_i,
    output T     [OutCount-1:0] data_o
);

  // one stage per amount bit, so the muxes select whole elements and never single bits
  T [AmountW:0][Count-1:0] stage;

  assign stage[0] = data_i;

  // up moves element p to p + amount, down moves it to p - amount
  for (genvar k = 0; k < AmountW; k++) begin : gen_stage
    for (genvar p = 0; p < Count; p++) begin : gen_position
      if (Up && p >= 2 ** k) begin : gen_up
        assign stage[k+1][p] = amount_i[k] ? stage[k][p-2**k] : stage[k][p];
      end else if (!Up && p + 2 ** k < Count) begin : gen_down
        assign stage[k+1][p] = amount_i[k] ? stage[k][p+2**k] : stage[k][p];
      end else begin : gen_fill
        assign stage[k+1][p] = amount_i[k] ? '0 : stage[k][p];
      end
    end
  end

  assign data_o = stage[AmountW][OutCount-1:0];

endmodule
