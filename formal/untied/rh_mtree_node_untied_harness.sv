module rh_mtree_node_untied_harness
  import rh_pkg::*;
#(
    parameter int unsigned GroupW = 3,
    parameter int unsigned RecCountW = 8,
    localparam rh_cfg_t Cfg = '{fan_in: 8, lanes: 2, max_key: 8},
    localparam int unsigned SuffixW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [        1:0]                   in_valid_i,
    input logic         [        1:0]                   in_end_i,
    input rh_tree_rec_t [        1:0][1:0]              in_recs_i,
    input logic         [        1:0][1:0][SuffixW-1:0] in_suffix_i,
    input logic                                         out_room_i,
    input logic         [RhSlots-1:0][5:0]              slot_key_len_i,
    input logic                                         tie_req_ready_i,

    input logic [RhSlotW-1:0]             slot_i,
    input logic [        1:0][RhRunW-1:0] run_i,
    input logic                           watch_input_i,
    input logic [ GroupW-1:0]             watch_group_i,
    input logic [ RhSeqW-1:0]             watch_seq_i
);

  localparam int unsigned QueueSpare = 3;

  `include "rh_mtree_node_stimulus.svh"

  // keys of at most 8 bytes never tie, so the tie replies are tied off
  assign tie_req_ready = tie_req_ready_i;
  assign tie_rsp_valid = '0;
  assign tie_rsp       = '0;
  assign tie_rsp_rank  = '0;

  // the sequence is unique over the proof depth, so the watched record enters at most once
  logic watch_in_group;

  assign watch_in_group = watch_entered_q && watch_entry_q == watch_group_q;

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
      assert (watch_out_q <= 2'(watch_in_group));
      assert (total_out_q <= total_in_q[0] + total_in_q[1]);
      for (int i = 0; i < Lanes; i++) begin
        if (watch_hit_out[i]) begin
          assert (out_recs[i].prefix == RhPrefixW'(watch_prefix_q));
        end
      end

      // end markers
      assert (ends_out_q <= ends_in_q[0]);
      assert (ends_out_q <= ends_in_q[1]);
      if (out_close && out_in_group) begin
        assert (ends_in_q[0] > watch_group_q);
        assert (ends_in_q[1] > watch_group_q);
        assert (total_out_q == closed_in_q[0] + closed_in_q[1]);
        assert (watch_out_q == 2'(watch_in_group));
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
