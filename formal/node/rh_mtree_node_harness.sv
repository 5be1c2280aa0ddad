module rh_mtree_node_harness
  import rh_pkg::*;
#(
    parameter int unsigned GroupW = 2,
    parameter int unsigned RecCountW = 6,
    localparam rh_cfg_t Cfg = '{fan_in: 8, lanes: 2, max_key: 16},
    localparam int unsigned SuffixW = 2,
    localparam int unsigned Items = rh_tie_items(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [        1:0]                   in_valid_i,
    input logic         [        1:0]                   in_end_i,
    input rh_tree_rec_t [        1:0][1:0]              in_recs_i,
    input logic         [        1:0][1:0][SuffixW-1:0] in_suffix_i,
    input logic                                         out_room_i,
    input logic         [RhSlots-1:0][5:0]              slot_key_len_i,

    input logic                                                  tie_ready_i,
    input logic                                                  tie_answer_i,
    input logic        [          1:0]                           tie_engine_i,
    input logic        [    Items-1:0][RhRankW-1:0]              tie_spare_rank_i,
    input logic        [RhEngines-1:0]                           other_valid_i,
    input rh_tie_rsp_t [RhEngines-1:0]                           other_rsp_i,
    input logic        [RhEngines-1:0][  Items-1:0][RhRankW-1:0] other_rank_i,

    input logic [RhSlotW-1:0]             slot_i,
    input logic [        1:0][RhRunW-1:0] run_i,
    input logic                           watch_input_i,
    input logic [ GroupW-1:0]             watch_group_i,
    input logic [ RhSeqW-1:0]             watch_seq_i
);

  localparam int unsigned QueueSpare = 1;
  localparam int unsigned HandleW = 5;

  `include "rh_mtree_node_stimulus.svh"

  logic                            tie_taken;
  logic                            tie_answered;
  logic      [1:0][           1:0] real_in;
  logic      [1:0][           1:0] real_out;

  // stream buffers: the full key of every record by the low bits of its sequence
  full_key_t [1:0][2**HandleW-1:0] keys_q;
  logic      [1:0][ RecCountW-1:0] unfreed_q;

  for (genvar x = 0; x < 2; x++) begin : gen_buffer
    always_comb begin
      real_in[x] = '0;
      for (int i = 0; i < Lanes; i++) begin
        if (in_block[x] && !node_recs[x][i].pad) real_in[x] = real_in[x] + 1'b1;
      end
    end

    // the sequences of a run are consecutive, so a record keeps its buffer entry until 32 later
    // records have entered; the node must never hold that many
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        keys_q[x] <= '0;
      end else begin
        for (int i = 0; i < Lanes; i++) begin
          if (in_block[x] && !node_recs[x][i].pad) begin
            keys_q[x][node_recs[x][i].seq[HandleW-1:0]] <= in_key[x][i];
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unfreed_q[x] <= '0;
      end else begin
        unfreed_q[x] <= unfreed_q[x] + RecCountW'(real_in[x]) - RecCountW'(real_out[x]);
      end
    end
  end

  // tiebreak engines
  rh_mtree_tie_model #(
      .Cfg    (Cfg),
      .KeyBits(KeyBits),
      .SuffixW(SuffixW),
      .HandleW(HandleW)
  ) u_tie (
      .clk_i,
      .rst_ni,
      .node_id_i      (RhNodeW'(NodeId)),
      .run_i          (run_q),
      .keys_i         (keys_q),
      .req_valid_i    (tie_req_valid),
      .req_ready_o    (tie_req_ready),
      .req_hdr_i      (tie_req_hdr),
      .req_items_i    (tie_req_items),
      .rsp_valid_o    (tie_rsp_valid),
      .rsp_o          (tie_rsp),
      .rsp_rank_o     (tie_rsp_rank),
      .ready_choice_i (tie_ready_i),
      .answer_choice_i(tie_answer_i),
      .engine_choice_i(tie_engine_i),
      .spare_rank_i   (tie_spare_rank_i),
      .other_valid_i  (other_valid_i),
      .other_rsp_i    (other_rsp_i),
      .other_rank_i   (other_rank_i),
      .taken_o        (tie_taken),
      .answered_o     (tie_answered)
  );

  // records leaving the windows, by the compare keys that the merge network sorts on
  localparam int unsigned KeyW = 3 + RhPrefixW + RhRunW + 1 + $clog2(Lanes);

  typedef logic [KeyW-1:0] node_key_t;

  logic                          step;
  logic                          close;
  logic         [1:0][      1:0] take_count;
  rh_tree_rec_t [1:0][Lanes-1:0] window;
  node_key_t    [1:0][Lanes-1:0] window_key;
  full_key_t    [1:0][Lanes-1:0] full_key;
  logic         [1:0][Lanes-1:0] taken;

  assign step       = u_node.step;
  assign close      = u_node.close;
  assign take_count = u_node.take_count;
  assign window     = u_node.window;
  assign window_key = u_node.keys;

  for (genvar x = 0; x < 2; x++) begin : gen_window
    for (genvar i = 0; i < Lanes; i++) begin : gen_lane
      logic      [HandleW-1:0] handle;
      full_key_t               stored;

      assign handle = window[x][i].seq[HandleW-1:0];
      assign stored = window[x][i].run == run_q[1] ? keys_q[1][handle] : keys_q[0][handle];
      assign full_key[x][i] = {window[x][i].prefix[KeyBits-1:0], stored[SuffixW-1:0]};
      assign taken[x][i] = step && 2'(i) < take_count[x];
    end
  end

  // the taken records in the order of their compare keys
  rh_tree_rec_t [Lanes-1:0] taken_rec;
  full_key_t    [Lanes-1:0] taken_key;
  node_key_t    [Lanes-1:0] taken_node_key;

  always_comb begin
    rh_tree_rec_t [Lanes-1:0] rec;
    full_key_t    [Lanes-1:0] key;
    node_key_t    [Lanes-1:0] node_key;
    case (take_count[0])
      2'd2: begin
        rec = window[0];
        key = full_key[0];
        node_key = window_key[0];
      end
      2'd1: begin
        rec = {window[1][0], window[0][0]};
        key = {full_key[1][0], full_key[0][0]};
        node_key = {window_key[1][0], window_key[0][0]};
      end
      default: begin
        rec = window[1];
        key = full_key[1];
        node_key = window_key[1];
      end
    endcase
    if (node_key[1] < node_key[0]) begin
      taken_rec = {rec[0], rec[1]};
      taken_key = {key[0], key[1]};
      taken_node_key = {node_key[0], node_key[1]};
    end else begin
      taken_rec = rec;
      taken_key = key;
      taken_node_key = node_key;
    end
  end

  // every taken record sorts below every record left behind, so the network puts exactly the
  // taken records in its lower half
  logic separated;

  always_comb begin
    separated = 1'b1;
    for (int x = 0; x < 2; x++) begin
      for (int i = 0; i < Lanes; i++) begin
        for (int y = 0; y < 2; y++) begin
          for (int j = 0; j < Lanes; j++) begin
            if (taken[x][i] && !taken[y][j] && !(window_key[x][i] < window_key[y][j])) begin
              separated = 1'b0;
            end
          end
        end
      end
    end
  end

  // taken stream books
  logic         [   GroupW-1:0] ends_taken_q;
  logic         [RecCountW-1:0] total_taken_q;
  logic         [          1:0] watch_taken_q;
  logic         [    Lanes-1:0] watch_hit;
  logic                         in_watch_group;
  rh_tree_rec_t                 last_taken_q;
  full_key_t                    last_taken_key_q;
  logic                         have_taken_q;

  assign in_watch_group = ends_taken_q == watch_group_q;

  for (genvar i = 0; i < Lanes; i++) begin : gen_hit
    assign watch_hit[i] = step && !taken_rec[i].pad && taken_rec[i].run == run_q[watch_input_q]
                          && taken_rec[i].seq == watch_seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_taken_q  <= '0;
      total_taken_q <= '0;
      watch_taken_q <= '0;
      have_taken_q  <= 1'b0;
      last_taken_q  <= '0;
      last_taken_key_q    <= '0;
    end else begin
      if (close) begin
        ends_taken_q <= ends_taken_q + 1'b1;
        have_taken_q <= 1'b0;
      end
      if (step) begin
        total_taken_q <= total_taken_q + RecCountW'(Lanes);
        have_taken_q  <= 1'b1;
        last_taken_q  <= taken_rec[Lanes-1];
        last_taken_key_q    <= taken_key[Lanes-1];
      end
      watch_taken_q <= watch_taken_q + 2'(watch_hit[0]) + 2'(watch_hit[1]);
    end
  end

  // buffer entries are freed once their records leave the windows
  for (genvar x = 0; x < 2; x++) begin : gen_free
    always_comb begin
      real_out[x] = '0;
      for (int i = 0; i < Lanes; i++) begin
        if (taken[x][i] && !window[x][i].pad) real_out[x] = real_out[x] + 1'b1;
      end
    end
  end

  function automatic logic seq_before(logic [RhSeqW-1:0] first, logic [RhSeqW-1:0] second);
    logic [RhSeqW-1:0] gap;
    gap = second - first;
    return gap != '0 && !gap[RhSeqW-1];
  endfunction

  function automatic logic in_order(rh_tree_rec_t first, full_key_t first_key, rh_tree_rec_t second,
                                    full_key_t second_key);
    if (first.pad) return second.pad;
    if (second.pad) return 1'b1;
    if (first_key != second_key) return first_key < second_key;
    if (first.run != second.run) return first.run < second.run;
    return seq_before(first.seq, second.seq);
  endfunction

  // properties
`ifdef NODE_COUNT
  always_comb begin
    if (rst_ni) begin
      // nothing duplicated, invented or changed
      assert (watch_taken_q <= 2'(watch_entered_q));
      for (int i = 0; i < Lanes; i++) begin
        if (watch_hit[i]) begin
          assert (watch_entered_q && ends_taken_q == watch_entry_q);
          assert (taken_rec[i].prefix == RhPrefixW'(watch_prefix_q));
        end
      end

      // nothing lost when the group ends
      assert (ends_taken_q <= ends_in_q[0]);
      assert (ends_taken_q <= ends_in_q[1]);
      if (close && in_watch_group) begin
        assert (ends_in_q[0] > watch_group_q);
        assert (ends_in_q[1] > watch_group_q);
        assert (total_taken_q == closed_in_q[0] + closed_in_q[1]);
      end
      if (close && watch_entered_q && ends_taken_q == watch_entry_q) begin
        assert (watch_taken_q == 2'd1);
      end

      // stream buffer entries are never reused under a record the node still holds
      for (int x = 0; x < 2; x++) begin
        assert (!in_block[x] || unfreed_q[x] <= RecCountW'(2 ** HandleW - Lanes));
      end
    end
  end
`endif

`ifdef NODE_INDUCT
  // store pointers of both inputs, asserted so that an induction step starts from consistent
  // pointers: the head lies count records before the tail and settled records before the settle
  // pointer, and the per-bank row selects follow their pointer
  localparam int unsigned Staging = 2 * rh_tie_window(Cfg) + Lanes - 1;
  localparam int unsigned Rows = (Staging + 1) / Lanes;

  // restated, as the window's own place sits in its assertion section, which proof reads leave out
  function automatic int unsigned place(logic [Rows-1:0] row, logic [Lanes-1:0] lane);
    int unsigned result;
    result = 0;
    for (int r = 0; r < Rows; r++) begin
      if (row[r]) result += r * Lanes;
    end
    for (int b = 0; b < Lanes; b++) begin
      if (lane[b]) result += b;
    end
    return result;
  endfunction

  function automatic logic one_hot(logic [Rows-1:0] bits);
    return bits != '0 && (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic follows(logic [Rows-1:0] row, logic [Lanes-1:0] lane,
                                   logic [Lanes-1:0][Rows-1:0] select);
    logic reached;
    logic result;
    reached = 1'b0;
    result  = 1'b1;
    for (int b = 0; b < Lanes; b++) begin
      reached = reached || lane[b];
      if (select[b] != (reached ? row : {row[Rows-2:0], row[Rows-1]})) result = 1'b0;
    end
    return result;
  endfunction

  for (genvar x = 0; x < 2; x++) begin : gen_store
    logic [   Rows-1:0]              head_row;
    logic [  Lanes-1:0]              head_lane;
    logic [  Lanes-1:0][   Rows-1:0] head_select;
    logic [   Rows-1:0]              settle_row;
    logic [  Lanes-1:0]              settle_lane;
    logic [  Lanes-1:0][   Rows-1:0] settle_select;
    logic [   Rows-1:0]              tail_row;
    logic [        4:0]              count;
    logic [        4:0]              settled;
    logic                            started;
    logic [RhSlotW-1:0]              window_slot;
    logic                            window_long;
    logic [  Depth-1:0][RhSlotW-1:0] queued_slot;
    logic [  Depth-1:0]              queued;

    assign head_row      = u_node.gen_input[x].u_window.head_q.row;
    assign head_lane     = u_node.gen_input[x].u_window.head_q.lane;
    assign head_select   = u_node.gen_input[x].u_window.head_q.select;
    assign settle_row    = u_node.gen_input[x].u_window.settle_q.row;
    assign settle_lane   = u_node.gen_input[x].u_window.settle_q.lane;
    assign settle_select = u_node.gen_input[x].u_window.settle_q.select;
    assign tail_row      = u_node.gen_input[x].u_window.tail_q;
    assign count         = 5'(u_node.gen_input[x].u_window.count_q);
    assign settled       = 5'(u_node.gen_input[x].u_window.settled_q);
    assign started       = u_node.gen_input[x].u_window.started_o;
    assign window_slot   = u_node.gen_input[x].u_window.slot_q;
    assign window_long   = u_node.gen_input[x].u_window.long_key_q;

    for (genvar e = 0; e < Depth; e++) begin : gen_entry
      assign queued_slot[e] = u_node.gen_input[x].u_window.u_queue.u_fifo.gen_gated.storage_q[e].slot;
      assign queued[e] = (e + Depth - 32'(u_node.gen_input[x].u_window.u_queue.u_fifo.read_ptr_q))
          % Depth < 32'(u_node.gen_input[x].u_window.u_queue.u_fifo.count_q);
    end

    always_comb begin
      if (rst_ni) begin
        assert (one_hot(head_row) && one_hot(head_lane) && one_hot(settle_row));
        assert (one_hot(settle_lane) && one_hot(tail_row));
        assert (follows(head_row, head_lane, head_select));
        assert (follows(settle_row, settle_lane, settle_select));
        assert ((place(head_row, head_lane) + count) % (Rows * Lanes) == place(tail_row, 1));
        assert ((place(
            head_row, head_lane
        ) + settled) % (Rows * Lanes) == place(
            settle_row, settle_lane
        ));
        assert (count <= 5'(Staging) && settled <= count);
        assert (!started || (window_slot == slot_q && window_long == long_key));
        for (int e = 0; e < Depth; e++) begin
          assert (!queued[e] || queued_slot[e] == slot_q);
        end
      end
    end
  end
`endif

`ifdef NODE_ORDER
  always_comb begin
    if (rst_ni) begin
      // order inside a group, ties resolved by suffix, run id and sequence
      if (step) begin
        assert (!have_taken_q || in_order(
            last_taken_q, last_taken_key_q, taken_rec[0], taken_key[0]
        ));
        assert (in_order(taken_rec[0], taken_key[0], taken_rec[1], taken_key[1]));
      end

      // slot
      if (step || close) begin
        assert (u_node.group_slot == slot_q);
      end
    end
  end
`endif

`ifdef NODE_SELECT
  // the network gets two sorted windows and passes up exactly the taken records
  always_comb begin
    if (rst_ni && step) begin
      for (int x = 0; x < 2; x++) begin
        assert (window_key[x][0] < window_key[x][1]);
      end
      for (int i = 0; i < Lanes; i++) begin
        for (int j = 0; j < Lanes; j++) begin
          assert (window_key[0][i] != window_key[1][j]);
        end
      end
      assert (separated);
    end
  end
`endif

`ifdef NODE_COVER
  // output books for reachability
  logic              out_block;
  logic              out_close;
  logic [GroupW-1:0] ends_out_q;
  logic              tie_seen_q;
  logic              real_out_q;
  logic              first_real_q;

  assign out_block = out_valid && !out_end;
  assign out_close = out_valid && out_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_out_q   <= '0;
      tie_seen_q   <= 1'b0;
      real_out_q   <= 1'b0;
      first_real_q <= 1'b0;
    end else begin
      if (tie_answered) tie_seen_q <= 1'b1;
      if (out_close) begin
        ends_out_q <= ends_out_q + 1'b1;
        real_out_q <= 1'b0;
        if (ends_out_q == '0) first_real_q <= real_out_q;
      end else if (out_block && !out_recs[0].pad) begin
        real_out_q <= 1'b1;
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_ni) begin
      cover (out_close && ends_out_q == GroupW'(1) && tie_seen_q && first_real_q && real_out_q);
      cover (close && ends_taken_q == GroupW'(1) && tie_seen_q);
      cover (step && tie_seen_q && taken_key[0] == taken_key[1] && !taken_rec[1].pad);
    end
  end
`endif

endmodule
