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

  item_t  [1:0][ Depth-1:0] item_q;
  item_t  [1:0][ Depth-1:0] shifted;
  logic   [1:0][CountW-1:0] count_q;
  flags_t                   flags_q;
  logic                     flags_ok_q;

  logic   [1:0]             head_valid;
  flags_t                   head_flags;
  flags_t                   next_a_flags;
  flags_t                   next_b_flags;
  flags_t                   arrive_a_flags;
  flags_t                   arrive_b_flags;

  for (genvar side = 0; side < 2; side++) begin : gen_side
    assign head_valid[side] = count_q[side] != '0;
    assign head_o[side]     = item_q[side][0];
  end

  assign count_o        = count_q;
  assign a_greater_o    = greater(flags_q);
  assign flags_ok_o     = flags_ok_q;

  // flags for the heads after either pop, so the loop only combines slices
  assign head_flags     = compare(item_q[0][0], item_q[1][0]);
  assign next_a_flags   = compare(item_q[0][1], item_q[1][0]);
  assign next_b_flags   = compare(item_q[0][0], item_q[1][1]);

  // an item arriving at a side that is empty after this cycle becomes its head, so the flags
  // against it are taken from the input to keep a thin window at one item per cycle
  assign arrive_a_flags = compare(item_i[0], item_q[1][0]);
  assign arrive_b_flags = compare(item_q[0][0], item_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      flags_q    <= '0;
      flags_ok_q <= 1'b0;
    end else begin
      for (int unsigned side = 0; side < 2; side++) begin
        count_q[side] <= count_q[side] - CountW'(pop_i[side]) + CountW'(push_i[side]);
      end

      if (pop_i[0] && pop_i[1]) begin
        flags_ok_q <= 1'b0;
      end else if (pop_i[0]) begin
        flags_q    <= 32'(count_q[0]) >= 2 ? next_a_flags : arrive_a_flags;
        flags_ok_q <= (32'(count_q[0]) >= 2 || push_i[0]) && head_valid[1];
      end else if (pop_i[1]) begin
        flags_q    <= 32'(count_q[1]) >= 2 ? next_b_flags : arrive_b_flags;
        flags_ok_q <= (32'(count_q[1]) >= 2 || push_i[1]) && head_valid[0];
      end else if (head_valid[0] && head_valid[1]) begin
        flags_q    <= head_flags;
        flags_ok_q <= 1'b1;
      end else if (head_valid[0]) begin
        flags_q    <= arrive_b_flags;
        flags_ok_q <= push_i[1];
      end else begin
        flags_q    <= arrive_a_flags;
        flags_ok_q <= push_i[0] && head_valid[1];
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
        if (position + 32'(pop_i[side]) < 32'(count_q[side])) begin
          if (pop_i[side]) begin
            item_q[side][position] <= shifted[side][position];
          end
        end else if (push_i[side] && position + 32'(pop_i[side]) == 32'(count_q[side])) begin
          item_q[side][position] <= item_i[side];
        end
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
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
