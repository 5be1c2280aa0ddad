module rh_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [                    N-1:0] req_i,
    input  logic                             take_i,
    output logic [                    N-1:0] gnt_o,
    output logic [$clog2(N > 1 ? N : 2)-1:0] idx_o,
    output logic                             valid_o
);

  localparam int unsigned IdxW = $clog2(N > 1 ? N : 2);

  if (N < 1) begin : gen_bad_size
    $error("rh_rr_arb needs N >= 1");
  end

  function automatic logic [N-1:0] lowest_one(logic [N-1:0] bits);
    logic [N-1:0] one_hot;
    logic         seen;
    one_hot = '0;
    seen    = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      one_hot[i] = bits[i] && !seen;
      seen       = seen || bits[i];
    end
    return one_hot;
  endfunction

  // requesters after the last taken winner
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] masked_req;

  assign masked_req = req_i & mask_q;
  assign valid_o    = |req_i;
  assign gnt_o      = |masked_req ? lowest_one(masked_req) : lowest_one(req_i);

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        idx_o = idx_o | IdxW'(i);
      end
    end
  end

  // an empty mask wraps the search to requester 0
  always_comb begin
    logic seen;
    mask_d = '0;
    seen   = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      mask_d[i] = seen;
      seen      = seen || gnt_o[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (take_i && valid_o) begin
      mask_q <= mask_d;
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("rh_rr_arb: grant not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("rh_rr_arb: grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == |gnt_o)
  else $error("rh_rr_arb: valid disagrees with grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> gnt_o[idx_o])
  else $error("rh_rr_arb: index disagrees with grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o)
  else $error("rh_rr_arb: take without request");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
