module rh_mtree_node
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned Heap = 1,
    parameter int unsigned Depth = 8,
    parameter int unsigned Reserve = 5,
    localparam int unsigned Lanes = Cfg.lanes
) (
    input logic clk_i,
    input logic rst_ni,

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

    output logic                       tie_req_valid_o,
    input  logic                       tie_req_ready_i,
    output rh_tie_hdr_t                tie_req_hdr_o,
    output rh_tie_item_t [2*Lanes-1:0] tie_req_items_o,

    input logic [RhEngines-1:0]                           tie_rsp_valid_i,
    input logic [RhEngines-1:0][RhNodeW-1:0]              tie_rsp_node_i,
    input logic [RhEngines-1:0][2*Lanes-1:0][RhRankW-1:0] tie_rsp_rank_i,

    output logic [RhSlots-1:0] holds_o
);

  localparam int unsigned CountW = $clog2(3 * Lanes + 1);
  localparam int unsigned TakeW = $clog2(Lanes + 1);
  localparam int unsigned PosW = $clog2(Lanes);
  localparam int unsigned PrimaryW = RhRunW > RhRankW ? RhRunW : RhRankW;
  localparam int unsigned KeyW = 2 + RhPrefixW + PrimaryW + 1 + PosW;
  localparam int unsigned Stages = $clog2(2 * Lanes);

  typedef struct packed {
    logic               last;
    logic [RhSlotW-1:0] slot;
  } side_t;

  rh_tree_rec_t [        1:0][  Lanes-1:0]           window;
  logic         [        1:0][ CountW-1:0]           count;
  logic         [        1:0]                        ended;
  logic         [        1:0]                        started;
  logic         [        1:0][RhSlotW-1:0]           window_slot;
  logic         [        1:0]                        long_key;
  logic         [        1:0]                        append;
  logic         [        1:0]                        take;
  logic         [        1:0][  TakeW-1:0]           take_count;
  logic         [        1:0][RhSlots-1:0]           window_holds;

  logic         [        1:0]                        full;
  logic         [        1:0][  Lanes-1:0]           item_valid;
  logic                                              group_done;
  logic                                              can_merge;
  logic                                              tied;
  logic                                              step;
  logic                                              close;
  logic         [RhSlotW-1:0]                        group_slot;
  logic                                              group_long;
  logic                                              group_dead;
  logic         [  TakeW-1:0]                        take_a;
  logic         [  Lanes-1:0]                        a_first;

  logic                                              request_q;
  logic                                              waiting_q;
  logic                                              ranked_q;
  logic         [2*Lanes-1:0][RhRankW-1:0]           ranks_q;
  logic                                              reply_hit;
  logic         [2*Lanes-1:0][RhRankW-1:0]           reply_ranks;

  logic         [        1:0][  Lanes-1:0][KeyW-1:0] keys;
  logic                                              net_valid;
  side_t                                             net_side_in;
  side_t                                             net_side;
  logic         [   Stages:0]                        net_busy;
  side_t        [   Stages:0]                        net_busy_side;

  // input windows
  for (genvar x = 0; x < 2; x++) begin : gen_input
    rh_mtree_window #(
        .Cfg    (Cfg),
        .Depth  (Depth),
        .Reserve(Reserve)
    ) u_window (
        .clk_i,
        .rst_ni,
        .in_valid_i    (in_valid_i[x]),
        .in_ready_o    (in_ready_o[x]),
        .in_end_i      (in_end_i[x]),
        .in_slot_i     (in_slot_i[x]),
        .in_recs_i     (in_recs_i[x]),
        .room_o        (in_room_o[x]),
        .dead_i        (dead_i),
        .slot_key_len_i(slot_key_len_i),
        .recs_o        (window[x]),
        .count_o       (count[x]),
        .ended_o       (ended[x]),
        .started_o     (started[x]),
        .slot_o        (window_slot[x]),
        .long_key_o    (long_key[x]),
        .append_o      (append[x]),
        .take_i        (take[x]),
        .take_count_i  (take_count[x]),
        .close_i       (close),
        .holds_o       (window_holds[x])
    );

    assign full[x] = count[x] >= CountW'(Lanes) || ended[x];

    for (genvar i = 0; i < Lanes; i++) begin : gen_item
      assign item_valid[x][i] = CountW'(i) < count[x] && !window[x][i].pad;
    end
  end

  assign group_slot = started[0] ? window_slot[0] : window_slot[1];
  assign group_long = started[0] ? long_key[0] : long_key[1];
  assign group_dead = (started[0] || started[1]) && dead_i[group_slot];

  // step conditions
  assign group_done = ended[0] && ended[1] && count[0] == '0 && count[1] == '0;
  assign can_merge  = full[0] && full[1] && !group_done && !group_dead;
  assign step       = can_merge && out_room_i && (!tied || ranked_q);
  assign close      = group_done && out_room_i && !group_dead;

  // prefix ties over every cross pair
  always_comb begin
    tied = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      for (int j = 0; j < Lanes; j++) begin
        if (item_valid[0][i] && item_valid[1][j] &&
            window[0][i].prefix == window[1][j].prefix) begin
          tied = 1'b1;
        end
      end
    end
    tied = tied && group_long;
  end

  // compare keys: rank after a reply, run for short keys, else window position
  for (genvar x = 0; x < 2; x++) begin : gen_key
    for (genvar i = 0; i < Lanes; i++) begin : gen_lane
      logic [PrimaryW-1:0] primary;
      always_comb begin
        if (ranked_q) begin
          primary = item_valid[x][i] ? PrimaryW'(ranks_q[x*Lanes+i]) : '0;
        end else if (group_long) begin
          primary = '0;
        end else begin
          primary = PrimaryW'(window[x][i].run);
        end
      end
      logic beyond;
      logic filler;

      // records past an end and pads order by position alone, since their fields are arbitrary
      assign beyond = CountW'(i) >= count[x];
      assign filler = beyond || window[x][i].pad;
      assign keys[x][i] = {
        beyond,
        filler && !beyond,
        filler ? RhPrefixW'(0) : window[x][i].prefix,
        filler ? PrimaryW'(0) : primary,
        1'(x),
        PosW'(i)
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

  // tie request and reply
  always_comb begin
    reply_hit   = 1'b0;
    reply_ranks = '0;
    for (int e = 0; e < RhEngines; e++) begin
      if (tie_rsp_valid_i[e] && tie_rsp_node_i[e] == RhNodeW'(Heap)) begin
        reply_hit   = 1'b1;
        reply_ranks = reply_ranks | tie_rsp_rank_i[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
      waiting_q <= 1'b0;
      ranked_q  <= 1'b0;
      ranks_q   <= '0;
    end else if (group_dead) begin
      request_q <= 1'b0;
      waiting_q <= 1'b0;
      ranked_q  <= 1'b0;
    end else begin
      if (can_merge && tied && !ranked_q && !request_q && !waiting_q) begin
        request_q <= 1'b1;
      end else if (request_q && tie_req_ready_i) begin
        request_q <= 1'b0;
        waiting_q <= 1'b1;
      end
      if (waiting_q && reply_hit) begin
        waiting_q <= 1'b0;
        ranked_q  <= 1'b1;
        ranks_q   <= reply_ranks;
      end else if (step) begin
        ranked_q <= 1'b0;
      end
    end
  end

  assign tie_req_valid_o = request_q && !group_dead;
  assign tie_req_hdr_o = '{
          node: RhNodeW'(Heap),
          slot: group_slot,
          key_len: slot_key_len_i[group_slot],
          rec_code: '0
      };

  for (genvar x = 0; x < 2; x++) begin : gen_items
    for (genvar i = 0; i < Lanes; i++) begin : gen_item
      assign tie_req_items_o[x*Lanes+i] = '{
              valid: item_valid[x][i],
              run: window[x][i].run,
              seq: window[x][i].seq,
              prefix: window[x][i].prefix
          };
    end
  end

  // merge network outside the loop
  assign net_side_in = '{last: close, slot: group_slot};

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

  assign out_valid_o = net_valid && !dead_i[net_side.slot];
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
    if (request_q || waiting_q) begin
      holds_o[group_slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // the record counters are testbench-style helpers updated in place
  // verilator lint_off SYNCASYNCNET
  // verilator lint_off BLKSEQ
  // verilator lint_off UNUSEDSIGNAL
  int unsigned  taken_count;
  int unsigned  sent_count;
  int unsigned  closed_counts  [$];
  logic         killed_group;
  rh_tree_rec_t last_out;
  logic         last_out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_count = 0;
      sent_count  = 0;
      closed_counts.delete();
      killed_group   <= 1'b0;
      last_out_valid <= 1'b0;
    end else begin
      if (|dead_i) begin
        killed_group <= 1'b1;
      end
      if (append[0]) taken_count += Lanes;
      if (append[1]) taken_count += Lanes;
      if (close) begin
        closed_counts.push_back(taken_count);
        taken_count = 0;
      end
      if (out_valid_o && !out_end_o) begin
        sent_count += Lanes;
        for (int i = 0; i < Lanes; i++) begin
          if (i > 0 || last_out_valid) begin
            automatic rh_tree_rec_t prev = i > 0 ? out_recs_o[i-1] : last_out;
            if (!killed_group) begin
              assert (!(prev.pad && !out_recs_o[i].pad))
              else $error("rh_mtree_node %0d: real record after a pad", Heap);
              assert (prev.pad || out_recs_o[i].pad || prev.prefix <= out_recs_o[i].prefix)
              else $error("rh_mtree_node %0d: prefix order broken", Heap);
            end
          end
        end
        last_out <= out_recs_o[Lanes-1];
        last_out_valid <= 1'b1;
      end
      if (out_valid_o && out_end_o) begin
        if (!killed_group && closed_counts.size() > 0) begin
          assert (closed_counts[0] == sent_count)
          else
            $error(
                "rh_mtree_node %0d: %0d records in, %0d out", Heap, closed_counts[0], sent_count
            );
        end
        if (closed_counts.size() > 0) void'(closed_counts.pop_front());
        sent_count = 0;
        last_out_valid <= 1'b0;
        if (!(|dead_i)) killed_group <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(take_a) <= Lanes)
  else $error("rh_mtree_node %0d: k out of range", Heap);

  for (genvar i = 0; i + 1 < Lanes; i++) begin : gen_monotone
    assert property (@(posedge clk_i) disable iff (!rst_ni) step |-> !(a_first[i+1] && !a_first[i]))
    else $error("rh_mtree_node %0d: select not monotone", Heap);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) step |-> !tied || ranked_q)
  else $error("rh_mtree_node %0d: tied step without ranks", Heap);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tie_req_valid_o && !tie_req_ready_i && !group_dead |=> tie_req_valid_o &&
      $stable(
      tie_req_items_o
  ) || group_dead)
  else $error("rh_mtree_node %0d: tie request changed while waiting", Heap);

  assert property (@(posedge clk_i) disable iff (!rst_ni) reply_hit |-> waiting_q || group_dead)
  else $error("rh_mtree_node %0d: reply without a request", Heap);

  logic [RhEngines-1:0] reply_match;
  for (genvar e = 0; e < RhEngines; e++) begin : gen_match
    assign reply_match[e] = tie_rsp_valid_i[e] && tie_rsp_node_i[e] == RhNodeW'(Heap);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(reply_match))
  else $error("rh_mtree_node %0d: two replies at once", Heap);
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on BLKSEQ
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
