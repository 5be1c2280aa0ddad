module rh_rungen_node #(
    parameter type rec_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [1:0] in_valid_i,
    output logic [1:0] in_ready_o,
    input  logic [1:0] in_marker_i,
    input  rec_t [1:0] in_rec_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output logic out_marker_o,
    output rec_t out_rec_o
);

  localparam int unsigned ItemW = $bits(rec_t) + 1;
  localparam int unsigned SliceW = 64;
  localparam int unsigned Slices = (ItemW + SliceW - 1) / SliceW;
  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [ItemW-1:0] item_t;

  typedef struct packed {
    logic [Slices-1:0] greater;
    logic [Slices-1:0] equal;
  } flags_t;

  // per-slice flags, one slice compare deep
  function automatic flags_t compare(item_t a, item_t b);
    logic   [Slices*SliceW-1:0] wide_a;
    logic   [Slices*SliceW-1:0] wide_b;
    flags_t                     flags;
    wide_a = (Slices * SliceW)'(a);
    wide_b = (Slices * SliceW)'(b);
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      flags.greater[slice] = wide_a[slice*SliceW+:SliceW] > wide_b[slice*SliceW+:SliceW];
      flags.equal[slice]   = wide_a[slice*SliceW+:SliceW] == wide_b[slice*SliceW+:SliceW];
    end
    return flags;
  endfunction

  function automatic logic greater(flags_t flags);
    logic result;
    result = flags.greater[0];
    for (int unsigned slice = 1; slice < Slices; slice++) begin
      result = flags.greater[slice] || (flags.equal[slice] && result);
    end
    return result;
  endfunction

  item_t  [1:0][ Depth-1:0] item_q;
  item_t  [1:0][ Depth-1:0] shifted;
  logic   [1:0][CountW-1:0] count_q;
  flags_t                   flags_q;
  logic                     flags_ok_q;
  logic                     out_valid_q;
  item_t                    out_item_q;

  logic   [1:0]             push;
  logic   [1:0]             pop;
  logic   [1:0]             head_valid;
  logic   [1:0]             head_marker;
  flags_t                   head_flags;
  flags_t                   next_a_flags;
  flags_t                   next_b_flags;
  flags_t                   arrive_a_flags;
  flags_t                   arrive_b_flags;
  logic                     both_markers;
  logic                     a_greater;
  logic                     fire;
  item_t                    winner;

  // windows
  for (genvar side = 0; side < 2; side++) begin : gen_side
    assign in_ready_o[side]  = 32'(count_q[side]) < Depth;
    assign push[side]        = in_valid_i[side] && in_ready_o[side];
    assign head_valid[side]  = count_q[side] != '0;
    assign head_marker[side] = item_q[side][0][ItemW-1];
  end

  // flags for the pair after either pop, so the loop only combines slices
  assign head_flags = compare(item_q[0][0], item_q[1][0]);
  assign next_a_flags = compare(item_q[0][1], item_q[1][0]);
  assign next_b_flags = compare(item_q[0][0], item_q[1][1]);

  // an item arriving at a side that is empty after this cycle becomes its head
  assign arrive_a_flags = compare({in_marker_i[0], in_rec_i[0]}, item_q[1][0]);
  assign arrive_b_flags = compare(item_q[0][0], {in_marker_i[1], in_rec_i[1]});

  // select, input a first on a tie
  assign both_markers = head_marker[0] && head_marker[1];
  assign a_greater = greater(flags_q);
  assign fire = head_valid[0] && head_valid[1] && flags_ok_q && (!out_valid_q || out_ready_i);
  assign pop[0] = fire && (both_markers || !a_greater);
  assign pop[1] = fire && (both_markers || a_greater);
  assign winner = pop[0] ? item_q[0][0] : item_q[1][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      flags_q    <= '0;
      flags_ok_q <= 1'b0;
    end else begin
      for (int unsigned side = 0; side < 2; side++) begin
        count_q[side] <= count_q[side] - CountW'(pop[side]) + CountW'(push[side]);
      end

      if (pop[0] && !pop[1]) begin
        flags_q    <= 32'(count_q[0]) >= 2 ? next_a_flags : arrive_a_flags;
        flags_ok_q <= 32'(count_q[0]) >= 2 || push[0];
      end else if (pop[1] && !pop[0]) begin
        flags_q    <= 32'(count_q[1]) >= 2 ? next_b_flags : arrive_b_flags;
        flags_ok_q <= 32'(count_q[1]) >= 2 || push[1];
      end else if (pop[0] && pop[1]) begin
        flags_ok_q <= 1'b0;
      end else if (head_valid[0] && head_valid[1]) begin
        flags_q    <= head_flags;
        flags_ok_q <= 1'b1;
      end else if (head_valid[0]) begin
        flags_q    <= arrive_b_flags;
        flags_ok_q <= push[1];
      end else begin
        flags_q    <= arrive_a_flags;
        flags_ok_q <= push[0] && head_valid[1];
      end
    end
  end

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      shifted[side][Depth-1] = item_q[side][Depth-1];
      for (int unsigned position = 0; position + 1 < Depth; position++) begin
        shifted[side][position] = item_q[side][position+1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned position = 0; position < Depth; position++) begin
        if (position + 32'(pop[side]) < 32'(count_q[side])) begin
          if (pop[side]) begin
            item_q[side][position] <= shifted[side][position];
          end
        end else if (push[side] && position + 32'(pop[side]) == 32'(count_q[side])) begin
          item_q[side][position] <= {in_marker_i[side], in_rec_i[side]};
        end
      end
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_item_q  <= '0;
    end else begin
      if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (fire) begin
        out_valid_q <= 1'b1;
        out_item_q  <= winner;
      end
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_marker_o = out_item_q[ItemW-1];
  assign out_rec_o    = rec_t'(out_item_q[ItemW-2:0]);

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire && !both_markers |-> (pop[0] ? item_q[0][0] <= item_q[1][0] : item_q[1][0] < item_q[0][0]))
  else $error("rh_rungen_node: select disagrees with the full compare");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flags_ok_q |-> head_valid[0] && head_valid[1] && flags_q == head_flags)
  else $error("rh_rungen_node: stale flags");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_q
  ))
  else $error("rh_rungen_node: output changed while stalled");

  for (genvar side = 0; side < 2; side++) begin : gen_side_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q[side]) <= Depth)
    else $error("rh_rungen_node: window overflow");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
