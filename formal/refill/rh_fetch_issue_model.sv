module rh_fetch_issue_model #(
    parameter  int unsigned Leaves = 4,
    localparam int unsigned IdxW   = $clog2(Leaves)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Leaves-1:0] elig_i,
    input logic              pick_valid_i,
    input logic [  IdxW-1:0] pick_idx_i,
    input logic              bus_ready_i,

    output logic take_o
);

  // same formula and registers as the issue logic of rh_fetch and the offer of rh_fetch_leaf
  localparam int unsigned SchedLatency = 2 + (IdxW + 1) / 2;
  localparam int unsigned CoolW = $clog2(SchedLatency + 1);

  // offers, registered in each leaf
  logic [Leaves-1:0] offer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
    end else begin
      offer_q <= elig_i;
    end
  end

  // bus_ready_i stands for a free burst slot and a free or draining read request register
  logic [CoolW-1:0] cool_q;

  assign take_o = bus_ready_i && pick_valid_i && cool_q == '0 && offer_q[pick_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cool_q <= '0;
    end else if (take_o) begin
      cool_q <= CoolW'(SchedLatency);
    end else if (cool_q != '0) begin
      cool_q <= cool_q - 1'b1;
    end
  end

endmodule
