module rh_rungen
  import rh_pkg::*;
  import rh_rungen_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  rh_rungen_cmd_t cmd_i,

    input  logic                        key_valid_i,
    output logic                        key_ready_o,
    input  rh_key_rec_t [Cfg.lanes-1:0] key_recs_i,
    input  logic        [Cfg.lanes-1:0] key_mask_i,
    input  logic        [  RhSlotW-1:0] key_slot_i,
    input  logic                        key_last_i,

    output logic                                 wr_req_valid_o,
    input  logic                                 wr_req_ready_i,
    output rh_mem_req_t                          wr_req_o,
    output logic                                 wr_data_valid_o,
    input  logic                                 wr_data_ready_i,
    output logic        [ rh_beat_bits(Cfg)-1:0] wr_data_o,
    output logic        [rh_beat_bytes(Cfg)-1:0] wr_strb_o,
    output logic                                 wr_data_last_o,
    input  logic                                 wr_rsp_valid_i,
    input  rh_wr_rsp_t                           wr_rsp_i,

    output logic       rpt_valid_o,
    output rh_report_t rpt_o,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = $clog2(Lanes + 1);
  localparam int unsigned KeyBytes = rh_rungen_key_bytes(Cfg.max_key);
  localparam int unsigned KeyBits = 8 * KeyBytes;
  localparam int unsigned Records = 16;
  localparam int unsigned FillW = $clog2(Records + Lanes);
  localparam int unsigned PosW = $clog2(RhHalfBytes / RhGranuleBytes);
  localparam int unsigned GroupSlots = 2;
  localparam int unsigned CreditW = $clog2(GroupSlots + 1);
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned Tags = RhRungenTags;
  localparam int unsigned TagW = RhRungenTagW;
  localparam int unsigned Stages = 5;

  typedef rh_rungen_types#(Cfg)::rec_t rec_t;
  typedef rh_rungen_types#(Cfg)::item_t item_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [4:0]      count;
    logic            run_last;
  } info_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [1:0]         rec_code;
    logic [RhAddrW-1:0] run_addr;
    logic               job_last;
  } tag_info_t;

  typedef struct packed {
    rh_key_rec_t [Lanes-1:0] recs;
    logic [Lanes-1:0]        mask;
    logic [RhSlotW-1:0]      slot;
    logic                    last;
  } beat_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [1:0]         rec_code;
    logic [RhAddrW-1:0] run_addr;
    logic               job_last;
    logic [PosW:0]      count;
  } run_t;

  // kill and quiet bookkeeping
  logic               kill_valid_q;
  logic [RhSlotW-1:0] kill_slot_q;
  logic [RhSlots-1:0] kill_now;
  logic [RhSlots-1:0] killed;
  logic [RhSlots-1:0] holds;
  logic [RhSlots-1:0] quiet_holds;
  logic [RhSlots-1:0] merge_holds;
  logic [RhSlots-1:0] writer_holds;

  // the unit acts on a kill one cycle after the port, so no input reaches the halves
  // combinationally, and only the report, the write request and the quiet see the port itself
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_valid_q <= 1'b0;
      kill_slot_q  <= '0;
    end else begin
      kill_valid_q <= kill_valid_i;
      kill_slot_q  <= kill_slot_i;
    end
  end

  always_comb begin
    kill_now = '0;
    if (kill_valid_i) begin
      kill_now[kill_slot_i] = 1'b1;
    end
  end

  // a kill at the port holds back the quiet of its slot, as a kill in the quiet cycle does
  assign quiet_holds = holds | kill_now;

  rh_quiet_track #(
      .Slots(RhSlots)
  ) u_quiet (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_valid_i (kill_valid_q),
      .kill_slot_i  (kill_slot_q),
      .held_i       (quiet_holds),
      // verilator lint_off PINCONNECTEMPTY
      .killed_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .killing_o    (killed),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );

  // key beats enter through a two-entry queue, so the key port reaches no deep logic
  logic                     key_drop;
  logic                     beat_in_valid;
  logic                     beat_in_ready;
  beat_t                    beat_in;
  logic                     beat_valid;
  logic                     beat_ready;
  logic                     beat_push;
  logic                     beat_pop;
  beat_t                    beat;
  logic  [        1:0]      beat_count;
  logic  [RhSlots-1:0][1:0] beat_live;
  logic  [RhSlots-1:0][1:0] beat_dead;

  // a beat of a killed slot is taken at once and dropped, so the key stream can stop
  assign key_drop      = killed[key_slot_i] || kill_now[key_slot_i];
  assign key_ready_o   = beat_in_ready || key_drop;
  assign beat_in_valid = key_valid_i && !key_drop;
  assign beat_push     = beat_in_valid && beat_in_ready;
  assign beat_pop      = beat_valid && beat_ready;
  assign beat_in.recs  = key_recs_i;
  assign beat_in.mask  = key_mask_i;
  assign beat_in.slot  = key_slot_i;
  assign beat_in.last  = key_last_i;

  rh_fifo_gated #(
      .T    (beat_t),
      .Depth(2)
  ) u_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_in_valid),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat),
      .count_o    (beat_count)
  );

  // live beats hold the slot's quiet, and dead ones leave at the head
  rh_rungen_slot_count #(
      .Depth(2)
  ) u_beat_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (beat_push),
      .push_slot_i(key_slot_i),
      .pop_i      (beat_pop),
      .pop_slot_i (beat.slot),
      .killed_i   (killed),
      .live_o     (beat_live),
      .dead_o     (beat_dead)
  );

  // commands
  logic                              cmd_push;
  logic                              job_valid;
  logic                              job_pop;
  // the job ends on key_last, so its count is not used here
  // verilator lint_off UNUSEDSIGNAL
  rh_rungen_cmd_t                    job;
  // verilator lint_on UNUSEDSIGNAL
  logic           [        1:0]      cmd_count;
  logic           [RhSlots-1:0][1:0] cmd_live;
  logic           [RhSlots-1:0][1:0] cmd_dead;

  assign cmd_push = cmd_valid_i && cmd_ready_o;

  rh_fifo #(
      .T    (rh_rungen_cmd_t),
      .Depth(CmdDepth)
  ) u_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    (cmd_count)
  );

  rh_rungen_slot_count #(
      .Depth(CmdDepth)
  ) u_cmd_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (cmd_push),
      .push_slot_i(cmd_i.slot),
      .pop_i      (job_pop),
      .pop_slot_i (job.slot),
      .killed_i   (killed),
      .live_o     (cmd_live),
      .dead_o     (cmd_dead)
  );

  // run tags
  logic      [Tags-1:0]      tag_valid_q;
  logic      [Tags-1:0]      tag_dead_q;
  tag_info_t [Tags-1:0]      tag_info_q;
  logic      [Tags-1:0]      tag_dead;
  logic      [Tags-1:0][1:0] tag_code;
  logic                      tag_any_free;
  logic      [TagW-1:0]      tag_pick;
  logic                      tag_free;
  logic      [TagW-1:0]      tag_free_tag;

  always_comb begin
    tag_any_free = 1'b0;
    tag_pick     = '0;
    for (int tag = Tags - 1; tag >= 0; tag--) begin
      if (!tag_valid_q[tag]) begin
        tag_any_free = 1'b1;
        tag_pick     = TagW'(tag);
      end
    end
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      tag_dead[tag] = tag_dead_q[tag] || (tag_valid_q[tag] && killed[tag_info_q[tag].slot]);
      tag_code[tag] = tag_info_q[tag].rec_code;
    end
  end

  // group assembly
  rec_t  [Records-1:0] fill_q;
  logic  [  FillW-1:0] fill_count_q;
  logic                flush_q;
  logic                job_fresh_q;
  logic  [     PosW:0] in_run_q;
  logic  [RhAddrW-1:0] run_addr_q;
  logic  [   TagW-1:0] run_tag_q;
  logic                close_pending_q;
  logic  [   TagW-1:0] close_tag_q;
  logic  [CreditW-1:0] credits_used_q;
  logic                sort_ready;

  rec_t  [  Lanes-1:0] lane_recs;
  logic  [  LaneW-1:0] lane_count;
  logic                job_killed;
  logic                credit_ok;
  logic                emit_ok;
  logic                beat_closes;
  logic                beat_drop;
  logic                beat_take;
  logic  [  FillW-1:0] total;
  logic                emit;
  logic                emit_close;
  logic                job_end;
  rec_t  [Records-1:0] emit_recs;
  info_t               emit_info;
  logic                run_first;
  logic                run_open;
  logic  [     PosW:0] run_len;
  logic  [     PosW:0] run_filled;
  logic  [RhAddrW-1:0] run_bytes;
  logic  [RhAddrW-1:0] run_addr;
  logic                group_release;

  // key bytes past the configured maximum are zero, so a narrow build drops them
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [KeyBits-1:0] key_of(logic [RhKeyW-1:0] key, logic [1:0] code);
    logic        [KeyBits-1:0] value;
    int unsigned               width;
    value = key[RhKeyW-1-:KeyBits];
    unique case (code)
      Rec32:   width = 24;
      Rec48:   width = 40;
      default: width = 8;
    endcase
    for (int unsigned b = 0; b < KeyBytes; b++) begin
      if (b >= width) begin
        value[8*(KeyBytes-1-b)+:8] = '0;
      end
    end
    return value;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // the beat rotated by the fill count, so that slot j holds lane j - fill count modulo the lanes
  always_comb begin
    rh_key_rec_t source;
    lane_count = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      source                = beat.recs[source_lane(lane, fill_count_q)];
      lane_recs[lane].pad   = 1'b0;
      lane_recs[lane].key   = key_of(source.key, job.rec_code);
      lane_recs[lane].index = source.index;
      lane_count            = lane_count + LaneW'(beat.mask[lane]);
    end
  end

  assign run_len = (PosW + 1)'(1) << job.run_log2;
  assign run_bytes = RhAddrW'(job.rec_code + 2'd1) << (job.run_log2 + 4);
  assign run_filled = job_fresh_q ? '0 : in_run_q;
  assign run_addr = job_fresh_q ? job.dst_base : run_addr_q;
  assign run_first = run_filled == '0;
  assign run_open = !job_fresh_q && in_run_q != '0;

  // a group that opens a run needs a free tag
  assign job_killed = job_valid && (killed[job.slot] || cmd_dead[job.slot] != '0);
  assign credit_ok = 32'(credits_used_q) < GroupSlots && sort_ready;
  assign emit_ok = credit_ok && !close_pending_q && (!run_first || tag_any_free);
  assign beat_drop = killed[beat.slot] || beat_dead[beat.slot] != '0;
  assign total = fill_count_q + FillW'(lane_count);
  assign beat_closes = 32'(total) >= Records || beat.last;

  // only a beat that closes a group needs a credit, so the next group is already assembled when
  // a credit returns and the network's latency stays hidden
  assign beat_ready = beat_drop ||
      (job_valid && !job_killed && !flush_q && (emit_ok || !beat_closes) && beat.slot == job.slot);
  assign beat_take = beat_valid && beat_ready && !beat_drop;

  assign emit = !job_killed && emit_ok && (flush_q || (beat_take && beat_closes));
  assign job_end = !job_killed && emit_ok && (flush_q ||
      (beat_take && beat.last && 32'(total) <= Records));
  assign job_pop = job_end || job_killed;

  // a run cut short by a kill is closed with one pad, so every stage sees its end
  assign emit_close = close_pending_q && credit_ok;

  // positions below the fill count come from the held records, then from the rotated beat, in
  // which a position always takes the same slot
  always_comb begin
    for (int unsigned position = 0; position < Records; position++) begin
      emit_recs[position]     = '0;
      emit_recs[position].pad = 1'b1;
      if (position < 32'(fill_count_q)) begin
        emit_recs[position] = fill_q[position];
      end else if (!flush_q && position < 32'(fill_count_q) + 32'(lane_count)) begin
        emit_recs[position] = lane_recs[slot_of(position)];
      end
    end
  end

  always_comb begin
    emit_info.tag = run_first ? tag_pick : run_tag_q;
    emit_info.count    = flush_q ? 5'(fill_count_q) :
        (32'(total) >= Records ? 5'(Records) : 5'(total));
    emit_info.run_last = job_end || run_filled + (PosW + 1)'(emit_info.count) == run_len;
    if (emit_close) begin
      emit_info.tag      = close_tag_q;
      emit_info.count    = 5'd1;
      emit_info.run_last = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_count_q    <= '0;
      flush_q         <= 1'b0;
      job_fresh_q     <= 1'b1;
      in_run_q        <= '0;
      run_addr_q      <= '0;
      run_tag_q       <= '0;
      close_pending_q <= 1'b0;
      close_tag_q     <= '0;
    end else begin
      if (emit_close) begin
        close_pending_q <= 1'b0;
      end
      if (job_killed) begin
        fill_count_q <= '0;
        flush_q      <= 1'b0;
        job_fresh_q  <= 1'b1;
        if (run_open) begin
          close_pending_q <= 1'b1;
          close_tag_q     <= run_tag_q;
        end
      end else if (job_end) begin
        fill_count_q <= '0;
        flush_q      <= 1'b0;
        job_fresh_q  <= 1'b1;
        in_run_q     <= '0;
      end else begin
        if (emit) begin
          job_fresh_q <= 1'b0;
          if (run_first) begin
            run_tag_q <= tag_pick;
          end
          if (emit_info.run_last) begin
            in_run_q   <= '0;
            run_addr_q <= run_addr + run_bytes;
          end else begin
            in_run_q   <= run_filled + (PosW + 1)'(emit_info.count);
            run_addr_q <= run_addr;
          end
        end
        if (beat_take) begin
          if (32'(total) >= Records) begin
            fill_count_q <= total - FillW'(Records);
            flush_q      <= beat.last && 32'(total) > Records;
          end else begin
            fill_count_q <= total;
          end
        end
      end
    end
  end

  // held records, including a beat's overflow past a closed group, each behind its own gate
  localparam int unsigned LaneSelW = $clog2(Lanes);
  localparam int unsigned OffsetW = $clog2(Records);

  for (genvar position = 0; position < Records; position++) begin : gen_fill
    logic [OffsetW-1:0] offset;
    logic               fill_write;

    // a beat writes the positions from the fill count on, and past a closed group those from the
    // start of the next group
    assign offset = OffsetW'(position - 32'(fill_count_q));
    assign fill_write = beat_take && 32'(offset) < Lanes &&
        (32'(total) >= Records ? position < 32'(fill_count_q) : position >= 32'(fill_count_q));

    rh_gated_reg #(
        .T(rec_t)
    ) u_fill (
        .clk_i   (clk_i),
        .enable_i(fill_write),
        .data_i  (lane_recs[slot_of(position)]),
        .data_o  (fill_q[position])
    );
  end

  function automatic logic [LaneSelW-1:0] source_lane(int unsigned slot, logic [FillW-1:0] fill);
    return LaneSelW'(slot - 32'(fill));
  endfunction

  // the slot of a position is its low bits, because the lanes divide the group
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LaneSelW-1:0] slot_of(int unsigned position);
    return LaneSelW'(position);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // tag table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_dead_q  <= '0;
      tag_info_q  <= '0;
    end else begin
      tag_dead_q <= tag_dead;
      if (tag_free) begin
        tag_valid_q[tag_free_tag] <= 1'b0;
      end
      if (emit && run_first) begin
        tag_valid_q[tag_pick]         <= 1'b1;
        tag_dead_q[tag_pick]          <= 1'b0;
        tag_info_q[tag_pick].slot     <= job.slot;
        tag_info_q[tag_pick].rec_code <= job.rec_code;
        tag_info_q[tag_pick].run_addr <= run_addr;
      end
      if (emit && emit_info.run_last) begin
        tag_info_q[emit_info.tag].job_last <= job_end;
      end
    end
  end

  // sort network
  localparam int unsigned WordW = 64;

  logic                           word_valid;
  logic                           word_last;
  logic  [Records-1:0][WordW-1:0] sorted_words;
  info_t                          sorted_info;
  rec_t  [Records-1:0]            sort_recs;

  always_comb begin
    sort_recs = emit_recs;
    if (emit_close) begin
      for (int unsigned position = 0; position < Records; position++) begin
        sort_recs[position]     = '0;
        sort_recs[position].pad = 1'b1;
      end
    end
  end

  rh_rungen_sort16 #(
      .rec_t (rec_t),
      .info_t(info_t),
      .WordW (WordW)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit || emit_close),
      .in_ready_o (sort_ready),
      .in_recs_i  (sort_recs),
      .in_info_i  (emit_info),
      .out_valid_o(word_valid),
      .out_last_o (word_last),
      .out_words_o(sorted_words),
      .out_info_o (sorted_info)
  );

  // sorted groups wait in named registers and are cut into records one per cycle
  logic  cut_valid;
  logic  cut_ready;
  item_t cut_item;

  rh_rungen_cut #(
      .rec_t (rec_t),
      .info_t(info_t),
      .item_t(item_t),
      .WordW (WordW),
      .Slots (GroupSlots)
  ) u_cut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(word_valid),
      .word_last_i (word_last),
      .words_i     (sorted_words),
      .info_i      (sorted_info),
      .out_valid_o (cut_valid),
      .out_ready_i (cut_ready),
      .out_item_o  (cut_item),
      .release_o   (group_release)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_used_q <= '0;
    end else begin
      credits_used_q <= credits_used_q + CreditW'(emit || emit_close) - CreditW'(group_release);
    end
  end

  // merge cascade
  logic  [Stages:0] stage_valid;
  logic  [Stages:0] stage_ready;
  item_t [Stages:0] stage_item;

  assign stage_valid[0] = cut_valid;
  assign cut_ready      = stage_ready[0];
  assign stage_item[0]  = cut_item;

  for (genvar stage = 0; stage < Stages; stage++) begin : gen_stage
    rh_rungen_stage #(
        .rec_t   (rec_t),
        .item_t  (item_t),
        .KeyBytes(KeyBytes),
        .Tags    (Tags),
        .Stage   (stage)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (stage_valid[stage]),
        .in_ready_o (stage_ready[stage]),
        .in_item_i  (stage_item[stage]),
        .tag_code_i (tag_code),
        .out_valid_o(stage_valid[stage+1]),
        .out_ready_i(stage_ready[stage+1]),
        .out_item_o (stage_item[stage+1])
    );
  end

  // halves, drain and run writes
  logic merge_valid;
  logic merge_ready;
  rec_t merge_rec;
  run_t merge_run;
  logic merge_first;
  logic merge_last;

  rh_rungen_merge #(
      .rec_t     (rec_t),
      .item_t    (item_t),
      .tag_info_t(tag_info_t),
      .run_t     (run_t),
      .KeyBytes  (KeyBytes),
      .Tags      (Tags)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (stage_valid[Stages]),
      .in_ready_o    (stage_ready[Stages]),
      .in_item_i     (stage_item[Stages]),
      .tag_info_i    (tag_info_q),
      .tag_dead_i    (tag_dead),
      .tag_free_o    (tag_free),
      .tag_free_tag_o(tag_free_tag),
      .out_valid_o   (merge_valid),
      .out_ready_i   (merge_ready),
      .out_rec_o     (merge_rec),
      .out_run_o     (merge_run),
      .out_first_o   (merge_first),
      .out_last_o    (merge_last),
      .killed_i      (killed),
      .holds_o       (merge_holds)
  );

  rh_rungen_writer #(
      .Cfg     (Cfg),
      .rec_t   (rec_t),
      .run_t   (run_t),
      .KeyBytes(KeyBytes)
  ) u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (merge_valid),
      .in_ready_o     (merge_ready),
      .in_rec_i       (merge_rec),
      .in_run_i       (merge_run),
      .in_first_i     (merge_first),
      .in_last_i      (merge_last),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_strb_o      (wr_strb_o),
      .wr_data_last_o (wr_data_last_o),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_i       (wr_rsp_i),
      .rpt_valid_o    (rpt_valid_o),
      .rpt_o          (rpt_o),
      .killed_i       (killed),
      .kill_now_i     (kill_now),
      .holds_o        (writer_holds)
  );

  // records inside the cascade belong to tags, which a kill marks dead, so they hold no slot
  always_comb begin
    for (int unsigned slot = 0; slot < RhSlots; slot++) begin
      holds[slot] = cmd_live[slot] != '0 || beat_live[slot] != '0 || merge_holds[slot] ||
          writer_holds[slot];
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid && !killed[beat.slot] && job_valid && !job_killed && !flush_q |->
        beat.slot == job.slot)
  else $error("rh_rungen: key stream slot differs from the command");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_valid_i |-> key_mask_i[0] && ((key_mask_i & (key_mask_i + 1'b1)) == '0))
  else $error("rh_rungen: key mask not a run of low lanes");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_valid_i && !key_ready_o |=> key_valid_i)
  else $error("rh_rungen: key beat withdrawn");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (emit || emit_close) |-> 32'(credits_used_q) < GroupSlots)
  else $error("rh_rungen: group without a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && run_first |-> tag_any_free)
  else $error("rh_rungen: run opened without a tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_free |-> tag_valid_q[tag_free_tag])
  else $error("rh_rungen: release of a free tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit && !run_first |-> tag_valid_q[run_tag_q])
  else $error("rh_rungen: group of a run whose tag was released");

  // dead commands and beats
  logic [2:0] cmd_counted;
  logic [2:0] beat_counted;

  always_comb begin
    cmd_counted  = '0;
    beat_counted = '0;
    for (int unsigned slot = 0; slot < RhSlots; slot++) begin
      cmd_counted  = cmd_counted + 3'(cmd_live[slot]) + 3'(cmd_dead[slot]);
      beat_counted = beat_counted + 3'(beat_live[slot]) + 3'(beat_dead[slot]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_counted == 3'(cmd_count))
  else $error("rh_rungen: command counts differ from the command queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_counted == 3'(beat_count))
  else $error("rh_rungen: beat counts differ from the key input queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid |-> cmd_live[job.slot] != '0 || cmd_dead[job.slot] != '0)
  else $error("rh_rungen: command at the head with nothing counted for its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit || job_end |-> cmd_dead[job.slot] == '0 && !killed[job.slot])
  else $error("rh_rungen: dead command taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take |-> beat_dead[beat.slot] == '0 && !killed[beat.slot])
  else $error("rh_rungen: dead key beat taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid && cmd_dead[job.slot] != '0 |-> job_pop)
  else $error("rh_rungen: dead command held at the head");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
