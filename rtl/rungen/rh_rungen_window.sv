module rh_rungen_window #(
    parameter  type         item_t = logic,
    parameter  int unsigned KeyW   = $bits(item_t),
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [1:0] push_i,
    input item_t [1:0] item_i,
    input logic  [1:0] pop_i,

    output item_t [1:0]             head_o,
    output logic  [1:0][CountW-1:0] count_o,
    output logic                    a_greater_o,
    output logic                    flags_ok_o
);

  localparam int unsigned ItemW = $bits(item_t);
  localparam int unsigned SliceW = 64;
  localparam int unsigned Slices = (KeyW + SliceW - 1) / SliceW;

  typedef logic [KeyW-1:0] key_t;

  typedef struct packed {
    logic [Slices-1:0] greater;
    logic [Slices-1:0] equal;
  } flags_t;

  // the compared bits sit at the top of an item, and a flag below them is not compared
  // verilator lint_off UNUSEDSIGNAL
  function automatic key_t key_of(item_t item);
    logic [ItemW-1:0] bits;
    bits = item;
    return bits[ItemW-1-:KeyW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // per-slice flags, one slice compare deep
  function automatic flags_t compare(item_t a, item_t b);
    logic   [Slices*SliceW-1:0] wide_a;
    logic   [Slices*SliceW-1:0] wide_b;
    flags_t                     flags;
    wide_a = (Slices * SliceW)'(key_of(a));
    wide_b = (Slices * SliceW)'(key_of(b));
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

  typedef logic [Depth-1:0] onehot_t;

  // one-hot pick of a side's entries
  function automatic item_t select(item_t [Depth-1:0] entries, onehot_t pick);
    logic [ItemW-1:0] bits;
    bits = '0;
    for (int unsigned position = 0; position < Depth; position++) begin
      bits = bits | ({ItemW{pick[position]}} & entries[position]);
    end
    return bits;
  endfunction

  function automatic onehot_t rotate(onehot_t pointer);
    return {pointer[Depth-2:0], pointer[Depth-1]};
  endfunction

  item_t   [1:0][ Depth-1:0] entry_q;
  onehot_t [1:0]             head_q;
  onehot_t [1:0]             tail_q;
  item_t   [1:0]             second;
  item_t   [1:0]             follow;
  logic    [1:0][CountW-1:0] count_q;
  flags_t                    flags_q;
  logic                      flags_ok_q;

  logic    [1:0]             head_valid;
  flags_t                    head_flags;
  flags_t                    next_a_flags;
  flags_t                    next_b_flags;

  // records stay where they were written, and the head and tail pointers move
  for (genvar side = 0; side < 2; side++) begin : gen_side
    for (genvar position = 0; position < Depth; position++) begin : gen_entry
      rh_gated_reg #(
          .T(item_t)
      ) u_entry (
          .clk_i   (clk_i),
          .enable_i(push_i[side] && tail_q[side][position]),
          .data_i  (item_i[side]),
          .data_o  (entry_q[side][position])
      );
    end

    assign head_valid[side] = count_q[side] != '0;
    assign head_o[side]     = select(entry_q[side], head_q[side]);
    assign second[side]     = select(entry_q[side], rotate(head_q[side]));

    // A side that holds at most one record takes its next head from the input, so an arriving
    // item is compared as it arrives and a thin window still moves one item per cycle.
    assign follow[side]     = 32'(count_q[side]) >= 2 ? second[side] : item_i[side];
  end

  assign count_o      = count_q;
  assign a_greater_o  = greater(flags_q);
  assign flags_ok_o   = flags_ok_q;

  // flags for the heads after either pop, so the loop only combines slices
  assign head_flags   = compare(head_o[0], head_o[1]);
  assign next_a_flags = compare(follow[0], head_o[1]);
  assign next_b_flags = compare(head_o[0], follow[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      head_q     <= {2{onehot_t'(1)}};
      tail_q     <= {2{onehot_t'(1)}};
      flags_q    <= '0;
      flags_ok_q <= 1'b0;
    end else begin
      for (int unsigned side = 0; side < 2; side++) begin
        count_q[side] <= count_q[side] - CountW'(pop_i[side]) + CountW'(push_i[side]);
        if (pop_i[side]) begin
          head_q[side] <= rotate(head_q[side]);
        end
        if (push_i[side]) begin
          tail_q[side] <= rotate(tail_q[side]);
        end
      end

      if (pop_i[0] && pop_i[1]) begin
        flags_ok_q <= 1'b0;
      end else if (pop_i[0]) begin
        flags_q    <= next_a_flags;
        flags_ok_q <= (32'(count_q[0]) >= 2 || push_i[0]) && head_valid[1];
      end else if (pop_i[1]) begin
        flags_q    <= next_b_flags;
        flags_ok_q <= (32'(count_q[1]) >= 2 || push_i[1]) && head_valid[0];
      end else if (head_valid[0] && head_valid[1]) begin
        flags_q    <= head_flags;
        flags_ok_q <= 1'b1;
      end else if (head_valid[0]) begin
        flags_q    <= next_b_flags;
        flags_ok_q <= push_i[1];
      end else begin
        flags_q    <= next_a_flags;
        flags_ok_q <= push_i[0] && head_valid[1];
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flags_ok_q |-> head_valid[0] && head_valid[1] && flags_q == head_flags)
  else $error("rh_rungen_window: stale flags");

  for (genvar side = 0; side < 2; side++) begin : gen_side_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[side] |-> head_valid[side])
    else $error("rh_rungen_window: pop of an empty side");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i[side] |-> 32'(count_q[side]) < Depth || pop_i[side])
    else $error("rh_rungen_window: window overflow");

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
        head_q[side]
    ) && $onehot(
        tail_q[side]
    ))
    else $error("rh_rungen_window: pointer not one-hot");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
