module rh_rungen_premerge
  import rh_pkg::*;
#(
    parameter type rec_t  = logic,
    parameter type info_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         group_valid_i,
    output logic         group_ready_o,
    input  rec_t  [15:0] group_recs_i,
    input  info_t        group_info_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output rec_t  out_rec_o,
    output info_t out_info_o,
    output logic  out_first_o,
    output logic  out_last_o,

    input  logic [RhSlots-1:0] killed_i,
    output logic [RhSlots-1:0] holds_o
);

  localparam int unsigned Records = 16;
  localparam int unsigned Banks = 2;
  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned PtrW = $clog2(Records + 1);
  localparam int unsigned TotalW = $clog2(Ways * Records + 1);

  typedef enum logic [1:0] {
    BankEmpty,
    BankFilling,
    BankFull,
    BankMerging
  } bank_state_e;

  // four groups of one run per bank
  rec_t        [ Banks-1:0][  Ways-1:0][Records-1:0] bank_recs_q;
  logic        [ Banks-1:0][  Ways-1:0][   PtrW-1:0] bank_count_q;
  info_t       [ Banks-1:0]                          bank_info_q;
  logic        [ Banks-1:0]                          bank_run_last_q;
  logic        [ Banks-1:0][TotalW-1:0]              bank_total_q;
  bank_state_e [ Banks-1:0]                          bank_state_q;

  logic                                              fill_bank_q;
  logic        [  WayW-1:0]                          fill_way_q;
  logic                                              group_drop;
  logic                                              group_take;
  logic                                              group_close;

  // sources read a bank into the tree, the sink takes it out in the same bank order
  logic                                              source_active_q;
  logic                                              source_bank_q;
  logic        [  Ways-1:0][  PtrW-1:0]              source_ptr_q;
  logic        [  Ways-1:0]                          source_done_q;
  logic                                              source_killed;
  logic                                              sink_bank_q;
  logic        [TotalW-1:0]                          emitted_q;

  logic        [  Ways-1:0]                          leaf_valid;
  logic        [  Ways-1:0]                          leaf_ready;
  logic        [  Ways-1:0]                          leaf_marker;
  rec_t        [  Ways-1:0]                          leaf_rec;
  logic                                              root_valid;
  logic                                              root_ready;
  logic                                              root_marker;
  rec_t                                              root_rec;
  logic                                              sink_killed;
  logic                                              sink_ready;
  logic                                              quad_done;
  logic                                              emit;

  logic                                              out_valid_q;
  rec_t                                              out_rec_q;
  info_t                                             out_info_q;
  logic                                              out_first_q;
  logic                                              out_last_q;

  // collect groups
  assign group_drop = group_valid_i && killed_i[group_info_i.slot];
  assign group_take = group_valid_i && !group_drop &&
      (bank_state_q[fill_bank_q] == BankEmpty || bank_state_q[fill_bank_q] == BankFilling);
  assign group_close = group_info_i.run_last || fill_way_q == WayW'(Ways - 1);
  assign group_ready_o = group_drop || group_take;

  always_ff @(posedge clk_i) begin
    if (group_take) begin
      bank_recs_q[fill_bank_q][fill_way_q] <= group_recs_i;
    end
  end

  // sources, each closed by an end marker
  assign source_killed = killed_i[bank_info_q[source_bank_q].slot];

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      leaf_valid[way]  = source_active_q && !source_done_q[way];
      leaf_marker[way] = source_killed ||
          source_ptr_q[way] >= bank_count_q[source_bank_q][way];
      leaf_rec[way]    = bank_recs_q[source_bank_q][way][source_ptr_q[way][PtrW-2:0]];
    end
  end

  rh_rungen_tree4 #(
      .rec_t(rec_t)
  ) u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (leaf_valid),
      .in_ready_o  (leaf_ready),
      .in_marker_i (leaf_marker),
      .in_rec_i    (leaf_rec),
      .out_valid_o (root_valid),
      .out_ready_i (root_ready),
      .out_marker_o(root_marker),
      .out_rec_o   (root_rec)
  );

  // sink, dropping a killed quad
  assign sink_killed = killed_i[bank_info_q[sink_bank_q].slot];
  assign sink_ready  = !out_valid_q || out_ready_i;
  assign root_ready  = root_marker || sink_killed || sink_ready;
  assign quad_done   = root_valid && root_marker;
  assign emit        = root_valid && !root_marker && !sink_killed && sink_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_count_q    <= '0;
      bank_info_q     <= '0;
      bank_run_last_q <= '0;
      bank_total_q    <= '0;
      bank_state_q    <= {BankEmpty, BankEmpty};
      fill_bank_q     <= 1'b0;
      fill_way_q      <= '0;
      source_active_q <= 1'b0;
      source_bank_q   <= 1'b0;
      source_ptr_q    <= '0;
      source_done_q   <= '0;
      sink_bank_q     <= 1'b0;
      emitted_q       <= '0;
    end else begin
      if (group_take) begin
        bank_count_q[fill_bank_q][fill_way_q] <= PtrW'(group_info_i.count);
        if (fill_way_q == '0) begin
          for (int unsigned way = 1; way < Ways; way++) begin
            bank_count_q[fill_bank_q][way] <= '0;
          end
          bank_info_q[fill_bank_q]  <= group_info_i;
          bank_total_q[fill_bank_q] <= TotalW'(group_info_i.count);
        end else begin
          bank_total_q[fill_bank_q] <= bank_total_q[fill_bank_q] + TotalW'(group_info_i.count);
        end
        if (group_close) begin
          bank_state_q[fill_bank_q]         <= BankFull;
          bank_run_last_q[fill_bank_q]      <= group_info_i.run_last;
          bank_info_q[fill_bank_q].job_last <= group_info_i.job_last;
          fill_bank_q                       <= !fill_bank_q;
          fill_way_q                        <= '0;
        end else begin
          bank_state_q[fill_bank_q] <= BankFilling;
          fill_way_q                <= fill_way_q + 1'b1;
        end
      end

      if (!source_active_q && bank_state_q[source_bank_q] == BankFull) begin
        source_active_q             <= 1'b1;
        source_ptr_q                <= '0;
        source_done_q               <= '0;
        bank_state_q[source_bank_q] <= BankMerging;
      end
      for (int unsigned way = 0; way < Ways; way++) begin
        if (leaf_valid[way] && leaf_ready[way]) begin
          if (leaf_marker[way]) begin
            source_done_q[way] <= 1'b1;
          end else begin
            source_ptr_q[way] <= source_ptr_q[way] + 1'b1;
          end
        end
      end
      if (source_active_q && source_done_q == '1) begin
        source_active_q <= 1'b0;
        source_bank_q   <= !source_bank_q;
      end

      if (emit) begin
        emitted_q <= emitted_q + 1'b1;
      end
      if (quad_done) begin
        bank_state_q[sink_bank_q] <= BankEmpty;
        sink_bank_q               <= !sink_bank_q;
        emitted_q                 <= '0;
      end

      // a killed quad still filling is released here, a full one drains through the tree
      if (bank_state_q[fill_bank_q] == BankFilling && killed_i[bank_info_q[fill_bank_q].slot]) begin
        bank_state_q[fill_bank_q] <= BankEmpty;
        fill_way_q                <= '0;
      end
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_rec_q   <= '0;
      out_info_q  <= '0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (emit) begin
        out_valid_q <= 1'b1;
        out_rec_q <= root_rec;
        out_info_q <= bank_info_q[sink_bank_q];
        out_first_q <= bank_info_q[sink_bank_q].run_first && emitted_q == '0;
        out_last_q <= bank_run_last_q[sink_bank_q] && emitted_q + 1'b1 == bank_total_q[sink_bank_q];
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_rec_o   = out_rec_q;
  assign out_info_o  = out_info_q;
  assign out_first_o = out_first_q;
  assign out_last_o  = out_last_q;

  always_comb begin
    holds_o = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bank_state_q[bank] != BankEmpty) begin
        holds_o[bank_info_q[bank].slot] = 1'b1;
      end
    end
    if (out_valid_q) begin
      holds_o[out_info_q.slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  rec_t check_last_q;

  always_ff @(posedge clk_i) begin
    if (emit) begin
      check_last_q <= root_rec;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit && emitted_q != '0 |-> check_last_q < root_rec)
  else $error("rh_rungen_premerge: quad output out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_valid |-> bank_state_q[sink_bank_q] == BankMerging)
  else $error("rh_rungen_premerge: tree output without a merging bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    source_active_q |-> bank_state_q[source_bank_q] == BankMerging)
  else $error("rh_rungen_premerge: source reads a bank it does not own");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && out_valid_q |-> out_ready_i)
  else $error("rh_rungen_premerge: output overwritten");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_take && fill_way_q == '0 |-> bank_state_q[fill_bank_q] == BankEmpty)
  else $error("rh_rungen_premerge: quad starts in a busy bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_take && fill_way_q != '0 |-> !group_info_i.run_first &&
        group_info_i.slot == bank_info_q[fill_bank_q].slot)
  else $error("rh_rungen_premerge: quad mixes runs");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
