module tb_rh_formal_props
  import rh_pkg::*;
#(
    parameter int unsigned Cycles = 100000,
    parameter int unsigned Seed   = 7
);

  localparam rh_cfg_t Cfg = '{fan_in: 8, lanes: 2, max_key: 16};
  localparam int unsigned Lanes = 2;
  localparam int unsigned Leaves = 4;
  localparam int unsigned IdxW = $clog2(Leaves);
  localparam int unsigned Stages = $clog2(2 * Lanes);
  localparam int unsigned Reserve = Stages + 2;
  localparam int unsigned Depth = Reserve + 1;
  localparam int unsigned Window = rh_tie_window(Cfg);
  localparam int unsigned Items = rh_tie_items(Cfg);
  localparam int unsigned SuffixW = 2;
  localparam int unsigned NodeId = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // merge node
  logic         [          1:0]                           in_valid;
  logic         [          1:0]                           in_ready;
  logic         [          1:0]                           in_end;
  logic         [          1:0][RhSlotW-1:0]              in_slot;
  rh_tree_rec_t [          1:0][  Lanes-1:0]              in_recs;
  logic         [          1:0]                           in_room;
  logic                                                   out_valid;
  logic                                                   out_end;
  logic         [  RhSlotW-1:0]                           out_slot;
  rh_tree_rec_t [    Lanes-1:0]                           out_recs;
  logic         [    Lanes-1:0][SuffixW-1:0]              out_suffix;
  logic                                                   out_room;
  logic         [  RhSlots-1:0][        5:0]              slot_key_len;
  logic                                                   tie_req_valid;
  logic                                                   tie_req_ready;
  rh_tie_hdr_t                                            tie_req_hdr;
  rh_tie_item_t [    Items-1:0]                           tie_req_items;
  logic         [RhEngines-1:0]                           tie_rsp_valid;
  rh_tie_rsp_t  [RhEngines-1:0]                           tie_rsp;
  logic         [RhEngines-1:0][  Items-1:0][RhRankW-1:0] tie_rsp_rank;
  logic         [  RhSlots-1:0]                           holds;

  rh_mtree_node #(
      .Cfg    (Cfg),
      .Depth  (Depth),
      .Reserve(Reserve)
  ) u_node (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .node_id_i      (RhNodeW'(NodeId)),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_end_i       (in_end),
      .in_slot_i      (in_slot),
      .in_recs_i      (in_recs),
      .in_room_o      (in_room),
      .out_valid_o    (out_valid),
      .out_end_o      (out_end),
      .out_slot_o     (out_slot),
      .out_recs_o     (out_recs),
      .out_room_i     (out_room),
      .slot_key_len_i (slot_key_len),
      .dead_i         ('0),
      .tie_req_valid_o(tie_req_valid),
      .tie_req_ready_i(tie_req_ready),
      .tie_req_hdr_o  (tie_req_hdr),
      .tie_req_items_o(tie_req_items),
      .tie_rsp_valid_i(tie_rsp_valid),
      .tie_rsp_i      (tie_rsp),
      .tie_rsp_rank_i (tie_rsp_rank),
      .holds_o        (holds)
  );

  // the order of tied keys needs the suffix of each output record, which only the testbench knows
  rh_mtree_node_props #(
      .Cfg    (Cfg),
      .SuffixW(SuffixW)
  ) u_node_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_end_i       (in_end),
      .in_slot_i      (in_slot),
      .in_recs_i      (in_recs),
      .out_valid_o    (out_valid),
      .out_end_o      (out_end),
      .out_slot_o     (out_slot),
      .out_recs_o     (out_recs),
      .out_suffix_i   (out_suffix),
      .slot_key_len_i (slot_key_len),
      .dead_i         ('0),
      .node_id_i      (RhNodeW'(NodeId)),
      .tie_req_valid_o(tie_req_valid),
      .tie_req_ready_i(tie_req_ready),
      .tie_req_hdr_o  (tie_req_hdr),
      .tie_req_items_o(tie_req_items),
      .tie_rsp_valid_i(tie_rsp_valid),
      .tie_rsp_i      (tie_rsp),
      .holds_o        (holds)
  );

  // stream buffers: full key of every record by input and sequence
  logic [RhPrefixW+SuffixW-1:0] key_table[2][2**RhSeqW];
  logic [1:0][RhRunW-1:0] run_of;

  function automatic logic [RhPrefixW+SuffixW-1:0] key_of(rh_tie_item_t item);
    return key_table[item.run==run_of[1]][item.seq];
  endfunction

  for (genvar i = 0; i < Lanes; i++) begin : gen_out_suffix
    assign out_suffix[i] = SuffixW'(key_table[out_recs[i].run==run_of[1]][out_recs[i].seq]);
  end

  // tiebreak engines, one request in flight, answered after 1 to 8 cycles on a random engine
  function automatic logic precedes(rh_tie_item_t first, rh_tie_item_t second);
    if (key_of(first) != key_of(second)) return key_of(first) < key_of(second);
    return first.run < second.run;
  endfunction

  logic                                     tie_busy;
  int unsigned                              tie_wait;
  int unsigned                              tie_engine;
  rh_tie_rsp_t                              tie_answer;
  logic        [    Items-1:0][RhRankW-1:0] tie_answer_rank;
  logic                                     tie_ready_choice;
  logic        [RhEngines-1:0]              noise_valid;
  rh_tie_rsp_t [RhEngines-1:0]              noise;
  int unsigned                              tie_replies = 0;
  int unsigned                              tie_settled = 0;

  task automatic answer(output rh_tie_rsp_t rsp, output logic [Items-1:0][RhRankW-1:0] rank);
    int count_a;
    int count_b;
    int co_a[Window];
    int co_b[Window];
    rh_tie_item_t a[Window];
    rh_tie_item_t b[Window];
    count_a = 0;
    count_b = 0;
    for (int i = 0; i < Window; i++) begin
      a[i] = tie_req_items[i];
      b[i] = tie_req_items[Window+i];
      co_a[i] = 0;
      co_b[i] = 0;
      if (a[i].valid) count_a++;
      if (b[i].valid) count_b++;
    end
    rsp = '0;
    rsp.node = tie_req_hdr.node;
    rsp.slot = tie_req_hdr.slot;
    rsp.tag = tie_req_hdr.tag;
    for (int i = 0; i < count_a; i++) begin
      for (int j = 0; j < count_b; j++) begin
        if (precedes(b[j], a[i])) co_a[i]++;
        else co_b[j]++;
        if (key_of(a[i]) >> SuffixW == key_of(b[j]) >> SuffixW) rsp.tied = 1'b1;
      end
    end
    for (int i = 0; i < Items; i++) rank[i] = RhRankW'($urandom);
    for (int i = 0; i < count_a; i++) rank[i] = RhRankW'(i + co_a[i]);
    for (int j = 0; j < count_b; j++) rank[Window+j] = RhRankW'(j + co_b[j]);
    if (tie_req_hdr.a_ended && tie_req_hdr.b_ended) begin
      rsp.settled_a = RhRankW'(count_a);
      rsp.settled_b = RhRankW'(count_b);
    end else if (tie_req_hdr.b_ended || (!tie_req_hdr.a_ended && precedes(
            a[count_a-1], b[count_b-1]
        ))) begin
      rsp.settled_a = RhRankW'(count_a);
      rsp.settled_b = RhRankW'(co_a[count_a-1]);
    end else begin
      rsp.settled_a = RhRankW'(co_b[count_b-1]);
      rsp.settled_b = RhRankW'(count_b);
    end
  endtask

  assign tie_req_ready = tie_ready_choice && !tie_busy;

  always_comb begin
    for (int e = 0; e < RhEngines; e++) begin
      tie_rsp_valid[e] = noise_valid[e];
      tie_rsp[e] = noise[e];
      tie_rsp_rank[e] = {Items{6'h2A}};
      if (tie_busy && tie_wait == 0 && tie_engine == e) begin
        tie_rsp_valid[e] = 1'b1;
        tie_rsp[e] = tie_answer;
        tie_rsp_rank[e] = tie_answer_rank;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tie_busy <= 1'b0;
    end else if (tie_req_valid && tie_req_ready) begin
      answer(tie_answer, tie_answer_rank);
      tie_busy   <= 1'b1;
      tie_wait   <= $urandom_range(7);
      tie_engine <= $urandom_range(RhEngines - 1);
    end else if (tie_busy) begin
      if (tie_wait == 0) begin
        tie_busy    <= 1'b0;
        tie_replies <= tie_replies + 1;
        tie_settled <= tie_settled + 32'(tie_answer.settled_a) + 32'(tie_answer.settled_b);
      end else begin
        tie_wait <= tie_wait - 1;
      end
    end
  end

  // refill schedulers, one with random leaves and bus, and one steady: the bus takes every burst
  // and a leaf drops its eligibility only in the cycle after its issue
  logic [Leaves-1:0]                elig;
  logic [Leaves-1:0]                urgent;
  logic [Leaves-1:0][RhPrefixW-1:0] key;
  logic                             pick_valid;
  logic [  IdxW-1:0]                pick_idx;
  logic                             take;
  logic                             bus_ready;
  logic [Leaves-1:0]                steady_elig;
  logic [Leaves-1:0]                steady_urgent;
  logic [Leaves-1:0][RhPrefixW-1:0] steady_key;
  logic                             steady_pick_valid;
  logic [  IdxW-1:0]                steady_pick_idx;
  logic                             steady_take;

  rh_fetch_sched #(
      .Leaves(Leaves),
      .KeyW  (RhPrefixW)
  ) u_sched (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .elig_i      (elig),
      .urgent_i    (urgent),
      .key_i       (key),
      .take_i      (take),
      .take_idx_i  (pick_idx),
      .pick_valid_o(pick_valid),
      .pick_idx_o  (pick_idx)
  );

  rh_fetch_issue_model #(
      .Leaves(Leaves)
  ) u_issue (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .elig_i      (elig),
      .pick_valid_i(pick_valid),
      .pick_idx_i  (pick_idx),
      .bus_ready_i (bus_ready),
      .take_o      (take)
  );

  rh_fetch_sched_props #(
      .Leaves(Leaves)
  ) u_sched_props (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .elig_i      (elig),
      .urgent_i    (urgent),
      .take_i      (take),
      .take_idx_i  (pick_idx),
      .pick_valid_i(pick_valid),
      .bus_ready_i (bus_ready)
  );

  rh_fetch_sched #(
      .Leaves(Leaves),
      .KeyW  (RhPrefixW)
  ) u_steady_sched (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .elig_i      (steady_elig),
      .urgent_i    (steady_urgent),
      .key_i       (steady_key),
      .take_i      (steady_take),
      .take_idx_i  (steady_pick_idx),
      .pick_valid_o(steady_pick_valid),
      .pick_idx_o  (steady_pick_idx)
  );

  rh_fetch_issue_model #(
      .Leaves(Leaves)
  ) u_steady_issue (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .elig_i      (steady_elig),
      .pick_valid_i(steady_pick_valid),
      .pick_idx_i  (steady_pick_idx),
      .bus_ready_i (1'b1),
      .take_o      (steady_take)
  );

  rh_fetch_sched_props #(
      .Leaves(Leaves)
  ) u_steady_props (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .elig_i      (steady_elig),
      .urgent_i    (steady_urgent),
      .take_i      (steady_take),
      .take_idx_i  (steady_pick_idx),
      .pick_valid_i(steady_pick_valid),
      .bus_ready_i (1'b1)
  );

  // node stimulus, one sorted run per input; groups alternate between slot 1 with 8-byte keys
  // and slot 2 with 16-byte keys, whose 4-bit prefixes tie often and carry a 2-bit suffix
  logic        [       1:0][       5:0] key_next;
  logic        [       1:0][RhSeqW-1:0] seq_next;
  logic        [       1:0]             padded;
  logic        [       1:0]             long_group;
  int unsigned                          group_left           [2];
  int unsigned                          groups_in            [2];
  int unsigned                          groups_out = 0;
  int unsigned                          records_out = 0;
  int unsigned                          decisions = 0;
  int unsigned                          steady_decisions = 0;
  int unsigned                          steady_longest = 0;
  logic        [       1:0]             fired;
  logic        [Leaves-1:0]             taken;
  logic        [Leaves-1:0]             steady_taken;

  function automatic rh_tree_rec_t next_record(int x);
    rh_tree_rec_t rec;
    rec = '0;
    if (padded[x] || group_left[x] == 0) begin
      rec.pad = 1'b1;
      rec.prefix = RhPrefixW'($urandom_range(15));
      rec.seq = RhSeqW'($urandom);
      rec.run = RhRunW'($urandom);
      padded[x] = 1'b1;
      return rec;
    end
    if ($urandom_range(2) == 0 && key_next[x] < 6'h3C) begin
      key_next[x] += long_group[x] ? 6'($urandom_range(1, 3)) : 6'd4;
    end
    rec.prefix = RhPrefixW'(key_next[x][5:2]);
    rec.run = run_of[x];
    rec.seq = seq_next[x];
    key_table[x][seq_next[x]] = {rec.prefix, key_next[x][1:0]};
    seq_next[x] += 1'b1;
    group_left[x]--;
    return rec;
  endfunction

  task automatic new_group(int x);
    padded[x] = 1'b0;
    long_group[x] = groups_in[x][0];
    key_next[x] = long_group[x] ? 6'($urandom_range(7)) : 6'(4 * $urandom_range(3));
    group_left[x] = $urandom_range(long_group[x] ? 24 : 9);
  endtask

  initial begin
    void'($urandom(Seed));
    run_of = {RhRunW'(5), RhRunW'(2)};
    in_slot = {RhSlotW'(1), RhSlotW'(1)};
    slot_key_len = '{default: 6'd8};
    slot_key_len[2] = 6'd16;
    groups_in = '{0, 0};
    seq_next = {RhSeqW'($urandom), RhSeqW'($urandom)};
    tie_ready_choice = 1'b0;
    noise_valid = '0;
    noise = '0;
    in_valid = '0;
    in_end = '0;
    in_recs = '0;
    out_room = 1'b0;
    elig = '0;
    urgent = '0;
    key = '0;
    bus_ready = 1'b0;
    steady_elig = '0;
    steady_urgent = '0;
    steady_key = '0;
    new_group(0);
    new_group(1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      for (int x = 0; x < 2; x++) begin
        if (fired[x] && in_end[x]) begin
          groups_in[x]++;
          new_group(x);
        end
      end
      for (int x = 0; x < 2; x++) begin
        if (!in_valid[x] || fired[x]) begin
          in_valid[x] = $urandom_range(2) != 0;
          in_end[x]   = 1'b0;
          in_slot[x]  = long_group[x] ? RhSlotW'(2) : RhSlotW'(1);
          if (in_valid[x]) begin
            if (group_left[x] == 0 && (padded[x] || $urandom_range(1) == 0)) begin
              in_end[x]  = 1'b1;
              in_recs[x] = '0;
            end else begin
              for (int i = 0; i < Lanes; i++) in_recs[x][i] = next_record(x);
            end
          end
        end
      end
      out_room = $urandom_range(3) != 0;
      tie_ready_choice = $urandom_range(2) != 0;
      for (int e = 0; e < RhEngines; e++) begin
        noise_valid[e] = $urandom_range(3) == 0;
        noise[e] = rh_tie_rsp_t'($urandom);
        noise[e].node = RhNodeW'($urandom_range(2, 6));
      end
      // leaves change state slowly, so a starved leaf often waits through several decisions
      for (int l = 0; l < Leaves; l++) begin
        if (taken[l] && $urandom_range(3) != 0) urgent[l] = 1'b0;
        if ($urandom_range(15) == 0) elig[l] = !elig[l];
        if ($urandom_range(15) == 0) urgent[l] = !urgent[l];
      end
      for (int l = 0; l < Leaves; l++) key[l] = RhPrefixW'($urandom_range(7));
      bus_ready = $urandom_range(3) != 0;
      for (int l = 0; l < Leaves; l++) begin
        if (steady_taken[l] && $urandom_range(1) == 0) steady_elig[l] = 1'b0;
        else if (!steady_elig[l] && $urandom_range(7) == 0) steady_elig[l] = 1'b1;
        if (steady_taken[l] && $urandom_range(3) != 0) steady_urgent[l] = 1'b0;
        if ($urandom_range(7) == 0) steady_urgent[l] = !steady_urgent[l];
        steady_key[l] = RhPrefixW'($urandom_range(7));
      end
    end

    if (groups_out < 100 || records_out < 1000 || decisions < 1000 || tie_replies < 1000
        || steady_decisions < 1000) begin
      $fatal(
          1,
          "tb_rh_formal_props: too little traffic (%0d groups, %0d records, %0d tie replies, %0d and %0d decisions)",
          groups_out, records_out, tie_replies, decisions, steady_decisions);
    end
    if (!u_steady_props.steady) begin
      $fatal(1, "tb_rh_formal_props: the steady scheduler's leaves or bus were not steady");
    end
    $display(
        "tb_rh_formal_props: PASS, %0d groups, %0d records, %0d tie replies settling %0d records, %0d scheduler decisions, %0d steady decisions with waits up to %0d cycles",
        groups_out, records_out, tie_replies, tie_settled, decisions, steady_decisions,
        steady_longest);
    $finish;
  end

  always @(posedge clk) begin
    fired <= in_valid & in_ready;
    taken <= take ? Leaves'(1) << pick_idx : '0;
    steady_taken <= steady_take ? Leaves'(1) << steady_pick_idx : '0;
    if (rst_n) begin
      if (out_valid && out_end) groups_out <= groups_out + 1;
      if (out_valid && !out_end) records_out <= records_out + Lanes;
      if (take) decisions <= decisions + 1;
      if (steady_take) steady_decisions <= steady_decisions + 1;
      for (int l = 0; l < Leaves; l++) begin
        if (32'(u_steady_props.cycles[l]) > steady_longest) begin
          steady_longest <= 32'(u_steady_props.cycles[l]);
        end
      end
    end
  end

endmodule
