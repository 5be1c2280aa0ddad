module rh_rungen_merge
  import rh_pkg::*;
#(
    parameter type         rec_t     = logic,
    parameter type         info_t    = logic,
    parameter type         run_t     = logic,
    parameter int unsigned KeyBytes  = 40,
    parameter int unsigned BlockLog2 = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  fill_valid_i,
    output logic  fill_ready_o,
    input  rec_t  fill_rec_i,
    // group counts and flags are replaced by the record flags here
    // verilator lint_off UNUSEDSIGNAL
    input  info_t fill_info_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic  fill_first_i,
    input  logic  fill_last_i,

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
  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned PosW = $clog2(RhHalfBytes / RhGranuleBytes);
  localparam int unsigned SpanW = PosW + 2;
  localparam int unsigned SeqDepth = 4;
  localparam int unsigned SeqCountW = $clog2(SeqDepth + 1);

  typedef enum logic [1:0] {
    HalfFree,
    HalfFill,
    HalfFull,
    HalfMerge
  } half_state_e;

  typedef enum logic [1:0] {
    MergeIdle,
    MergeSetup,
    MergeRun
  } merge_state_e;

  typedef struct packed {
    logic marker;
    rec_t rec;
  } item_t;

  half_state_e  [Halves-1:0]                half_state_q;
  run_t         [Halves-1:0]                half_run_q;

  // half ports
  logic         [Halves-1:0]                half_write;
  logic         [Halves-1:0][     PosW-1:0] half_write_pos;
  rec_t         [Halves-1:0]                half_write_rec;
  logic         [Halves-1:0]                half_read;
  rec_t         [Halves-1:0]                half_read_rec;

  // filler
  logic                                     fill_active_q;
  logic                                     fill_half_q;
  logic         [  PosW-1:0]                fill_pos_q;
  logic                                     fill_claim;
  logic                                     fill_claim_half;
  logic                                     fill_write;
  logic                                     fill_drop;

  // merger
  merge_state_e                             merge_state_q;
  logic                                     merge_src_q;
  logic                                     merge_final_q;
  logic         [       3:0]                seq_log2_q;
  logic         [ SpanW-1:0]                group_start_q;
  logic         [  PosW-1:0]                out_pos_q;
  run_t                                     run_q;

  logic         [  Ways-1:0][    SpanW-1:0] read_pos_q;
  logic         [  Ways-1:0][    SpanW-1:0] read_end_q;
  logic         [  Ways-1:0]                marker_sent_q;

  logic                                     read_valid_q;
  logic         [  WayW-1:0]                read_way_q;
  logic                                     read_marker_q;

  logic         [  Ways-1:0]                read_real;
  logic         [  Ways-1:0]                seq_in_valid;
  logic         [  Ways-1:0]                seq_in_ready;
  item_t                                    seq_in_item;
  logic         [  Ways-1:0]                seq_out_valid;
  logic         [  Ways-1:0]                seq_out_ready;
  item_t        [  Ways-1:0]                seq_out_item;
  logic         [  Ways-1:0]                seq_out_marker;
  rec_t         [  Ways-1:0]                seq_out_rec;
  logic         [  Ways-1:0][SeqCountW-1:0] seq_count;
  logic         [  Ways-1:0]                read_request;
  logic         [  Ways-1:0]                read_grant;
  logic         [  WayW-1:0]                read_grant_way;
  logic                                     read_any;
  logic                                     read_issue;

  logic                                     root_valid;
  logic                                     root_ready;
  logic                                     root_marker;
  rec_t                                     root_rec;
  logic                                     group_done;
  logic                                     emit;
  logic                                     sink_ready;
  logic                                     run_killed;

  logic                                     out_valid_q;
  rec_t                                     out_rec_q;
  run_t                                     out_run_q;
  logic                                     out_first_q;
  logic                                     out_last_q;

  // halves
  for (genvar half = 0; half < Halves; half++) begin : gen_half
    rh_rungen_half #(
        .rec_t   (rec_t),
        .KeyBytes(KeyBytes)
    ) u_half (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_i     (half_write[half]),
        .write_pos_i (half_write_pos[half]),
        .write_code_i(half_run_q[half].rec_code),
        .write_rec_i (half_write_rec[half]),
        .read_i      (half_read[half]),
        .read_pos_i  (PosW'(read_pos_q[read_grant_way])),
        .read_code_i (half_run_q[half].rec_code),
        .read_rec_o  (half_read_rec[half])
    );
  end

  // half writes from the filler or the merger
  always_comb begin
    for (int unsigned half = 0; half < Halves; half++) begin
      half_read[half] = read_issue && read_real[read_grant_way] && merge_src_q == half[0];
      if (fill_active_q && fill_half_q == half[0]) begin
        half_write[half]     = fill_write;
        half_write_pos[half] = fill_pos_q;
        half_write_rec[half] = fill_rec_i;
      end else begin
        half_write[half]     = emit && !merge_final_q && merge_src_q != half[0];
        half_write_pos[half] = out_pos_q;
        half_write_rec[half] = root_rec;
      end
    end
  end

  // filler
  always_comb begin
    fill_claim      = 1'b0;
    fill_claim_half = 1'b0;
    for (int half = Halves - 1; half >= 0; half--) begin
      if (half_state_q[half] == HalfFree &&
          (half_state_q[1-half] == HalfFree ||
           (merge_state_q != MergeIdle && merge_final_q && merge_src_q == 1'(1 - half)))) begin
        fill_claim      = 1'b1;
        fill_claim_half = half[0];
      end
    end
  end

  assign fill_drop    = fill_valid_i && killed_i[fill_info_i.slot];
  assign fill_write   = fill_active_q && fill_valid_i && !fill_drop;
  assign fill_ready_o = fill_drop || fill_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      fill_half_q   <= 1'b0;
      fill_pos_q    <= '0;
    end else begin
      if (fill_active_q && killed_i[half_run_q[fill_half_q].slot]) begin
        fill_active_q <= 1'b0;
      end else if (!fill_active_q) begin
        if (fill_valid_i && !fill_drop && fill_claim) begin
          fill_active_q <= 1'b1;
          fill_half_q   <= fill_claim_half;
          fill_pos_q    <= '0;
        end
      end else if (fill_write) begin
        fill_pos_q <= fill_pos_q + 1'b1;
        if (fill_last_i) begin
          fill_active_q <= 1'b0;
        end
      end
    end
  end

  // sequence buffers, each closed by an end marker
  assign seq_in_item.marker = read_marker_q;
  assign seq_in_item.rec    = half_read_rec[merge_src_q];

  for (genvar way = 0; way < Ways; way++) begin : gen_way
    assign seq_in_valid[way] = read_valid_q && read_way_q == way[WayW-1:0];
    assign read_real[way]    = read_pos_q[way] != read_end_q[way] && !run_killed;

    rh_fifo #(
        .T    (item_t),
        .Depth(SeqDepth)
    ) u_seq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (seq_in_valid[way]),
        .in_ready_o (seq_in_ready[way]),
        .in_data_i  (seq_in_item),
        .out_valid_o(seq_out_valid[way]),
        .out_ready_i(seq_out_ready[way]),
        .out_data_o (seq_out_item[way]),
        .count_o    (seq_count[way])
    );

    assign seq_out_marker[way] = seq_out_item[way].marker;
    assign seq_out_rec[way] = seq_out_item[way].rec;
    assign read_request[way] = merge_state_q == MergeRun && !marker_sent_q[way] &&
        32'(seq_count[way]) + 32'(seq_in_valid[way]) < SeqDepth;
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
      .valid_o(read_any)
  );

  assign read_issue = read_any;

  // four-way select
  rh_rungen_tree4 #(
      .rec_t(rec_t)
  ) u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (seq_out_valid),
      .in_ready_o  (seq_out_ready),
      .in_marker_i (seq_out_marker),
      .in_rec_i    (seq_out_rec),
      .out_valid_o (root_valid),
      .out_ready_i (root_ready),
      .out_marker_o(root_marker),
      .out_rec_o   (root_rec)
  );

  // a killed run drains through the tree and is dropped here
  assign run_killed = merge_state_q != MergeIdle && killed_i[run_q.slot];
  assign sink_ready = !merge_final_q || !out_valid_q || out_ready_i;
  assign root_ready = root_marker || run_killed || sink_ready;
  assign group_done = root_valid && root_marker;
  assign emit       = root_valid && !root_marker && !run_killed && sink_ready;

  // merger control
  logic [SpanW-1:0]            seq_len;
  logic [SpanW-1:0]            group_len;
  logic [SpanW-1:0]            next_group_start;
  logic [SpanW-1:0]            run_count;
  logic                        run_start;
  logic                        run_start_half;
  logic                        next_final;
  logic [ Ways-1:0][SpanW-1:0] seq_start;
  logic [ Ways-1:0][SpanW-1:0] seq_stop;

  assign seq_len          = SpanW'(1) << seq_log2_q;
  assign group_len        = seq_len << 2;
  assign next_group_start = group_start_q + group_len;
  assign run_count        = SpanW'(run_q.count);
  assign next_final       = run_count <= (group_len << 2);

  // sequence bounds of the next group
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      seq_start[way] = group_start_q + (SpanW'(way) << seq_log2_q);
      seq_stop[way]  = seq_start[way] + seq_len;
      if (seq_start[way] >= run_count) begin
        seq_start[way] = run_count;
        seq_stop[way]  = run_count;
      end else if (seq_stop[way] > run_count) begin
        seq_stop[way] = run_count;
      end
    end
  end

  always_comb begin
    run_start      = 1'b0;
    run_start_half = 1'b0;
    for (int half = Halves - 1; half >= 0; half--) begin
      if (half_state_q[half] == HalfFull && !killed_i[half_run_q[half].slot] &&
          (32'(half_run_q[half].count) <= (32'd4 << BlockLog2) ||
           half_state_q[1-half] == HalfFree)) begin
        run_start      = 1'b1;
        run_start_half = half[0];
      end
    end
    if (merge_state_q != MergeIdle) begin
      run_start = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_state_q <= MergeIdle;
      merge_src_q   <= 1'b0;
      merge_final_q <= 1'b0;
      seq_log2_q    <= '0;
      group_start_q <= '0;
      out_pos_q     <= '0;
      run_q         <= '0;
      read_pos_q    <= '0;
      read_end_q    <= '0;
      marker_sent_q <= '0;
      read_valid_q  <= 1'b0;
      read_way_q    <= '0;
      read_marker_q <= 1'b0;
      half_state_q  <= {HalfFree, HalfFree};
      half_run_q    <= '0;
    end else begin
      read_valid_q  <= read_issue;
      read_way_q    <= read_grant_way;
      read_marker_q <= !read_real[read_grant_way];
      if (read_issue) begin
        if (read_real[read_grant_way]) begin
          read_pos_q[read_grant_way] <= read_pos_q[read_grant_way] + 1'b1;
        end else begin
          marker_sent_q[read_grant_way] <= 1'b1;
        end
      end

      if (emit) begin
        out_pos_q <= out_pos_q + 1'b1;
      end

      unique case (merge_state_q)
        MergeIdle: begin
          if (run_start) begin
            merge_state_q <= MergeSetup;
            merge_src_q <= run_start_half;
            merge_final_q <= 32'(half_run_q[run_start_half].count) <= (32'd4 << BlockLog2);
            seq_log2_q <= 4'(BlockLog2);
            group_start_q <= '0;
            out_pos_q <= '0;
            run_q <= half_run_q[run_start_half];
            half_state_q[run_start_half] <= HalfMerge;
            if (32'(half_run_q[run_start_half].count) > (32'd4 << BlockLog2)) begin
              half_state_q[!run_start_half] <= HalfMerge;
              half_run_q[!run_start_half]   <= half_run_q[run_start_half];
            end
          end
        end
        MergeSetup: begin
          read_pos_q    <= seq_start;
          read_end_q    <= seq_stop;
          marker_sent_q <= '0;
          merge_state_q <= MergeRun;
        end
        MergeRun: begin
          if (group_done) begin
            if (next_group_start < run_count) begin
              group_start_q <= next_group_start;
              merge_state_q <= MergeSetup;
            end else if (merge_final_q) begin
              half_state_q[merge_src_q] <= HalfFree;
              merge_state_q             <= MergeIdle;
            end else begin
              merge_src_q   <= !merge_src_q;
              seq_log2_q    <= seq_log2_q + 4'd2;
              group_start_q <= '0;
              out_pos_q     <= '0;
              merge_final_q <= next_final;
              if (next_final) begin
                half_state_q[merge_src_q] <= HalfFree;
              end
              half_run_q[!merge_src_q] <= run_q;
              merge_state_q <= MergeSetup;
            end
          end
        end
        default: ;
      endcase

      // a killed run stops at a group boundary, where the tree is empty
      if (run_killed && (merge_state_q == MergeSetup || group_done)) begin
        merge_state_q <= MergeIdle;
        for (int unsigned half = 0; half < Halves; half++) begin
          if (half_state_q[half] == HalfMerge) begin
            half_state_q[half] <= HalfFree;
          end
        end
      end

      // filler ownership
      if (!fill_active_q && fill_valid_i && !fill_drop && fill_claim) begin
        half_state_q[fill_claim_half]        <= HalfFill;
        half_run_q[fill_claim_half].slot     <= fill_info_i.slot;
        half_run_q[fill_claim_half].rec_code <= fill_info_i.rec_code;
        half_run_q[fill_claim_half].run_addr <= fill_info_i.run_addr;
        half_run_q[fill_claim_half].job_last <= fill_info_i.job_last;
        half_run_q[fill_claim_half].count    <= '0;
      end
      if (fill_write && fill_last_i) begin
        half_state_q[fill_half_q]        <= HalfFull;
        half_run_q[fill_half_q].job_last <= fill_info_i.job_last;
      end
      if (fill_write) begin
        half_run_q[fill_half_q].count <= half_run_q[fill_half_q].count + 1'b1;
      end
      if (fill_active_q && killed_i[half_run_q[fill_half_q].slot]) begin
        half_state_q[fill_half_q] <= HalfFree;
      end
      for (int unsigned half = 0; half < Halves; half++) begin
        if (half_state_q[half] == HalfFull && killed_i[half_run_q[half].slot]) begin
          half_state_q[half] <= HalfFree;
        end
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
      if (emit && merge_final_q) begin
        out_valid_q <= 1'b1;
        out_rec_q   <= root_rec;
        out_run_q   <= run_q;
        out_first_q <= out_pos_q == '0;
        out_last_q  <= SpanW'(out_pos_q) + 1'b1 == run_count;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_rec_o   = out_rec_q;
  assign out_run_o   = out_run_q;
  assign out_first_o = out_first_q;
  assign out_last_o  = out_last_q;

  // slots held
  always_comb begin
    holds_o = '0;
    for (int unsigned half = 0; half < Halves; half++) begin
      if (half_state_q[half] != HalfFree) begin
        holds_o[half_run_q[half].slot] = 1'b1;
      end
    end
    if (merge_state_q != MergeIdle) begin
      holds_o[run_q.slot] = 1'b1;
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
  else $error("rh_rungen_merge: group output out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) root_valid |-> merge_state_q == MergeRun)
  else $error("rh_rungen_merge: tree output outside a group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit && merge_final_q && out_valid_q |-> out_ready_i)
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
    fill_write |-> half_state_q[fill_half_q] == HalfFill)
  else $error("rh_rungen_merge: fill into a half it does not own");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(half_state_q[0] == HalfFull && half_state_q[1] == HalfFull))
  else $error("rh_rungen_merge: both halves full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i && !fill_active_q && !fill_drop && fill_claim |-> fill_first_i)
  else $error("rh_rungen_merge: run starts without its first group");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
