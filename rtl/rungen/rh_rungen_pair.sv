module rh_rungen_pair #(
    parameter  type         rec_t  = logic,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [1:0]             in_valid_i,
    input  logic [1:0]             in_last_i,
    input  rec_t [1:0]             in_rec_i,
    output logic [1:0][CountW-1:0] count_o,

    input logic pair_valid_i,
    input logic pair_alone_i,

    output logic fire_o,
    output logic pair_done_o,

    output logic out_valid_o,
    input  logic out_ready_i,
    output rec_t out_rec_o,
    output logic out_last_o
);

  localparam int unsigned RecW = $bits(rec_t);
  localparam int unsigned SliceW = 64;
  localparam int unsigned Slices = (RecW + SliceW - 1) / SliceW;

  typedef struct packed {
    logic last;
    rec_t rec;
  } item_t;

  typedef struct packed {
    logic [Slices-1:0] greater;
    logic [Slices-1:0] equal;
  } flags_t;

  // per-slice flags, one slice compare deep
  function automatic flags_t compare(rec_t a, rec_t b);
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
  logic   [1:0]             done_q;
  flags_t                   flags_q;
  logic                     flags_ok_q;
  logic                     out_valid_q;
  item_t                    out_item_q;

  logic   [1:0]             pop;
  logic   [1:0]             head_valid;
  logic   [1:0]             finished;
  flags_t                   head_flags;
  flags_t                   next_a_flags;
  flags_t                   next_b_flags;
  flags_t                   arrive_a_flags;
  flags_t                   arrive_b_flags;
  logic                     compare_needed;
  logic                     take_a;
  logic                     fire;
  item_t                    winner;
  logic                     pair_end;

  for (genvar side = 0; side < 2; side++) begin : gen_side
    assign head_valid[side] = count_q[side] != '0;
  end

  assign count_o = count_q;

  // flags for the heads after either pop, so the loop only combines slices
  assign head_flags = compare(item_q[0][0].rec, item_q[1][0].rec);
  assign next_a_flags = compare(item_q[0][1].rec, item_q[1][0].rec);
  assign next_b_flags = compare(item_q[0][0].rec, item_q[1][1].rec);

  // a record arriving at a side that is empty after this cycle becomes its head, so the flags
  // against it are taken from the input to keep a thin window at one record per cycle
  assign arrive_a_flags = compare(in_rec_i[0], item_q[1][0].rec);
  assign arrive_b_flags = compare(item_q[0][0].rec, in_rec_i[1]);

  // a side that gave its last record, or an absent second block, pops no more in this pair
  assign finished[0] = done_q[0];
  assign finished[1] = done_q[1] || pair_alone_i;
  assign compare_needed = !finished[0] && !finished[1];
  assign take_a = compare_needed ? !greater(flags_q) : finished[1];

  always_comb begin
    fire = 1'b0;
    if (pair_valid_i && (!out_valid_q || out_ready_i)) begin
      if (compare_needed) begin
        fire = head_valid[0] && head_valid[1] && flags_ok_q;
      end else begin
        fire = take_a ? head_valid[0] : head_valid[1];
      end
    end
  end

  assign pop[0]      = fire && take_a;
  assign pop[1]      = fire && !take_a;
  assign winner      = take_a ? item_q[0][0] : item_q[1][0];
  assign pair_end    = winner.last && (take_a ? finished[1] : finished[0]);
  assign fire_o      = fire;
  assign pair_done_o = fire && pair_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      done_q     <= '0;
      flags_q    <= '0;
      flags_ok_q <= 1'b0;
    end else begin
      for (int unsigned side = 0; side < 2; side++) begin
        count_q[side] <= count_q[side] - CountW'(pop[side]) + CountW'(in_valid_i[side]);
      end

      if (fire) begin
        if (pair_end) begin
          done_q <= '0;
        end else if (winner.last) begin
          done_q[!take_a] <= 1'b1;
        end
      end

      if (pop[0]) begin
        flags_q    <= 32'(count_q[0]) >= 2 ? next_a_flags : arrive_a_flags;
        flags_ok_q <= (32'(count_q[0]) >= 2 || in_valid_i[0]) && head_valid[1];
      end else if (pop[1]) begin
        flags_q    <= 32'(count_q[1]) >= 2 ? next_b_flags : arrive_b_flags;
        flags_ok_q <= (32'(count_q[1]) >= 2 || in_valid_i[1]) && head_valid[0];
      end else if (head_valid[0] && head_valid[1]) begin
        flags_q    <= head_flags;
        flags_ok_q <= 1'b1;
      end else if (head_valid[0]) begin
        flags_q    <= arrive_b_flags;
        flags_ok_q <= in_valid_i[1];
      end else begin
        flags_q    <= arrive_a_flags;
        flags_ok_q <= in_valid_i[0] && head_valid[1];
      end
    end
  end

  // windows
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
        end else if (in_valid_i[side] && position + 32'(pop[side]) == 32'(count_q[side])) begin
          item_q[side][position] <= {in_last_i[side], in_rec_i[side]};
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
        out_valid_q     <= 1'b1;
        out_item_q.rec  <= winner.rec;
        out_item_q.last <= pair_end;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_rec_o   = out_item_q.rec;
  assign out_last_o  = out_item_q.last;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire && compare_needed |-> (take_a ? item_q[0][0].rec <= item_q[1][0].rec :
                                         item_q[1][0].rec < item_q[0][0].rec))
  else $error("rh_rungen_pair: select disagrees with the full compare");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flags_ok_q |-> head_valid[0] && head_valid[1] && flags_q == head_flags)
  else $error("rh_rungen_pair: stale flags");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_q[0] && finished[1]))
  else $error("rh_rungen_pair: both sides finished without a pair end");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_q
  ))
  else $error("rh_rungen_pair: output changed while stalled");

  for (genvar side = 0; side < 2; side++) begin : gen_side_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i[side] |-> 32'(count_q[side]) < Depth || pop[side])
    else $error("rh_rungen_pair: window overflow");

    assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid[side] |-> pair_valid_i)
    else $error("rh_rungen_pair: record without a pair");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
