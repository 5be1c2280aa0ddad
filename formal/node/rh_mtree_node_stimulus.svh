// the including harness declares the stimulus ports, Cfg, SuffixW, QueueSpare, GroupW and
// RecCountW, and it drives the tie port signals declared here.
localparam int unsigned Lanes = Cfg.lanes;
localparam int unsigned KeyBits = 4;
localparam int unsigned FullW = KeyBits + SuffixW;
localparam int unsigned Stages = $clog2(2 * Lanes);
localparam int unsigned Reserve = Stages + 2;
localparam int unsigned Depth = Reserve + QueueSpare;
localparam int unsigned NodeId = 1;

typedef logic [FullW-1:0] full_key_t;

logic         [                  1:0]                                     in_ready;
logic         [                  1:0][          RhSlotW-1:0]              in_slot;
logic         [                  1:0]                                     in_room;
logic                                                                     out_valid;
logic                                                                     out_end;
logic         [          RhSlotW-1:0]                                     out_slot;
rh_tree_rec_t [            Lanes-1:0]                                     out_recs;
logic                                                                     tie_req_valid;
logic                                                                     tie_req_ready;
rh_tie_hdr_t                                                              tie_req_hdr;
rh_tie_item_t [rh_tie_items(Cfg)-1:0]                                     tie_req_items;
logic         [        RhEngines-1:0]                                     tie_rsp_valid;
rh_tie_rsp_t  [        RhEngines-1:0]                                     tie_rsp;
logic         [        RhEngines-1:0][rh_tie_items(Cfg)-1:0][RhRankW-1:0] tie_rsp_rank;
logic         [          RhSlots-1:0]                                     holds;

assign in_slot = {slot_i, slot_i};

// keys of 4 bits, so the upper prefix bits are tied off
rh_tree_rec_t [1:0][Lanes-1:0] node_recs;

always_comb begin
  node_recs = in_recs_i;
  for (int x = 0; x < 2; x++) begin
    for (int i = 0; i < Lanes; i++) begin
      node_recs[x][i].prefix[RhPrefixW-1:KeyBits] = '0;
    end
  end
end

rh_mtree_node #(
    .Cfg    (Cfg),
    .Depth  (Depth),
    .Reserve(Reserve)
) u_node (
    .clk_i,
    .rst_ni,
    .node_id_i      (RhNodeW'(NodeId)),
    .in_valid_i     (in_valid_i),
    .in_ready_o     (in_ready),
    .in_end_i       (in_end_i),
    .in_slot_i      (in_slot),
    .in_recs_i      (node_recs),
    .in_room_o      (in_room),
    .out_valid_o    (out_valid),
    .out_end_o      (out_end),
    .out_slot_o     (out_slot),
    .out_recs_o     (out_recs),
    .out_room_i     (out_room_i),
    .slot_key_len_i (slot_key_len_i),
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

// reset in the first cycle only
logic started_q = 1'b0;

always_ff @(posedge clk_i) begin
  started_q <= 1'b1;
end

always_comb begin
  assume (rst_ni == started_q);
end

// free constants
logic [RhSlotW-1:0]             slot_q;
logic [        1:0][RhRunW-1:0] run_q;
logic [RhSlots-1:0][       5:0] key_len_q;
logic                           watch_input_q;
logic [ GroupW-1:0]             watch_group_q;
logic [ RhSeqW-1:0]             watch_seq_q;
logic                           long_key;

always_ff @(posedge clk_i) begin
  slot_q        <= slot_i;
  run_q         <= run_i;
  key_len_q     <= slot_key_len_i;
  watch_input_q <= watch_input_i;
  watch_group_q <= watch_group_i;
  watch_seq_q   <= watch_seq_i;
end

assign long_key = slot_key_len_i[slot_i] > 6'd8;

always_comb begin
  if (started_q) begin
    assume (slot_i == slot_q);
    assume (run_i == run_q);
    assume (slot_key_len_i == key_len_q);
    assume (watch_input_i == watch_input_q);
    assume (watch_group_i == watch_group_q);
    assume (watch_seq_i == watch_seq_q);
  end
  assume (run_i[0] != run_i[1]);
  assume (slot_key_len_i[slot_i] != '0);
  assume (slot_key_len_i[slot_i] <= 6'(Cfg.max_key));
end

// full keys, the prefix followed by the suffix
full_key_t [1:0][Lanes-1:0] in_key;

for (genvar x = 0; x < 2; x++) begin : gen_key
  for (genvar i = 0; i < Lanes; i++) begin : gen_lane
    assign in_key[x][i] = {node_recs[x][i].prefix[KeyBits-1:0], in_suffix_i[x][i]};
  end
end

// input streams
logic      [1:0]                in_fire;
logic      [1:0]                in_block;
logic      [1:0]                in_close;
logic      [1:0][   GroupW-1:0] ends_in_q;
logic      [1:0]                padded_q;
logic      [1:0]                have_seq_q;
logic      [1:0][   RhSeqW-1:0] last_seq_q;
logic      [1:0]                have_key_q;
full_key_t [1:0]                last_key_q;
logic      [1:0][RecCountW-1:0] total_in_q;
logic      [1:0][RecCountW-1:0] closed_in_q;
logic      [1:0]                watch_hit_in;

for (genvar x = 0; x < 2; x++) begin : gen_in
  assign in_fire[x]  = in_valid_i[x] && in_ready[x];
  assign in_block[x] = in_fire[x] && !in_end_i[x];
  assign in_close[x] = in_fire[x] && in_end_i[x];

  // legal blocks: one sorted run per input and group, pads only at its end
  always_comb begin
    if (in_block[x]) begin
      for (int i = 0; i < Lanes; i++) begin
        if (!node_recs[x][i].pad) begin
          assume (node_recs[x][i].run == run_i[x]);
          assume (!padded_q[x]);
          if (!long_key) assume (in_suffix_i[x][i] == '0);
        end
      end
      assume (!node_recs[x][0].pad || node_recs[x][1].pad);
      if (!node_recs[x][0].pad) begin
        if (have_seq_q[x]) assume (node_recs[x][0].seq == last_seq_q[x] + 1'b1);
        if (have_key_q[x]) assume (in_key[x][0] >= last_key_q[x]);
      end
      if (!node_recs[x][1].pad) begin
        assume (node_recs[x][1].seq == node_recs[x][0].seq + 1'b1);
        assume (in_key[x][1] >= in_key[x][0]);
      end
    end
    assume (!(in_close[x] && ends_in_q[x] == '1));
    assume (!(in_block[x] && total_in_q[x] >= RecCountW'(2 ** (RecCountW - 1))));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_in_q[x]  <= '0;
      padded_q[x]   <= 1'b0;
      have_seq_q[x] <= 1'b0;
      last_seq_q[x] <= '0;
      have_key_q[x] <= 1'b0;
      last_key_q[x] <= '0;
    end else if (in_close[x]) begin
      ends_in_q[x]  <= ends_in_q[x] + 1'b1;
      padded_q[x]   <= 1'b0;
      have_key_q[x] <= 1'b0;
    end else if (in_block[x]) begin
      if (node_recs[x][0].pad || node_recs[x][1].pad) begin
        padded_q[x] <= 1'b1;
      end
      for (int i = 0; i < Lanes; i++) begin
        if (!node_recs[x][i].pad) begin
          have_seq_q[x] <= 1'b1;
          last_seq_q[x] <= node_recs[x][i].seq;
          have_key_q[x] <= 1'b1;
          last_key_q[x] <= in_key[x][i];
        end
      end
    end
  end

  // record totals, and the total when the watched group ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_in_q[x]  <= '0;
      closed_in_q[x] <= '0;
    end else begin
      if (in_block[x]) begin
        total_in_q[x] <= total_in_q[x] + RecCountW'(Lanes);
      end
      if (in_close[x] && ends_in_q[x] == watch_group_q) begin
        closed_in_q[x] <= total_in_q[x];
      end
    end
  end

  assign watch_hit_in[x] = in_block[x] && x == watch_input_q;
end

// watched record entering, with its prefix and its group
logic               watch_enter;
logic [KeyBits-1:0] watch_prefix_in;
logic [KeyBits-1:0] watch_prefix_q;
logic               watch_entered_q;
logic [ GroupW-1:0] watch_entry_q;

always_comb begin
  watch_enter     = 1'b0;
  watch_prefix_in = '0;
  for (int i = 0; i < Lanes; i++) begin
    if (watch_hit_in[watch_input_q] && !node_recs[watch_input_q][i].pad &&
        node_recs[watch_input_q][i].seq == watch_seq_q) begin
      watch_enter     = 1'b1;
      watch_prefix_in = node_recs[watch_input_q][i].prefix[KeyBits-1:0];
    end
  end
end

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    watch_entered_q <= 1'b0;
    watch_prefix_q  <= '0;
    watch_entry_q   <= '0;
  end else if (watch_enter) begin
    watch_entered_q <= 1'b1;
    watch_prefix_q  <= watch_prefix_in;
    watch_entry_q   <= ends_in_q[watch_input_q];
  end
end
