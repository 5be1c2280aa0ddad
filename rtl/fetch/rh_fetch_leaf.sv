module rh_fetch_leaf
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned Ports = RhEngineWordPorts,
    parameter type word_req_t = rh_word_req_t,
    parameter type granule_req_t = rh_granule_req_t,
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

    // slots killed now or earlier, registered in every leaf before any use
    input logic [RhSlots-1:0] killing_i,

    // refill requests
    output logic                                                elig_o,
    output logic                                                offer_o,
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

    // read beats, registered once for all leaves, and their shared decode
    output logic       [       GroupW-1:0] rx_group_o,
    input  logic                           beat_valid_i,
    input  logic                           beat_last_i,
    input  logic       [Cfg.lanes*128-1:0] beat_data_i,
    output rx_state_t                      rx_state_o,
    input  rx_update_t                     update_i,

    // record queue writes, registered once for all leaves
    input logic    [Cfg.lanes-1:0]                               rq_we_i,
    input logic    [Cfg.lanes-1:0][$clog2(rh_buf_rows(Cfg))-1:0] rq_waddr_i,
    input rq_rec_t [Cfg.lanes-1:0]                               rq_wdata_i,

    // word banks
    input  logic         [        Cfg.lanes-1:0]        granule_valid_i,
    input  granule_req_t [        Cfg.lanes-1:0]        granule_req_i,
    input  logic         [        Cfg.lanes-1:0]        granule_gnt_i,
    input  logic         [            Ports-1:0]        word_valid_i,
    input  word_req_t    [            Ports-1:0]        word_req_i,
    output logic         [            Ports-1:0]        word_gnt_o,
    output logic         [RhLeafWordOutputs-1:0][ 63:0] leaf_word_o,
    output logic         [        Cfg.lanes-1:0][127:0] granule_data_o,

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
  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
  localparam int unsigned LaneLog2 = $clog2(Lanes);
  localparam int unsigned Rows = rh_buf_rows(Cfg);
  localparam int unsigned RowIdxW = $clog2(Rows);
  localparam int unsigned RowPtrW = RowIdxW + 1;
  localparam int unsigned RqRows = Rows;
  localparam int unsigned RqIdxW = $clog2(RqRows);
  localparam int unsigned RqPtrW = RqIdxW + 1;
  localparam int unsigned MaxBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned BurstW = $clog2(MaxBeats + 1);
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageW = $clog2(PageBeats);
  localparam int unsigned RunIdxW = $clog2(RunDepth);
  localparam int unsigned BeatsW = $bits(desc_i.beats);
  localparam int unsigned InflightW = $clog2(RhRdBursts + 1);

  typedef struct packed {
    logic [RhSlotW-1:0]   slot;
    logic [GroupW-1:0]    group;
    logic [1:0]           rec_code;
    logic [LaneLog2-1:0]  tail;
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

  // fields written once per run, when it closes
  typedef struct packed {
    logic [RhSeqW-1:0]   end_seq;
    logic [LaneLog2-1:0] end_lane;
    logic [RqPtrW-1:0]   rq_end;
  } run_close_t;

  function automatic logic [RqPtrW-1:0] rq_next(logic [RqPtrW-1:0] ptr);
    if (ptr[RqIdxW-1:0] == RqIdxW'(RqRows - 1)) begin
      return {~ptr[RqIdxW], {RqIdxW{1'b0}}};
    end
    return ptr + 1'b1;
  endfunction

  // granules of the last beat that the run fills, zero for a full beat
  function automatic logic [LaneLog2-1:0] tail_granules(logic [LaneLog2-1:0] count_low,
                                                        logic [1:0] rec_code);
    case (rec_code)
      2'd1: return LaneLog2'(2 * 32'(count_low));
      2'd2: return LaneLog2'(3 * 32'(count_low));
      default: return count_low;
    endcase
  endfunction

  // kill flags are registered in every leaf, so that no flop drives all leaves
  logic [RhSlots-1:0] killed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= '0;
    end else begin
      killed_q <= killing_i;
    end
  end

  // descriptor queue, two entries written in place, keeping only the tail of the record count
  typedef struct packed {
    logic [RhSlotW-1:0]   slot;
    logic [GroupW-1:0]    group;
    logic [BeatAddrW-1:0] addr;
    logic [BeatsW-1:0]    beats;
    logic [1:0]           rec_code;
    logic [LaneLog2-1:0]  tail;
  } dq_entry_t;

  dq_entry_t [1:0] dq_q;
  logic      [1:0] dq_valid_q;
  logic            dq_older_q;
  logic      [1:0] dq_keep;
  logic      [1:0] dq_write;
  logic            dq_head;
  dq_entry_t       dq_head_desc;
  logic            start_run;

  assign desc_ready_o = !(dq_valid_q[0] && dq_valid_q[1]);

  // the older entry leads, and the newcomer takes the lower free entry
  assign dq_head      = dq_valid_q[0] && dq_valid_q[1] ? dq_older_q : dq_valid_q[1];
  assign dq_head_desc = dq_q[dq_head];

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      dq_keep[e] = dq_valid_q[e] && !killed_q[dq_q[e].slot] && !(start_run && dq_head == 1'(e));
    end
    dq_write[0] = desc_valid_i && desc_ready_o && !dq_valid_q[0];
    dq_write[1] = desc_valid_i && desc_ready_o && dq_valid_q[0];
  end

  for (genvar e = 0; e < 2; e++) begin : gen_dq
    rh_gated_reg #(
        .T(dq_entry_t)
    ) u_entry (
        .clk_i(clk_i),
        .enable_i(dq_write[e]),
        .data_i(
        '{
            slot: desc_i.slot,
            group: desc_i.group,
            addr: desc_i.addr,
            beats: desc_i.beats,
            rec_code: desc_i.rec_code,
            tail: tail_granules(desc_i.count[LaneLog2-1:0], desc_i.rec_code)
        }
        ),
        .data_o(dq_q[e])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dq_valid_q <= '0;
      dq_older_q <= 1'b0;
    end else begin
      dq_valid_q <= dq_keep | dq_write;
      if (dq_write != '0) begin
        dq_older_q <= dq_write[0];
      end
    end
  end

  // run entries, shared by the request, receive, output and free sides
  run_t       [ RunDepth-1:0] ri_q;
  run_close_t                 run_close;
  logic       [ RunDepth-1:0] entry_killed;
  logic       [ RunDepth-1:0] dead;
  logic                       ri_full;
  logic       [  RunIdxW-1:0] ri_wr_idx;
  logic       [  RhSlots-1:0] run_holds;

  // request side
  logic                       iss_active_q;
  logic       [  RunIdxW-1:0] iss_entry_q;
  logic       [BeatAddrW-1:0] iss_addr_q;
  logic       [   BeatsW-1:0] iss_left_q;
  logic       [  RowPtrW-1:0] reserve_q;
  logic       [  RowPtrW-1:0] free_q;
  logic                       iss_killed;
  logic                       iss_stop;
  logic                       iss_finish;
  logic                       elig;
  logic                       offer_q;
  logic       [   BurstW-1:0] offer_beats_q;
  logic                       issue_q;

  logic       [  RowPtrW-1:0] used;
  logic       [    RowPtrW:0] room;
  logic       [   BurstW-1:0] left_capped;
  logic       [      PageW:0] to_page;
  logic       [   BurstW-1:0] full_burst;
  logic       [   BurstW-1:0] burst;
  logic                       starved;
  logic                       fresh;
  logic       [  RhSlotW-1:0] flight_slot_q;
  logic                       slot_clear;

  assign iss_killed = entry_killed[iss_entry_q];
  assign start_run  = !iss_active_q && dq_valid_q != '0 && !killed_q[dq_head_desc.slot] && !ri_full;
  assign iss_stop   = iss_active_q && iss_killed && !issue_q;

  always_comb begin
    used        = reserve_q - free_q;
    room        = (RowPtrW + 1)'(Rows) - {1'b0, used};
    left_capped = iss_left_q > BeatsW'(MaxBeats) ? BurstW'(MaxBeats) : BurstW'(iss_left_q);
    to_page     = (PageW + 1)'(PageBeats) - (PageW + 1)'(iss_addr_q[PageW-1:0]);
    full_burst  = 32'(to_page) < 32'(left_capped) ? BurstW'(to_page) : left_capped;
    burst       = 32'(room) < 32'(full_burst) ? BurstW'(room) : full_burst;
  end

  // rh_fetch issues the registered offer, and the leaf applies the issue in the next cycle with the
  // offer held still. The cool-down in rh_fetch keeps the next issue away until the offer has seen it.
  // The eligibility sees a kill a cycle late, so the run's own kill mark withholds the offer instead.
  assign elig          = iss_active_q && !iss_killed && room != '0
                         && slot_clear && (32'(room) >= 32'(full_burst) || starved);
  assign elig_o = elig;
  assign offer_o = offer_q && !iss_killed;
  assign burst_beats_o = offer_beats_q;
  assign burst_addr_o = iss_addr_q;
  assign burst_slot_o = ri_q[iss_entry_q].slot;
  assign burst_group_o = ri_q[iss_entry_q].group;
  assign iss_finish = issue_q && iss_left_q == BeatsW'(offer_beats_q);

  always_comb begin
    run_done_valid_o = 1'b0;
    run_done_group_o = ri_q[iss_entry_q].group;
    if (start_run && dq_head_desc.beats == '0) begin
      run_done_valid_o = 1'b1;
      run_done_group_o = dq_head_desc.group;
    end else if (iss_finish || iss_stop) begin
      run_done_valid_o = 1'b1;
    end
  end

  // receive side
  logic      [          1:0] rx_phase_q;
  logic                      rx_pending_q;
  logic      [   RqPtrW-1:0] rx_pending_row_q;
  logic      [  RowPtrW-1:0] wr_row_q;
  logic      [ LaneLog2-1:0] rq_lane_q;
  logic      [   RqPtrW-1:0] rq_row_q;
  logic      [RhPrefixW-1:0] last_prefix_q;
  logic                      got_any_q;
  logic      [InflightW-1:0] inflight_q;

  logic                      rx_valid;
  logic      [  RunIdxW-1:0] rx_entry;
  logic                      rx_last_burst;
  logic                      rx_killed;
  logic                      rx_apply;
  logic                      rx_kill_close;
  rx_state_t                 rx_state;

  // The last beat of the run's last burst closes the run. Its final burst has been counted and
  // marked by the time any beat of it arrives, because the issue is applied the cycle after it. The
  // shared decode adds the beat's last flag.
  assign rx_last_burst = ri_q[rx_entry].issued_all && ri_q[rx_entry].bursts == InflightW'(1);
  assign rx_killed = entry_killed[rx_entry];
  assign rx_apply = beat_valid_i && rx_valid && !rx_killed;
  // A dead run closes on the last beat of its last burst, as a live one does, because the next
  // beat can already belong to a run of the same slot behind it.
  assign rx_kill_close = rx_valid && rx_killed && ri_q[rx_entry].issued_all
                         && (ri_q[rx_entry].bursts == '0
                             || beat_valid_i && beat_last_i && ri_q[rx_entry].bursts == InflightW'(1));

  always_comb begin
    rx_state              = '0;
    rx_state.valid        = rx_valid;
    rx_state.killed       = rx_killed;
    rx_state.rec_code     = ri_q[rx_entry].rec_code;
    rx_state.last_burst   = rx_last_burst;
    rx_state.tail         = ri_q[rx_entry].tail;
    rx_state.phase        = rx_phase_q;
    rx_state.wr_row       = wr_row_q;
    rx_state.rq_lane      = rq_lane_q;
    rx_state.rq_row       = rq_row_q;
    rx_state.rq_row_next  = rq_next(rq_row_q);
    rx_state.rq_row_next2 = rq_next(rq_next(rq_row_q));
  end

  assign rx_group_o = ri_q[rx_entry].group;

  // the queue writes of the update reach the leaf through the shared register instead
  // verilator lint_off UNUSEDSIGNAL
  rx_update_t update;
  // verilator lint_on UNUSEDSIGNAL

  assign rx_state_o = rx_state;
  assign update = update_i;

  // fixed and closing fields of the run entries, written in place
  assign run_close = '{
          end_seq: update.end_seq,
          end_lane: update.end_lane,
          rq_end: rx_apply ? update.rq_row : rq_lane_q != '0 ? rq_next(rq_row_q) : rq_row_q
      };

  logic [ RqPtrW-1:0] commit_row;
  logic [ RqPtrW-1:0] rq_rd;
  logic               out_busy;
  logic               out_valid;
  logic [RunIdxW-1:0] out_idx;
  logic               out_next;
  logic [RhSlots-1:0] out_holds;
  // each side reads only its own fields of a run entry
  // verilator lint_off UNUSEDSIGNAL
  run_t               out_entry;
  run_t               head_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign commit_row = rx_pending_q ? rx_pending_row_q : rq_row_q;
  assign out_entry  = ri_q[out_idx];

  // record queue and output stage
  rh_fetch_leaf_output #(
      .Cfg     (Cfg),
      .rq_rec_t(rq_rec_t)
  ) u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .leaf_idx_i    (leaf_idx_i),
      .killed_i      (killed_q),
      .rq_we_i       (rq_we_i),
      .rq_waddr_i    (rq_waddr_i),
      .rq_wdata_i    (rq_wdata_i),
      .commit_row_i  (commit_row),
      .out_valid_i   (out_valid),
      .out_dead_i    (entry_killed[out_idx]),
      .out_empty_i   (out_entry.empty),
      .out_closed_i  (out_entry.closed),
      .out_slot_i    (out_entry.slot),
      .out_end_lane_i(out_entry.end_lane),
      .out_rq_end_i  (out_entry.rq_end),
      .out_next_o    (out_next),
      .rq_rd_o       (rq_rd),
      .block_valid_o (out_busy),
      .leaf_valid_o  (leaf_valid_o),
      .leaf_ready_i  (leaf_ready_i),
      .leaf_end_o    (leaf_end_o),
      .leaf_slot_o   (leaf_slot_o),
      .leaf_recs_o   (leaf_recs_o),
      .holds_slot_o  (out_holds)
  );

  // free side
  logic               head_valid;
  logic [RunIdxW-1:0] head_idx;
  logic               head_killed;
  logic [  Lanes-1:0] free_match;
  logic               free_any;
  logic               free_last;
  logic [RowPtrW-1:0] free_row;
  logic               head_advance;

  assign head_entry  = ri_q[head_idx];
  assign head_killed = entry_killed[head_idx];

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

  assign starved = rq_rd == commit_row && !out_busy && inflight_q == '0;
  assign fresh = !(rx_valid && rx_entry == iss_entry_q && got_any_q);
  assign starved_o = starved && iss_active_q && !iss_killed && room != '0;
  assign urgent_o = starved || fresh;
  assign key_o = last_prefix_q;

  // run entries and their ring
  rh_fetch_leaf_runs #(
      .Cfg        (Cfg),
      .GroupW     (GroupW),
      .RunDepth   (RunDepth),
      .run_t      (run_t),
      .run_close_t(run_close_t),
      .dq_entry_t (dq_entry_t)
  ) u_runs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .killed_i      (killed_q),
      .start_i       (start_run),
      .start_desc_i  (dq_head_desc),
      .start_row_i   (reserve_q),
      .full_o        (ri_full),
      .wr_idx_o      (ri_wr_idx),
      .iss_active_i  (iss_active_q),
      .iss_entry_i   (iss_entry_q),
      .issue_i       (issue_q),
      .iss_end_i     (iss_finish || iss_stop),
      .iss_end_row_i (reserve_q + (issue_q ? RowPtrW'(offer_beats_q) : '0)),
      .beat_valid_i  (beat_valid_i),
      .beat_last_i   (beat_last_i),
      .close_i       (rx_apply && update.close || rx_kill_close),
      .close_data_i  (run_close),
      .rx_valid_o    (rx_valid),
      .rx_entry_o    (rx_entry),
      .out_next_i    (out_next),
      .out_valid_o   (out_valid),
      .out_idx_o     (out_idx),
      .free_last_i   (free_last),
      .head_valid_o  (head_valid),
      .head_idx_o    (head_idx),
      .head_advance_o(head_advance),
      .runs_o        (ri_q),
      .killed_o      (entry_killed),
      .dead_o        (dead),
      .holds_slot_o  (run_holds)
  );

  // state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_active_q     <= 1'b0;
      iss_entry_q      <= '0;
      iss_addr_q       <= '0;
      iss_left_q       <= '0;
      reserve_q        <= '0;
      free_q           <= '0;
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
      offer_q          <= 1'b0;
      offer_beats_q    <= '0;
      issue_q          <= 1'b0;
    end else begin
      inflight_q <= inflight_q + InflightW'(issue_q) - InflightW'(beat_valid_i && beat_last_i);
      if (issue_q) begin
        flight_slot_q <= ri_q[iss_entry_q].slot;
      end

      // offer
      offer_q <= elig;
      issue_q <= issue_i;
      if (!issue_i) begin
        offer_beats_q <= burst;
      end

      // new run
      if (start_run) begin
        if (dq_head_desc.beats != '0) begin
          iss_active_q <= 1'b1;
          iss_entry_q  <= ri_wr_idx;
          iss_addr_q   <= dq_head_desc.addr;
          iss_left_q   <= dq_head_desc.beats;
        end
      end

      // burst issued in the previous cycle
      if (issue_q) begin
        iss_addr_q <= iss_addr_q + BeatAddrW'(offer_beats_q);
        iss_left_q <= iss_left_q - BeatsW'(offer_beats_q);
        reserve_q  <= reserve_q + RowPtrW'(offer_beats_q);
      end
      if (iss_finish || iss_stop) begin
        iss_active_q <= 1'b0;
      end

      // received beat
      if (beat_valid_i) begin
        wr_row_q <= wr_row_q + 1'b1;
      end
      if (rx_apply) begin
        rx_phase_q       <= update.phase;
        rx_pending_q     <= update.pending;
        rx_pending_row_q <= update.pending_row;
        rq_lane_q        <= update.rq_lane;
        rq_row_q         <= update.rq_row;
        if (update.last_valid) begin
          last_prefix_q <= update.last_prefix;
          got_any_q     <= 1'b1;
        end
        if (update.close) begin
          got_any_q <= 1'b0;
        end
      end else if (rx_kill_close) begin
        rq_row_q     <= run_close.rq_end;
        rq_lane_q    <= '0;
        rx_phase_q   <= '0;
        rx_pending_q <= 1'b0;
        got_any_q    <= 1'b0;
      end

      // free side
      if (free_any) begin
        free_q <= free_last ? head_entry.end_row : free_row;
      end
      if (head_advance) begin
        if (head_killed && !head_entry.empty) begin
          free_q <= head_entry.end_row;
        end
      end
    end
  end

  // stream buffer in word banks
  rh_fetch_bank #(
      .Cfg          (Cfg),
      .word_req_t   (word_req_t),
      .granule_req_t(granule_req_t),
      .Ports        (Ports)
  ) u_bank (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .leaf_idx_i     (leaf_idx_i),
      .write_i        (beat_valid_i),
      .write_row_i    (wr_row_q[RowIdxW-1:0]),
      .write_data_i   (beat_data_i),
      .granule_valid_i(granule_valid_i),
      .granule_req_i  (granule_req_i),
      .granule_gnt_i  (granule_gnt_i),
      .word_valid_i   (word_valid_i),
      .word_req_i     (word_req_i),
      .word_gnt_o     (word_gnt_o),
      .leaf_word_o    (leaf_word_o),
      .granule_data_o (granule_data_o)
  );

  // slots held
  always_comb begin
    holds_slot_o = out_holds | run_holds;
    for (int unsigned e = 0; e < 2; e++) begin
      if (dq_valid_q[e]) begin
        holds_slot_o[dq_q[e].slot] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i |-> offer_o && !issue_q && iss_active_q && !iss_killed)
  else $error("rh_fetch_leaf %0d: burst issued without an offer", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= RowPtrW'(Rows))
  else $error("rh_fetch_leaf %0d: buffer over-reserved", leaf_idx_i);

  // the shared queue write register holds this leaf's writes only after its own beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_we_i != '0 |-> $past(rx_apply))
  else $error("rh_fetch_leaf %0d: record queue write for another leaf's beat", leaf_idx_i);

  // The run closes on the last beat of its last burst and keeps no record count, so the
  // descriptor's count is kept here to check the records taken when the run closes.
  logic [         1:0][RhCountW-1:0] check_dq_count_q;
  logic [RunDepth-1:0][RhCountW-1:0] check_count_q;
  logic [RhCountW-1:0]               check_taken_q;
  logic [RhCountW-1:0]               check_taken;

  assign check_taken = check_taken_q + RhCountW'($countones(update.rq_we));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_dq_count_q <= '0;
      check_count_q    <= '0;
      check_taken_q    <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        if (dq_write[e]) begin
          check_dq_count_q[e] <= desc_i.count;
        end
      end
      if (start_run) begin
        check_count_q[ri_wr_idx] <= check_dq_count_q[dq_head];
      end
      if (rx_apply) begin
        check_taken_q <= update.close ? '0 : check_taken;
      end else if (rx_kill_close) begin
        check_taken_q <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_apply && update.close |-> check_taken == check_count_q[rx_entry])
  else
    $error(
        "rh_fetch_leaf %0d: run closed after %0d records of %0d",
        leaf_idx_i,
        check_taken,
        check_count_q[rx_entry]
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> rx_valid)
  else $error("rh_fetch_leaf %0d: read data without a run", leaf_idx_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i && beat_last_i |-> inflight_q != '0)
  else $error("rh_fetch_leaf %0d: burst end without a burst", leaf_idx_i);

  // a beat always belongs to a burst of the receiving run, so a run with no burst left gets none
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> ri_q[rx_entry].bursts != '0)
  else $error("rh_fetch_leaf %0d: read data for a run with no burst in flight", leaf_idx_i);

  // a dead run still being issued keeps its slot killed, so the kill flag alone blocks its offer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iss_active_q && dead[iss_entry_q] |-> killing_i[ri_q[iss_entry_q].slot])
  else $error("rh_fetch_leaf %0d: dead run issuing after its slot was released", leaf_idx_i);

  // The record queue never overruns unread rows, a row being filled counted as used. It has as many
  // rows as the buffer, because every row starts with a record whose first beat is still in the
  // buffer and no two rows start in one beat.
  function automatic int unsigned rq_used(logic [RqPtrW-1:0] wr, logic [RqPtrW-1:0] rd,
                                          logic [LaneLog2-1:0] lane);
    int unsigned rows;
    rows = 32'(wr[RqIdxW-1:0]) - 32'(rd[RqIdxW-1:0]) + 32'(lane != '0);
    if (wr[RqIdxW] != rd[RqIdxW]) rows = rows + RqRows;
    return rows;
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_used(
      rq_row_q, rq_rd, rq_lane_q
  ) <= RqRows)
  else $error("rh_fetch_leaf %0d: record queue overrun", leaf_idx_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
