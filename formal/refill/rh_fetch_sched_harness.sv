module rh_fetch_sched_harness
  import rh_pkg::*;
#(
    parameter  int unsigned Leaves     = 4,
    parameter  int unsigned Bound      = Leaves,
    parameter  int unsigned CycleBound = Leaves * (3 + (($clog2(Leaves) + 1) / 2)),
    localparam int unsigned IdxW       = $clog2(Leaves)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Leaves-1:0]                elig_i,
    input logic [Leaves-1:0]                urgent_i,
    input logic [Leaves-1:0][RhPrefixW-1:0] key_i,
    input logic                             bus_ready_i
);

  localparam int unsigned WaitW = $clog2(Bound + 2);
  localparam int unsigned CycleW = $clog2(CycleBound + 2);

  logic            pick_valid;
  logic [IdxW-1:0] pick_idx;
  logic            take;

  rh_fetch_sched #(
      .Leaves(Leaves),
      .KeyW  (RhPrefixW)
  ) u_sched (
      .clk_i,
      .rst_ni,
      .elig_i      (elig_i),
      .urgent_i    (urgent_i),
      .key_i       (key_i),
      .take_i      (take),
      .take_idx_i  (pick_idx),
      .pick_valid_o(pick_valid),
      .pick_idx_o  (pick_idx)
  );

  // the leaf applies an issue one cycle late, which shows only in its eligibility, and that is
  // free here
  rh_fetch_issue_model #(
      .Leaves(Leaves)
  ) u_issue (
      .clk_i,
      .rst_ni,
      .elig_i      (elig_i),
      .pick_valid_i(pick_valid),
      .pick_idx_i  (pick_idx),
      .bus_ready_i (bus_ready_i),
      .take_o      (take)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // harness books, shared with the concurrent checker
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
      .take_i     (take),
      .take_idx_i (pick_idx),
      .bus_ready_i(bus_ready_i),
      .elig_seen_o(elig_seen),
      .stale_o    (stale),
      .steady_o   (steady),
      .wait_o     (wait_count),
      .cycles_o   (cycles)
  );

  always_comb begin
    if (rst_ni) begin
      assert (pick_valid == elig_seen);
      assert (!take || !stale);
      for (int l = 0; l < Leaves; l++) begin
        assert (wait_count[l] < WaitW'(Bound));
        if (steady) begin
          assert (cycles[l] < CycleW'(CycleBound));
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_ni) begin
      cover (wait_count[0] == WaitW'(Bound - 1));
      cover (steady && cycles[0] == CycleW'(CycleBound - 1));
    end
  end

endmodule
