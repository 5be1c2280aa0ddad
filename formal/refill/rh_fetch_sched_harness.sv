module rh_fetch_sched_harness
  import rh_pkg::*;
#(
    parameter  int unsigned Leaves = 4,
    parameter  int unsigned Bound  = Leaves,
    localparam int unsigned IdxW   = $clog2(Leaves)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Leaves-1:0]                elig_i,
    input logic [Leaves-1:0]                urgent_i,
    input logic [Leaves-1:0][RhPrefixW-1:0] key_i,
    input logic                             bus_ready_i
);

  localparam int unsigned Latency = 1 + (IdxW + 1) / 2;
  localparam int unsigned CoolW = $clog2(Latency + 1);
  localparam int unsigned WaitW = $clog2(Bound + 2);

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

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // the caller takes only a current pick of a leaf that is still eligible, and waits out the
  // pipeline after every take, as the issue logic of rh_fetch does
  logic [CoolW-1:0] cool_q;

  assign take = bus_ready_i && pick_valid && cool_q == '0 && elig_i[pick_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cool_q <= '0;
    end else if (take) begin
      cool_q <= CoolW'(Latency);
    end else if (cool_q != '0) begin
      cool_q <= cool_q - 1'b1;
    end
  end

  // decisions taken by other leaves while a starved leaf waits
  logic [Leaves-1:0]            waiting;
  logic [Leaves-1:0][WaitW-1:0] wait_q;

  for (genvar l = 0; l < Leaves; l++) begin : gen_leaf
    assign waiting[l] = elig_i[l] && urgent_i[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[l] <= '0;
      end else if (!waiting[l] || take && pick_idx == IdxW'(l)) begin
        wait_q[l] <= '0;
      end else if (take && wait_q[l] != '1) begin
        wait_q[l] <= wait_q[l] + 1'b1;
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (wait_q[l] < WaitW'(Bound));
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_ni) begin
      cover (wait_q[0] == WaitW'(Bound - 1));
    end
  end

endmodule
