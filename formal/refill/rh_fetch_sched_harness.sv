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

  localparam int unsigned Latency = 1 + (IdxW + 1) / 2;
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

  // steady while the bus has taken every issue and no leaf has lost its eligibility outside the two
  // cycles after its own issue, in which the leaf applies it
  logic [Leaves-1:0] elig_q;
  logic [Leaves-1:0] taken_q;
  logic [Leaves-1:0] taken_before_q;
  logic [Leaves-1:0] taken;
  logic [Leaves-1:0] withdrawn;
  logic              steady_q;

  for (genvar l = 0; l < Leaves; l++) begin : gen_taken
    assign taken[l] = take && pick_idx == IdxW'(l);
    assign withdrawn[l] = elig_q[l] && !elig_i[l] && !taken_q[l] && !taken_before_q[l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q         <= '0;
      taken_q        <= '0;
      taken_before_q <= '0;
      steady_q       <= 1'b1;
    end else begin
      elig_q         <= elig_i;
      taken_q        <= taken;
      taken_before_q <= taken_q;
      if (!bus_ready_i || withdrawn != '0) begin
        steady_q <= 1'b0;
      end
    end
  end

  // eligibility as the pick sees it, Latency cycles late. A sample taken in the cycle of an issue
  // or in the next one predates the leaf's update.
  logic               take_q;
  logic [Latency-1:0] any_elig_q;
  logic [Latency-1:0] stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q     <= 1'b0;
      any_elig_q <= '0;
      stale_q    <= '0;
    end else begin
      take_q     <= take;
      any_elig_q <= {any_elig_q[Latency-2:0], |elig_i};
      stale_q    <= {stale_q[Latency-2:0], take || take_q};
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (pick_valid == any_elig_q[Latency-1]);
      assert (!take || !stale_q[Latency-1]);
    end
  end

  // decisions taken by other leaves, and cycles, while a starved leaf waits
  logic [Leaves-1:0]             waiting;
  logic [Leaves-1:0][ WaitW-1:0] wait_q;
  logic [Leaves-1:0][CycleW-1:0] cycles_q;

  for (genvar l = 0; l < Leaves; l++) begin : gen_leaf
    assign waiting[l] = elig_i[l] && urgent_i[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[l]   <= '0;
        cycles_q[l] <= '0;
      end else if (!waiting[l] || taken[l]) begin
        wait_q[l]   <= '0;
        cycles_q[l] <= '0;
      end else begin
        if (take && wait_q[l] != '1) begin
          wait_q[l] <= wait_q[l] + 1'b1;
        end
        if (cycles_q[l] != '1) begin
          cycles_q[l] <= cycles_q[l] + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (wait_q[l] < WaitW'(Bound));
        if (steady_q) begin
          assert (cycles_q[l] < CycleW'(CycleBound));
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_ni) begin
      cover (wait_q[0] == WaitW'(Bound - 1));
      cover (steady_q && cycles_q[0] == CycleW'(CycleBound - 1));
    end
  end

endmodule
