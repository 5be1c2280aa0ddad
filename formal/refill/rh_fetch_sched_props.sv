module rh_fetch_sched_props #(
    parameter  int unsigned Leaves = 32,
    parameter  int unsigned Bound  = Leaves,
    localparam int unsigned IdxW   = $clog2(Leaves)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Leaves-1:0] elig_i,
    input logic [Leaves-1:0] urgent_i,
    input logic              take_i,
    input logic [  IdxW-1:0] take_idx_i
);

  localparam int unsigned WaitW = $clog2(Bound + 2);

  // decisions taken by other leaves while a starved leaf waits
  logic [Leaves-1:0]            waiting;
  logic [Leaves-1:0][WaitW-1:0] wait_q;

  for (genvar l = 0; l < Leaves; l++) begin : gen_leaf
    assign waiting[l] = elig_i[l] && urgent_i[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[l] <= '0;
      end else if (!waiting[l] || take_i && take_idx_i == IdxW'(l)) begin
        wait_q[l] <= '0;
      end else if (take_i && wait_q[l] != '1) begin
        wait_q[l] <= wait_q[l] + 1'b1;
      end
    end

    // verilator lint_off SYNCASYNCNET
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting[l] && take_i && wait_q[l] == WaitW'(Bound - 1) |-> take_idx_i == IdxW'(l))
    else $error("rh_fetch_sched_props: starved leaf %0d passed over %0d times", l, Bound);
    // verilator lint_on SYNCASYNCNET
  end

endmodule
