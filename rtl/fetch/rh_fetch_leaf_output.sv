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

    // record queue writes and the row that completes them
    input logic    [Cfg.lanes-1:0]             rq_we_i,
    input logic    [Cfg.lanes-1:0][RqPtrW-1:0] rq_waddr_i,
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
    output logic              rd_pending_o,
    output logic              stage_empty_o,

    output logic                         leaf_valid_o,
    input  logic                         leaf_ready_i,
    output logic                         leaf_end_o,
    output logic         [  RhSlotW-1:0] leaf_slot_o,
    output rh_tree_rec_t [Cfg.lanes-1:0] leaf_recs_o,

    output logic [RhSlots-1:0] holds_slot_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned TagIdxW = $clog2(StageDepth);
  localparam int unsigned TagPtrW = TagIdxW + 1;

  typedef struct packed {
    logic                     end_marker;
    rh_tree_rec_t [Lanes-1:0] recs;
  } block_t;

  function automatic logic [RqPtrW-1:0] row_next(logic [RqPtrW-1:0] ptr);
    if (ptr[RqIdxW-1:0] == RqIdxW'(RqRows - 1)) begin
      return {~ptr[RqIdxW], {RqIdxW{1'b0}}};
    end
    return ptr + 1'b1;
  endfunction

  logic   [     RqPtrW-1:0] rq_rd_q;
  logic   [     RqPtrW-1:0] commit_row_q;
  logic                     rd_pending_q;
  logic   [      Lanes-1:0] rd_pad_q;
  logic   [    RhSlotW-1:0] rd_slot_q;
  logic                     out_at_end;
  logic                     out_read;
  logic                     out_push_end;
  logic                     out_skip;
  logic   [      Lanes-1:0] out_pad;

  logic                     stage_in_ready;
  logic                     stage_valid;
  logic                     stage_pop;
  logic                     stage_push;
  logic                     stage_dead;
  block_t                   stage_in;
  block_t                   stage_out;
  logic   [StageCountW-1:0] stage_count;

  assign out_at_end = out_closed_i && rq_rd_q == out_rq_end_i;
  assign out_read     = out_valid_i && !out_dead_i && !out_empty_i && !out_at_end
                        && rq_rd_q != commit_row_q
                        && 32'(stage_count) + 32'(rd_pending_q) <= StageDepth - 2;
  assign out_push_end = out_valid_i && !out_dead_i && (out_empty_i || out_at_end)
                        && !rd_pending_q && stage_in_ready;
  assign out_skip = out_valid_i && out_dead_i && out_closed_i;
  assign out_next_o = out_push_end || out_skip;

  assign rq_rd_o = rq_rd_q;
  assign rd_pending_o = rd_pending_q;
  assign stage_empty_o = stage_count == '0;

  always_comb begin
    out_pad = '0;
    if (out_closed_i && row_next(rq_rd_q) == out_rq_end_i && out_end_lane_i != '0) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        out_pad[l] = LaneLog2'(l) >= out_end_lane_i;
      end
    end
  end

  // record queue, one ram per lane, written from a register stage
  logic    [Lanes-1:0]             rq_we_q;
  logic    [Lanes-1:0][RqIdxW-1:0] rq_waddr_q;
  rq_rec_t [Lanes-1:0]             rq_wdata_q;
  rq_rec_t [Lanes-1:0]             rq_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_we_q      <= '0;
      commit_row_q <= '0;
    end else begin
      rq_we_q      <= rq_we_i;
      commit_row_q <= commit_row_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      rq_waddr_q[l] <= rq_waddr_i[l][RqIdxW-1:0];
    end
    rq_wdata_q <= rq_wdata_i;
  end

  for (genvar l = 0; l < Lanes; l++) begin : gen_rq
    rh_ram_1r1w #(
        .Width($bits(rq_rec_t)),
        .Depth(RqRows)
    ) u_rq (
        .clk_i  (clk_i),
        .we_i   (rq_we_q[l]),
        .waddr_i(rq_waddr_q[l]),
        .wdata_i(rq_wdata_q[l]),
        .re_i   (out_read),
        .raddr_i(rq_rd_q[RqIdxW-1:0]),
        .rdata_o(rq_rdata[l])
    );
  end

  // read pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_rd_q      <= '0;
      rd_pending_q <= 1'b0;
      rd_pad_q     <= '0;
      rd_slot_q    <= '0;
    end else begin
      rd_pending_q <= out_read;
      if (out_read) begin
        rd_pad_q  <= out_pad;
        rd_slot_q <= out_slot_i;
        rq_rd_q   <= row_next(rq_rd_q);
      end
      if (out_skip && !out_empty_i) begin
        rq_rd_q <= out_rq_end_i;
      end
    end
  end

  // output stage
  always_comb begin
    stage_in            = '0;
    stage_in.end_marker = !rd_pending_q;
    if (rd_pending_q) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        stage_in.recs[l].pad = rd_pad_q[l];
        stage_in.recs[l].run = leaf_idx_i;
        if (!rd_pad_q[l]) begin
          stage_in.recs[l].prefix = rq_rdata[l].prefix;
          stage_in.recs[l].seq    = rq_rdata[l].seq;
        end
      end
    end
  end

  assign stage_push = rd_pending_q || out_push_end;

  rh_fifo #(
      .T    (block_t),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage_push),
      .in_ready_o (stage_in_ready),
      .in_data_i  (stage_in),
      .out_valid_o(stage_valid),
      .out_ready_i(stage_pop),
      .out_data_o (stage_out),
      .count_o    (stage_count)
  );

  // Every stage block has a slot tag and a dead flag beside the fifo. A block of a killed slot stops
  // holding the slot at once, even behind another job's block, and it stays dead once the slot is
  // reused.
  logic [StageDepth-1:0][RhSlotW-1:0] tag_slot_q;
  logic [StageDepth-1:0]              tag_dead_q;
  logic [   TagPtrW-1:0]              tag_wr_q;
  logic [   TagPtrW-1:0]              tag_rd_q;
  logic [   RhSlotW-1:0]              stage_slot;

  assign stage_slot = tag_slot_q[tag_rd_q[TagIdxW-1:0]];
  assign stage_dead = tag_dead_q[tag_rd_q[TagIdxW-1:0]] || killed_i[stage_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_slot_q <= '0;
      tag_dead_q <= '0;
      tag_wr_q   <= '0;
      tag_rd_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < StageDepth; e++) begin
        tag_dead_q[e] <= tag_dead_q[e] || killed_i[tag_slot_q[e]];
      end
      if (stage_push) begin
        tag_slot_q[tag_wr_q[TagIdxW-1:0]] <= rd_pending_q ? rd_slot_q : out_slot_i;
        tag_dead_q[tag_wr_q[TagIdxW-1:0]] <= killed_i[rd_pending_q?rd_slot_q : out_slot_i];
        tag_wr_q                          <= tag_wr_q + 1'b1;
      end
      if (stage_pop) begin
        tag_rd_q <= tag_rd_q + 1'b1;
      end
    end
  end

  // dead blocks leave the stage without being offered
  assign leaf_valid_o = stage_valid && !stage_dead;
  assign stage_pop    = stage_valid && (leaf_ready_i || stage_dead);
  assign leaf_end_o   = stage_out.end_marker;
  assign leaf_slot_o  = stage_slot;
  assign leaf_recs_o  = stage_out.recs;

  // slots held
  always_comb begin
    holds_slot_o = '0;
    for (int unsigned e = 0; e < StageDepth; e++) begin
      if (TagPtrW'(TagIdxW'(e) - tag_rd_q[TagIdxW-1:0]) < tag_wr_q - tag_rd_q && !tag_dead_q[e]) begin
        holds_slot_o[tag_slot_q[e]] = 1'b1;
      end
    end
    if (rd_pending_q) begin
      holds_slot_o[rd_slot_q] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_push |-> stage_in_ready)
  else $error("rh_fetch_leaf %0d: output stage overflow", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    leaf_valid_o && !leaf_ready_i && !killed_i[leaf_slot_o] |=> stage_valid && $stable(
      {stage_out, leaf_slot_o}
  ))
  else $error("rh_fetch_leaf %0d: block changed while stalled", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(TagPtrW'(tag_wr_q - tag_rd_q)) == 32'(stage_count))
  else $error("rh_fetch_leaf %0d: stage tags out of step with the stage", leaf_idx_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
