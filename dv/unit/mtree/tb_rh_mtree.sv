module tb_rh_mtree;
  import rh_pkg::*;

  parameter int unsigned FanIn = 8;
  parameter int unsigned Lanes = 4;
  parameter int unsigned MaxKey = 40;

  localparam rh_cfg_t Cfg = '{fan_in: FanIn, lanes: Lanes, max_key: MaxKey};
  localparam int unsigned Nodes = FanIn - 1;
  localparam int unsigned Window = rh_tie_window(Cfg);
  localparam int unsigned Items = rh_tie_items(Cfg);
  localparam int unsigned Ports = RhEngineWordPorts;
  localparam int unsigned Classes = RhLeafWordOutputs;
  localparam int unsigned Banks = RhLeafWordBanks;
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned NetworkStages = $clog2(2 * Lanes);

  typedef logic [RhKeyW-1:0] key_t;

  class token_c;
    bit           last;
    int           slot;
    int           grp;
    int           gran;
    rh_tree_rec_t recs [Lanes];
    int           ids  [Lanes];
  endclass

  class group_c;
    int slot;
    int key_len;
    int pads;
    int expected[$];
    bit killed;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // dut signals
  logic            [    FanIn-1:0]                           leaf_valid;
  logic            [    FanIn-1:0]                           leaf_ready;
  logic            [    FanIn-1:0]                           leaf_end;
  logic            [    FanIn-1:0][RhSlotW-1:0]              leaf_slot;
  rh_tree_rec_t    [    FanIn-1:0][  Lanes-1:0]              leaf_recs;
  logic                                                      root_valid;
  logic                                                      root_ready;
  logic                                                      root_end;
  logic            [  RhSlotW-1:0]                           root_slot;
  rh_tree_rec_t    [    Lanes-1:0]                           root_recs;
  logic            [  RhSlots-1:0][        5:0]              slot_key_len;
  logic            [  RhSlots-1:0][        1:0]              slot_rec_code;

  logic            [    Nodes-1:0]                           tie_req_valid;
  logic            [    Nodes-1:0]                           tie_req_ready;
  rh_tie_hdr_t     [    Nodes-1:0]                           tie_req_hdr;
  rh_tie_item_t    [    Nodes-1:0][  Items-1:0]              tie_req_items;
  logic            [RhEngines-1:0]                           tie_rsp_valid;
  rh_tie_rsp_t     [RhEngines-1:0]                           tie_rsp;
  logic            [RhEngines-1:0][  Items-1:0][RhRankW-1:0] tie_rsp_rank;

  logic            [    Nodes-1:0]                           rtl_req_ready;
  logic            [RhEngines-1:0]                           rtl_rsp_valid;
  rh_tie_rsp_t     [RhEngines-1:0]                           rtl_rsp;
  logic            [RhEngines-1:0][  Items-1:0][RhRankW-1:0] rtl_rsp_rank;
  logic            [    Nodes-1:0]                           model_req_ready;
  logic            [RhEngines-1:0]                           model_rsp_valid;
  rh_tie_rsp_t     [RhEngines-1:0]                           model_rsp;
  logic            [RhEngines-1:0][  Items-1:0][RhRankW-1:0] model_rsp_rank;

  logic            [    Ports-1:0]                           word_req_valid;
  rh_word_req_t    [    Ports-1:0]                           word_req;
  rh_word_credit_t [    Ports-1:0]                           word_credit;
  logic            [    Ports-1:0]                           word_rsp_valid;
  rh_word_rsp_t    [    Ports-1:0]                           word_rsp;

  logic                                                      kill_valid;
  logic            [  RhSlotW-1:0]                           kill_slot;
  logic                                                      tree_quiet_valid;
  logic            [  RhSlotW-1:0]                           tree_quiet_slot;
  logic                                                      tie_quiet_valid;
  logic            [  RhSlotW-1:0]                           tie_quiet_slot;

  rh_mtree #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .leaf_valid_i   (leaf_valid),
      .leaf_ready_o   (leaf_ready),
      .leaf_end_i     (leaf_end),
      .leaf_slot_i    (leaf_slot),
      .leaf_recs_i    (leaf_recs),
      .root_valid_o   (root_valid),
      .root_ready_i   (root_ready),
      .root_end_o     (root_end),
      .root_slot_o    (root_slot),
      .root_recs_o    (root_recs),
      .slot_key_len_i (slot_key_len),
      .tie_req_valid_o(tie_req_valid),
      .tie_req_ready_i(tie_req_ready),
      .tie_req_hdr_o  (tie_req_hdr),
      .tie_req_items_o(tie_req_items),
      .tie_rsp_valid_i(tie_rsp_valid),
      .tie_rsp_i      (tie_rsp),
      .tie_rsp_rank_i (tie_rsp_rank),
      .kill_valid_i   (kill_valid),
      .kill_slot_i    (kill_slot),
      .quiet_valid_o  (tree_quiet_valid),
      .quiet_slot_o   (tree_quiet_slot)
  );

  rh_tiebreak #(
      .Cfg(Cfg)
  ) u_tiebreak (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tie_req_valid_i (use_rtl_engine ? tie_req_valid : '0),
      .tie_req_ready_o (rtl_req_ready),
      .tie_req_hdr_i   (tie_req_hdr),
      .tie_req_items_i (tie_req_items),
      .tie_rsp_valid_o (rtl_rsp_valid),
      .tie_rsp_o       (rtl_rsp),
      .tie_rsp_rank_o  (rtl_rsp_rank),
      .slot_rec_code_i (slot_rec_code),
      .word_req_valid_o(word_req_valid),
      .word_req_o      (word_req),
      .word_credit_i   (word_credit),
      .word_rsp_valid_i(word_rsp_valid),
      .word_rsp_i      (word_rsp),
      .kill_valid_i    (kill_valid),
      .kill_slot_i     (kill_slot),
      .quiet_valid_o   (tie_quiet_valid),
      .quiet_slot_o    (tie_quiet_slot)
  );

  bit use_rtl_engine;
  assign tie_req_ready = use_rtl_engine ? rtl_req_ready : model_req_ready;
  assign tie_rsp_valid = use_rtl_engine ? rtl_rsp_valid : model_rsp_valid;
  assign tie_rsp       = use_rtl_engine ? rtl_rsp : model_rsp;
  assign tie_rsp_rank  = use_rtl_engine ? rtl_rsp_rank : model_rsp_rank;

  // records and groups
  key_t         rec_key        [    $];
  int           rec_leaf       [    $];
  int           rec_j          [    $];
  int           rec_gran       [    $];
  int           rec_grp        [    $];
  bit           rec_pushed     [    $];
  bit           rec_freed      [    $];
  group_c       groups         [    $];
  token_c       leaf_q         [FanIn] [         $];

  int           gen_pos        [FanIn];
  longint       pushed         [FanIn];
  longint       freed          [FanIn];
  int           ident          [FanIn] [       512];
  logic   [7:0] image          [FanIn] [RhBufBytes];

  int           gap_percent;
  int           tie_requests;
  int           killed_quiet;
  int           stall_percent;
  int           refuse_percent;
  int           errors;
  longint       cycle;
  longint       last_progress;

  function automatic int rec_bytes_of(int key_len);
    if (key_len <= 8) return 16;
    if (key_len <= 24) return 32;
    return 48;
  endfunction

  function automatic key_t random_key(int key_len, int mode);
    key_t key;
    key = '0;
    for (int b = 0; b < key_len; b++) begin
      logic [7:0] value;
      case (mode)
        0: value = 8'($urandom);
        1: value = b == key_len - 1 ? 8'($urandom_range(0, 3)) : 8'h00;
        2: value = b < 8 ? 8'h5a : (b >= 16 && b < 24 ? 8'($urandom) : 8'h00);
        default: value = b < 8 ? 8'($urandom_range(0, 1)) : 8'($urandom_range(0, 2));
      endcase
      key[RhKeyW-1-8*b-:8] = value;
    end
    return key;
  endfunction

  function automatic bit key_before(int a, int b);
    if (rec_key[a] != rec_key[b]) return rec_key[a] < rec_key[b];
    if (rec_leaf[a] != rec_leaf[b]) return rec_leaf[a] < rec_leaf[b];
    return rec_j[a] < rec_j[b];
  endfunction

  // a group from explicit sorted key lists per run
  task automatic add_group_keys(int slot, int key_len, int runs, key_t keys[$][$]);
    group_c group;
    int     gran;
    int     heads  [    $];
    int     run_ids[FanIn] [$];
    group         = new();
    group.slot    = slot;
    group.key_len = key_len;
    group.pads    = 0;
    group.killed  = 0;
    gran          = rec_bytes_of(key_len) / 16;
    for (int r = 0; r < FanIn; r++) begin
      int count;
      count = r < runs ? keys[r].size() : 0;
      for (int j = 0; j < count; j++) begin
        rec_key.push_back(keys[r][j]);
        rec_leaf.push_back(r);
        rec_j.push_back(j);
        rec_gran.push_back(gran);
        rec_grp.push_back(groups.size());
        rec_pushed.push_back(0);
        rec_freed.push_back(0);
        run_ids[r].push_back(rec_key.size() - 1);
      end
      for (int base = 0; base < count; base += Lanes) begin
        token_c token;
        token      = new();
        token.last = 0;
        token.slot = slot;
        token.grp  = groups.size();
        token.gran = gran;
        for (int n = 0; n < Lanes; n++) begin
          if (base + n < count) begin
            token.ids[n]         = run_ids[r][base+n];
            token.recs[n].pad    = 1'b0;
            token.recs[n].prefix = keys[r][base+n][RhKeyW-1-:RhPrefixW];
            token.recs[n].run    = RhRunW'(r);
            token.recs[n].seq    = RhSeqW'(gen_pos[r]);
            gen_pos[r]           = (gen_pos[r] + gran) % 512;
          end else begin
            token.ids[n]         = -1;
            token.recs[n].pad    = 1'b1;
            token.recs[n].prefix = RhPrefixW'($urandom);
            token.recs[n].run    = RhRunW'(r);
            token.recs[n].seq    = RhSeqW'(gen_pos[r]);
            group.pads++;
          end
        end
        leaf_q[r].push_back(token);
      end
      begin
        token_c token;
        token      = new();
        token.last = 1;
        token.slot = slot;
        token.grp  = groups.size();
        token.gran = gran;
        for (int n = 0; n < Lanes; n++) begin
          token.ids[n]  = -1;
          token.recs[n] = '0;
        end
        leaf_q[r].push_back(token);
      end
    end

    // reference order: k-way merge on (key, run, position)
    for (int r = 0; r < FanIn; r++) heads.push_back(0);
    forever begin
      int best;
      best = -1;
      for (int r = 0; r < FanIn; r++) begin
        if (heads[r] < run_ids[r].size()) begin
          if (best < 0 || key_before(run_ids[r][heads[r]], run_ids[best][heads[best]])) begin
            best = r;
          end
        end
      end
      if (best < 0) break;
      group.expected.push_back(run_ids[best][heads[best]]);
      heads[best]++;
    end
    groups.push_back(group);
  endtask

  // a group of random runs, each sorted
  task automatic add_group(int slot, int key_len, int runs, int max_count, int mode,
                           int single_run = -1);
    key_t keys[$][$];
    for (int r = 0; r < FanIn; r++) begin
      key_t run[$];
      int count;
      count = $urandom_range(0, max_count);
      if (single_run >= 0) count = r == single_run ? max_count : 0;
      for (int j = 0; j < count; j++) run.push_back(random_key(key_len, mode));
      run.sort();
      keys.push_back(run);
    end
    add_group_keys(slot, key_len, runs, keys);
  endtask

  function automatic key_t make_key(logic [63:0] prefix, logic [63:0] suffix);
    key_t key;
    key = '0;
    key[RhKeyW-1-:64] = prefix;
    key[RhKeyW-65-:64] = suffix;
    return key;
  endfunction

  // review cases at a node: cross-input suffix tie, and an order set by suffix inside one input
  task automatic add_review_cases(int slot);
    key_t keys[$] [$];
    key_t run [$];
    keys.delete();
    run = '{make_key(5, 9), make_key(6, 0), make_key(7, 0), make_key(8, 0)};
    keys.push_back(run);
    run = '{make_key(5, 1), make_key(20, 0), make_key(21, 0), make_key(22, 0)};
    keys.push_back(run);
    for (int r = 2; r < FanIn; r++) begin
      run.delete();
      keys.push_back(run);
    end
    add_group_keys(slot, 24, 2, keys);

    keys.delete();
    run = '{make_key(5, 2)};
    keys.push_back(run);
    run = '{make_key(4, 0), make_key(5, 1), make_key(6, 0)};
    keys.push_back(run);
    for (int r = 2; r < FanIn; r++) begin
      run.delete();
      for (int j = 0; j < 4; j++) run.push_back(make_key(64'(100 + 10 * r + j), 0));
      keys.push_back(run);
    end
    add_group_keys(slot, 24, FanIn, keys);
  endtask

  // blocks taken at the last leaf, per group and in all
  int last_leaf_tokens[int];
  int last_leaf_total;

  // leaf drivers with the stream buffer limit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_valid <= '0;
    end else begin
      for (int r = 0; r < FanIn; r++) begin
        if (leaf_valid[r] && (leaf_ready[r] || (kill_valid && kill_slot == leaf_slot[r]))) begin
          token_c token;
          token = leaf_q[r].pop_front();
          if (leaf_ready[r] && r == FanIn - 1) begin
            last_leaf_tokens[token.grp]++;
            last_leaf_total++;
          end
          for (int n = 0; n < Lanes; n++) begin
            if (leaf_ready[r] && !token.last && token.ids[n] >= 0) begin
              write_record(r, token.ids[n], int'(token.recs[n].seq));
              pushed[r] += token.gran;
            end
          end
          leaf_valid[r] <= 1'b0;
        end
        if (!(leaf_valid[r] && !leaf_ready[r])) begin
          if (leaf_q[r].size() > 0 && $urandom_range(0, 99) >= gap_percent) begin
            token_c token;
            int     needed;
            token  = leaf_q[r][0];
            needed = 0;
            for (int n = 0; n < Lanes; n++)
            if (token.ids[n] >= 0 && !token.last) needed += token.gran;
            if (pushed[r] + needed - freed[r] <= 256) begin
              leaf_valid[r] <= 1'b1;
              leaf_end[r]   <= token.last;
              leaf_slot[r]  <= RhSlotW'(token.slot);
              for (int n = 0; n < Lanes; n++) leaf_recs[r][n] <= token.recs[n];
            end
          end
        end
      end
    end
  end

  task automatic write_record(int leaf, int id, int seq);
    int bytes;
    int start;
    bytes = rec_gran[id] * 16;
    start = (seq % 256) * 16;
    ident[leaf][seq] = id;
    rec_pushed[id] = 1;
    for (int w = 0; w < bytes / 8; w++) begin
      word_owner[leaf][(2*(seq%256)+w)%512]  = id;
      word_offset[leaf][(2*(seq%256)+w)%512] = w;
    end
    for (int b = 0; b < bytes; b++) begin
      logic [7:0] value;
      if (b < bytes - 8) value = rec_key[id][RhKeyW-1-8*b-:8];
      else if (b < bytes - 4) value = 8'(id >> (8 * (b - bytes + 8)));
      else value = 8'hee;
      image[leaf][(start+b)%RhBufBytes] = value;
    end
  endtask

  // tree quiet of each slot against its latest kill
  bit     slot_pending     [RhSlots];
  longint slot_kill_at     [RhSlots];
  longint slot_last_pop    [RhSlots];
  longint slot_quiet_at    [RhSlots];
  int     slot_first       [RhSlots];

  // root sink and reference check
  int     check_group;
  int     check_pos;
  int     check_pads;
  bit     check_pad_seen;
  longint root_reals;
  longint first_root_cycle;
  longint last_root_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_ready <= 1'b0;
    end else begin
      root_ready <= $urandom_range(0, 99) >= stall_percent;
      if (root_valid && root_ready) begin
        group_c group;
        last_progress = cycle;
        if (check_group >= groups.size()) begin
          $error("root block after the last group");
          errors++;
        end else begin
          group = groups[check_group];
          // the next group's first block may leave before, with or after the tree's quiet, and
          // killed groups of other slots ahead of it may have left nothing at the root
          while (group.killed && int'(root_slot) != group.slot && check_group + 1 < groups.size())
          begin
            check_group++;
            check_pos = 0;
            check_pads = 0;
            check_pad_seen = 0;
            group = groups[check_group];
          end
          if (group.killed && int'(root_slot) != group.slot) begin
            $error("slot %0d: block after the last group", root_slot);
            errors++;
          end else if (group.killed) begin
            if (killed_quiet != 0) begin
              $error("slot %0d: block after the drain report", group.slot);
              errors++;
            end
            if (slot_quiet_at[group.slot] >= 0 ||
                (tree_quiet_valid && int'(tree_quiet_slot) == group.slot)) begin
              $error("slot %0d: block of a killed group at or after the tree's quiet", group.slot);
              errors++;
            end
          end else if (int'(root_slot) != group.slot) begin
            $error("group %0d: slot %0d, expected %0d", check_group, root_slot, group.slot);
            errors++;
          end
          if (group.killed) begin
          end else if (root_end) begin
            if (check_pos != group.expected.size() || check_pads != group.pads) begin
              $error("group %0d: end after %0d of %0d records, %0d of %0d pads", check_group,
                     check_pos, group.expected.size(), check_pads, group.pads);
              errors++;
            end
            check_group++;
            check_pos = 0;
            check_pads = 0;
            check_pad_seen = 0;
          end else begin
            for (int n = 0; n < Lanes; n++) begin
              if (root_recs[n].pad) begin
                check_pads++;
                check_pad_seen = 1;
              end else begin
                int id;
                id = ident[root_recs[n].run][root_recs[n].seq];
                if (first_root_cycle < 0) first_root_cycle = cycle;
                last_root_cycle = cycle;
                root_reals++;
                if (check_pad_seen) begin
                  $error("group %0d: real record after a pad", check_group);
                  errors++;
                end
                if (check_pos >= group.expected.size()) begin
                  $error("group %0d: extra record run %0d seq %0d", check_group, root_recs[n].run,
                         root_recs[n].seq);
                  errors++;
                end else if (id != group.expected[check_pos]) begin
                  $error("group %0d position %0d: record %0d (run %0d), expected %0d (run %0d)",
                         check_group, check_pos, id, rec_leaf[id], group.expected[check_pos],
                         rec_leaf[group.expected[check_pos]]);
                  errors++;
                end
                check_pos++;
                freed[root_recs[n].run] += rec_gran[id];
                rec_freed[id] = 1;
              end
            end
          end
        end
      end
    end
  end

  // behavioral tie engines: merged positions and settled counts from the full keys
  typedef struct {
    int node;
    int slot;
    longint due;
    rh_tie_rsp_t rsp;
    logic [Items-1:0][RhRankW-1:0] ranks;
  } reply_t;
  reply_t replies[$];
  int latency_min;
  int latency_max;

  function automatic int item_id(rh_tie_item_t item);
    return ident[item.run][item.seq];
  endfunction

  function automatic bit prefix_equal(int a, int b);
    return rec_key[a][RhKeyW-1-:RhPrefixW] == rec_key[b][RhKeyW-1-:RhPrefixW];
  endfunction

  // reference reply: positions in the merged order, and the records before both last records
  function automatic reply_t model_reply(rh_tie_hdr_t hdr, rh_tie_item_t [Items-1:0] items);
    reply_t reply;
    int     a_ids           [$];
    int     b_ids           [$];
    int     a_before_last_b;
    int     b_before_last_a;
    bit     a_first;
    reply.rsp   = '0;
    reply.ranks = '0;
    for (int i = 0; i < Window; i++) begin
      if (items[i].valid) a_ids.push_back(item_id(items[i]));
      if (items[Window+i].valid) b_ids.push_back(item_id(items[Window+i]));
    end
    foreach (a_ids[i]) begin
      int ahead_count;
      ahead_count = 0;
      foreach (b_ids[j]) begin
        if (key_before(b_ids[j], a_ids[i])) ahead_count++;
        if (prefix_equal(a_ids[i], b_ids[j])) reply.rsp.tied = 1'b1;
      end
      reply.ranks[i] = RhRankW'(i + ahead_count);
    end
    foreach (b_ids[j]) begin
      int ahead_count;
      ahead_count = 0;
      foreach (a_ids[i]) if (key_before(a_ids[i], b_ids[j])) ahead_count++;
      reply.ranks[Window+j] = RhRankW'(j + ahead_count);
    end
    a_before_last_b = 0;
    b_before_last_a = 0;
    a_first = 0;
    if (a_ids.size() > 0 && b_ids.size() > 0) begin
      foreach (a_ids[i]) if (key_before(a_ids[i], b_ids[b_ids.size()-1])) a_before_last_b++;
      foreach (b_ids[j]) if (key_before(b_ids[j], a_ids[a_ids.size()-1])) b_before_last_a++;
      a_first = key_before(a_ids[a_ids.size()-1], b_ids[b_ids.size()-1]);
    end
    if (hdr.a_ended && hdr.b_ended) begin
      reply.rsp.settled_a = RhRankW'(a_ids.size());
      reply.rsp.settled_b = RhRankW'(b_ids.size());
    end else if (hdr.b_ended || (!hdr.a_ended && a_first)) begin
      reply.rsp.settled_a = RhRankW'(a_ids.size());
      reply.rsp.settled_b = RhRankW'(b_before_last_a);
    end else begin
      reply.rsp.settled_a = RhRankW'(a_before_last_b);
      reply.rsp.settled_b = RhRankW'(b_ids.size());
    end
    reply.rsp.node = hdr.node;
    reply.rsp.slot = hdr.slot;
    reply.rsp.tag  = hdr.tag;
    return reply;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_req_ready <= '0;
      model_rsp_valid <= '0;
    end else begin
      model_rsp_valid <= '0;
      if (kill_valid) begin
        for (int q = 0; q < replies.size(); q++) begin
          if (replies[q].slot == int'(kill_slot)) begin
            replies.delete(q);
            q--;
          end
        end
      end
      for (int n = 0; n < Nodes; n++) begin
        if (tie_req_valid[n] && model_req_ready[n] && !use_rtl_engine &&
            !(kill_valid && kill_slot == tie_req_hdr[n].slot)) begin
          reply_t reply;
          reply = model_reply(tie_req_hdr[n], tie_req_items[n]);
          reply.node = n + 1;
          reply.slot = int'(tie_req_hdr[n].slot);
          tie_requests++;
          reply.due = cycle + $urandom_range(latency_min, latency_max);
          replies.push_back(reply);
        end
      end
      for (int n = 0; n < Nodes; n++) begin
        model_req_ready[n] <= replies.size() < 2 * RhEngines && $urandom_range(0, 3) != 0;
      end
      begin
        int port;
        port = 0;
        for (int q = 0; q < replies.size() && port < RhEngines; q++) begin
          if (replies[q].due <= cycle) begin
            model_rsp_valid[port] <= 1'b1;
            model_rsp[port]       <= replies[q].rsp;
            model_rsp_rank[port]  <= replies[q].ranks;
            replies.delete(q);
            q--;
            port++;
          end
        end
      end
    end
  end

  // every reply, from the model or the engines, against the reference
  typedef struct {
    rh_tie_hdr_t hdr;
    rh_tie_item_t [Items-1:0] items;
  } asked_t;
  asked_t asked           [Nodes];
  bit     asking          [Nodes];
  bit     last_tied       [Nodes];
  int     replies_checked;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < RhEngines; e++) begin
        if (tie_rsp_valid[e]) begin
          int n;
          n = int'(tie_rsp[e].node) - 1;
          if (n < 0 || n >= Nodes || !asking[n]) begin
            $error("tie reply to node %0d without a request", n + 1);
            errors++;
          end else begin
            reply_t wanted;
            wanted = model_reply(asked[n].hdr, asked[n].items);
            if (wanted.rsp != tie_rsp[e]) begin
              $error("node %0d: reply settled %0d/%0d tied %0d, expected %0d/%0d tied %0d", n + 1,
                     tie_rsp[e].settled_a, tie_rsp[e].settled_b, tie_rsp[e].tied,
                     wanted.rsp.settled_a, wanted.rsp.settled_b, wanted.rsp.tied);
              errors++;
            end
            for (int i = 0; i < Items; i++) begin
              if (asked[n].items[i].valid && wanted.ranks[i] != tie_rsp_rank[e][i]) begin
                $error("node %0d: item %0d rank %0d, expected %0d", n + 1, i, tie_rsp_rank[e][i],
                       wanted.ranks[i]);
                errors++;
              end
            end
            asking[n] = 0;
            last_tied[n] = tie_rsp[e].tied;
            replies_checked++;
          end
        end
      end
      for (int n = 0; n < Nodes; n++) begin
        if (tie_req_valid[n] && tie_req_ready[n]) begin
          asked[n].hdr = tie_req_hdr[n];
          asked[n].items = tie_req_items[n];
          asking[n] = 1;
        end
      end
      if (kill_valid) begin
        for (int n = 0; n < Nodes; n++) begin
          if (asking[n] && asked[n].hdr.slot == kill_slot) asking[n] = 0;
        end
      end
    end
  end

  // Word ports of rh_fetch with the registered grant. Each port holds two root entries and three
  // others, shows its credit from a register and presents one read a cycle from its present
  // register. The leaf named by that read decides in the cycle of presentation and registers its
  // grant, the port sees the grant one cycle later, and the word follows in the next cycle.
  localparam int unsigned RootEntries = RhWordRootEntries;
  localparam int unsigned Entries = RhWordRootEntries + RhWordPortEntries;

  rh_word_req_t entry          [Ports] [Entries];
  bit           entry_valid    [Ports] [Entries];
  longint       entry_order    [Ports] [Entries];
  longint       write_count    [Ports];
  bit           present_valid  [Ports];
  int           present_entry  [Ports];
  bit           present_again  [Ports];
  rh_word_req_t present_req    [Ports];
  bit           flight_valid   [Ports];
  rh_word_req_t flight_req     [Ports];
  int           flight_slot    [Ports];
  bit           grant_q        [Ports];
  bit           hold_grants;
  bit           free_banks;
  int           buffered_reads;
  int           buffered_shown;
  longint       word_reads;
  longint       word_refusals;
  longint       word_grants;
  longint       word_repeats;
  int           word_owner     [FanIn] [    512];
  int           word_offset    [FanIn] [    512];

  // cycles that a waiting read is not granted, by cause, for root reads (0) and other reads (1)
  localparam int LossAgainRoot = 0;
  localparam int LossAgainOther = 1;
  localparam int LossBehind = 2;
  localparam int LossWriteHeld = 3;
  localparam int LossBankRow = 4;
  localparam int LossClassPick = 5;
  localparam int LossCauses = 6;

  bit     entry_granted [Ports] [   Entries];
  longint kind_reads    [    2];
  longint kind_lost     [    2] [LossCauses];
  longint kind_again    [    2];
  longint kind_no_credit[    2];

  function automatic int bank_of(int addr);
    int granule;
    int half;
    int entry_index;
    granule = addr / 2;
    half = addr % 2;
    entry_index = addr / 8;
    return 2 * (granule % 4) + (half ^ (entry_index % 2));
  endfunction

  // the macro row of a word; at 8 lanes a row holds two bank entries
  function automatic int row_of(int addr);
    return Lanes == 8 ? addr / 16 : addr / 8;
  endfunction

  function automatic logic [63:0] word_at(int leaf, int addr);
    logic [63:0] word;
    for (int b = 0; b < 8; b++) word[63-8*b-:8] = image[leaf][(8*addr+b)%RhBufBytes];
    return word;
  endfunction

  // root slots on a port; they are its lowest candidates
  function automatic int root_cands(int port);
    int count;
    count = 0;
    for (int s = 0; s < rh_tie_slots(Cfg); s++) begin
      if (s % Ports == port) count++;
    end
    return count;
  endfunction

  // next read to present: root entries first, then within the kind a read other than the one in
  // the present register, oldest first
  function automatic int next_entry(int port, bit held[Entries]);
    int best;
    best = -1;
    for (int e = 0; e < Entries; e++) begin
      if (held[e]) begin
        if (best < 0) begin
          best = e;
        end else if ((e < RootEntries) != (best < RootEntries)) begin
          if (e < RootEntries) best = e;
        end else begin
          bit e_current;
          bit best_current;
          e_current    = present_valid[port] && present_entry[port] == e;
          best_current = present_valid[port] && present_entry[port] == best;
          if (e_current != best_current) begin
            if (best_current) best = e;
          end else if (entry_order[port][e] < entry_order[port][best]) begin
            best = e;
          end
        end
      end
    end
    return best;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        for (int e = 0; e < Entries; e++) entry_valid[p][e] = 0;
        write_count[p]   = 0;
        present_valid[p] = 0;
        present_again[p] = 0;
        flight_valid[p]  = 0;
        grant_q[p]       = 0;
        word_credit[p] <= '{root: 1'b1, other: RhWordCreditW'(RhWordPortEntries)};
      end
      word_rsp_valid <= '0;
      buffered_reads = 0;
    end else begin
      bit asks     [Ports];
      bit open_read[Ports];
      bit granted  [Ports];
      bit pair_held[FanIn] [Banks/2];
      int pick     [FanIn] [Classes];

      // grant seen: the bank is read now and the word is on the port in the next cycle
      for (int p = 0; p < Ports; p++) begin
        word_rsp_valid[p] <= flight_valid[p] && grant_q[p];
        if (flight_valid[p] && grant_q[p]) begin
          word_rsp[p].word <= word_at(int'(flight_req[p].leaf), int'(flight_req[p].addr));
          word_rsp[p].tag  <= flight_req[p].tag;
        end
      end

      // write granule reads hold bank pairs at any row, the knob for refusals beyond conflicts
      for (int leaf = 0; leaf < FanIn; leaf++) begin
        for (int q = 0; q < Banks / 2; q++) begin
          pair_held[leaf][q] = hold_grants ||
              (!free_banks && $urandom_range(0, 99) < refuse_percent);
        end
        for (int c = 0; c < Classes; c++) pick[leaf][c] = -1;
      end

      // leaf decision on the present registers; a read presented again after its grant asks no leaf
      for (int p = 0; p < Ports; p++) begin
        asks[p] = present_valid[p] && !(present_again[p] && grant_q[p]);
        open_read[p] = asks[p] &&
            !pair_held[present_req[p].leaf][bank_of(int'(present_req[p].addr))/2];
        granted[p] = 0;
        if (present_valid[p]) word_reads++;
        if (present_valid[p] && !asks[p]) word_repeats++;
      end

      // class picks, the root first and then the lowest port
      for (int p = 0; p < Ports; p++) begin
        if (open_read[p]) begin
          int leaf;
          int c;
          leaf = int'(present_req[p].leaf);
          c = p % Classes;
          if (pick[leaf][c] < 0 || (present_req[p].root && !present_req[pick[leaf][c]].root)) begin
            pick[leaf][c] = p;
          end
        end
      end

      // the lowest class in a bank sets its row; a class at another row is refused, and every open
      // read of a granted class at its pick's word shares the grant
      for (int leaf = 0; leaf < FanIn; leaf++) begin
        for (int c = 0; c < Classes; c++) begin
          int chosen;
          bit class_granted;
          chosen = pick[leaf][c];
          if (chosen >= 0) begin
            int addr;
            addr = int'(present_req[chosen].addr);
            class_granted = 1;
            if (!free_banks) begin
              for (int d = 0; d < c; d++) begin
                int lower_addr;
                lower_addr = pick[leaf][d] < 0 ? -1 : int'(present_req[pick[leaf][d]].addr);
                if (lower_addr >= 0 && bank_of(lower_addr) == bank_of(addr)) begin
                  class_granted = row_of(lower_addr) == row_of(addr);
                  break;
                end
              end
            end
            if (class_granted) begin
              for (int p = c; p < Ports; p += Classes) begin
                if (open_read[p] && present_req[p].leaf == present_req[chosen].leaf &&
                    (free_banks || present_req[p].addr == present_req[chosen].addr)) begin
                  granted[p] = 1;
                end
              end
            end
          end
        end
      end

      // lost cycles of the reads that wait, and engine reads held back by the credit
      for (int p = 0; p < Ports; p++) begin
        bit          blocked_by_again;
        logic [31:0] want;
        logic [31:0] root_mask;
        blocked_by_again = present_valid[p] && present_again[p] && grant_q[p];
        if (blocked_by_again) kind_again[present_req[p].root?0 : 1]++;
        for (int e = 0; e < Entries; e++) begin
          int kind;
          int cause;
          kind = e < RootEntries ? 0 : 1;
          if (entry_valid[p][e] && !entry_granted[p][e]) begin
            if (present_valid[p] && present_entry[p] == e) begin
              int leaf;
              leaf = int'(present_req[p].leaf);
              if (granted[p]) entry_granted[p][e] = 1;
              else if (!open_read[p]) cause = LossWriteHeld;
              else if (pick[leaf][p%Classes] != p) cause = LossClassPick;
              else cause = LossBankRow;
            end else begin
              if (!blocked_by_again) cause = LossBehind;
              else cause = present_req[p].root ? LossAgainRoot : LossAgainOther;
            end
            if (!entry_granted[p][e]) kind_lost[kind][cause]++;
          end
        end
        want = 32'(u_tiebreak.cand_want[p]);
        root_mask = (32'(1) << root_cands(p)) - 1;
        if ((want & root_mask) != 0 && !word_credit[p].root) kind_no_credit[0]++;
        if ((want & ~root_mask) != 0 && word_credit[p].other == '0) kind_no_credit[1]++;
      end

      for (int p = 0; p < Ports; p++) begin
        bit held[Entries];
        int freed;
        int chosen;
        int others_free;
        bit root_free;

        // the grant of the read in flight frees its entry
        freed = flight_valid[p] && grant_q[p] ? flight_slot[p] : -1;
        if (asks[p]) begin
          if (granted[p]) word_grants++;
          else word_refusals++;
        end

        // a read written in this cycle, against the credit shown
        for (int e = 0; e < Entries; e++) held[e] = entry_valid[p][e] && e != freed;
        if (word_req_valid[p]) begin
          int free_entry;
          free_entry = -1;
          note_word_read(p, word_req[p]);
          if (word_req[p].root ? !word_credit[p].root : word_credit[p].other == '0) begin
            $error("port %0d: %s read written without a free entry in the credit", p,
                   word_req[p].root ? "root" : "other");
            errors++;
          end
          if (int'(word_req[p].leaf) >= FanIn) begin
            $error("port %0d: read of leaf %0d beyond the fan-in", p, word_req[p].leaf);
            errors++;
          end
          for (int e = 0; e < Entries; e++) begin
            if (free_entry < 0 && !entry_valid[p][e] && word_req[p].root == (e < RootEntries))
              free_entry = e;
          end
          if (free_entry >= 0) begin
            entry[p][free_entry]         = word_req[p];
            entry_valid[p][free_entry]   = 1;
            entry_order[p][free_entry]   = write_count[p]++;
            entry_granted[p][free_entry] = 0;
            kind_reads[free_entry<RootEntries?0 : 1]++;
            held[free_entry] = 1;
            buffered_reads++;
          end
        end

        // the present register takes its next read, and the read presented now goes in flight
        // unless its entry was freed in this cycle
        chosen = next_entry(p, held);
        flight_valid[p] = present_valid[p] && present_entry[p] != freed;
        flight_req[p] = present_req[p];
        flight_slot[p] = present_entry[p];
        present_again[p] = chosen >= 0 && present_valid[p] && present_entry[p] == chosen;
        present_valid[p] = chosen >= 0;
        present_entry[p] = chosen;
        if (chosen >= 0) present_req[p] = entry[p][chosen];
        grant_q[p] = granted[p];

        if (freed >= 0) begin
          entry_valid[p][freed] = 0;
          buffered_reads--;
        end

        // credit from the entries after this cycle's grant and write
        root_free   = 0;
        others_free = 0;
        for (int e = 0; e < Entries; e++) begin
          if (!entry_valid[p][e]) begin
            if (e < RootEntries) root_free = 1;
            else others_free++;
          end
        end
        word_credit[p] <= '{root: root_free, other: RhWordCreditW'(others_free)};
      end
    end
    buffered_shown <= buffered_reads;
  end

  // root reads ahead dropped on unequal end prefixes, and slots of one context on one port
  bit     root_read_ahead   [int];
  int     ahead_dropped;
  int     shared_port_reads;
  int     last_slot_on_port [Ports][RhTieContexts];
  longint last_cycle_on_port[Ports][RhTieContexts];

  task automatic note_word_read(int port, rh_word_req_t req);
    int id;
    int offset;
    int context_id;
    id = word_owner[req.leaf][req.addr];
    offset = word_offset[req.leaf][req.addr];
    context_id = int'(req.tag.context_id);
    if (req.root && id >= 0) begin
      if (offset >= 2) root_read_ahead[id] = 1;
      else if (offset == 0 && root_read_ahead.exists(id)) begin
        ahead_dropped++;
        root_read_ahead.delete(id);
      end
    end
    if (last_cycle_on_port[port][context_id] >= 0 && cycle - last_cycle_on_port[port][context_id] < 8 &&
        last_slot_on_port[port][context_id] != int'(req.tag.slot)) begin
      shared_port_reads++;
    end
    last_slot_on_port[port][context_id]  = int'(req.tag.slot);
    last_cycle_on_port[port][context_id] = cycle;
  endtask

  always @(posedge clk) begin
    if (rst_n && tie_req_valid[0] && tie_req_ready[0]) root_read_ahead.delete();
  end

  // root round trip from acceptance to reply
  longint root_accept_cycle;
  int     root_trips;
  int     root_trip_min;
  int     root_trip_max;
  longint root_trip_sum;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < RhEngines; e++) begin
        if (tie_rsp_valid[e] && tie_rsp[e].node == RhNodeW'(1) && root_accept_cycle >= 0) begin
          int trip;
          trip = int'(cycle - root_accept_cycle);
          root_trips++;
          root_trip_sum += trip;
          if (trip < root_trip_min) root_trip_min = trip;
          if (trip > root_trip_max) root_trip_max = trip;
          root_accept_cycle = -1;
        end
      end
      if (tie_req_valid[0] && tie_req_ready[0]) root_accept_cycle = cycle;
      if (kill_valid) root_accept_cycle = -1;
    end
  end

  // kill a tied group while the grants are held, so that its reads wait in the request buffers;
  // the tiebreak may report quiet only once none of them is buffered or in flight
  bit checking_buffered_quiet;

  always @(posedge clk) begin
    if (rst_n && checking_buffered_quiet && tie_quiet_valid) begin
      bit in_flight;
      in_flight = buffered_shown > 0 || word_rsp_valid != '0;
      if (in_flight) begin
        $error("tiebreak quiet with %0d reads of the killed slot buffered or in flight",
               buffered_shown);
        errors++;
      end
    end
  end

  task automatic kill_buffered();
    int     group_index;
    longint start;
    key_t   keys        [$][$];
    set_slot(2, 40);
    for (int r = 0; r < FanIn; r++) begin
      key_t run[$];
      for (int j = 0; j < 40; j++) run.push_back(random_key(40, 2));
      run.sort();
      keys.push_back(run);
    end
    add_group_keys(2, 40, FanIn, keys);
    group_index = groups.size() - 1;
    start = cycle;
    while (!(check_group == group_index && check_pos >= 8 && tie_req_valid[0] &&
             tie_req_ready[0])) begin
      @(posedge clk);
      if (check_group > group_index || cycle - start > Watchdog) begin
        $error("kill with reads buffered: no root request after the eighth record");
        errors++;
        $finish;
      end
    end
    @(posedge clk);
    @(negedge clk);
    hold_grants = 1;
    repeat (3) @(negedge clk);
    if (buffered_reads == 0) begin
      $error("kill with reads buffered: no read buffered at the kill");
      errors++;
    end
    $display("kill with %0d reads buffered", buffered_reads);
    checking_buffered_quiet = 1;
    fork
      begin
        repeat (40) @(negedge clk);
        hold_grants = 0;
      end
    join_none
    killed_quiet = 0;
    kill_now(group_index);
    checking_buffered_quiet = 0;
    if (hold_grants) begin
      $error("kill with reads buffered: quiet before the grants were released");
      errors++;
    end
  endtask

  // run one scenario and wait for every group at the root
  task automatic drain(string name);
    int first;
    first = check_group;
    root_reals = 0;
    first_root_cycle = -1;
    last_root_cycle = -1;
    last_progress = cycle;
    while (check_group < groups.size()) begin
      @(posedge clk);
      if (cycle - last_progress > Watchdog) begin
        $error("%s: watchdog, no root block for %0d cycles at group %0d", name, Watchdog,
               check_group);
        errors++;
        $finish;
      end
    end
    if (root_reals > 0) begin
      $display("%s: %0d records, %0.3f records per cycle", name, root_reals,
               real'(root_reals) / real'(last_root_cycle - first_root_cycle + 1));
    end else begin
      $display("%s: done", name);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (use_rtl_engine) tie_requests += $countones(tie_req_valid & tie_req_ready);
  end

  // a node asks for ranks only on a long key, when the request holds a cross pair with equal
  // 8-byte prefixes or the reply to its previous request reported one; an ended flag must mean
  // that no later record of that input exists in the group
  int prefix_tie_requests;

  function automatic bit in_subtree(int leaf, int heap);
    int h;
    h = FanIn + leaf;
    while (h > heap) h = h >> 1;
    return h == heap;
  endfunction

  // the group's reference order, scanned from its end for the input's last record
  function automatic bit last_of_input(int id, int heap);
    group_c group;
    group = groups[rec_grp[id]];
    for (int e = group.expected.size() - 1; e >= 0; e--) begin
      if (in_subtree(rec_leaf[group.expected[e]], heap)) return group.expected[e] == id;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < Nodes; n++) begin
        if (tie_req_valid[n] && tie_req_ready[n]) begin
          bit pair_tied;
          bit unknown;
          bit gap;
          int last[2];
          pair_tied = 0;
          unknown   = 0;
          gap       = 0;
          last      = '{-1, -1};
          for (int x = 0; x < 2; x++) begin
            for (int i = 0; i < Window; i++) begin
              rh_tie_item_t item;
              item = tie_req_items[n][x*Window+i];
              if (item.valid) begin
                if (i > 0 && !tie_req_items[n][x*Window+i-1].valid) gap = 1;
                if (item_id(item) < 0) unknown = 1;
                else last[x] = item_id(item);
              end
            end
          end
          for (int i = 0; i < Window; i++) begin
            for (int j = Window; j < Items; j++) begin
              if (tie_req_items[n][i].valid && tie_req_items[n][j].valid && item_id(
                      tie_req_items[n][i]
                  ) >= 0 && item_id(
                      tie_req_items[n][j]
                  ) >= 0 && prefix_equal(
                      item_id(tie_req_items[n][i]), item_id(tie_req_items[n][j])
                  )) begin
                pair_tied = 1;
              end
            end
          end
          if (unknown) begin
            $error("node %0d: tie request for a record not in its leaf buffer", n + 1);
            errors++;
          end else if (gap || last[0] < 0 || last[1] < 0) begin
            $error("node %0d: tie request with an empty half or a gap in its items", n + 1);
            errors++;
          end else if (!(pair_tied || last_tied[n]) || slot_key_len[tie_req_hdr[n].slot] <= 8) begin
            $error("node %0d: tie request for slot %0d without a prefix tie on a long key", n + 1,
                   tie_req_hdr[n].slot);
            errors++;
          end else if ((tie_req_hdr[n].a_ended && !last_of_input(
                  last[0], 2 * (n + 1)
              )) || (tie_req_hdr[n].b_ended && !last_of_input(
                  last[1], 2 * (n + 1) + 1
              ))) begin
            $error("node %0d: ended flag with later records on that input", n + 1);
            errors++;
          end else begin
            prefix_tie_requests++;
          end
        end
      end
    end
  end

  // drain reports only for a killed slot, one per kill from each unit
  int tree_kills[RhSlots];
  int tie_kills [RhSlots];

  always @(posedge clk) begin
    if (rst_n) begin
      if (tree_quiet_valid) begin
        if (tree_kills[tree_quiet_slot] == 0) begin
          $error("tree drain report for slot %0d without a kill", tree_quiet_slot);
          errors++;
        end else begin
          tree_kills[tree_quiet_slot]--;
        end
      end
      if (tie_quiet_valid) begin
        if (tie_kills[tie_quiet_slot] == 0) begin
          $error("tiebreak drain report for slot %0d without a kill", tie_quiet_slot);
          errors++;
        end else begin
          tie_kills[tie_quiet_slot]--;
        end
      end
      if (kill_valid) begin
        tree_kills[kill_slot]++;
        tie_kills[kill_slot]++;
      end
    end
  end

  // abort one slot in mid-group, as rh_fetch would, and wait for both drain reports
  task automatic kill_group(int group_index, int after_records);
    last_progress = cycle;
    while (!(check_group == group_index && check_pos >= after_records)) begin
      @(posedge clk);
      wait_watchdog($sformatf("kill after %0d records of group %0d", after_records, group_index),
                    group_index);
    end
    kill_now(group_index);
  endtask

  // kill a given number of cycles after the root's next tie request is accepted
  task automatic kill_after_root_request(int group_index, int delay);
    last_progress = cycle;
    while (!(check_group == group_index && tie_req_valid[0] && tie_req_ready[0])) begin
      @(posedge clk);
      wait_watchdog($sformatf("kill after a root request of group %0d", group_index), group_index);
    end
    repeat (delay) @(posedge clk);
    kill_now(group_index);
  endtask

  // a kill point that the group passes without reaching, or a stalled root, ends the run
  task automatic wait_watchdog(string name, int group_index);
    if (cycle - last_progress > Watchdog || check_group > group_index) begin
      $error("%s: the kill point was never reached", name);
      errors++;
      $display("FAIL: %0d errors", errors);
      $finish;
    end
  endtask

  // tree quiet within its bound after the slot's latest kill: the network registers drain by
  // k + stages + 1 and the held flags are registered, a killed block still in the root queue holds
  // the quiet until the cycle after it leaves, and each other slot reported first takes one cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (root_valid && root_ready && slot_pending[root_slot]) slot_last_pop[root_slot] = cycle;
      if (tree_quiet_valid) begin
        for (int s = 0; s < RhSlots; s++) begin
          if (s != int'(tree_quiet_slot) && slot_pending[s]) slot_first[s]++;
        end
        if (slot_pending[tree_quiet_slot]) begin
          int     slot;
          longint bound;
          slot  = int'(tree_quiet_slot);
          bound = slot_kill_at[slot] + NetworkStages + 2;
          if (slot_last_pop[slot] + 1 > bound) bound = slot_last_pop[slot] + 1;
          bound += slot_first[slot];
          if (cycle > bound) begin
            $error("slot %0d: tree quiet at kill + %0d, bound kill + %0d", slot,
                   cycle - slot_kill_at[slot], bound - slot_kill_at[slot]);
            errors++;
          end
          slot_pending[slot]  = 0;
          slot_quiet_at[slot] = cycle;
        end
      end
    end
  end

  // at the negedge ahead of the kill cycle: every group of the slot still to come at the root is
  // killed, and its blocks not yet presented leave the leaf queues
  task automatic start_kill(int slot);
    kill_valid = 1'b1;
    kill_slot = RhSlotW'(slot);
    slot_pending[slot] = 1;
    slot_kill_at[slot] = cycle;
    slot_last_pop[slot] = -1;
    slot_quiet_at[slot] = -1;
    slot_first[slot] = 0;
    for (int g = check_group; g < groups.size(); g++) begin
      if (groups[g].slot == slot && !groups[g].killed) begin
        groups[g].killed = 1;
        for (int r = 0; r < FanIn; r++) begin
          for (int q = 0; q < leaf_q[r].size(); q++) begin
            if (leaf_q[r][q].grp == g && !(q == 0 && leaf_valid[r])) begin
              leaf_q[r].delete(q);
              q--;
            end
          end
        end
      end
    end
  endtask

  // a cycle after the kill: the killed records in the buffers are freed
  task automatic free_killed(int slot);
    for (int g = 0; g < groups.size(); g++) begin
      if (groups[g].slot == slot && groups[g].killed) begin
        foreach (groups[g].expected[e]) begin
          int id;
          id = groups[g].expected[e];
          if (rec_pushed[id] && !rec_freed[id]) begin
            rec_freed[id] = 1;
            freed[rec_leaf[id]] += rec_gran[id];
          end
        end
      end
    end
  endtask

  task automatic kill_now(int group_index);
    group_c group;
    int     tree_quiet;
    int     tie_quiet;
    longint start;
    group = groups[group_index];
    @(negedge clk);
    start_kill(group.slot);
    @(negedge clk);
    kill_valid = 1'b0;
    free_killed(group.slot);
    tree_quiet = 0;
    tie_quiet = 0;
    start = cycle;
    while (!(tree_quiet && tie_quiet) && cycle - start < 4096) begin
      @(posedge clk);
      if (tree_quiet_valid && int'(tree_quiet_slot) == group.slot) tree_quiet++;
      if (tie_quiet_valid && int'(tie_quiet_slot) == group.slot) tie_quiet++;
    end
    killed_quiet = 1;
    if (!(tree_quiet && tie_quiet)) begin
      $error("slot %0d: no drain report within 4096 cycles", group.slot);
      errors++;
    end else begin
      $display("kill: drain reports after %0d cycles", cycle - start);
    end
  endtask

  // Blocks of a killed group queued in a leaf window behind another group's blocks must not hold
  // the kill. The runs of the older group come in key order, so the last leaf keeps its blocks
  // while the root is held. A first pass counts the blocks that the last leaf takes before the
  // tree stops, and the second pass makes the older group two blocks shorter there, so that the
  // killed group's first block waits in that leaf's queue behind blocks of the older group.
  task automatic add_leaf_ordered(int slot, int last_blocks);
    key_t keys[$][$];
    for (int r = 0; r < FanIn; r++) begin
      key_t run[$];
      int count;
      count = (r == FanIn - 1 ? last_blocks : 30) * Lanes;
      for (int j = 0; j < count; j++) run.push_back(make_key(64'(r * 4096 + j), 0));
      keys.push_back(run);
    end
    add_group_keys(slot, 8, FanIn, keys);
  endtask

  // until the last leaf has taken no block for 200 cycles
  task automatic wait_blocked();
    int     taken;
    longint since;
    taken = -1;
    since = cycle;
    while (cycle - since < 200) begin
      @(posedge clk);
      if (last_leaf_total != taken) begin
        taken = last_leaf_total;
        since = cycle;
      end
    end
  endtask

  task automatic kill_queued();
    int older;
    int queued;
    int saved;
    int blocked;
    set_slot(0, 8);
    set_slot(1, 24);
    set_slot(2, 8);
    saved = stall_percent;
    stall_percent = 100;
    older = groups.size();
    add_leaf_ordered(0, 30);
    wait_blocked();
    blocked = last_leaf_tokens[older];
    stall_percent = saved;
    drain("last leaf blocked behind the held root");
    if (blocked < 3 || blocked >= 30) begin
      $error("kill of a queued group: the last leaf took %0d of 30 blocks with the root held",
             blocked);
      errors++;
      return;
    end

    stall_percent = 100;
    older = groups.size();
    add_leaf_ordered(0, blocked - 2);
    queued = groups.size();
    add_group(1, 24, FanIn, Lanes, 2, FanIn - 1);
    add_group(2, 8, FanIn, 20, 0);
    wait_blocked();
    if (!(last_leaf_tokens[queued] == 1 && check_group == older &&
          u_dut.gen_node[FanIn-1].u_node.gen_input[1].u_window.head_valid &&
          !u_dut.gen_node[FanIn-1].u_node.gen_input[1].u_window.head.last &&
          u_dut.gen_node[FanIn-1].u_node.gen_input[1].u_window.head.slot == 0)) begin
      $error("kill of a queued group: its block is not queued behind the older group's");
      errors++;
      stall_percent = saved;
      return;
    end
    killed_quiet = 0;
    kill_now(queued);
    $display("kill of a queued group: reported with the root held at record %0d of %0d", check_pos,
             groups[older].expected.size());
    stall_percent = saved;
    drain("kill of a queued group, older and next groups exact");
  endtask

  // a second kill one cycle ahead_count, in and one cycle after a unit's quiet cycle, of the same slot
  // or of another one; every killed slot must report quiet and then merge exactly
  int     kill_points    [      3] = '{0, 3, 60};

  int     tree_quiets    [RhSlots];
  int     tie_quiets     [RhSlots];
  longint tree_quiet_last[RhSlots];
  longint tie_quiet_last [RhSlots];

  always @(posedge clk) begin
    if (rst_n) begin
      if (tree_quiet_valid) begin
        tree_quiets[tree_quiet_slot]++;
        tree_quiet_last[tree_quiet_slot] = cycle;
      end
      if (tie_quiet_valid) begin
        tie_quiets[tie_quiet_slot]++;
        tie_quiet_last[tie_quiet_slot] = cycle;
      end
    end
  end

  // kill at the negedge ahead_count the sampling edge of cycle, and return that cycle
  task automatic kill_at(int slot, output longint at);
    at = cycle;
    start_kill(slot);
    @(negedge clk);
    kill_valid = 1'b0;
  endtask

  task automatic kill_timing();
    longint start;
    int     tree_delay;
    int     tie_delay;
    @(negedge clk);
    kill_at(1, start);
    repeat (60) @(negedge clk);
    tree_delay = int'(tree_quiet_last[1] - start);
    tie_delay  = int'(tie_quiet_last[1] - start);
    $display("quiet %0d cycles after a kill in the tree, %0d in the tiebreak", tree_delay,
             tie_delay);
    if (tree_quiets[1] != 1 || tie_quiets[1] != 1 || tree_delay < 1 || tie_delay < 1) begin
      $error("one quiet per unit expected after a kill of an idle slot");
      errors++;
      return;
    end
    for (int unit = 0; unit < 2; unit++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        for (int same = 0; same < 2; same++) begin
          int     delay;
          int     second;
          longint first_at;
          longint second_at;
          int     tree_before[RhSlots];
          int     tie_before [RhSlots];
          string  name;
          delay = unit == 0 ? tree_delay : tie_delay;
          second = same ? 1 : 2;
          name = $sformatf(
              "%s kill %0d cycles from the %s quiet",
              same ? "same-slot" : "other-slot",
              offset,
              unit == 0 ? "tree" : "tiebreak"
          );
          repeat (20) @(negedge clk);
          tree_before = tree_quiets;
          tie_before  = tie_quiets;
          kill_at(1, first_at);
          if (delay + offset <= 0) begin
            $display("%s: coincides with the first kill, not run", name);
            continue;
          end
          while (cycle < first_at + delay + offset) @(negedge clk);
          kill_at(second, second_at);
          repeat (60) @(negedge clk);
          if (tree_quiets[1] == tree_before[1] || tie_quiets[1] == tie_before[1] ||
              tree_quiets[second] == tree_before[second] ||
              tie_quiets[second] == tie_before[second] ||
              tree_quiet_last[second] < second_at || tie_quiet_last[second] < second_at) begin
            $error("%s: quiet reports missing", name);
            errors++;
          end
          set_slot(1, 24);
          set_slot(2, 24);
          add_group(1, 24, FanIn, 12, 2);
          add_group(2, 24, FanIn, 12, 2);
          drain($sformatf("%s, next groups exact", name));
        end
      end
    end
  endtask

  // root blocks taken while a scenario logs them
  bit     logging_root;
  longint logged_cycle [$];
  int     logged_slot  [$];
  bit     logged_end   [$];

  always @(posedge clk) begin
    if (rst_n && logging_root && root_valid && root_ready) begin
      logged_cycle.push_back(cycle);
      logged_slot.push_back(int'(root_slot));
      logged_end.push_back(root_end);
    end
  end

  // every run holds the given number of random 8-byte keys
  task automatic add_sized_group(int slot, int count);
    key_t keys[$][$];
    for (int r = 0; r < FanIn; r++) begin
      key_t run[$];
      for (int j = 0; j < count; j++) run.push_back(random_key(8, 0));
      run.sort();
      keys.push_back(run);
    end
    add_group_keys(slot, 8, FanIn, keys);
  endtask

  // one block on the first leaf, so one block and the end marker at the root
  task automatic add_one_block(int slot);
    key_t keys[$][$];
    for (int r = 0; r < FanIn; r++) begin
      key_t run[$];
      if (r == 0) for (int j = 0; j < Lanes; j++) run.push_back(random_key(8, 0));
      run.sort();
      keys.push_back(run);
    end
    add_group_keys(slot, 8, FanIn, keys);
  endtask

  // a record of a live group of the slot taken at a leaf and not yet at the root
  function automatic bit taken_by_tree(int slot);
    for (int g = check_group; g < groups.size(); g++) begin
      if (groups[g].slot == slot && !groups[g].killed) begin
        foreach (groups[g].expected[e]) begin
          if (rec_pushed[groups[g].expected[e]] && !rec_freed[groups[g].expected[e]]) return 1;
        end
      end
    end
    return 0;
  endfunction

  // until every listed slot has both drain reports
  task automatic wait_quiets(string name, int slots[$]);
    longint start;
    start = cycle;
    forever begin
      bit open;
      open = 0;
      foreach (slots[i]) if (slot_pending[slots[i]] || tie_kills[slots[i]] != 0) open = 1;
      if (!open) break;
      if (cycle - start >= 4096) begin
        $error("%s: no drain reports within 4096 cycles", name);
        errors++;
        break;
      end
      @(posedge clk);
    end
    killed_quiet = 1;
  endtask

  // Slot 3 is killed at k while its group merges in the root node, after a root step in k - 1 and
  // with one of its blocks at the root port, and slots 0 and 1 are killed at k + 1 and k + 2. The
  // root is not ready from k through k + hold, so that both lower slots are reported ahead of
  // slot 3 and its bound counts them.
  task automatic kill_lower_slots(bit lower_blocks, int hold);
    int     killed;
    int     saved;
    int     order         [3] = '{3, 0, 1};
    longint kill_cycle;
    string  name;
    string  lower;
    bit     lower_in_tree;
    if (lower_blocks) lower = "with";
    else lower = "without";
    name = $sformatf("slot 3 killed in the root node, slots 0 and 1 %s blocks next, root held %0d",
                     lower, hold);
    for (int s = 0; s < RhSlots; s++) set_slot(s, 8);
    saved  = stall_percent;
    killed = groups.size();
    add_sized_group(3, 120 / FanIn + 40);
    if (lower_blocks) begin
      add_sized_group(0, Lanes);
      add_sized_group(1, Lanes);
    end
    add_sized_group(2, 20);

    // a root step of slot 3 in this cycle, its block at the root port kept into the next, and the
    // lower slots' groups partly in the tree
    stall_percent = 50;
    last_progress = cycle;
    forever begin
      @(negedge clk);
      lower_in_tree = !lower_blocks || (taken_by_tree(0) && taken_by_tree(1));
      if (check_group == killed && check_pos >= 8 && u_dut.gen_node[1].u_node.step &&
          u_dut.gen_node[1].u_node.group_slot == 3 && root_valid && !root_ready &&
          root_slot == 3 && !root_end && lower_in_tree) begin
        break;
      end
      wait_watchdog(name, killed);
    end
    stall_percent = 100;

    @(negedge clk);
    killed_quiet = 0;
    kill_cycle   = cycle;
    for (int offset = 0; offset <= 3 || offset <= hold; offset++) begin
      if (offset > 0) @(negedge clk);
      if (offset > 0 && offset <= 3) begin
        kill_valid = 1'b0;
        free_killed(order[offset-1]);
      end
      if (offset < 3) begin
        if (lower_blocks && offset > 0 && !taken_by_tree(order[offset])) begin
          $error("%s: no block of slot %0d in the tree at its kill", name, order[offset]);
          errors++;
        end
        start_kill(order[offset]);
      end
      if (offset == hold) stall_percent = 0;
    end
    wait_quiets(name, '{3, 0, 1});

    $display(
        "%s: slot 3 quiet at k + %0d after %0d other reports, slots 0 and 1 at k + %0d, k + %0d",
        name, slot_quiet_at[3] - kill_cycle, slot_first[3], slot_quiet_at[0] - kill_cycle,
        slot_quiet_at[1] - kill_cycle);
    if (!(slot_first[3] == 2 && slot_quiet_at[0] < slot_quiet_at[3] &&
          slot_quiet_at[1] < slot_quiet_at[3])) begin
      $error("%s: slots 0 and 1 were not both reported ahead of slot 3", name);
      errors++;
    end
    stall_percent = saved;
    drain($sformatf("%s, next group exact", name));
  endtask

  // The root queue holds only blocks of slot 1 when slot 1 is killed and the root is not ready.
  // From k + 1 the root takes a block in every cycle, as rh_write does for a killed slot, and
  // slot 0 is killed with nothing in the tree where its earliest report meets slot 1's.
  task automatic kill_write_drop();
    int     killed;
    int     saved;
    int     queued;
    int     others;
    longint kill_cycle;
    string  name;
    name = "kill with the root queue full, the root taking a block a cycle from k + 1";
    for (int s = 0; s < RhSlots; s++) set_slot(s, 8);
    saved  = stall_percent;
    killed = groups.size();
    add_sized_group(1, 120 / FanIn + 40);
    add_sized_group(2, 20);

    stall_percent = 0;
    last_progress = cycle;
    while (!(check_group == killed && check_pos >= 8)) begin
      @(negedge clk);
      wait_watchdog(name, killed);
    end
    stall_percent = 100;
    repeat (100) @(negedge clk);
    queued = int'(u_dut.root_slot_count[1]);
    others = 0;
    for (int s = 0; s < RhSlots; s++) if (s != 1) others += int'(u_dut.root_slot_count[s]);
    if (!(check_group == killed && root_valid && !root_ready && root_slot == 1 && queued >= 4 &&
          others == 0)) begin
      $error("%s: %0d blocks of slot 1 and %0d others in the root queue at the kill", name, queued,
             others);
      errors++;
      stall_percent = saved;
      return;
    end

    logging_root = 1;
    killed_quiet = 0;
    kill_cycle   = cycle;
    start_kill(1);
    stall_percent = 0;
    for (int offset = 1; offset <= queued - 2; offset++) begin
      @(negedge clk);
      if (offset == 1) free_killed(1);
      kill_valid = 1'b0;
      if (offset == queued - 3) start_kill(0);
    end
    @(negedge clk);
    kill_valid = 1'b0;
    wait_quiets(name, '{1, 0});
    logging_root = 0;

    $display("%s: %0d blocks queued, slot 0 quiet at k + %0d, slot 1 at k + %0d", name, queued,
             slot_quiet_at[0] - kill_cycle, slot_quiet_at[1] - kill_cycle);
    for (int b = 0; b < queued; b++) begin
      if (b >= logged_cycle.size() || logged_slot[b] != 1 || logged_cycle[b] != kill_cycle + 1 + b)
      begin
        $error("%s: block %0d of slot 1 not taken at k + %0d", name, b, b + 1);
        errors++;
        break;
      end
    end
    if (!(slot_first[1] == 1 && slot_quiet_at[0] < slot_quiet_at[1])) begin
      $error("%s: slot 0 was not reported ahead of slot 1", name);
      errors++;
    end
    if (slot_quiet_at[1] > kill_cycle + NetworkStages + 4 + slot_first[1]) begin
      $error("%s: quiet at k + %0d, beyond k + %0d with the root taking every killed block", name,
             slot_quiet_at[1] - kill_cycle, NetworkStages + 4 + slot_first[1]);
      errors++;
    end
    stall_percent = saved;
    drain($sformatf("%s, next group exact", name));
  endtask

  // A later group of slot 1 waits in the root queue behind the end marker of a group of slot 2
  // when slot 1 is killed. The root node steps only while the root queue holds at most one block,
  // so the root is held from the close of slot 2's group and then takes single blocks until that
  // end marker is at its head. The root stays held until k + log2(2 x lanes) + 2, the earliest
  // quiet without blocks in the root queue. The later group's blocks leave after the end marker,
  // and the quiet of slot 1 must come after them.
  task automatic kill_later_group();
    int     first;
    int     saved;
    int     later;
    int     other_end;
    longint last_killed;
    string  name;
    name = "kill with a later group of the slot queued behind another slot's group";
    for (int s = 0; s < RhSlots; s++) set_slot(s, 8);
    saved = stall_percent;
    stall_percent = 0;
    first = groups.size();
    add_sized_group(1, 12);
    add_one_block(2);
    add_sized_group(1, 20);
    add_sized_group(3, 20);
    last_progress = cycle;
    forever begin
      @(negedge clk);
      if (u_dut.gen_node[1].u_node.close && u_dut.gen_node[1].u_node.group_slot == 2) break;
      wait_watchdog(name, first + 1);
    end
    stall_percent = 100;
    while (!(root_valid && root_slot == 2 && root_end)) begin
      @(negedge clk);
      stall_percent = root_valid && !root_ready && !(root_slot == 2 && root_end) ? 0 : 100;
      wait_watchdog(name, first + 1);
    end
    stall_percent = 100;
    repeat (30) @(negedge clk);
    if (!(check_group == first + 1 && root_valid && !root_ready && root_slot == 2 && root_end &&
          u_dut.root_slot_count[2] == 1 && u_dut.root_slot_count[1] >= 1 &&
          u_dut.root_slot_count[0] == 0 && u_dut.root_slot_count[3] == 0)) begin
      $error("%s: %0d blocks of slot 2 and %0d of slot 1 in the root queue, slot %0d at the head",
             name, u_dut.root_slot_count[2], u_dut.root_slot_count[1], root_slot);
      errors++;
      stall_percent = saved;
      return;
    end

    logging_root = 1;
    killed_quiet = 0;
    start_kill(1);
    @(negedge clk);
    kill_valid = 1'b0;
    free_killed(1);
    repeat (NetworkStages + 1) @(negedge clk);
    stall_percent = saved;
    wait_quiets(name, '{1});
    drain($sformatf("%s, other groups exact", name));
    logging_root = 0;

    other_end = -1;
    later = 0;
    last_killed = -1;
    foreach (logged_slot[b]) begin
      if (logged_slot[b] == 2 && logged_end[b] && other_end < 0) other_end = b;
      if (logged_slot[b] == 1) begin
        last_killed = logged_cycle[b];
        if (other_end >= 0) later++;
      end
    end
    $display("%s: %0d blocks of the later group after slot 2's group, last at %0d, quiet at %0d",
             name, later, last_killed, slot_quiet_at[1]);
    if (later == 0) begin
      $error("%s: no block of the later group left after slot 2's group", name);
      errors++;
    end
    if (slot_quiet_at[1] <= last_killed) begin
      $error("%s: quiet before the later group's last block", name);
      errors++;
    end
  endtask

  initial begin
    string scenario;
    cycle = 0;
    errors = 0;
    check_group = 0;
    check_pos = 0;
    check_pads = 0;
    check_pad_seen = 0;
    gap_percent = 20;
    stall_percent = 20;
    refuse_percent = 8;
    hold_grants = 0;
    word_reads = 0;
    word_refusals = 0;
    word_grants = 0;
    word_repeats = 0;
    kind_reads = '{default: 0};
    kind_lost = '{default: 0};
    kind_again = '{default: 0};
    kind_no_credit = '{default: 0};
    ahead_dropped = 0;
    shared_port_reads = 0;
    foreach (last_cycle_on_port[p, c]) last_cycle_on_port[p][c] = -1;
    foreach (word_owner[r, w]) word_owner[r][w] = -1;
    void'($value$plusargs("refuse=%d", refuse_percent));
    free_banks = $test$plusargs("free_banks");
    root_accept_cycle = -1;
    root_trips = 0;
    root_trip_min = 1 << 30;
    root_trip_max = 0;
    root_trip_sum = 0;
    checking_buffered_quiet = 0;
    logging_root = 0;
    kill_valid = 1'b0;
    kill_slot = '0;
    tie_requests = 0;
    killed_quiet = 0;
    slot_pending = '{default: 0};
    slot_kill_at = '{default: -1};
    slot_last_pop = '{default: -1};
    slot_quiet_at = '{default: -1};
    slot_first = '{default: 0};
    last_leaf_total = 0;
    prefix_tie_requests = 0;
    tree_kills = '{default: 0};
    tie_kills = '{default: 0};
    use_rtl_engine = $test$plusargs("rtl_engine");
    latency_min = 2;
    latency_max = 12;
    replies_checked = 0;
    void'($value$plusargs("latency_max=%d", latency_max));
    void'($value$plusargs("gaps=%d", gap_percent));
    void'($value$plusargs("stalls=%d", stall_percent));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "mixed";
    tree_quiets = '{default: 0};
    tie_quiets = '{default: 0};
    tree_quiet_last = '{default: -1};
    tie_quiet_last = '{default: -1};
    for (int r = 0; r < FanIn; r++) begin
      gen_pos[r] = $urandom_range(0, 511);
      pushed[r]  = 0;
      freed[r]   = 0;
      for (int s = 0; s < 512; s++) ident[r][s] = -1;
      for (int b = 0; b < RhBufBytes; b++) image[r][b] = 8'($urandom);
    end
    slot_key_len  = '{default: 6'd8};
    slot_rec_code = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    case (scenario)
      "mixed": begin
        set_slot(0, 8);
        add_group(0, 8, FanIn, 40, 0);
        drain("random 8-byte keys");
        set_slot(1, 8);
        add_group(1, 8, FanIn, 40, 1);
        drain("duplicates 8-byte keys");
        set_slot(2, 3);
        add_group(2, 3, FanIn / 2, 13, 3);
        drain("short keys, half the leaves");
        set_slot(3, 8);
        add_group(3, 8, FanIn, 0, 0);
        drain("empty group");
        set_slot(0, 16);
        add_group(0, 16, FanIn, 30, 3);
        drain("16-byte keys, tied prefixes");
        set_slot(1, 40);
        add_group(1, 40, FanIn, 300, 1, 0);
        drain("one run holds everything, across buffer wraps");
        set_slot(2, 24);
        add_group(2, 24, FanIn, 30, 2);
        drain("24-byte keys, every prefix tied");
        set_slot(3, 24);
        add_review_cases(3);
        drain("review cases");
        // back to back groups of different slots and key lengths
        set_slot(0, 8);
        set_slot(1, 24);
        set_slot(2, 40);
        set_slot(3, 12);
        add_group(0, 8, FanIn, 20, 1);
        add_group(1, 24, FanIn, 20, 2);
        add_group(2, 40, FanIn, 20, 3);
        add_group(3, 12, FanIn - 1, 20, 0);
        add_group(0, 8, FanIn, 9, 0);
        add_group(1, 24, 1, 50, 3);
        drain("back to back groups");
        set_slot(1, 24);
        set_slot(2, 8);
        add_group(1, 24, FanIn, 60, 2);
        add_group(2, 8, FanIn, 30, 1);
        killed_quiet = 0;
        kill_group(groups.size() - 2, 8);
        drain("kill in mid-group, next group exact");
        // kills of tied groups with requests in flight, at the start and later
        foreach (kill_points[k]) begin
          set_slot(k % RhSlots, 40);
          set_slot((k + 1) % RhSlots, 24);
          add_group(k % RhSlots, 40, FanIn, 50, 2);
          add_group((k + 1) % RhSlots, 24, FanIn, 20, 2);
          killed_quiet = 0;
          kill_group(groups.size() - 2,
                     kill_points[k] < groups[groups.size()-2].expected.size() / 2 ?
                     kill_points[k] : groups[groups.size()-2].expected.size() / 2);
          drain($sformatf("kill of a tied group after %0d records, next group exact", kill_points[k]
                ));
        end
      end
      "kill_timing": begin
        kill_timing();
        // a kill at every cycle of a root round trip, with the next group queued behind
        for (int delay = 0; delay <= 14; delay++) begin
          set_slot(1, 24);
          set_slot(2, 40);
          add_group(1, 24, FanIn, 40, 2);
          add_group(2, 40, FanIn, 20, 2);
          killed_quiet = 0;
          kill_after_root_request(groups.size() - 2, delay);
          drain($sformatf("kill %0d cycles after a root request, next group exact", delay));
        end
      end
      "kill_queued": kill_queued();
      "kill_lower_slots": begin
        kill_lower_slots(0, 3);
        kill_lower_slots(1, NetworkStages + 3);
        if (Lanes >= 4) kill_lower_slots(0, 0);
      end
      "kill_write_drop": kill_write_drop();
      "kill_later_group": kill_later_group();
      "review": begin
        // a follow-on request while the windows hold no cross tie, and fresh records of one input
        // behind unsettled ones of the previous request
        key_t keys[$] [$];
        key_t run [$];
        set_slot(0, 24);
        keys.delete();
        run.delete();
        for (int j = 0; j < 3 * Lanes; j++) run.push_back(make_key(64'h50, 64'(2 * j)));
        for (int j = 0; j < 30; j++) run.push_back(make_key(64'h90, 64'(j)));
        keys.push_back(run);
        run.delete();
        for (int j = 0; j < 5 * Lanes; j++) run.push_back(make_key(64'h50, 64'(2 * j + 1)));
        for (int j = 0; j < 30; j++) run.push_back(make_key(64'h90, 64'(100 + j)));
        keys.push_back(run);
        for (int r = 2; r < FanIn; r++) begin
          run.delete();
          keys.push_back(run);
        end
        add_group_keys(0, 24, 2, keys);
        drain("review t2, follow-on request without a window tie");
        keys.delete();
        run.delete();
        run.push_back(make_key(64'h10, 64'd1));
        for (int j = 0; j < 3 * Lanes + 2; j++) run.push_back(make_key(64'h20, 64'(j)));
        for (int j = 0; j < 20; j++) run.push_back(make_key(64'h80, 64'(j)));
        keys.push_back(run);
        run.delete();
        run.push_back(make_key(64'h10, 64'd2));
        for (int j = 0; j < 5 * Lanes; j++) run.push_back(make_key(64'h40, 64'(j)));
        for (int j = 0; j < 20; j++) run.push_back(make_key(64'h80, 64'(50 + j)));
        keys.push_back(run);
        for (int r = 2; r < FanIn; r++) begin
          run.delete();
          keys.push_back(run);
        end
        add_group_keys(0, 24, 2, keys);
        drain("review t3, unsettled records of one input ahead of fresh ones");
      end
      "buffer_bound": begin
        // every prefix tied and 48-byte records, run 0 holds the smallest keys
        key_t keys[$][$];
        set_slot(0, 40);
        for (int r = 0; r < FanIn; r++) begin
          key_t run[$];
          int count;
          count = r == 0 ? 400 : 40;
          run.delete();
          for (int j = 0; j < count; j++) begin
            key_t key;
            key = random_key(40, 2);
            key[RhKeyW-65] = r != 0;
            run.push_back(key);
          end
          run.sort();
          keys.push_back(run);
        end
        add_group_keys(0, 40, FanIn, keys);
        drain("buffer bound, one run holds the smallest tied keys");
      end
      "word_port": begin
        // root round trip on free banks, 24-byte keys whose first suffix word ties
        set_slot(0, 24);
        add_group(0, 24, FanIn, 60, 2);
        drain("root round trip, first suffix word tied");
        if (root_trips == 0) begin
          $error("root round trip: no root request answered");
          errors++;
        end else begin
          $display(
              "root round trip: %0d requests, %0d to %0d cycles from acceptance to reply, mean %0.2f",
              root_trips, root_trip_min, root_trip_max, real'(root_trip_sum) / root_trips);
          // On free banks only the other context of engine 0 can delay the root, by at most one
          // cycle a word. At 8 lanes two root slots share 20 of the ports and a root entry takes
          // one read every second cycle, so a full request replies in cycle 14 instead of 10.
          if (free_banks && (Lanes == 8 ? root_trip_min > 14 || root_trip_max > 16 :
                             root_trip_min != 10 || root_trip_max > 12)) begin
            $error("root round trip on free banks: %0d to %0d cycles, %0d to %0d expected",
                   root_trip_min, root_trip_max, Lanes == 8 ? 14 : 10, Lanes == 8 ? 16 : 12);
            errors++;
          end
        end

        // end prefixes differ at the root, so its reads ahead of word 2 are dropped
        set_slot(1, 24);
        add_group(1, 24, FanIn, 60, 3);
        drain("root reads ahead dropped on unequal end prefixes");
        $display("root reads ahead dropped: %0d items read again from word 0", ahead_dropped);
        if (ahead_dropped == 0) begin
          $error("no root request dropped its reads ahead");
          errors++;
        end

        // slots of one context that share a port are read in turn at 8 lanes only
        $display("reads on a port shared by two slots of one context: %0d", shared_port_reads);
        if ((Lanes == 8) != (shared_port_reads > 0)) begin
          $error("slots of one context shared a port in %0d reads at %0d lanes", shared_port_reads,
                 Lanes);
          errors++;
        end

        // a kill while the reads of the root are held in the request buffers
        kill_buffered();
        set_slot(3, 24);
        add_group(3, 24, FanIn, 30, 2);
        drain("kill with reads buffered, next group exact");
        $display(
            "word ports: %0d reads presented, %0d granted, %0d refused, %0d again after a grant",
            word_reads, word_grants, word_refusals, word_repeats);
      end
      "rate_short": begin
        set_slot(0, 8);
        add_group(0, 8, FanIn, 1024, 0);
        drain("rate, 8-byte keys");
        report_word_losses();
      end
      "rate_tied": begin
        set_slot(0, 24);
        add_group(0, 24, FanIn, 128, 2);
        drain("rate, 24-byte keys, every prefix tied");
        report_word_losses();
      end
      "rate_tied_long": begin
        set_slot(0, 40);
        add_group(0, 40, FanIn, 128, 2);
        drain("rate, 40-byte keys, every prefix tied");
        report_word_losses();
      end
      default: begin
        $error("unknown scenario %s", scenario);
        errors++;
      end
    endcase

    repeat (20) @(posedge clk);
    $display(
        "tie requests answered: %0d, %0d checked against the prefix model, %0d replies checked",
        tie_requests, prefix_tie_requests, replies_checked);
    if (errors == 0) $display("PASS %s", scenario);
    else $display("FAIL %s: %0d errors", scenario, errors);
    $finish;
  end

  // A read loses a cycle when it waits in its buffer past the cycle after its write and is not
  // granted, either presented and refused or held back by another read in the present register.
  task automatic report_word_losses();
    string kind_name[2] = '{"root", "other"};
    for (int k = 0; k < 2; k++) begin
      $display(
          "word losses %s: %0d reads, %0d presented again after a grant, %0d cycles without credit",
          kind_name[k], kind_reads[k], kind_again[k], kind_no_credit[k]);
      $display("word losses %s: waits behind a granted read presented again: %0d root, %0d other",
               kind_name[k], kind_lost[k][LossAgainRoot], kind_lost[k][LossAgainOther]);
      $display("word losses %s: waits behind another read of the port: %0d", kind_name[k],
               kind_lost[k][LossBehind]);
      $display("word losses %s: refusals: %0d write-held pair, %0d bank at another row, %0d class",
               kind_name[k], kind_lost[k][LossWriteHeld], kind_lost[k][LossBankRow],
               kind_lost[k][LossClassPick]);
    end
    if (root_trips > 0) begin
      $display(
          "root round trip: %0d requests, %0d to %0d cycles from acceptance to reply, mean %0.2f",
          root_trips, root_trip_min, root_trip_max, real'(root_trip_sum) / root_trips);
    end else begin
      $display("root round trip: no root request");
    end
  endtask

  task automatic set_slot(int slot, int key_len);
    slot_key_len[slot]  = 6'(key_len);
    slot_rec_code[slot] = 2'(rec_bytes_of(key_len) / 16 - 1);
  endtask

endmodule
