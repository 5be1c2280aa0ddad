module rh_fetch_sched_props #(
    parameter  int unsigned Leaves     = 32,
    parameter  int unsigned Bound      = Leaves,
    parameter  int unsigned CycleBound = Leaves * (3 + (($clog2(Leaves) + 1) / 2)),
    localparam int unsigned IdxW       = $clog2(Leaves)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Leaves-1:0] elig_i,
    input logic [Leaves-1:0] urgent_i,
    input logic              take_i,
    input logic [  IdxW-1:0] take_idx_i,
    input logic              pick_valid_i,
    input logic              bus_ready_i
);

  localparam int unsigned Latency = 1 + (IdxW + 1) / 2;
  localparam int unsigned WaitW = $clog2(Bound + 2);
  localparam int unsigned CycleW = $clog2(CycleBound + 2);

  logic                          elig_seen;
  logic                          stale;
  logic                          steady;
  logic [Leaves-1:0][ WaitW-1:0] wait_count;
  logic [Leaves-1:0][CycleW-1:0] cycles;

  rh_fetch_sched_books #(
      .Leaves    (Leaves),
      .Bound     (Bound),
      .CycleBound(CycleBound)
  ) u_books (
      .clk_i,
      .rst_ni,
      .elig_i     (elig_i),
      .urgent_i   (urgent_i),
      .take_i     (take_i),
      .take_idx_i (take_idx_i),
      .bus_ready_i(bus_ready_i),
      .elig_seen_o(elig_seen),
      .stale_o    (stale),
      .steady_o   (steady),
      .wait_o     (wait_count),
      .cycles_o   (cycles)
  );

  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_i == elig_seen)
  else $error("rh_fetch_sched_props: pick valid not %0d cycles after eligibility", Latency);

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> !stale)
  else $error("rh_fetch_sched_props: take of a pick made before the last issue was applied");

  for (genvar l = 0; l < Leaves; l++) begin : gen_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_count[l] < WaitW'(Bound))
    else $error("rh_fetch_sched_props: starved leaf %0d passed over %0d times", l, Bound);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      steady |-> cycles[l] < CycleW'(CycleBound))
    else $error("rh_fetch_sched_props: starved leaf %0d waited %0d cycles", l, CycleBound);
  end
  // verilator lint_on SYNCASYNCNET

endmodule
