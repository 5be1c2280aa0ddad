module tb_rh_formal_props
  import rh_pkg::*;
#(
    parameter int unsigned Cycles = 100000,
    parameter int unsigned Seed   = 7
);

  localparam rh_cfg_t Cfg = '{fan_in: 8, lanes: 2, max_key: 8};
  localparam int unsigned Lanes = 2;
  localparam int unsigned Leaves = 4;
  localparam int unsigned IdxW = $clog2(Leaves);
  localparam int unsigned Stages = $clog2(2 * Lanes);
  localparam int unsigned Reserve = Stages + 2;
  localparam int unsigned Depth = Reserve + 3;
  localparam int unsigned Latency = 1 + (IdxW + 1) / 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // merge node
  logic         [                  1:0]              in_valid;
  logic         [                  1:0]              in_ready;
  logic         [                  1:0]              in_end;
  logic         [                  1:0][RhSlotW-1:0] in_slot;
  rh_tree_rec_t [                  1:0][  Lanes-1:0] in_recs;
  logic         [                  1:0]              in_room;
  logic                                              out_valid;
  logic                                              out_end;
  logic         [          RhSlotW-1:0]              out_slot;
  rh_tree_rec_t [            Lanes-1:0]              out_recs;
  logic                                              out_room;
  logic         [          RhSlots-1:0][        5:0] slot_key_len;
  logic                                              tie_req_valid;
  rh_tie_hdr_t                                       tie_req_hdr;
  rh_tie_item_t [rh_tie_items(Cfg)-1:0]              tie_req_items;
  logic         [          RhSlots-1:0]              holds;

  rh_mtree_node #(
      .Cfg    (Cfg),
      .Depth  (Depth),
      .Reserve(Reserve)
  ) u_node (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .node_id_i      (RhNodeW'(1)),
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
      .tie_req_ready_i(1'b1),
      .tie_req_hdr_o  (tie_req_hdr),
      .tie_req_items_o(tie_req_items),
      .tie_rsp_valid_i('0),
      .tie_rsp_i      ('0),
      .tie_rsp_rank_i ('0),
      .holds_o        (holds)
  );

  // refill scheduler
  logic        [Leaves-1:0]                elig;
  logic        [Leaves-1:0]                urgent;
  logic        [Leaves-1:0][RhPrefixW-1:0] key;
  logic                                    pick_valid;
  logic        [  IdxW-1:0]                pick_idx;
  logic                                    take;
  logic                                    bus_ready;
  int unsigned                             cool;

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

  assign take = bus_ready && pick_valid && cool == 0 && elig[pick_idx];

  // node stimulus, one sorted run per input with the prefix in 4 bits
  logic        [       1:0][RhRunW-1:0] run_of;
  logic        [       1:0][       3:0] prefix_next;
  logic        [       1:0][RhSeqW-1:0] seq_next;
  logic        [       1:0]             padded;
  int unsigned                          group_left      [2];
  int unsigned                          groups_out = 0;
  int unsigned                          records_out = 0;
  int unsigned                          decisions = 0;
  logic        [       1:0]             fired;
  logic        [Leaves-1:0]             taken;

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
    if ($urandom_range(3) == 0 && prefix_next[x] != 4'hF) prefix_next[x] += 1'b1;
    rec.prefix = RhPrefixW'(prefix_next[x]);
    rec.run = run_of[x];
    rec.seq = seq_next[x];
    seq_next[x] += 1'b1;
    group_left[x]--;
    return rec;
  endfunction

  task automatic new_group(int x);
    padded[x] = 1'b0;
    prefix_next[x] = 4'($urandom_range(3));
    seq_next[x] = RhSeqW'($urandom);
    group_left[x] = $urandom_range(9);
  endtask

  initial begin
    void'($urandom(Seed));
    run_of = {RhRunW'(5), RhRunW'(2)};
    in_slot = {RhSlotW'(1), RhSlotW'(1)};
    slot_key_len = '{default: 6'd8};
    in_valid = '0;
    in_end = '0;
    in_recs = '0;
    out_room = 1'b0;
    elig = '0;
    urgent = '0;
    key = '0;
    bus_ready = 1'b0;
    new_group(0);
    new_group(1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      for (int x = 0; x < 2; x++) begin
        if (fired[x] && in_end[x]) new_group(x);
      end
      for (int x = 0; x < 2; x++) begin
        if (!in_valid[x] || fired[x]) begin
          in_valid[x] = $urandom_range(2) != 0;
          in_end[x]   = 1'b0;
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
      // leaves change state slowly, so a starved leaf often waits through several decisions
      for (int l = 0; l < Leaves; l++) begin
        if (taken[l] && $urandom_range(3) != 0) urgent[l] = 1'b0;
        if ($urandom_range(15) == 0) elig[l] = !elig[l];
        if ($urandom_range(15) == 0) urgent[l] = !urgent[l];
      end
      for (int l = 0; l < Leaves; l++) key[l] = RhPrefixW'($urandom_range(7));
      bus_ready = $urandom_range(3) != 0;
    end

    if (groups_out < 100 || records_out < 1000 || decisions < 1000) begin
      $fatal(1, "tb_rh_formal_props: too little traffic (%0d groups, %0d records, %0d decisions)",
             groups_out, records_out, decisions);
    end
    $display("tb_rh_formal_props: PASS, %0d groups, %0d records, %0d scheduler decisions",
             groups_out, records_out, decisions);
    $finish;
  end

  always @(posedge clk) begin
    fired <= in_valid & in_ready;
    taken <= take ? Leaves'(1) << pick_idx : '0;
    if (rst_n) begin
      if (out_valid && out_end) groups_out <= groups_out + 1;
      if (out_valid && !out_end) records_out <= records_out + Lanes;
      if (take) decisions <= decisions + 1;
      if (take) cool <= Latency;
      else if (cool != 0) cool <= cool - 1;
    end else begin
      cool <= 0;
    end
  end

endmodule

bind rh_mtree_node rh_mtree_node_props #(.Cfg(Cfg)) u_props (.*);

bind rh_fetch_sched rh_fetch_sched_props #(.Leaves(Leaves)) u_props (.*);
