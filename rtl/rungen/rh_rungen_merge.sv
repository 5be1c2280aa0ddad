module rh_rungen_merge
  import rh_pkg::*;
#(
    parameter  type         rec_t      = logic,
    parameter  type         item_t     = logic,
    parameter  type         tag_info_t = logic,
    parameter  type         run_t      = logic,
    parameter  int unsigned KeyBytes   = 40,
    parameter  int unsigned Tags       = 4,
    localparam int unsigned TagW       = $clog2(Tags)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  item_t in_item_i,

    input  tag_info_t [Tags-1:0] tag_info_i,
    input  logic      [Tags-1:0] tag_dead_i,
    output logic                 tag_free_o,
    output logic      [TagW-1:0] tag_free_tag_o,

    output logic out_valid_o,
    input  logic out_ready_i,
    output rec_t out_rec_o,
    output run_t out_run_o,
    output logic out_first_o,
    output logic out_last_o,

    input  logic [RhSlots-1:0] killed_i,
    output logic [RhSlots-1:0] holds_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned Ways = 8;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned PosW = $clog2(RhHalfBytes / RhGranuleBytes);
  localparam int unsigned BlockCountW = $clog2(Ways + 1);
  localparam int unsigned SeqDepth = 4;
  localparam int unsigned SeqCountW = $clog2(SeqDepth + 1);

  typedef enum logic [1:0] {
    HalfFree,
    HalfFill,
    HalfFull,
    HalfDrain
  } half_state_e;

  typedef struct packed {
    logic marker;
    rec_t rec;
  } seq_item_t;

  // first granule of a record
  function automatic logic [PosW-1:0] granule_of(logic [PosW-1:0] pos, logic [1:0] code);
    unique case (code)
      Rec32:   return {pos[PosW-2:0], 1'b0};
      Rec48:   return {pos[PosW-2:0], 1'b0} + pos;
      default: return pos;
    endcase
  endfunction

  function automatic logic [PosW-1:0] size_of(logic [1:0] code);
    return PosW'(code) + 1'b1;
  endfunction

  half_state_e [Halves-1:0]                          half_state_q;
  run_t        [Halves-1:0]                          half_run_q;
  logic        [Halves-1:0][       Ways-1:0][PosW:0] half_start_q;
  logic        [Halves-1:0][BlockCountW-1:0]         half_blocks_q;
  logic                                              younger_q;

  logic        [Halves-1:0]                          half_write;
  logic        [Halves-1:0]                          half_read;
  rec_t        [Halves-1:0]                          half_read_rec;
  logic        [Halves-1:0]                          half_killed;
  logic        [Halves-1:0]                          half_dead_q;
  logic        [Halves-1:0]                          half_free;

  // fill
  logic                                              fill_active_q;
  logic                                              fill_half_q;
  logic        [  PosW-1:0]                          fill_pos_q;
  logic        [  PosW-1:0]                          fill_granule_q;
  logic                                              fill_block_start_q;

  tag_info_t                                         in_info;
  logic                                              in_dead;
  logic                                              fill_drop;
  logic                                              claim_ok;
  logic                                              claim_half;
  logic                                              fill_go;
  logic                                              fill_half;
  logic        [  PosW-1:0]                          fill_pos;
  logic        [  PosW-1:0]                          fill_granule;
  logic                                              block_start;

  // leaves
  logic                                              target_valid_q;
  logic                                              target_half_q;
  logic                                              target_gen_q;
  run_t                                              next_run_q;
  logic        [  Ways-1:0]                          leaf_half_q;
  logic        [  Ways-1:0]                          leaf_gen_q;
  logic                                              read_from_q;
  logic        [  Ways-1:0][         PosW:0]         read_pos_q;
  logic        [  Ways-1:0][       PosW-1:0]         read_granule_q;
  logic        [  Ways-1:0][         PosW:0]         read_end_q;
  logic        [  Ways-1:0]                          marker_sent_q;
  logic                                              grant_valid_q;
  logic        [  WayW-1:0]                          grant_way_q;
  logic                                              grant_half_q;
  logic        [Halves-1:0][       PosW-1:0]         grant_granule_q;
  logic        [  Ways-1:0]                          leaf_killed_q;
  logic                                              read_valid_q;
  logic        [  WayW-1:0]                          read_way_q;

  logic        [  Ways-1:0]                          leaf_load;
  logic                                              older_done;
  logic                                              target_done;
  logic        [  Ways-1:0]                          read_real;
  logic        [  Ways-1:0]                          read_arrive;
  logic        [  Ways-1:0]                          read_pending;
  logic        [  Ways-1:0]                          marker_push;
  logic        [  Ways-1:0]                          read_request;
  logic        [  Ways-1:0]                          read_grant;
  logic        [  WayW-1:0]                          read_grant_way;
  logic                                              read_grant_half;
  logic        [  PosW-1:0]                          read_grant_granule;
  logic                                              read_issue;
  logic        [  Ways-1:0]                          seq_in_valid;
  logic        [  Ways-1:0]                          seq_in_ready;
  seq_item_t   [  Ways-1:0]                          seq_in_item;
  logic        [  Ways-1:0]                          seq_out_valid;
  logic        [  Ways-1:0]                          seq_out_ready;
  seq_item_t   [  Ways-1:0]                          seq_out_item;
  logic        [  Ways-1:0]                          seq_out_marker;
  rec_t        [  Ways-1:0]                          seq_out_rec;
  logic        [  Ways-1:0][  SeqCountW-1:0]         seq_count;

  logic                                              load;
  logic                                              load_half;
  logic        [  Ways-1:0][         PosW:0]         load_start;
  logic        [  Ways-1:0][         PosW:0]         load_end;

  // root
  logic                                              root_active_q;
  run_t                                              root_run_q;
  logic                                              root_next_q;
  logic                                              root_dead_q;
  logic                                              next_dead_q;
  logic                                              root_dead;
  logic                                              next_dead;
  logic                                              root_take;
  logic        [    PosW:0]                          out_pos_q;
  logic                                              root_valid;
  logic                                              root_ready;
  logic                                              root_marker;
  rec_t                                              root_rec;
  logic                                              root_killed;
  logic                                              group_done;
  logic                                              sink_ready;
  logic                                              emit;

  logic                                              out_valid_q;
  rec_t                                              out_rec_q;
  run_t                                              out_run_q;
  logic                                              out_first_q;
  logic                                              out_last_q;

  // the fill and every leaf keep their next granule in a register, so the macro addresses need
  // no multiply by the record size
  for (genvar half = 0; half < Halves; half++) begin : gen_half
    // a draining half stays dead after the quiet, so its leaves never resume reading
    assign half_killed[half] = killed_i[half_run_q[half].slot] || half_dead_q[half];
    assign half_write[half]  = fill_go && fill_half == half[0];
    assign half_read[half]   = grant_valid_q && grant_half_q == half[0];

    rh_rungen_store #(
        .rec_t   (rec_t),
        .KeyBytes(KeyBytes),
        .OnePort (1'b1)
    ) u_half (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .write_i(half_write[half]),
        .write_granule_i(fill_granule),
        .write_code_i(in_info.rec_code),
        .write_rec_i(in_item_i.rec),
        .read_i(half_read[half]),
        .read_granule_i(grant_granule_q[half]),
        .read_code_i(half_run_q[half].rec_code),
        .read_rec_o(half_read_rec[half])
    );
  end

  // fill, dropping the records of dead runs
  assign in_info   = tag_info_i[in_item_i.tag];
  assign in_dead   = tag_dead_i[in_item_i.tag];
  assign fill_drop = in_valid_i && in_dead;

  always_comb begin
    claim_ok   = 1'b0;
    claim_half = 1'b0;
    for (int half = Halves - 1; half >= 0; half--) begin
      if (half_state_q[half] == HalfFree) begin
        claim_ok   = 1'b1;
        claim_half = half[0];
      end
    end
  end

  assign fill_go        = in_valid_i && !in_dead && (fill_active_q || claim_ok);
  assign fill_half      = fill_active_q ? fill_half_q : claim_half;
  assign fill_pos       = fill_active_q ? fill_pos_q : '0;
  assign fill_granule   = fill_active_q ? fill_granule_q : '0;
  assign block_start    = !fill_active_q || fill_block_start_q;
  assign in_ready_o     = fill_drop || fill_go;
  assign tag_free_o     = in_valid_i && in_ready_o && in_item_i.run_last;
  assign tag_free_tag_o = in_item_i.tag;

  // the newest draining half is the target, and each leaf moves to it once it has queued the end
  // marker of its previous run, so the next run's first records enter the tree early
  always_comb begin
    load      = 1'b0;
    load_half = 1'b0;
    for (int half = Halves - 1; half >= 0; half--) begin
      if (half_state_q[half] == HalfFull && !half_killed[half] &&
          (half_state_q[1-half] != HalfFull || younger_q != half[0])) begin
        load      = 1'b1;
        load_half = half[0];
      end
    end
    if (root_next_q || (target_valid_q && leaf_gen_q != {Ways{target_gen_q}})) begin
      load = 1'b0;
    end
  end

  always_comb begin
    older_done  = 1'b1;
    target_done = target_valid_q;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (leaf_gen_q[way] != target_gen_q && !marker_sent_q[way]) begin
        older_done = 1'b0;
      end
      if (leaf_gen_q[way] != target_gen_q || !marker_sent_q[way]) begin
        target_done = 1'b0;
      end
    end
  end

  always_comb begin
    half_free = '0;
    half_free[!target_half_q] = target_valid_q && half_state_q[!target_half_q] == HalfDrain &&
        older_done;
    half_free[target_half_q] = target_done && !load;
  end

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      load_start[way] = half_run_q[target_half_q].count;
      load_end[way]   = half_run_q[target_half_q].count;
      if (way < 32'(half_blocks_q[target_half_q])) begin
        load_start[way] = half_start_q[target_half_q][way];
      end
      if (way + 1 < 32'(half_blocks_q[target_half_q])) begin
        load_end[way] = half_start_q[target_half_q][way+1];
      end
    end
  end

  // sequence buffers, each closed by an end marker that needs no read

  for (genvar way = 0; way < Ways; way++) begin : gen_way
    assign read_arrive[way] = read_valid_q && read_way_q == way[WayW-1:0];
    assign read_pending[way] = grant_valid_q && grant_way_q == way[WayW-1:0];
    // a leaf moves on in the cycle that it queues its end marker, which hides the read register
    assign leaf_load[way] = (marker_sent_q[way] || marker_push[way]) && target_valid_q &&
        leaf_gen_q[way] != target_gen_q;
    assign read_real[way] = !marker_sent_q[way] && read_pos_q[way] != read_end_q[way] &&
        !leaf_killed_q[way];
    assign marker_push[way] = !marker_sent_q[way] && !read_real[way] && !read_pending[way] &&
        !read_arrive[way] && 32'(seq_count[way]) < SeqDepth;
    assign seq_in_valid[way] = read_arrive[way] || marker_push[way];
    assign seq_in_item[way].marker = marker_push[way];
    assign seq_in_item[way].rec = half_read_rec[read_from_q];

    rh_fifo_gated #(
        .T    (seq_item_t),
        .Depth(SeqDepth)
    ) u_seq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (seq_in_valid[way]),
        .in_ready_o (seq_in_ready[way]),
        .in_data_i  (seq_in_item[way]),
        .out_valid_o(seq_out_valid[way]),
        .out_ready_i(seq_out_ready[way]),
        .out_data_o (seq_out_item[way]),
        .count_o    (seq_count[way])
    );

    assign seq_out_marker[way] = seq_out_item[way].marker;
    assign seq_out_rec[way] = seq_out_item[way].rec;
    assign read_request[way] = read_real[way] &&
        32'(seq_count[way]) + 32'(read_arrive[way]) + 32'(read_pending[way]) < SeqDepth;
  end

  rh_rr_arb #(
      .N(Ways)
  ) u_read_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (read_request),
      .take_i (read_issue),
      .gnt_o  (read_grant),
      .idx_o  (read_grant_way),
      .valid_o(read_issue)
  );

  // a granted read is registered and reaches its half a cycle later, from a granule copy per
  // half. The one-hot grant selects the granule so that no encoded index fans out to the halves.
  always_comb begin
    read_grant_half    = 1'b0;
    read_grant_granule = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (read_grant[way]) begin
        read_grant_half    = read_grant_half | leaf_half_q[way];
        read_grant_granule = read_grant_granule | read_granule_q[way];
      end
    end
  end

  // eight-way select, ways in block order
  logic [1:0] quad_valid;
  logic [1:0] quad_ready;
  logic [1:0] quad_marker;
  rec_t [1:0] quad_rec;

  for (genvar quad = 0; quad < 2; quad++) begin : gen_quad
    rh_rungen_tree4 #(
        .rec_t(rec_t)
    ) u_tree (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (seq_out_valid[4*quad+:4]),
        .in_ready_o  (seq_out_ready[4*quad+:4]),
        .in_marker_i (seq_out_marker[4*quad+:4]),
        .in_rec_i    (seq_out_rec[4*quad+:4]),
        .out_valid_o (quad_valid[quad]),
        .out_ready_i (quad_ready[quad]),
        .out_marker_o(quad_marker[quad]),
        .out_rec_o   (quad_rec[quad])
    );
  end

  rh_rungen_node #(
      .rec_t(rec_t)
  ) u_root (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (quad_valid),
      .in_ready_o  (quad_ready),
      .in_marker_i (quad_marker),
      .in_rec_i    (quad_rec),
      .out_valid_o (root_valid),
      .out_ready_i (root_ready),
      .out_marker_o(root_marker),
      .out_rec_o   (root_rec)
  );

  // a killed run drains through the tree and is dropped here, also after the quiet
  assign root_dead   = root_dead_q || killed_i[root_run_q.slot];
  assign next_dead   = next_dead_q || killed_i[next_run_q.slot];
  assign root_killed = root_dead;
  assign sink_ready  = !out_valid_q || out_ready_i;
  assign root_ready  = root_marker || root_killed || sink_ready;
  assign group_done  = root_valid && root_marker;
  assign emit        = root_valid && !root_marker && !root_killed && sink_ready;
  assign root_take   = load && (!root_active_q || group_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_state_q       <= {HalfFree, HalfFree};
      half_run_q         <= '0;
      half_start_q       <= '0;
      half_blocks_q      <= '0;
      younger_q          <= 1'b0;
      fill_active_q      <= 1'b0;
      fill_half_q        <= 1'b0;
      fill_pos_q         <= '0;
      fill_granule_q     <= '0;
      fill_block_start_q <= 1'b0;
      target_valid_q     <= 1'b0;
      target_half_q      <= 1'b0;
      target_gen_q       <= 1'b0;
      next_run_q         <= '0;
      leaf_half_q        <= '0;
      leaf_gen_q         <= '0;
      read_from_q        <= 1'b0;
      read_pos_q         <= '0;
      read_granule_q     <= '0;
      read_end_q         <= '0;
      marker_sent_q      <= '1;
      grant_valid_q      <= 1'b0;
      grant_way_q        <= '0;
      grant_half_q       <= 1'b0;
      grant_granule_q    <= '0;
      leaf_killed_q      <= '0;
      read_valid_q       <= 1'b0;
      read_way_q         <= '0;
      root_active_q      <= 1'b0;
      root_run_q         <= '0;
      root_next_q        <= 1'b0;
      root_dead_q        <= 1'b0;
      next_dead_q        <= 1'b0;
      half_dead_q        <= '0;
      out_pos_q          <= '0;
    end else begin
      // fill
      if (fill_go) begin
        fill_pos_q         <= fill_pos + 1'b1;
        fill_granule_q     <= fill_granule + size_of(in_info.rec_code);
        fill_block_start_q <= in_item_i.last;
        if (!fill_active_q) begin
          fill_active_q                   <= 1'b1;
          fill_half_q                     <= claim_half;
          younger_q                       <= claim_half;
          half_state_q[claim_half]        <= HalfFill;
          half_run_q[claim_half].slot     <= in_info.slot;
          half_run_q[claim_half].rec_code <= in_info.rec_code;
          half_run_q[claim_half].run_addr <= in_info.run_addr;
          half_run_q[claim_half].job_last <= 1'b0;
          half_run_q[claim_half].count    <= '0;
          half_blocks_q[claim_half]       <= BlockCountW'(1);
          half_start_q[claim_half][0]     <= '0;
        end else if (block_start) begin
          half_start_q[fill_half][half_blocks_q[fill_half][WayW-1:0]] <= (PosW + 1)'(fill_pos);
          half_blocks_q[fill_half] <= half_blocks_q[fill_half] + 1'b1;
        end
        if (in_item_i.run_last) begin
          fill_active_q                  <= 1'b0;
          half_state_q[fill_half]        <= HalfFull;
          half_run_q[fill_half].count    <= (PosW + 1)'(fill_pos) + 1'b1;
          half_run_q[fill_half].job_last <= in_info.job_last;
        end
      end
      if (fill_active_q && half_killed[fill_half_q]) begin
        fill_active_q             <= 1'b0;
        half_state_q[fill_half_q] <= HalfFree;
      end
      for (int unsigned half = 0; half < Halves; half++) begin
        if (half_state_q[half] == HalfFull && half_killed[half]) begin
          half_state_q[half] <= HalfFree;
        end
      end

      // leaves, freeing their half once every end marker is queued
      grant_valid_q   <= read_issue;
      grant_way_q     <= read_grant_way;
      grant_half_q    <= read_grant_half;
      grant_granule_q <= {Halves{read_grant_granule}};
      read_valid_q    <= grant_valid_q;
      read_way_q      <= grant_way_q;
      read_from_q     <= grant_half_q;
      for (int unsigned way = 0; way < Ways; way++) begin
        leaf_killed_q[way] <= half_killed[leaf_half_q[way]];
        read_pos_q[way] <= read_pos_q[way] + (PosW + 1)'(read_grant[way]);
        read_granule_q[way] <= read_granule_q[way] + (read_grant[way] ? size_of(
            half_run_q[leaf_half_q[way]].rec_code
        ) : '0);
      end
      for (int unsigned way = 0; way < Ways; way++) begin
        if (marker_push[way]) begin
          marker_sent_q[way] <= 1'b1;
        end
        // a leaf that moves takes the kill of its new half, so the kill of the run it leaves
        // does not end the next run's block unread
        if (leaf_load[way]) begin
          leaf_killed_q[way] <= half_killed[target_half_q];
          marker_sent_q[way] <= 1'b0;
          leaf_gen_q[way] <= target_gen_q;
          leaf_half_q[way] <= target_half_q;
          read_pos_q[way] <= load_start[way];
          read_granule_q[way] <= granule_of(
              load_start[way][PosW-1:0], half_run_q[target_half_q].rec_code
          );
          read_end_q[way] <= load_end[way];
        end
      end

      // a half is free once every leaf has queued the end marker of its run, and its dead mark
      // ends with it, so a half claimed at once is filled live
      for (int unsigned half = 0; half < Halves; half++) begin
        half_dead_q[half] <= half_state_q[half] == HalfDrain && half_killed[half] &&
            !half_free[half];
      end
      if (half_free[!target_half_q]) begin
        half_state_q[!target_half_q] <= HalfFree;
      end
      if (half_free[target_half_q]) begin
        target_valid_q              <= 1'b0;
        half_state_q[target_half_q] <= HalfFree;
      end
      if (load) begin
        target_valid_q          <= 1'b1;
        target_half_q           <= load_half;
        target_gen_q            <= !target_gen_q;
        next_run_q              <= half_run_q[load_half];
        half_state_q[load_half] <= HalfDrain;
      end

      // root, at most one run behind the leaves
      if (emit) begin
        out_pos_q <= out_pos_q + 1'b1;
      end
      if (group_done) begin
        out_pos_q <= '0;
      end
      root_dead_q <= root_active_q && root_dead;
      next_dead_q <= root_next_q && next_dead;
      if (root_take) begin
        root_active_q <= 1'b1;
        root_run_q    <= half_run_q[load_half];
        root_dead_q   <= 1'b0;
      end else if (load) begin
        root_next_q <= 1'b1;
        next_dead_q <= 1'b0;
      end else if (group_done) begin
        root_active_q <= root_next_q;
        root_run_q    <= next_run_q;
        root_next_q   <= 1'b0;
        root_dead_q   <= root_next_q && next_dead;
        next_dead_q   <= 1'b0;
      end
    end
  end

  // output register toward the run writer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_rec_q   <= '0;
      out_run_q   <= '0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (emit) begin
        out_valid_q <= 1'b1;
        out_rec_q   <= root_rec;
        out_run_q   <= root_run_q;
        out_first_q <= out_pos_q == '0;
        out_last_q  <= out_pos_q + 1'b1 == root_run_q.count;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_rec_o   = out_rec_q;
  assign out_run_o   = out_run_q;
  assign out_first_o = out_first_q;
  assign out_last_o  = out_last_q;

  // slots held, where a dead draining half and a dead root run hold nothing
  always_comb begin
    holds_o = '0;
    for (int unsigned half = 0; half < Halves; half++) begin
      if (half_state_q[half] != HalfFree &&
          !(half_state_q[half] == HalfDrain && half_killed[half])) begin
        holds_o[half_run_q[half].slot] = 1'b1;
      end
    end
    if (root_active_q && !root_dead) begin
      holds_o[root_run_q.slot] = 1'b1;
    end
    if (out_valid_q) begin
      holds_o[out_run_q.slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  rec_t check_last_q;
  logic check_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_any_q <= 1'b0;
    end else if (group_done) begin
      check_any_q <= 1'b0;
    end else if (emit) begin
      check_any_q  <= 1'b1;
      check_last_q <= root_rec;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && check_any_q |-> check_last_q < root_rec)
  else $error("rh_rungen_merge: run output out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) root_valid |-> root_active_q)
  else $error("rh_rungen_merge: tree output without a run");

  for (genvar way = 0; way < Ways; way++) begin : gen_leaf_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !marker_sent_q[way] |-> half_state_q[leaf_half_q[way]] == HalfDrain)
    else $error("rh_rungen_merge: leaf reads a half that is not draining");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      marker_push[way] && read_pos_q[way] != read_end_q[way] |-> half_killed[leaf_half_q[way]])
    else $error("rh_rungen_merge: end marker queued before a live block was read");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && out_valid_q |-> out_ready_i)
  else $error("rh_rungen_merge: output overwritten");

  for (genvar way = 0; way < Ways; way++) begin : gen_seq_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_in_valid[way] |-> seq_in_ready[way] && 32'(seq_count[way]) < SeqDepth)
    else $error("rh_rungen_merge: sequence buffer overflow");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_issue |-> read_grant[read_grant_way] && read_request[read_grant_way])
  else $error("rh_rungen_merge: read without a grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_go && fill_active_q |-> half_state_q[fill_half_q] == HalfFill)
  else $error("rh_rungen_merge: fill into a half it does not own");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_go && block_start && fill_active_q |-> 32'(half_blocks_q[fill_half]) < Ways)
  else $error("rh_rungen_merge: more than eight blocks in a run");

  // dead halves and runs
  for (genvar half = 0; half < Halves; half++) begin : gen_dead_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      half_dead_q[half] |-> half_state_q[half] == HalfDrain)
    else $error("rh_rungen_merge: dead mark on a half that is not draining");

    assert property (@(posedge clk_i) disable iff (!rst_ni) half_write[half] |-> !half_dead_q[half])
    else $error("rh_rungen_merge: fill into a dead half");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_issue |-> !half_dead_q[read_grant_half])
  else $error("rh_rungen_merge: read of a dead half");

  assert property (@(posedge clk_i) disable iff (!rst_ni) root_dead_q |-> root_active_q)
  else $error("rh_rungen_merge: dead mark on a root without a run");

  assert property (@(posedge clk_i) disable iff (!rst_ni) next_dead_q |-> root_next_q)
  else $error("rh_rungen_merge: dead mark on a next run that is not held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> !root_dead_q)
  else $error("rh_rungen_merge: record of a dead run sent to the run writer");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
