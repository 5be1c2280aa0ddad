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

  // the block end rides below the compared record
  typedef struct packed {
    rec_t rec;
    logic last;
  } item_t;

  item_t [1:0]             in_item;
  item_t [1:0]             head;
  logic  [1:0][CountW-1:0] count;
  logic  [1:0]             done_q;
  logic                    out_valid_q;
  item_t                   out_item_q;

  logic  [1:0]             pop;
  logic  [1:0]             head_valid;
  logic  [1:0]             finished;
  logic                    a_greater;
  logic                    flags_ok;
  logic                    compare_needed;
  logic                    take_a;
  logic                    fire;
  item_t                   winner;
  logic                    pair_end;

  for (genvar side = 0; side < 2; side++) begin : gen_side
    assign in_item[side].rec  = in_rec_i[side];
    assign in_item[side].last = in_last_i[side];
    assign head_valid[side]   = count[side] != '0;
  end

  assign count_o = count;

  rh_rungen_window #(
      .item_t(item_t),
      .KeyW  ($bits(rec_t)),
      .Depth (Depth)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (in_valid_i),
      .item_i     (in_item),
      .pop_i      (pop),
      .head_o     (head),
      .count_o    (count),
      .a_greater_o(a_greater),
      .flags_ok_o (flags_ok)
  );

  // a side that gave its last record, or an absent second block, pops no more in this pair
  assign finished[0] = done_q[0];
  assign finished[1] = done_q[1] || pair_alone_i;
  assign compare_needed = !finished[0] && !finished[1];
  assign take_a = compare_needed ? !a_greater : finished[1];

  always_comb begin
    fire = 1'b0;
    if (pair_valid_i && (!out_valid_q || out_ready_i)) begin
      if (compare_needed) begin
        fire = head_valid[0] && head_valid[1] && flags_ok;
      end else begin
        fire = take_a ? head_valid[0] : head_valid[1];
      end
    end
  end

  assign pop[0]      = fire && take_a;
  assign pop[1]      = fire && !take_a;
  assign winner      = take_a ? head[0] : head[1];
  assign pair_end    = winner.last && (take_a ? finished[1] : finished[0]);
  assign fire_o      = fire;
  assign pair_done_o = fire && pair_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (fire) begin
      if (pair_end) begin
        done_q <= '0;
      end else if (winner.last) begin
        done_q[!take_a] <= 1'b1;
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
    fire && compare_needed |-> (take_a ? head[0].rec <= head[1].rec : head[1].rec < head[0].rec))
  else $error("rh_rungen_pair: select disagrees with the full compare");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_q[0] && finished[1]))
  else $error("rh_rungen_pair: both sides finished without a pair end");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_q
  ))
  else $error("rh_rungen_pair: output changed while stalled");

  for (genvar side = 0; side < 2; side++) begin : gen_side_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid[side] |-> pair_valid_i)
    else $error("rh_rungen_pair: record without a pair");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
