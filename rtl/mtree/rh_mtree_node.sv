module rh_mtree_node
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned Depth = 6,
    parameter int unsigned Reserve = 5,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned Items = rh_tie_items(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [RhNodeW-1:0] node_id_i,

    input  logic         [1:0]              in_valid_i,
    output logic         [1:0]              in_ready_o,
    input  logic         [1:0]              in_end_i,
    input  logic         [1:0][RhSlotW-1:0] in_slot_i,
    input  rh_tree_rec_t [1:0][  Lanes-1:0] in_recs_i,
    output logic         [1:0]              in_room_o,

    output logic                       out_valid_o,
    output logic                       out_end_o,
    output logic         [RhSlotW-1:0] out_slot_o,
    output rh_tree_rec_t [  Lanes-1:0] out_recs_o,
    input  logic                       out_room_i,

    input logic [RhSlots-1:0][5:0] slot_key_len_i,
    input logic [RhSlots-1:0]      dead_i,

    output logic                     tie_req_valid_o,
    input  logic                     tie_req_ready_i,
    output rh_tie_hdr_t              tie_req_hdr_o,
    output rh_tie_item_t [Items-1:0] tie_req_items_o,

    input logic        [RhEngines-1:0]                         tie_rsp_valid_i,
    input rh_tie_rsp_t [RhEngines-1:0]                         tie_rsp_i,
    input logic        [RhEngines-1:0][Items-1:0][RhRankW-1:0] tie_rsp_rank_i,

    output logic [RhSlots-1:0] holds_o
);

  localparam int unsigned Window = rh_tie_window(Cfg);
  localparam int unsigned Staging = 2 * Window + Lanes - 1;
  localparam int unsigned CountW = $clog2(Staging + 1);
  localparam int unsigned RankW = $clog2(2 * Staging);
  localparam int unsigned TakeW = $clog2(Lanes + 1);
  localparam int unsigned PosW = $clog2(Lanes);
  localparam int unsigned ValueW = RhPrefixW + RhRunW;
  localparam int unsigned KeyW = 3 + ValueW + 1 + PosW;
  localparam int unsigned Stages = $clog2(2 * Lanes);

  typedef struct packed {
    logic               last;
    logic               disordered;
    logic [RhSlotW-1:0] slot;
  } side_t;

  rh_tree_rec_t [        1:0][  Lanes-1:0]            window;
  logic         [        1:0][  Lanes-1:0]            ranked;
  logic         [        1:0][  Lanes-1:0][RankW-1:0] rank;
  rh_tie_item_t [        1:0][ Window-1:0]            ahead;
  logic         [        1:0][ CountW-1:0]            count;
  logic         [        1:0][ CountW-1:0]            settled;
  logic         [        1:0]                         ended;
  logic         [        1:0]                         started;
  logic         [        1:0][RhSlotW-1:0]            window_slot;
  logic         [        1:0]                         long_key;
  logic         [        1:0]                         append;
  logic         [        1:0][RhSlotW-1:0]            append_slot;
  logic         [        1:0]                         disordered;
  logic         [        1:0]                         take;
  logic         [        1:0][  TakeW-1:0]            take_count;
  logic         [        1:0][  TakeW-1:0]            taken_settled;
  logic         [        1:0][RhSlots-1:0]            window_holds;
  logic         [        1:0]                         settle;
  logic         [        1:0][ CountW-1:0]            settle_count;
  logic         [        1:0][ Window-1:0][RankW-1:0] settle_ranks;

  logic         [        1:0]                         full;
  logic         [        1:0][  Lanes-1:0]            item_valid;
  logic                                               group_done;
  logic                                               can_merge;
  logic                                               tied;
  logic                                               enough;
  logic                                               step;
  logic                                               close;
  logic         [RhSlotW-1:0]                         group_slot;
  logic                                               group_long;
  logic                                               group_dead;
  logic         [  TakeW-1:0]                         take_a;
  logic         [  Lanes-1:0]                         a_first;
  logic         [   CountW:0]                         settled_total;

  // request state
  logic                                               request_q;
  logic                                               outstanding_q;
  logic                                               tied_mode_q;
  logic                                               tag_q;
  rh_tie_hdr_t                                        hdr_q;
  rh_tie_item_t [  Items-1:0]                         items_q;
  logic         [  RankW-1:0]                         consumed_q;
  logic         [  RankW-1:0]                         next_q;
  logic                                               send;
  logic         [        1:0][ CountW-1:0]            unsettled;
  logic         [        1:0]                         has_item;
  logic         [        1:0]                         complete;
  logic         [        1:0]                         request_ready;
  rh_tie_item_t [        1:0][ Window-1:0]            ahead_items;

  // reply
  logic                                               reply_hit;
  logic                                               apply;
  rh_tie_rsp_t                                        reply;
  logic         [  Items-1:0][RhRankW-1:0]            reply_ranks;

  logic         [        1:0][  Lanes-1:0][ KeyW-1:0] keys;
  logic                                               net_valid;
  side_t                                              net_side_in;
  side_t                                              net_side;
  logic         [   Stages:0]                         net_busy;
  side_t        [   Stages:0]                         net_busy_side;

  // input windows
  for (genvar x = 0; x < 2; x++) begin : gen_input
    rh_mtree_window #(
        .Cfg    (Cfg),
        .Depth  (Depth),
        .Reserve(Reserve)
    ) u_window (
        .clk_i,
        .rst_ni,
        .in_valid_i     (in_valid_i[x]),
        .in_ready_o     (in_ready_o[x]),
        .in_end_i       (in_end_i[x]),
        .in_slot_i      (in_slot_i[x]),
        .in_recs_i      (in_recs_i[x]),
        .room_o         (in_room_o[x]),
        .dead_i         (dead_i),
        .slot_key_len_i (slot_key_len_i),
        .recs_o         (window[x]),
        .ranked_o       (ranked[x]),
        .rank_o         (rank[x]),
        .ahead_o        (ahead[x]),
        .count_o        (count[x]),
        .settled_o      (settled[x]),
        .ended_o        (ended[x]),
        .started_o      (started[x]),
        .slot_o         (window_slot[x]),
        .long_key_o     (long_key[x]),
        .append_o       (append[x]),
        .append_slot_o  (append_slot[x]),
        .disordered_o   (disordered[x]),
        .take_i         (take[x]),
        .take_count_i   (take_count[x]),
        .taken_settled_o(taken_settled[x]),
        .close_i        (close),
        .settle_i       (settle[x]),
        .settle_count_i (settle_count[x]),
        .settle_ranks_i (settle_ranks[x]),
        .holds_o        (window_holds[x])
    );

    assign full[x] = count[x] >= CountW'(Lanes) || ended[x];

    for (genvar i = 0; i < Lanes; i++) begin : gen_item
      assign item_valid[x][i] = CountW'(i) < count[x] && !window[x][i].pad;
    end
  end

  assign group_slot = started[0] ? window_slot[0] : window_slot[1];
  assign group_long = started[0] ? long_key[0] : long_key[1];
  assign group_dead = (started[0] || started[1]) && dead_i[group_slot];

  // prefix ties over every cross pair that is not settled
  always_comb begin
    tied = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      for (int j = 0; j < Lanes; j++) begin
        if (item_valid[0][i] && item_valid[1][j] && !ranked[0][i] && !ranked[1][j] &&
            window[0][i].prefix == window[1][j].prefix) begin
          tied = 1'b1;
        end
      end
    end
    tied = tied && group_long;
  end

  // step conditions; a step that goes by prefix waits while a request is raised or outstanding
  assign settled_total = settled[0] + settled[1];
  assign enough        = settled_total >= (CountW + 1)'(Lanes);
  assign group_done    = ended[0] && ended[1] && count[0] == '0 && count[1] == '0;
  assign can_merge     = full[0] && full[1] && !group_done && !group_dead;
  assign step          = can_merge && out_room_i && (enough || (!outstanding_q && !send && !tied));
  assign close         = group_done && out_room_i && !group_dead;

  // compare keys: settled records first by rank, then prefix and run id, then window position
  for (genvar x = 0; x < 2; x++) begin : gen_key
    for (genvar i = 0; i < Lanes; i++) begin : gen_lane
      logic              beyond;
      logic              filler;
      logic [ValueW-1:0] value;
      logic [ RankW-1:0] relative;

      // records past an end and pads order by position alone, since their fields are arbitrary
      assign beyond   = CountW'(i) >= count[x];
      assign filler   = beyond || window[x][i].pad;
      assign relative = rank[x][i] - consumed_q;

      always_comb begin
        if (filler) begin
          value = '0;
        end else if (ranked[x][i]) begin
          value = ValueW'(relative);
        end else if (group_long) begin
          value = {window[x][i].prefix, RhRunW'(0)};
        end else begin
          value = {window[x][i].prefix, window[x][i].run};
        end
      end

      assign keys[x][i] = {
        beyond, filler && !beyond, !filler && !ranked[x][i], value, 1'(x), PosW'(i)
      };
    end
  end

  // feedback select
  rh_mtree_select #(
      .Lanes(Lanes),
      .KeyW (KeyW)
  ) u_select (
      .a_keys_i (keys[0]),
      .b_keys_i (keys[1]),
      .take_a_o (take_a),
      .a_first_o(a_first)
  );

  assign take[0]       = step;
  assign take[1]       = step;
  assign take_count[0] = take_a;
  assign take_count[1] = TakeW'(Lanes) - take_a;

  // request over the records after the settled ones
  for (genvar x = 0; x < 2; x++) begin : gen_request
    logic pad_inside;

    assign unsettled[x] = count[x] - settled[x];

    always_comb begin
      pad_inside = 1'b0;
      for (int i = 0; i < Window; i++) begin
        ahead_items[x][i] = '{
            valid: CountW'(i) < unsettled[x] && ahead[x][i].valid,
            run: ahead[x][i].run,
            seq: ahead[x][i].seq
        };
        if (CountW'(i) < unsettled[x] && !ahead[x][i].valid) begin
          pad_inside = 1'b1;
        end
      end
    end

    assign has_item[x] = ahead_items[x][0].valid;
    assign complete[x] = (ended[x] && unsettled[x] <= CountW'(Window)) || pad_inside;
    assign request_ready[x] = complete[x] || unsettled[x] >= CountW'(Window) || !enough;
  end

  rh_tie_hdr_t request_hdr;

  assign request_hdr = '{
          node: node_id_i,
          slot: group_slot,
          key_len: slot_key_len_i[group_slot],
          rec_code: '0,
          a_ended: complete[0],
          b_ended: complete[1],
          tag: !tag_q
      };

  assign send = group_long && !outstanding_q && can_merge && (tied_mode_q || tied) &&
                (&has_item) && (&request_ready);

  // reply for this node
  always_comb begin
    reply_hit   = 1'b0;
    reply       = '0;
    reply_ranks = '0;
    for (int e = 0; e < RhEngines; e++) begin
      if (tie_rsp_valid_i[e] && tie_rsp_i[e].node == node_id_i) begin
        reply_hit   = 1'b1;
        reply       = reply | tie_rsp_i[e];
        reply_ranks = reply_ranks | tie_rsp_rank_i[e];
      end
    end
  end

  assign apply = reply_hit && outstanding_q && !request_q && !group_dead &&
                 reply.slot == hdr_q.slot && reply.tag == hdr_q.tag;

  assign settle[0] = apply;
  assign settle[1] = apply;
  assign settle_count[0] = CountW'(reply.settled_a);
  assign settle_count[1] = CountW'(reply.settled_b);

  for (genvar x = 0; x < 2; x++) begin : gen_settle
    for (genvar i = 0; i < Window; i++) begin : gen_rank
      assign settle_ranks[x][i] = next_q + RankW'(reply_ranks[x*Window+i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q     <= 1'b0;
      outstanding_q <= 1'b0;
      tied_mode_q   <= 1'b0;
      tag_q         <= 1'b0;
      consumed_q    <= '0;
      next_q        <= '0;
    end else if (group_dead) begin
      request_q     <= 1'b0;
      outstanding_q <= 1'b0;
      tied_mode_q   <= 1'b0;
      consumed_q    <= next_q;
    end else begin
      consumed_q <= consumed_q + RankW'(taken_settled[0]) + RankW'(taken_settled[1]);
      if (send) begin
        request_q     <= 1'b1;
        outstanding_q <= 1'b1;
        tag_q         <= !tag_q;
      end else if (request_q && tie_req_ready_i) begin
        request_q <= 1'b0;
      end
      if (apply) begin
        outstanding_q <= 1'b0;
        tied_mode_q   <= reply.tied;
        next_q        <= next_q + RankW'(reply.settled_a) + RankW'(reply.settled_b);
      end else if (close) begin
        tied_mode_q <= 1'b0;
      end
    end
  end

  // request register behind one clock gate
  rh_gated_reg #(
      .T(rh_tie_hdr_t)
  ) u_request_hdr (
      .clk_i,
      .enable_i(send),
      .data_i  (request_hdr),
      .data_o  (hdr_q)
  );

  rh_gated_reg #(
      .T(rh_tie_item_t[Items-1:0])
  ) u_request_items (
      .clk_i,
      .enable_i(send),
      .data_i  ({ahead_items[1], ahead_items[0]}),
      .data_o  (items_q)
  );

  // The request register drives the port alone. rh_tiebreak refuses a request of a slot in the
  // cycle of its kill, and the register is clear from the next cycle.
  assign tie_req_valid_o = request_q;
  assign tie_req_hdr_o = hdr_q;
  assign tie_req_items_o = items_q;

  // merge network outside the loop
  assign net_side_in = '{last: close, disordered: |disordered, slot: group_slot};

  rh_mtree_network #(
      .Lanes (Lanes),
      .KeyW  (KeyW),
      .rec_t (rh_tree_rec_t),
      .side_t(side_t)
  ) u_network (
      .clk_i,
      .rst_ni,
      .in_valid_i (step || close),
      .in_side_i  (net_side_in),
      .in_keys_i  ({keys[1], keys[0]}),
      .in_recs_i  ({window[1], window[0]}),
      .out_valid_o(net_valid),
      .out_side_o (net_side),
      .out_recs_o (out_recs_o),
      .busy_o     (net_busy),
      .busy_side_o(net_busy_side)
  );

  // The output is gated with the dead flags of the cycle before, so no output follows dead_i. A
  // block that leaves in the cycle of a kill is queued dead by the parent or the root queue.
  logic [RhSlots-1:0] dead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      dead_q <= dead_i;
    end
  end

  assign out_valid_o = net_valid && !dead_q[net_side.slot];
  assign out_end_o   = net_side.last;
  assign out_slot_o  = net_side.slot;

  // slots held for the drain report
  always_comb begin
    holds_o = window_holds[0] | window_holds[1];
    for (int s = 0; s <= Stages; s++) begin
      if (net_busy[s]) begin
        holds_o[net_busy_side[s].slot] = 1'b1;
      end
    end
    if (outstanding_q) begin
      holds_o[hdr_q.slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // the record counters are testbench-style helpers updated in place
  // verilator lint_off SYNCASYNCNET
  // verilator lint_off BLKSEQ
  // verilator lint_off UNUSEDSIGNAL
  // counts are kept per slot, and a kill clears the slot's counts and closed groups, so groups
  // that a kill cuts short are never compared
  int unsigned  taken_count    [RhSlots];
  int unsigned  sent_count     [RhSlots];
  int unsigned  closed_counts  [RhSlots] [$];
  logic         killed_group;
  rh_tree_rec_t last_out;
  logic         last_out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < RhSlots; s++) begin
        taken_count[s] = 0;
        sent_count[s]  = 0;
        closed_counts[s].delete();
      end
      killed_group   <= 1'b0;
      last_out_valid <= 1'b0;
    end else begin
      if (|dead_i) begin
        killed_group <= 1'b1;
      end
      if (append[0]) taken_count[append_slot[0]] += Lanes;
      if (append[1]) taken_count[append_slot[1]] += Lanes;
      if (close) begin
        closed_counts[group_slot].push_back(taken_count[group_slot]);
        taken_count[group_slot] = 0;
      end
      if (out_valid_o && !out_end_o) begin
        sent_count[out_slot_o] += Lanes;
        for (int i = 0; i < Lanes; i++) begin
          if (i > 0 || last_out_valid) begin
            automatic rh_tree_rec_t prev = i > 0 ? out_recs_o[i-1] : last_out;
            if (!killed_group) begin
              assert (!(prev.pad && !out_recs_o[i].pad))
              else $error("rh_mtree_node %0d: real record after a pad", node_id_i);
              // only inputs that came in order give an ordered output
              assert (net_side.disordered || prev.pad || out_recs_o[i].pad ||
                      prev.prefix <= out_recs_o[i].prefix)
              else $error("rh_mtree_node %0d: prefix order broken", node_id_i);
            end
          end
        end
        last_out <= out_recs_o[Lanes-1];
        last_out_valid <= 1'b1;
      end
      if (out_valid_o && out_end_o) begin
        if (closed_counts[out_slot_o].size() > 0) begin
          assert (closed_counts[out_slot_o][0] == sent_count[out_slot_o])
          else
            $error(
                "rh_mtree_node %0d: %0d records in, %0d out",
                node_id_i,
                closed_counts[out_slot_o][0],
                sent_count[out_slot_o]
            );
          void'(closed_counts[out_slot_o].pop_front());
        end
        sent_count[out_slot_o] = 0;
        last_out_valid <= 1'b0;
        if (!(|dead_i)) killed_group <= 1'b0;
      end
      for (int s = 0; s < RhSlots; s++) begin
        if (dead_i[s]) begin
          taken_count[s] = 0;
          sent_count[s]  = 0;
          closed_counts[s].delete();
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(take_a) <= Lanes)
  else $error("rh_mtree_node %0d: k out of range", node_id_i);

  for (genvar i = 0; i + 1 < Lanes; i++) begin : gen_monotone
    assert property (@(posedge clk_i) disable iff (!rst_ni) step |-> !(a_first[i+1] && !a_first[i]))
    else $error("rh_mtree_node %0d: select not monotone", node_id_i);
  end

  // each window is sorted by the compare key, as the merge network needs
  for (genvar x = 0; x < 2; x++) begin : gen_window_sorted
    for (genvar i = 0; i + 1 < Lanes; i++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        step && !disordered[x] |-> keys[x][i] < keys[x][i+1])
      else $error("rh_mtree_node %0d: window %0d not sorted by the compare key", node_id_i, x);
    end
  end

  // no step takes a record of a request in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step && (outstanding_q || send) |-> 32'(take_count[0]) <= 32'(settled[0]) &&
      32'(take_count[1]) <= 32'(settled[1]))
  else $error("rh_mtree_node %0d: a step took an item of an outstanding request", node_id_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) step && tied |-> enough)
  else $error("rh_mtree_node %0d: tied step without settled records", node_id_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tie_req_valid_o && !tie_req_ready_i && !group_dead |=> tie_req_valid_o &&
      $stable(
      tie_req_items_o
  ) && $stable(
      tie_req_hdr_o
  ) || group_dead)
  else $error("rh_mtree_node %0d: tie request changed while waiting", node_id_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tie_req_valid_o && dead_i[hdr_q.slot] |-> !dead_q[hdr_q.slot])
  else $error("rh_mtree_node %0d: tie request of a slot killed before this cycle", node_id_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) reply_hit |-> apply || group_dead)
  else $error("rh_mtree_node %0d: reply without a matching request", node_id_i);

  logic [RhEngines-1:0] reply_match;
  for (genvar e = 0; e < RhEngines; e++) begin : gen_match
    assign reply_match[e] = tie_rsp_valid_i[e] && tie_rsp_i[e].node == node_id_i;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(reply_match))
  else $error("rh_mtree_node %0d: two replies at once", node_id_i);
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on BLKSEQ
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
