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

  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // the marker on top sorts an end marker after every record
  typedef struct packed {
    logic marker;
    rec_t rec;
  } item_t;

  item_t [1:0]             in_item;
  item_t [1:0]             head;
  logic  [1:0][CountW-1:0] count;
  logic  [1:0]             push;
  logic  [1:0]             pop;
  logic  [1:0]             head_valid;
  logic                    a_greater;
  logic                    flags_ok;
  logic                    both_markers;
  logic                    fire;
  logic                    out_valid_q;
  item_t                   out_item_q;

  for (genvar side = 0; side < 2; side++) begin : gen_side
    assign in_item[side].marker = in_marker_i[side];
    assign in_item[side].rec    = in_rec_i[side];
    assign in_ready_o[side]     = 32'(count[side]) < Depth;
    assign push[side]           = in_valid_i[side] && in_ready_o[side];
    assign head_valid[side]     = count[side] != '0;
  end

  rh_rungen_window #(
      .item_t(item_t),
      .Depth (Depth)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .item_i     (in_item),
      .pop_i      (pop),
      .head_o     (head),
      .count_o    (count),
      .a_greater_o(a_greater),
      .flags_ok_o (flags_ok)
  );

  // select, input a first on a tie
  assign both_markers = head[0].marker && head[1].marker;
  assign fire = head_valid[0] && head_valid[1] && flags_ok && (!out_valid_q || out_ready_i);
  assign pop[0] = fire && (both_markers || !a_greater);
  assign pop[1] = fire && (both_markers || a_greater);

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
        out_item_q  <= pop[0] ? head[0] : head[1];
      end
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_marker_o = out_item_q.marker;
  assign out_rec_o    = out_item_q.rec;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire && !both_markers |-> (pop[0] ? head[0] <= head[1] : head[1] < head[0]))
  else $error("rh_rungen_node: select disagrees with the full compare");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_q
  ))
  else $error("rh_rungen_node: output changed while stalled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
