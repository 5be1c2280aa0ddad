module rh_mtree_node_props
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned SuffixW = 2,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned Window = rh_tie_window(Cfg),
    localparam int unsigned Items = rh_tie_items(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [1:0]              in_valid_i,
    input logic         [1:0]              in_ready_o,
    input logic         [1:0]              in_end_i,
    input logic         [1:0][RhSlotW-1:0] in_slot_i,
    input rh_tree_rec_t [1:0][  Lanes-1:0] in_recs_i,

    input logic                                    out_valid_o,
    input logic                                    out_end_o,
    input logic         [RhSlotW-1:0]              out_slot_o,
    input rh_tree_rec_t [  Lanes-1:0]              out_recs_o,
    input logic         [  Lanes-1:0][SuffixW-1:0] out_suffix_i,

    input logic         [  RhSlots-1:0][5:0] slot_key_len_i,
    input logic         [  RhSlots-1:0]      dead_i,
    input logic         [  RhNodeW-1:0]      node_id_i,
    input logic                              tie_req_valid_o,
    input logic                              tie_req_ready_i,
    input rh_tie_hdr_t                       tie_req_hdr_o,
    input rh_tie_item_t [    Items-1:0]      tie_req_items_o,
    input logic         [RhEngines-1:0]      tie_rsp_valid_i,
    input rh_tie_rsp_t  [RhEngines-1:0]      tie_rsp_i,
    input logic         [  RhSlots-1:0]      holds_o
);

  typedef logic [RhPrefixW+SuffixW-1:0] full_key_t;

  typedef struct packed {
    logic [31:0] count;
    logic [63:0] sum;
  } tally_t;

  // order-independent digest of a record
  function automatic logic [63:0] digest(rh_tree_rec_t rec);
    logic [63:0] mixed;
    mixed = {rec.prefix[31:0] ^ 32'h9E37_79B9, 7'(rec.run), 15'(rec.seq), 9'(0), rec.pad};
    mixed = mixed ^ (rec.prefix >> 29) ^ (rec.prefix << 17);
    mixed = mixed * 64'hBF58_476D_1CE4_E5B9;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic logic seq_before(logic [RhSeqW-1:0] first, logic [RhSeqW-1:0] second);
    logic [RhSeqW-1:0] gap;
    gap = second - first;
    return gap != '0 && !gap[RhSeqW-1];
  endfunction

  // full key, then run id, then sequence; the suffix is zero for keys of at most 8 bytes
  function automatic logic in_order(rh_tree_rec_t first, full_key_t first_key, rh_tree_rec_t second,
                                    full_key_t second_key);
    if (first.pad) return second.pad;
    if (second.pad) return 1'b1;
    if (first_key != second_key) return first_key < second_key;
    if (first.run != second.run) return first.run < second.run;
    return seq_before(first.seq, second.seq);
  endfunction

  logic [1:0] in_block;
  logic [1:0] in_close;
  logic       out_block;
  logic       out_close;

  assign in_block[0] = in_valid_i[0] && in_ready_o[0] && !in_end_i[0];
  assign in_block[1] = in_valid_i[1] && in_ready_o[1] && !in_end_i[1];
  assign in_close[0] = in_valid_i[0] && in_ready_o[0] && in_end_i[0];
  assign in_close[1] = in_valid_i[1] && in_ready_o[1] && in_end_i[1];
  assign out_block   = out_valid_o && !out_end_o;
  assign out_close   = out_valid_o && out_end_o;

  // group bookkeeping
  // A kill drops records inside the node, so the books are suspended from the kill until the
  // node holds nothing and restarted empty.
  tally_t             open_in        [2];
  tally_t             closed_in      [2] [$];
  tally_t             open_out;
  logic               suspended;
  rh_tree_rec_t       last_out;
  full_key_t          last_key;
  logic               have_out;

  tally_t             expected;
  logic               expected_valid;
  logic         [1:0] ends_ahead;

  always_comb begin
    expected = '{
        count: open_in[0].count + open_in[1].count,
        sum: open_in[0].sum + open_in[1].sum
    };
    expected_valid = closed_in[0].size() > 0 && closed_in[1].size() > 0;
    if (expected_valid) begin
      expected.count = closed_in[0][0].count + closed_in[1][0].count;
      expected.sum   = closed_in[0][0].sum + closed_in[1][0].sum;
    end
    ends_ahead[0] = closed_in[0].size() > 0;
    ends_ahead[1] = closed_in[1].size() > 0;
  end

  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_in[0] <= '0;
      open_in[1] <= '0;
      closed_in[0].delete();
      closed_in[1].delete();
      open_out  <= '0;
      suspended <= 1'b0;
      have_out  <= 1'b0;
      last_out  <= '0;
    end else if (|dead_i || suspended) begin
      open_in[0] <= '0;
      open_in[1] <= '0;
      closed_in[0].delete();
      closed_in[1].delete();
      open_out  <= '0;
      have_out  <= 1'b0;
      suspended <= |dead_i || holds_o != '0 || out_valid_o || |in_valid_i;
    end else begin
      for (int x = 0; x < 2; x++) begin
        if (in_block[x]) begin
          automatic tally_t next = open_in[x];
          next.count = next.count + Lanes;
          for (int i = 0; i < Lanes; i++) begin
            next.sum = next.sum + digest(in_recs_i[x][i]);
          end
          open_in[x] <= next;
        end
        if (in_close[x]) begin
          closed_in[x].push_back(open_in[x]);
          open_in[x] <= '0;
        end
      end
      if (out_block) begin
        automatic tally_t next = open_out;
        next.count = next.count + Lanes;
        for (int i = 0; i < Lanes; i++) begin
          next.sum = next.sum + digest(out_recs_o[i]);
        end
        open_out <= next;
        have_out <= 1'b1;
        last_out <= out_recs_o[Lanes-1];
        last_key <= out_key[Lanes-1];
      end
      if (out_close) begin
        if (closed_in[0].size() > 0) void'(closed_in[0].pop_front());
        if (closed_in[1].size() > 0) void'(closed_in[1].pop_front());
        open_out <= '0;
        have_out <= 1'b0;
      end
    end
  end

  logic                  checking;
  full_key_t [Lanes-1:0] out_key;
  logic      [Lanes-1:0] order_ok;

  assign checking = !suspended && !(|dead_i);

  for (genvar i = 0; i < Lanes; i++) begin : gen_key
    assign out_key[i] = {out_recs_o[i].prefix, out_suffix_i[i]};
  end

  assign order_ok[0] = !have_out || in_order(last_out, last_key, out_recs_o[0], out_key[0]);
  for (genvar i = 1; i < Lanes; i++) begin : gen_order
    assign order_ok[i] = in_order(out_recs_o[i-1], out_key[i-1], out_recs_o[i], out_key[i]);
  end

  // nothing lost, duplicated or invented
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking)
    open_out.count <= expected.count)
  else $error("rh_mtree_node_props: more records out than in");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking)
    out_close |-> expected_valid && open_out == expected)
  else
    $error(
        "rh_mtree_node_props: group closed with %0d of %0d records or a changed record",
        open_out.count,
        expected.count
    );

  // order inside a group, ties resolved by suffix, run id and sequence
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking) out_block |-> &order_ok)
  else $error("rh_mtree_node_props: records out of order");

  // one end marker per pair of input end markers
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checking)
    out_close |-> ends_ahead == 2'b11)
  else $error("rh_mtree_node_props: end marker before both inputs ended");

  // short keys never ask for a tiebreak
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tie_req_valid_o |-> slot_key_len_i[tie_req_hdr_o.slot] > 6'd8)
  else $error("rh_mtree_node_props: tie request for a short key");

  // tie requests: one in flight per node, valid items a prefix of each half, handles in run order
  logic             pending;
  logic             reply_seen;
  logic [Items-1:0] items_ok;

  always_comb begin
    reply_seen = 1'b0;
    for (int e = 0; e < RhEngines; e++) begin
      if (tie_rsp_valid_i[e] && tie_rsp_i[e].node == node_id_i) reply_seen = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending <= 1'b0;
    end else if (tie_req_valid_o && tie_req_ready_i) begin
      pending <= 1'b1;
    end else if (reply_seen) begin
      pending <= 1'b0;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : gen_half
    for (genvar i = 0; i < Window; i++) begin : gen_item
      localparam int unsigned Index = h * Window + i;

      if (i == 0) begin : gen_first
        assign items_ok[Index] = tie_req_items_o[Index].valid;
      end else begin : gen_next
        assign items_ok[Index] = !tie_req_items_o[Index].valid ||
            tie_req_items_o[Index-1].valid &&
            tie_req_items_o[Index].run == tie_req_items_o[Index-1].run &&
            tie_req_items_o[Index].seq == tie_req_items_o[Index-1].seq + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || |dead_i) tie_req_valid_o |-> !pending)
  else $error("rh_mtree_node_props: second tie request in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni || |dead_i) tie_req_valid_o |-> &items_ok)
  else $error("rh_mtree_node_props: tie request items not consecutive records of each input");
  // verilator lint_on SYNCASYNCNET

endmodule
