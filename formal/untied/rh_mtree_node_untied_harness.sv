module rh_mtree_node_untied_harness
  import rh_pkg::*;
#(
    parameter int unsigned GroupW = 3,
    parameter int unsigned RecCountW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [        1:0]      in_valid_i,
    input logic         [        1:0]      in_end_i,
    input rh_tree_rec_t [        1:0][1:0] in_recs_i,
    input logic                            out_room_i,
    input logic         [RhSlots-1:0][5:0] slot_key_len_i,
    input logic                            tie_req_ready_i,

    input logic [RhSlotW-1:0]             slot_i,
    input logic [        1:0][RhRunW-1:0] run_i,
    input logic                           watch_input_i,
    input logic [ GroupW-1:0]             watch_group_i,
    input logic [ RhSeqW-1:0]             watch_seq_i
);

  localparam rh_cfg_t Cfg = '{fan_in: 8, lanes: 2, max_key: 8};
  localparam int unsigned Lanes = 2;
  localparam int unsigned KeyBits = 4;
  localparam int unsigned Stages = $clog2(2 * Lanes);
  localparam int unsigned Reserve = Stages + 2;
  localparam int unsigned Depth = Reserve + 3;

  logic         [                  1:0]              in_ready;
  logic         [                  1:0][RhSlotW-1:0] in_slot;
  logic         [                  1:0]              in_room;
  logic                                              out_valid;
  logic                                              out_end;
  logic         [          RhSlotW-1:0]              out_slot;
  rh_tree_rec_t [            Lanes-1:0]              out_recs;
  logic                                              tie_req_valid;
  rh_tie_hdr_t                                       tie_req_hdr;
  rh_tie_item_t [rh_tie_items(Cfg)-1:0]              tie_req_items;
  logic         [          RhSlots-1:0]              holds;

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
      .node_id_i      (RhNodeW'(1)),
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
      .tie_req_ready_i(tie_req_ready_i),
      .tie_req_hdr_o  (tie_req_hdr),
      .tie_req_items_o(tie_req_items),
      .tie_rsp_valid_i('0),
      .tie_rsp_i      ('0),
      .tie_rsp_rank_i ('0),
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
  logic                           watch_input_q;
  logic [ GroupW-1:0]             watch_group_q;
  logic [ RhSeqW-1:0]             watch_seq_q;

  always_ff @(posedge clk_i) begin
    slot_q        <= slot_i;
    run_q         <= run_i;
    watch_input_q <= watch_input_i;
    watch_group_q <= watch_group_i;
    watch_seq_q   <= watch_seq_i;
  end

  always_comb begin
    if (started_q) begin
      assume (slot_i == slot_q);
      assume (run_i == run_q);
      assume (watch_input_i == watch_input_q);
      assume (watch_group_i == watch_group_q);
      assume (watch_seq_i == watch_seq_q);
    end
    assume (run_i[0] != run_i[1]);
    assume (slot_key_len_i[slot_i] <= 6'd8);
  end

  // input streams
  logic         [          1:0]                in_fire;
  logic         [          1:0]                in_block;
  logic         [          1:0]                in_close;
  logic         [          1:0][   GroupW-1:0] ends_in_q;
  logic         [          1:0]                padded_q;
  logic         [          1:0]                have_real_q;
  rh_tree_rec_t [          1:0]                last_real_q;
  logic         [          1:0][RecCountW-1:0] total_in_q;
  logic         [          1:0][RecCountW-1:0] closed_in_q;
  logic         [          1:0]                watch_hit_in;
  logic         [RhPrefixW-1:0]                watch_prefix_q;
  logic         [RhPrefixW-1:0]                watch_prefix_in;

  for (genvar x = 0; x < 2; x++) begin : gen_in
    assign in_fire[x]  = in_valid_i[x] && in_ready[x];
    assign in_block[x] = in_fire[x] && !in_end_i[x];
    assign in_close[x] = in_fire[x] && in_end_i[x];

    // legal blocks
    always_comb begin
      if (in_block[x]) begin
        for (int i = 0; i < Lanes; i++) begin
          if (!node_recs[x][i].pad) begin
            assume (node_recs[x][i].run == run_i[x]);
            assume (!padded_q[x]);
          end
        end
        assume (!node_recs[x][0].pad || node_recs[x][1].pad);
        if (!node_recs[x][0].pad && have_real_q[x]) begin
          assume (node_recs[x][0].prefix >= last_real_q[x].prefix);
          assume (node_recs[x][0].seq == last_real_q[x].seq + 1'b1);
        end
        if (!node_recs[x][1].pad) begin
          assume (node_recs[x][1].prefix >= node_recs[x][0].prefix);
          assume (node_recs[x][1].seq == node_recs[x][0].seq + 1'b1);
        end
      end
      assume (!(in_close[x] && ends_in_q[x] == '1));
      assume (!(in_block[x] && total_in_q[x] >= RecCountW'(2 ** (RecCountW - 1))));
    end

    // per-group state of the input
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ends_in_q[x]   <= '0;
        padded_q[x]    <= 1'b0;
        have_real_q[x] <= 1'b0;
        last_real_q[x] <= '0;
      end else if (in_close[x]) begin
        ends_in_q[x]   <= ends_in_q[x] + 1'b1;
        padded_q[x]    <= 1'b0;
        have_real_q[x] <= 1'b0;
      end else if (in_block[x]) begin
        if (node_recs[x][0].pad || node_recs[x][1].pad) begin
          padded_q[x] <= 1'b1;
        end
        if (!node_recs[x][1].pad) begin
          have_real_q[x] <= 1'b1;
          last_real_q[x] <= node_recs[x][1];
        end else if (!node_recs[x][0].pad) begin
          have_real_q[x] <= 1'b1;
          last_real_q[x] <= node_recs[x][0];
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

    assign watch_hit_in[x] = in_block[x] && x == watch_input_q && ends_in_q[x] == watch_group_q;
  end

  // watched record entering
  logic watch_enter;

  always_comb begin
    watch_enter     = 1'b0;
    watch_prefix_in = '0;
    for (int i = 0; i < Lanes; i++) begin
      if (watch_hit_in[watch_input_q] && !node_recs[watch_input_q][i].pad &&
          node_recs[watch_input_q][i].seq == watch_seq_q) begin
        watch_enter     = 1'b1;
        watch_prefix_in = node_recs[watch_input_q][i].prefix;
      end
    end
  end

  logic watch_entered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_entered_q <= 1'b0;
      watch_prefix_q  <= '0;
    end else if (watch_enter) begin
      watch_entered_q <= 1'b1;
      watch_prefix_q  <= watch_prefix_in;
    end
  end

  // output stream
  logic                 out_block;
  logic                 out_close;
  logic [   GroupW-1:0] ends_out_q;
  logic [RecCountW-1:0] total_out_q;
  logic [          1:0] watch_hit_out;
  logic [          1:0] watch_out_q;
  logic                 out_in_group;

  assign out_block    = out_valid && !out_end;
  assign out_close    = out_valid && out_end;
  assign out_in_group = ends_out_q == watch_group_q;

  for (genvar i = 0; i < Lanes; i++) begin : gen_out_hit
    assign watch_hit_out[i] = out_block && out_in_group && !out_recs[i].pad
                              && out_recs[i].run == run_q[watch_input_q]
                              && out_recs[i].seq == watch_seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_out_q  <= '0;
      total_out_q <= '0;
      watch_out_q <= '0;
    end else begin
      if (out_close) begin
        ends_out_q <= ends_out_q + 1'b1;
      end
      if (out_block) begin
        total_out_q <= total_out_q + RecCountW'(Lanes);
      end
      watch_out_q <= watch_out_q + 2'(watch_hit_out[0]) + 2'(watch_hit_out[1]);
    end
  end

  // order of consecutive output records
  rh_tree_rec_t last_out_q;
  logic         have_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_out_q <= 1'b0;
      last_out_q <= '0;
    end else if (out_close) begin
      have_out_q <= 1'b0;
    end else if (out_block) begin
      have_out_q <= 1'b1;
      last_out_q <= out_recs[Lanes-1];
    end
  end

  function automatic logic seq_before(logic [RhSeqW-1:0] first, logic [RhSeqW-1:0] second);
    logic [RhSeqW-1:0] gap;
    gap = second - first;
    return gap != '0 && !gap[RhSeqW-1];
  endfunction

  function automatic logic in_order(rh_tree_rec_t first, rh_tree_rec_t second);
    if (first.pad) return second.pad;
    if (second.pad) return 1'b1;
    if (first.prefix != second.prefix) return first.prefix < second.prefix;
    if (first.run != second.run) return first.run < second.run;
    return seq_before(first.seq, second.seq);
  endfunction

  logic [Lanes-1:0] order_ok;

  assign order_ok[0] = !have_out_q || in_order(last_out_q, out_recs[0]);
  for (genvar i = 1; i < Lanes; i++) begin : gen_order
    assign order_ok[i] = in_order(out_recs[i-1], out_recs[i]);
  end

  // properties
`ifndef NODE_ORDER_ONLY
  always_comb begin
    if (rst_ni) begin
      // nothing duplicated or invented
      assert (watch_out_q <= 2'(watch_entered_q));
      assert (total_out_q <= total_in_q[0] + total_in_q[1]);
      for (int i = 0; i < Lanes; i++) begin
        if (watch_hit_out[i]) begin
          assert (out_recs[i].prefix == watch_prefix_q);
        end
      end

      // end markers
      assert (ends_out_q <= ends_in_q[0]);
      assert (ends_out_q <= ends_in_q[1]);
      if (out_close && out_in_group) begin
        assert (ends_in_q[0] > watch_group_q);
        assert (ends_in_q[1] > watch_group_q);
        assert (total_out_q == closed_in_q[0] + closed_in_q[1]);
        assert (watch_out_q == 2'(watch_entered_q));
      end
    end
  end
`endif

`ifndef NODE_COUNT_ONLY
  always_comb begin
    if (rst_ni) begin
      // order inside a group
      if (out_block) begin
        assert (&order_ok);
      end

      // slot and tie port
      if (out_valid) begin
        assert (out_slot == slot_q);
      end
      assert (!tie_req_valid);
    end
  end
`endif

  // reachability
  always_comb begin
    if (rst_ni) begin
      cover (out_close && out_in_group && watch_group_q == GroupW'(0) && watch_out_q == 2'd1);
      cover (out_close && out_in_group && watch_group_q == GroupW'(1) && watch_out_q == 2'd1);
      cover (out_block && !out_recs[0].pad && out_recs[1].pad && have_out_q);
    end
  end

endmodule
