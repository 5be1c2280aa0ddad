module rh_fetch_leaf
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned NPorts = 16,
    parameter int unsigned GroupW = 2,
    parameter int unsigned RunDepth = 4,
    parameter type desc_t = logic,
    parameter type rq_rec_t = logic,
    parameter type rx_state_t = logic,
    parameter type rx_update_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // a port rather than a parameter, so that every leaf shares one module
    input logic [RhRunW-1:0] leaf_idx_i,

    input  logic  desc_valid_i,
    output logic  desc_ready_o,
    input  desc_t desc_i,

    input logic [RhSlots-1:0] killed_i,

    // refill requests
    output logic                                                elig_o,
    output logic                                                urgent_o,
    output logic                                                starved_o,
    output logic [                               RhPrefixW-1:0] key_o,
    output logic [$clog2(RhMaxBurstBytes/(Cfg.lanes*16)+1)-1:0] burst_beats_o,
    output logic [            RhAddrW-$clog2(Cfg.lanes*16)-1:0] burst_addr_o,
    output logic [                                 RhSlotW-1:0] burst_slot_o,
    output logic [                                  GroupW-1:0] burst_group_o,
    input  logic                                                issue_i,
    output logic                                                run_done_valid_o,
    output logic [                                  GroupW-1:0] run_done_group_o,

    // read data
    output rx_state_t                      rx_state_o,
    output logic       [       GroupW-1:0] rx_group_o,
    input  logic                           beat_valid_i,
    input  logic                           beat_last_i,
    input  logic       [Cfg.lanes*128-1:0] beat_data_i,
    input  rx_update_t                     update_i,

    // banked row port
    input  logic        [NPorts-1:0]                    row_req_valid_i,
    input  rh_row_req_t [NPorts-1:0]                    row_req_i,
    output logic        [NPorts-1:0]                    row_gnt_o,
    output logic        [       1:0][Cfg.lanes*128-1:0] row_data_o,

    input logic     [Cfg.lanes-1:0] free_valid_i,
    input rh_free_t [Cfg.lanes-1:0] free_i,

    output logic                         leaf_valid_o,
    input  logic                         leaf_ready_i,
    output logic                         leaf_end_o,
    output logic         [  RhSlotW-1:0] leaf_slot_o,
    output rh_tree_rec_t [Cfg.lanes-1:0] leaf_recs_o,

    output logic [RhSlots-1:0] holds_slot_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
  localparam int unsigned LaneLog2 = $clog2(Lanes);
  localparam int unsigned Rows = rh_buf_rows(Cfg);
  localparam int unsigned RowIdxW = $clog2(Rows);
  localparam int unsigned RowPtrW = RowIdxW + 1;
  localparam int unsigned SubRows = Rows / 2;
  localparam int unsigned RqRows = Rows + RunDepth;
  localparam int unsigned RqIdxW = $clog2(RqRows);
  localparam int unsigned RqPtrW = RqIdxW + 1;
  localparam int unsigned MaxBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned BurstW = $clog2(MaxBeats + 1);
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageW = $clog2(PageBeats);
  localparam int unsigned RunIdxW = $clog2(RunDepth);
  localparam int unsigned RunPtrW = RunIdxW + 1;
  localparam int unsigned BeatsW = $bits(desc_i.beats);
  localparam int unsigned InflightW = $clog2(RhRdBursts + 1);
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned SlotCountW = $clog2(StageDepth + 2);

  typedef struct packed {
    logic [RhSlotW-1:0]   slot;
    logic [GroupW-1:0]    group;
    logic [1:0]           rec_code;
    logic [RhCountW-1:0]  count;
    logic                 empty;
    logic                 issued_all;
    logic                 closed;
    logic                 free_done;
    logic [InflightW-1:0] bursts;
    logic [RhSeqW-1:0]    end_seq;
    logic [LaneLog2-1:0]  end_lane;
    logic [RqPtrW-1:0]    rq_end;
    logic [RowPtrW-1:0]   end_row;
  } run_t;

  typedef struct packed {
    logic                     end_marker;
    logic [RhSlotW-1:0]       slot;
    rh_tree_rec_t [Lanes-1:0] recs;
  } block_t;

  function automatic logic [RqPtrW-1:0] rq_next(logic [RqPtrW-1:0] ptr);
    if (ptr[RqIdxW-1:0] == RqIdxW'(RqRows - 1)) begin
      return {~ptr[RqIdxW], {RqIdxW{1'b0}}};
    end
    return ptr + 1'b1;
  endfunction

  // descriptor queue, two entries
  desc_t [1:0] dq_q;
  logic  [1:0] dq_valid_q;
  logic        start_run;

  assign desc_ready_o = !dq_valid_q[1];

  desc_t [1:0] dq_next;
  logic  [1:0] dq_next_valid;

  // survivors move to the front, then the new descriptor
  always_comb begin
    logic [1:0] keep;
    logic [1:0] fill;
    keep[0]       = dq_valid_q[0] && !killed_i[dq_q[0].slot] && !start_run;
    keep[1]       = dq_valid_q[1] && !killed_i[dq_q[1].slot];
    dq_next       = dq_q;
    dq_next_valid = '0;
    fill          = '0;
    for (int unsigned e = 0; e < 2; e++) begin
      if (keep[e]) begin
        dq_next[fill[0]]       = dq_q[e];
        dq_next_valid[fill[0]] = 1'b1;
        fill                   = fill + 1'b1;
      end
    end
    if (desc_valid_i && desc_ready_o && fill != 2'd2) begin
      dq_next[fill[0]]       = desc_i;
      dq_next_valid[fill[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dq_q       <= '0;
      dq_valid_q <= '0;
    end else begin
      dq_q       <= dq_next;
      dq_valid_q <= dq_next_valid;
    end
  end

  // run information, shared by the request, receive, output and free sides
  run_t [RunDepth-1:0] ri_q;
  logic [ RunPtrW-1:0] ri_wr_q;
  logic [ RunPtrW-1:0] ri_rx_q;
  logic [ RunPtrW-1:0] ri_out_q;
  logic [ RunPtrW-1:0] ri_free_q;
  logic                ri_full;

  assign ri_full = (ri_wr_q - ri_free_q) == RunPtrW'(RunDepth);

  function automatic logic ri_live(logic [RunPtrW-1:0] ptr, logic [RunPtrW-1:0] wr,
                                   logic [RunPtrW-1:0] free);
    return (ptr - free) < (wr - free);
  endfunction

  // request side
  logic                 iss_active_q;
  logic [  RunIdxW-1:0] iss_entry_q;
  logic [BeatAddrW-1:0] iss_addr_q;
  logic [   BeatsW-1:0] iss_left_q;
  logic [  RowPtrW-1:0] reserve_q;
  logic [  RowPtrW-1:0] free_q;
  logic                 iss_killed;
  logic                 iss_stop;
  logic                 iss_finish;

  logic [  RowPtrW-1:0] used;
  logic [    RowPtrW:0] room;
  logic [   BurstW-1:0] left_capped;
  logic [      PageW:0] to_page;
  logic [   BurstW-1:0] full_burst;
  logic [   BurstW-1:0] burst;
  logic                 starved;
  logic                 fresh;
  logic [  RhSlotW-1:0] flight_slot_q;
  logic                 slot_clear;

  assign iss_killed = killed_i[ri_q[iss_entry_q].slot];
  assign start_run  = !iss_active_q && dq_valid_q[0] && !killed_i[dq_q[0].slot] && !ri_full;
  assign iss_stop   = iss_active_q && iss_killed;

  always_comb begin
    used        = reserve_q - free_q;
    room        = (RowPtrW + 1)'(Rows) - {1'b0, used};
    left_capped = iss_left_q > BeatsW'(MaxBeats) ? BurstW'(MaxBeats) : BurstW'(iss_left_q);
    to_page     = (PageW + 1)'(PageBeats) - (PageW + 1)'(iss_addr_q[PageW-1:0]);
    full_burst  = 32'(to_page) < 32'(left_capped) ? BurstW'(to_page) : left_capped;
    burst       = 32'(room) < 32'(full_burst) ? BurstW'(room) : full_burst;
  end

  assign elig_o        = iss_active_q && !iss_killed && room != '0 && slot_clear
                         && (32'(room) >= 32'(full_burst) || starved);
  assign burst_beats_o = burst;
  assign burst_addr_o = iss_addr_q;
  assign burst_slot_o = ri_q[iss_entry_q].slot;
  assign burst_group_o = ri_q[iss_entry_q].group;
  assign iss_finish = issue_i && iss_left_q == BeatsW'(burst);

  always_comb begin
    run_done_valid_o = 1'b0;
    run_done_group_o = ri_q[iss_entry_q].group;
    if (start_run && dq_q[0].beats == '0) begin
      run_done_valid_o = 1'b1;
      run_done_group_o = dq_q[0].group;
    end else if (iss_finish || iss_stop) begin
      run_done_valid_o = 1'b1;
    end
  end

  // receive side
  logic [ RhCountW-1:0] rx_remaining_q;
  logic                 rx_started_q;
  logic [          1:0] rx_phase_q;
  logic                 rx_pending_q;
  logic [   RqPtrW-1:0] rx_pending_row_q;
  logic [  RowPtrW-1:0] wr_row_q;
  logic [ LaneLog2-1:0] rq_lane_q;
  logic [   RqPtrW-1:0] rq_row_q;
  logic [RhPrefixW-1:0] last_prefix_q;
  logic                 got_any_q;
  logic [InflightW-1:0] inflight_q;

  logic                 rx_valid;
  logic [  RunPtrW-1:0] rx_ptr;
  logic [  RunIdxW-1:0] rx_entry;
  logic [ RhCountW-1:0] rx_remaining;
  logic                 rx_killed;
  logic                 rx_apply;
  logic                 rx_kill_close;

  always_comb begin
    rx_valid = 1'b0;
    rx_ptr   = ri_rx_q;
    for (int k = RunDepth - 1; k >= 0; k--) begin
      logic [RunPtrW-1:0] ptr;
      ptr = ri_rx_q + RunPtrW'(k);
      if (ri_live(ptr, ri_wr_q, ri_free_q) && !ri_q[ptr[RunIdxW-1:0]].closed) begin
        rx_valid = 1'b1;
        rx_ptr   = ptr;
      end
    end
    rx_entry = rx_ptr[RunIdxW-1:0];
  end

  assign rx_remaining = rx_started_q ? rx_remaining_q : ri_q[rx_entry].count;
  assign rx_killed = killed_i[ri_q[rx_entry].slot];
  assign rx_apply = beat_valid_i && rx_valid && !rx_killed;
  assign rx_kill_close = rx_valid && rx_killed && ri_q[rx_entry].issued_all
                         && ri_q[rx_entry].bursts == '0;

  always_comb begin
    rx_state_o              = '0;
    rx_state_o.valid        = rx_valid;
    rx_state_o.killed       = rx_killed;
    rx_state_o.rec_code     = ri_q[rx_entry].rec_code;
    rx_state_o.rem_clip     = rx_remaining > RhCountW'(Lanes) ? 4'(Lanes + 1) : 4'(rx_remaining);
    rx_state_o.phase        = rx_phase_q;
    rx_state_o.pending      = rx_pending_q;
    rx_state_o.wr_row       = wr_row_q;
    rx_state_o.rq_lane      = rq_lane_q;
    rx_state_o.rq_row       = rq_row_q;
    rx_state_o.rq_row_next  = rq_next(rq_row_q);
    rx_state_o.rq_row_next2 = rq_next(rq_next(rq_row_q));
  end

  assign rx_group_o = ri_q[rx_entry].group;

  logic [RqPtrW-1:0] commit_row;

  assign commit_row = rx_pending_q ? rx_pending_row_q : rq_row_q;

  // output side
  logic   [     RqPtrW-1:0] rq_rd_q;
  logic                     rd_pending_q;
  logic   [      Lanes-1:0] rd_pad_q;
  logic   [    RhSlotW-1:0] rd_slot_q;
  logic                     out_valid;
  // each side reads only its own fields of a run entry
  // verilator lint_off UNUSEDSIGNAL
  run_t                     out_entry;
  run_t                     head_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                     out_killed;
  logic                     out_at_end;
  logic                     out_read;
  logic                     out_push_end;
  logic                     out_skip;
  logic   [      Lanes-1:0] out_pad;

  logic                     stage_in_ready;
  logic                     stage_valid;
  logic                     stage_pop;
  block_t                   stage_in;
  block_t                   stage_out;
  logic   [StageCountW-1:0] stage_count;
  logic                     stage_push;

  assign out_valid = ri_out_q != ri_wr_q;
  assign out_entry = ri_q[ri_out_q[RunIdxW-1:0]];
  assign out_killed = killed_i[out_entry.slot];
  assign out_at_end = out_entry.closed && rq_rd_q == out_entry.rq_end;
  assign out_read     = out_valid && !out_killed && !out_entry.empty && !out_at_end
                        && rq_rd_q != commit_row
                        && 32'(stage_count) + 32'(rd_pending_q) <= StageDepth - 2;
  assign out_push_end = out_valid && !out_killed && (out_entry.empty || out_at_end)
                        && !rd_pending_q && stage_in_ready;
  assign out_skip = out_valid && out_killed && out_entry.closed;

  always_comb begin
    out_pad = '0;
    if (out_entry.closed && rq_next(rq_rd_q) == out_entry.rq_end && out_entry.end_lane != '0) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        out_pad[l] = LaneLog2'(l) >= out_entry.end_lane;
      end
    end
  end

  // record queue, one ram per lane
  logic    [Lanes-1:0] rq_we;
  rq_rec_t [Lanes-1:0] rq_rdata;

  for (genvar l = 0; l < Lanes; l++) begin : gen_rq
    assign rq_we[l] = rx_apply && update_i.rq_we[l];

    rh_ram_1r1w #(
        .Width($bits(rq_rec_t)),
        .Depth(RqRows)
    ) u_rq (
        .clk_i  (clk_i),
        .we_i   (rq_we[l]),
        .waddr_i(update_i.rq_waddr[l][RqIdxW-1:0]),
        .wdata_i(update_i.rq_wdata[l]),
        .re_i   (out_read),
        .raddr_i(rq_rd_q[RqIdxW-1:0]),
        .rdata_o(rq_rdata[l])
    );
  end

  always_comb begin
    stage_in            = '0;
    stage_in.end_marker = !rd_pending_q;
    stage_in.slot       = rd_pending_q ? rd_slot_q : out_entry.slot;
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

  // blocks of a killed slot leave the stage without being offered
  assign leaf_valid_o = stage_valid && !killed_i[stage_out.slot];
  assign stage_pop    = stage_valid && (leaf_ready_i || killed_i[stage_out.slot]);
  assign leaf_end_o   = stage_out.end_marker;
  assign leaf_slot_o  = stage_out.slot;
  assign leaf_recs_o  = stage_out.recs;

  logic [RhSlots-1:0][SlotCountW-1:0] stage_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_slot_q <= '0;
    end else begin
      for (int unsigned s = 0; s < RhSlots; s++) begin
        stage_slot_q[s] <= stage_slot_q[s]
                           + SlotCountW'(stage_push && stage_in.slot == RhSlotW'(s))
                           - SlotCountW'(stage_pop && stage_out.slot == RhSlotW'(s));
      end
    end
  end

  // free side
  logic               head_valid;
  logic               head_killed;
  logic [  Lanes-1:0] free_match;
  logic               free_any;
  logic               free_last;
  logic [RowPtrW-1:0] free_row;
  logic               head_advance;

  assign head_valid  = ri_free_q != ri_wr_q;
  assign head_entry  = ri_q[ri_free_q[RunIdxW-1:0]];
  assign head_killed = killed_i[head_entry.slot];

  always_comb begin
    free_any  = 1'b0;
    free_last = 1'b0;
    free_row  = free_q;
    for (int unsigned l = 0; l < Lanes; l++) begin
      free_match[l] = free_valid_i[l] && free_i[l].bank == leaf_idx_i
                      && free_i[l].slot == head_entry.slot && head_valid && !head_entry.empty
                      && !head_killed && !head_entry.free_done;
      if (free_match[l]) begin
        free_any = 1'b1;
        free_row = free_i[l].seq_end[RhSeqW-1:LaneLog2];
        if (free_i[l].seq_end == head_entry.end_seq && head_entry.closed) begin
          free_last = 1'b1;
        end
      end
    end
  end

  // bursts of two slots carry different AXI IDs and may return out of order, so a run of a new
  // slot issues only once the leaf has no burst in flight
  assign slot_clear = inflight_q == '0 || flight_slot_q == ri_q[iss_entry_q].slot;

  assign starved = rq_rd_q == commit_row && !rd_pending_q && stage_count == '0 && inflight_q == '0;
  assign fresh = !(rx_valid && rx_entry == iss_entry_q && got_any_q);
  assign starved_o = starved && iss_active_q && !iss_killed && room != '0;
  assign urgent_o = starved || fresh;
  assign key_o = last_prefix_q;

  assign head_advance = head_valid && ri_free_q != ri_out_q
                        && (head_entry.empty || head_entry.free_done || head_killed && head_entry.closed);

  // state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ri_q             <= '0;
      ri_wr_q          <= '0;
      ri_rx_q          <= '0;
      ri_out_q         <= '0;
      ri_free_q        <= '0;
      iss_active_q     <= 1'b0;
      iss_entry_q      <= '0;
      iss_addr_q       <= '0;
      iss_left_q       <= '0;
      reserve_q        <= '0;
      free_q           <= '0;
      rx_remaining_q   <= '0;
      rx_started_q     <= 1'b0;
      rx_phase_q       <= '0;
      rx_pending_q     <= 1'b0;
      rx_pending_row_q <= '0;
      wr_row_q         <= '0;
      rq_lane_q        <= '0;
      rq_row_q         <= '0;
      last_prefix_q    <= '0;
      got_any_q        <= 1'b0;
      inflight_q       <= '0;
      flight_slot_q    <= '0;
      rq_rd_q          <= '0;
      rd_pending_q     <= 1'b0;
      rd_pad_q         <= '0;
      rd_slot_q        <= '0;
    end else begin
      // burst counts per run
      for (int unsigned e = 0; e < RunDepth; e++) begin
        ri_q[e].bursts <= ri_q[e].bursts
                          + InflightW'(issue_i && iss_entry_q == RunIdxW'(e))
                          - InflightW'(beat_valid_i && beat_last_i && rx_entry == RunIdxW'(e));
      end
      inflight_q <= inflight_q + InflightW'(issue_i) - InflightW'(beat_valid_i && beat_last_i);
      if (issue_i) begin
        flight_slot_q <= ri_q[iss_entry_q].slot;
      end

      // new run
      if (start_run) begin
        ri_q[ri_wr_q[RunIdxW-1:0]] <= '{
            slot: dq_q[0].slot,
            group: dq_q[0].group,
            rec_code: dq_q[0].rec_code,
            count: dq_q[0].count,
            empty: dq_q[0].beats == '0,
            issued_all: dq_q[0].beats == '0,
            closed: dq_q[0].beats == '0,
            free_done: 1'b0,
            bursts: '0,
            end_seq: '0,
            end_lane: '0,
            rq_end: '0,
            end_row: reserve_q
        };
        ri_wr_q <= ri_wr_q + 1'b1;
        if (dq_q[0].beats != '0) begin
          iss_active_q <= 1'b1;
          iss_entry_q  <= ri_wr_q[RunIdxW-1:0];
          iss_addr_q   <= dq_q[0].addr;
          iss_left_q   <= dq_q[0].beats;
        end
      end

      // burst issued
      if (issue_i) begin
        iss_addr_q <= iss_addr_q + BeatAddrW'(burst);
        iss_left_q <= iss_left_q - BeatsW'(burst);
        reserve_q  <= reserve_q + RowPtrW'(burst);
      end
      if (iss_finish || iss_stop) begin
        iss_active_q                 <= 1'b0;
        ri_q[iss_entry_q].issued_all <= 1'b1;
        ri_q[iss_entry_q].end_row    <= reserve_q + (issue_i ? RowPtrW'(burst) : '0);
      end

      // received beat
      if (beat_valid_i) begin
        wr_row_q <= wr_row_q + 1'b1;
      end
      if (rx_apply) begin
        rx_remaining_q   <= rx_remaining - RhCountW'(update_i.taken);
        rx_started_q     <= !update_i.close;
        rx_phase_q       <= update_i.phase;
        rx_pending_q     <= update_i.pending;
        rx_pending_row_q <= update_i.pending_row;
        rq_lane_q        <= update_i.rq_lane;
        rq_row_q         <= update_i.rq_row;
        if (update_i.last_valid) begin
          last_prefix_q <= update_i.last_prefix;
          got_any_q     <= 1'b1;
        end
        if (update_i.close) begin
          ri_q[rx_entry].closed   <= 1'b1;
          ri_q[rx_entry].end_seq  <= update_i.end_seq;
          ri_q[rx_entry].end_lane <= update_i.end_lane;
          ri_q[rx_entry].rq_end   <= update_i.rq_row;
          got_any_q               <= 1'b0;
        end
      end else if (rx_kill_close) begin
        ri_q[rx_entry].closed <= 1'b1;
        ri_q[rx_entry].rq_end <= rq_lane_q != '0 ? rq_next(rq_row_q) : rq_row_q;
        rq_row_q              <= rq_lane_q != '0 ? rq_next(rq_row_q) : rq_row_q;
        rq_lane_q             <= '0;
        rx_started_q          <= 1'b0;
        rx_phase_q            <= '0;
        rx_pending_q          <= 1'b0;
        got_any_q             <= 1'b0;
      end
      if (!rx_valid) begin
        ri_rx_q <= ri_wr_q;
      end else if (rx_apply && update_i.close || rx_kill_close) begin
        ri_rx_q <= rx_ptr + 1'b1;
      end else begin
        ri_rx_q <= rx_ptr;
      end

      // output side
      rd_pending_q <= out_read;
      if (out_read) begin
        rd_pad_q  <= out_pad;
        rd_slot_q <= out_entry.slot;
        rq_rd_q   <= rq_next(rq_rd_q);
      end
      if (out_push_end) begin
        ri_out_q <= ri_out_q + 1'b1;
      end
      if (out_skip) begin
        ri_out_q <= ri_out_q + 1'b1;
        if (!out_entry.empty) begin
          rq_rd_q <= out_entry.rq_end;
        end
      end

      // free side
      if (free_any) begin
        free_q <= free_last ? head_entry.end_row : free_row;
        if (free_last) begin
          ri_q[ri_free_q[RunIdxW-1:0]].free_done <= 1'b1;
        end
      end
      if (head_advance) begin
        ri_free_q <= ri_free_q + 1'b1;
        if (head_killed && !head_entry.empty) begin
          free_q <= head_entry.end_row;
        end
      end
    end
  end

  // row port: per sub-bank the lowest requesting port wins, and every port on the same row shares it
  logic [1:0][NPorts-1:0] sub_req;
  logic [1:0][NPorts-1:0] sub_gnt;
  logic [1:0][RowIdxW-1:0] sub_row;
  logic [1:0] sub_read;

  always_comb begin
    for (int unsigned q = 0; q < 2; q++) begin
      logic found;
      found      = 1'b0;
      sub_row[q] = '0;
      for (int unsigned p = 0; p < NPorts; p++) begin
        sub_req[q][p] = row_req_valid_i[p] && row_req_i[p].bank == leaf_idx_i
                        && row_req_i[p].row[0] == q[0];
        if (sub_req[q][p] && !found) begin
          found      = 1'b1;
          sub_row[q] = row_req_i[p].row[RowIdxW-1:0];
        end
      end
      sub_read[q] = found;
      for (int unsigned p = 0; p < NPorts; p++) begin
        sub_gnt[q][p] = sub_req[q][p] && row_req_i[p].row[RowIdxW-1:0] == sub_row[q];
      end
    end
  end

  assign row_gnt_o = sub_gnt[0] | sub_gnt[1];

  for (genvar q = 0; q < 2; q++) begin : gen_bank
    rh_ram_1r1w #(
        .Width(BeatBits),
        .Depth(SubRows)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (beat_valid_i && wr_row_q[0] == q[0]),
        .waddr_i(wr_row_q[RowIdxW-1:1]),
        .wdata_i(beat_data_i),
        .re_i   (sub_read[q]),
        .raddr_i(sub_row[q][RowIdxW-1:1]),
        .rdata_o(row_data_o[q])
    );
  end

  // slots held
  always_comb begin
    holds_slot_o = '0;
    for (int unsigned e = 0; e < 2; e++) begin
      if (dq_valid_q[e]) begin
        holds_slot_o[dq_q[e].slot] = 1'b1;
      end
    end
    for (int unsigned e = 0; e < RunDepth; e++) begin
      if (ri_live(ri_free_q + RunPtrW'(e), ri_wr_q, ri_free_q)) begin
        holds_slot_o[ri_q[ri_free_q[RunIdxW-1:0]+RunIdxW'(e)].slot] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < RhSlots; s++) begin
      if (stage_slot_q[s] != '0) begin
        holds_slot_o[s] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> elig_o)
  else $error("rh_fetch_leaf %0d: burst issued while not eligible", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= RowPtrW'(Rows))
  else $error("rh_fetch_leaf %0d: buffer over-reserved", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> rx_valid)
  else $error("rh_fetch_leaf %0d: read data without a run", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i && beat_last_i |-> inflight_q != '0)
  else $error("rh_fetch_leaf %0d: burst end without a burst", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_push |-> stage_in_ready)
  else $error("rh_fetch_leaf %0d: output stage overflow", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    leaf_valid_o && !leaf_ready_i && !killed_i[leaf_slot_o] |=> stage_valid && $stable(
      stage_out
  ))
  else $error("rh_fetch_leaf %0d: block changed while stalled", leaf_idx_i);

  // the record queue never overruns unread rows
  function automatic int unsigned rq_used(logic [RqPtrW-1:0] wr, logic [RqPtrW-1:0] rd);
    int unsigned rows;
    rows = 32'(wr[RqIdxW-1:0]) - 32'(rd[RqIdxW-1:0]);
    if (wr[RqIdxW] != rd[RqIdxW]) rows = rows + RqRows;
    return rows;
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_used(rq_row_q, rq_rd_q) < RqRows)
  else $error("rh_fetch_leaf %0d: record queue overrun", leaf_idx_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
