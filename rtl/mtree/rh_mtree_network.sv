module rh_mtree_network #(
    parameter int unsigned Lanes = 4,
    parameter int unsigned KeyW = 80,
    parameter type rec_t = logic,
    parameter type side_t = logic,
    localparam int unsigned Stages = $clog2(2 * Lanes)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          in_valid_i,
    input side_t                         in_side_i,
    input logic  [2*Lanes-1:0][KeyW-1:0] in_keys_i,
    input rec_t  [2*Lanes-1:0]           in_recs_i,

    output logic              out_valid_o,
    output side_t             out_side_o,
    output rec_t  [Lanes-1:0] out_recs_o,
    output logic  [ Stages:0] busy_o,
    output side_t [ Stages:0] busy_side_o
);

  localparam int unsigned Width = 2 * Lanes;

  logic  [  Stages:0]                      valid_q;
  side_t [  Stages:0]                      side_q;
  logic  [  Stages:0][Width-1:0][KeyW-1:0] keys_q;
  rec_t  [  Stages:0][Width-1:0]           recs_q;
  logic  [Stages-1:0][Width-1:0][KeyW-1:0] keys_d;
  rec_t  [Stages-1:0][Width-1:0]           recs_d;

  // input register
  always_ff @(posedge clk_i) begin
    keys_q[0] <= in_keys_i;
    recs_q[0] <= in_recs_i;
  end

  // batcher merge of two sorted halves, one comparator rank per stage
  for (genvar s = 0; s < Stages; s++) begin : gen_stage
    localparam int unsigned Span = Lanes >> s;

    always_comb begin
      keys_d[s] = keys_q[s];
      recs_d[s] = recs_q[s];
      for (int base = Span % Lanes; base + Span < Width; base += 2 * Span) begin
        for (int i = 0; i < Span; i++) begin
          if (base + i + Span < Width) begin
            if (keys_q[s][base+i+Span] < keys_q[s][base+i]) begin
              keys_d[s][base+i]      = keys_q[s][base+i+Span];
              keys_d[s][base+i+Span] = keys_q[s][base+i];
              recs_d[s][base+i]      = recs_q[s][base+i+Span];
              recs_d[s][base+i+Span] = recs_q[s][base+i];
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      keys_q[s+1] <= keys_d[s];
      recs_q[s+1] <= recs_d[s];
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      side_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:0], in_valid_i};
      side_q  <= {side_q[Stages-1:0], in_side_i};
    end
  end

  assign out_valid_o = valid_q[Stages];
  assign out_side_o  = side_q[Stages];
  assign busy_o      = valid_q;
  assign busy_side_o = side_q;

  for (genvar i = 0; i < Lanes; i++) begin : gen_out
    assign out_recs_o[i] = recs_q[Stages][i];
  end

`ifndef SYNTHESIS
  // the output is in order only when both halves came in order, which corrupt runs break
  // verilator lint_off SYNCASYNCNET
  logic [Stages:0] halves_sorted_q;
  logic            halves_sorted;

  always_comb begin
    halves_sorted = 1'b1;
    for (int i = 0; i + 1 < Lanes; i++) begin
      if (in_keys_i[i+1] < in_keys_i[i] || in_keys_i[Lanes+i+1] < in_keys_i[Lanes+i]) begin
        halves_sorted = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    halves_sorted_q <= {halves_sorted_q[Stages-1:0], halves_sorted};
  end

  for (genvar i = 0; i + 1 < Lanes; i++) begin : gen_sorted
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[Stages] && halves_sorted_q[Stages] |-> keys_q[Stages][i] < keys_q[Stages][i+1])
    else $error("rh_mtree_network: output out of order");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
