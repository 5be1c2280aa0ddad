module rh_fetch_sched_books #(
    parameter  int unsigned Leaves     = 4,
    parameter  int unsigned Bound      = Leaves,
    parameter  int unsigned CycleBound = Leaves * (3 + (($clog2(Leaves) + 1) / 2)),
    localparam int unsigned IdxW       = $clog2(Leaves),
    localparam int unsigned WaitW      = $clog2(Bound + 2),
    localparam int unsigned CycleW     = $clog2(CycleBound + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Leaves-1:0] elig_i,
    input logic [Leaves-1:0] urgent_i,
    input logic              take_i,
    input logic [  IdxW-1:0] take_idx_i,
    input logic              bus_ready_i,

    output logic                          elig_seen_o,
    output logic                          stale_o,
    output logic                          steady_o,
    output logic [Leaves-1:0][ WaitW-1:0] wait_o,
    output logic [Leaves-1:0][CycleW-1:0] cycles_o
);

  localparam int unsigned Latency = 1 + (IdxW + 1) / 2;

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
      take_q     <= take_i;
      any_elig_q <= {any_elig_q[Latency-2:0], |elig_i};
      stale_q    <= {stale_q[Latency-2:0], take_i || take_q};
    end
  end

  assign elig_seen_o = any_elig_q[Latency-1];
  assign stale_o     = stale_q[Latency-1];

  // steady while the bus has taken every issue and no leaf has lost its eligibility outside the two
  // cycles after its own issue, in which the leaf applies it
  logic [Leaves-1:0] elig_q;
  logic [Leaves-1:0] taken_q;
  logic [Leaves-1:0] taken_before_q;
  logic [Leaves-1:0] taken;
  logic [Leaves-1:0] withdrawn;
  logic              steady_q;

  for (genvar l = 0; l < Leaves; l++) begin : gen_taken
    assign taken[l] = take_i && take_idx_i == IdxW'(l);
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

  assign steady_o = steady_q;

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
        if (take_i && wait_q[l] != '1) begin
          wait_q[l] <= wait_q[l] + 1'b1;
        end
        if (cycles_q[l] != '1) begin
          cycles_q[l] <= cycles_q[l] + 1'b1;
        end
      end
    end
  end

  assign wait_o   = wait_q;
  assign cycles_o = cycles_q;

endmodule
