module rh_fetch_leaf_output
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type rq_rec_t = logic,
    localparam int unsigned RqRows = rh_buf_rows(Cfg),
    localparam int unsigned RqIdxW = $clog2(RqRows),
    localparam int unsigned RqPtrW = RqIdxW + 1,
    localparam int unsigned LaneLog2 = $clog2(Cfg.lanes)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ RhRunW-1:0] leaf_idx_i,
    input logic [RhSlots-1:0] killed_i,

    // registered record queue writes, and the row that completes them
    input logic    [Cfg.lanes-1:0]             rq_we_i,
    input logic    [Cfg.lanes-1:0][RqIdxW-1:0] rq_waddr_i,
    input rq_rec_t [Cfg.lanes-1:0]             rq_wdata_i,
    input logic    [   RqPtrW-1:0]             commit_row_i,

    // run entry at the output pointer
    input  logic                out_valid_i,
    input  logic                out_dead_i,
    input  logic                out_empty_i,
    input  logic                out_closed_i,
    input  logic [ RhSlotW-1:0] out_slot_i,
    input  logic [LaneLog2-1:0] out_end_lane_i,
    input  logic [  RqPtrW-1:0] out_rq_end_i,
    output logic                out_next_o,

    output logic [RqPtrW-1:0] rq_rd_o,
    output logic              block_valid_o,

    output logic                         leaf_valid_o,
    input  logic                         leaf_ready_i,
    output logic                         leaf_end_o,
    output logic         [  RhSlotW-1:0] leaf_slot_o,
    output rh_tree_rec_t [Cfg.lanes-1:0] leaf_recs_o,

    output logic [RhSlots-1:0] holds_slot_o
);

  localparam int unsigned Lanes = Cfg.lanes;

  function automatic logic [RqPtrW-1:0] row_next(logic [RqPtrW-1:0] ptr);
    if (ptr[RqIdxW-1:0] == RqIdxW'(RqRows - 1)) begin
      return {~ptr[RqIdxW], {RqIdxW{1'b0}}};
    end
    return ptr + 1'b1;
  endfunction

  logic [ RqPtrW-1:0] rq_rd_q;
  logic [ RqPtrW-1:0] commit_row_q;
  logic               out_at_end;
  logic               out_read;
  logic               out_push_end;
  logic               out_skip;
  logic [  Lanes-1:0] out_pad;

  // block on the output, its records on the queue's read data
  logic               block_valid_q;
  logic               block_end_q;
  logic [RhSlotW-1:0] block_slot_q;
  logic [  Lanes-1:0] block_pad_q;
  logic [ RqIdxW-1:0] block_row_q;
  logic               block_killed;
  logic               block_leaves;
  logic               block_stays;
  logic               out_free;

  assign block_killed = killed_i[block_slot_q];
  assign block_leaves = block_valid_q && (leaf_ready_i || block_killed);
  assign block_stays = block_valid_q && !block_leaves;
  assign out_free = !block_valid_q || block_leaves;

  assign out_at_end = out_closed_i && rq_rd_q == out_rq_end_i;
  assign out_read     = out_free && out_valid_i && !out_dead_i && !out_empty_i && !out_at_end
                        && rq_rd_q != commit_row_q;
  assign out_push_end = out_free && out_valid_i && !out_dead_i && (out_empty_i || out_at_end);
  assign out_skip = out_valid_i && out_dead_i && out_closed_i;
  assign out_next_o = out_push_end || out_skip;

  assign rq_rd_o = rq_rd_q;
  assign block_valid_o = block_valid_q;

  always_comb begin
    out_pad = '0;
    if (out_closed_i && row_next(rq_rd_q) == out_rq_end_i && out_end_lane_i != '0) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        out_pad[l] = LaneLog2'(l) >= out_end_lane_i;
      end
    end
  end

  // the committed row is delayed as the queue writes are
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_row_q <= '0;
    end else begin
      commit_row_q <= commit_row_i;
    end
  end

  // Record queue, one ram per lane. The row of a data block that stays on the output is read
  // again every cycle, because a register file need not keep its read data without a read.
  logic                 rq_re;
  logic    [RqIdxW-1:0] rq_raddr;
  rq_rec_t [ Lanes-1:0] rq_rdata;

  assign rq_re    = out_read || block_stays && !block_end_q;
  assign rq_raddr = block_stays ? block_row_q : rq_rd_q[RqIdxW-1:0];

  for (genvar l = 0; l < Lanes; l++) begin : gen_rq
    rh_ram_1r1w #(
        .Width($bits(rq_rec_t)),
        .Depth(RqRows)
    ) u_rq (
        .clk_i  (clk_i),
        .we_i   (rq_we_i[l]),
        .waddr_i(rq_waddr_i[l]),
        .wdata_i(rq_wdata_i[l]),
        .re_i   (rq_re),
        .raddr_i(rq_raddr),
        .rdata_o(rq_rdata[l])
    );
  end

  // read pointer and output block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_rd_q       <= '0;
      block_valid_q <= 1'b0;
      block_end_q   <= 1'b0;
      block_slot_q  <= '0;
      block_pad_q   <= '0;
      block_row_q   <= '0;
    end else begin
      if (out_read) begin
        rq_rd_q     <= row_next(rq_rd_q);
        block_row_q <= rq_rd_q[RqIdxW-1:0];
      end
      if (out_skip && !out_empty_i) begin
        rq_rd_q <= out_rq_end_i;
      end
      if (out_read || out_push_end) begin
        block_valid_q <= 1'b1;
        block_end_q   <= out_push_end;
        block_slot_q  <= out_slot_i;
        block_pad_q   <= out_read ? out_pad : '0;
      end else if (block_leaves) begin
        block_valid_q <= 1'b0;
      end
    end
  end

  // A block of a killed slot leaves without being offered. It is always the only block, so it
  // leaves in the first cycle in which its slot shows killed and needs no mark of its own.
  assign leaf_valid_o = block_valid_q && !block_killed;
  assign leaf_end_o   = block_end_q;
  assign leaf_slot_o  = block_slot_q;

  always_comb begin
    leaf_recs_o = '0;
    if (!block_end_q) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        leaf_recs_o[l].pad = block_pad_q[l];
        leaf_recs_o[l].run = leaf_idx_i;
        if (!block_pad_q[l]) begin
          leaf_recs_o[l].prefix = rq_rdata[l].prefix;
          leaf_recs_o[l].seq    = rq_rdata[l].seq;
        end
      end
    end
  end

  // slot held
  always_comb begin
    holds_slot_o = '0;
    if (block_valid_q && !block_killed) begin
      holds_slot_o[block_slot_q] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_read || out_push_end |-> !block_valid_q || leaf_ready_i || block_killed)
  else $error("rh_fetch_leaf %0d: block loaded over a refused block", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    leaf_valid_o && !leaf_ready_i && !killed_i[leaf_slot_o] |=> block_valid_q && $stable(
      {leaf_end_o, leaf_slot_o, leaf_recs_o}
  ))
  else $error("rh_fetch_leaf %0d: block changed while stalled", leaf_idx_i);

  // the data block on the output is the row before the read pointer
  logic [RqIdxW-1:0] block_row_next;

  assign block_row_next = RqIdxW'(row_next({1'b0, block_row_q}));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_valid_q && !block_end_q |-> block_row_next == rq_rd_q[RqIdxW-1:0])
  else $error("rh_fetch_leaf %0d: output row out of step with the read pointer", leaf_idx_i);

  // the row on the output is read again while it stays, so no write may reach it
  for (genvar l = 0; l < Lanes; l++) begin : gen_row_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_valid_q && !block_end_q |-> !(rq_we_i[l] && rq_waddr_i[l] == block_row_q))
    else $error("rh_fetch_leaf %0d: queue write to the row on the output", leaf_idx_i);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
