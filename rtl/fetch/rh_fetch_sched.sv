module rh_fetch_sched #(
    parameter int unsigned Leaves = 32,
    parameter int unsigned KeyW   = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Leaves-1:0]           elig_i,
    input logic [Leaves-1:0]           urgent_i,
    input logic [Leaves-1:0][KeyW-1:0] key_i,

    input logic                      take_i,
    input logic [$clog2(Leaves)-1:0] take_idx_i,

    output logic                      pick_valid_o,
    output logic [$clog2(Leaves)-1:0] pick_idx_o
);

  localparam int unsigned IdxW = $clog2(Leaves);
  localparam int unsigned Levels = IdxW;

  // an urgent leaf compares as class 0 with a zero key; the rank breaks ties round robin
  typedef struct packed {
    logic            valid;
    logic            normal;
    logic [KeyW-1:0] key;
    logic [IdxW-1:0] rank;
    logic [IdxW-1:0] idx;
  } cand_t;

  function automatic cand_t better(cand_t a, cand_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    if ({a.normal, a.key, a.rank} <= {b.normal, b.key, b.rank}) return a;
    return b;
  endfunction

  logic [IdxW-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IdxW'(Leaves - 1);
    end else if (take_i) begin
      last_q <= take_idx_i;
    end
  end

  // level 0 is registered; every second level and the last level are registered too
  cand_t leaf_q[Leaves];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Leaves; i++) begin
        leaf_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Leaves; i++) begin
        leaf_q[i].valid  <= elig_i[i];
        leaf_q[i].normal <= !urgent_i[i];
        leaf_q[i].key    <= urgent_i[i] ? '0 : key_i[i];
        leaf_q[i].rank   <= IdxW'(i) - last_q - 1'b1;
        leaf_q[i].idx    <= IdxW'(i);
      end
    end
  end

  for (genvar k = 1; k <= Levels; k++) begin : gen_level
    localparam int unsigned Width = Leaves >> k;
    cand_t prev[2*Width];
    cand_t node[  Width];

    if (k == 1) begin : gen_first
      assign prev = leaf_q;
    end else begin : gen_next
      assign prev = gen_level[k-1].node;
    end

    if (k % 2 == 0 || k == Levels) begin : gen_reg
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int unsigned i = 0; i < Width; i++) begin
            node[i] <= '0;
          end
        end else begin
          for (int unsigned i = 0; i < Width; i++) begin
            node[i] <= better(prev[2*i], prev[2*i+1]);
          end
        end
      end
    end else begin : gen_comb
      always_comb begin
        for (int unsigned i = 0; i < Width; i++) begin
          node[i] = better(prev[2*i], prev[2*i+1]);
        end
      end
    end
  end

  assign pick_valid_o = gen_level[Levels].node[0].valid;
  assign pick_idx_o   = gen_level[Levels].node[0].idx;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> 32'(take_idx_i) < Leaves)
  else $error("rh_fetch_sched: take of a leaf out of range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
