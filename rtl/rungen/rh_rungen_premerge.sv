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
    BankFull
  } bank_state_e;

  typedef enum logic [1:0] {
    MergeIdle,
    MergeLoad,
    MergeRun
  } merge_state_e;

  // four groups of one run per bank
  rec_t         [ Banks-1:0][  Ways-1:0][Records-1:0] bank_recs_q;
  logic         [ Banks-1:0][  Ways-1:0][   PtrW-1:0] bank_count_q;
  info_t        [ Banks-1:0]                          bank_info_q;
  logic         [ Banks-1:0]                          bank_run_last_q;
  logic         [ Banks-1:0][TotalW-1:0]              bank_total_q;
  bank_state_e  [ Banks-1:0]                          bank_state_q;

  logic                                               fill_bank_q;
  logic         [  WayW-1:0]                          fill_way_q;
  logic                                               group_drop;
  logic                                               group_take;
  logic                                               group_close;

  merge_state_e                                       merge_state_q;
  logic                                               merge_bank_q;
  logic         [  WayW-1:0]                          load_way_q;
  logic         [  Ways-1:0]                          inserted_q;
  logic         [  Ways-1:0][  PtrW-1:0]              ptr_q;
  logic         [  Ways-1:0][  Ways-1:0]              less_q;
  logic         [TotalW-1:0]                          emitted_q;

  rec_t         [  Ways-1:0]                          head;
  logic         [  Ways-1:0]                          head_valid;
  rec_t         [  Ways-1:0]                          candidate;
  logic         [  Ways-1:0]                          candidate_valid;
  logic         [  Ways-1:0][  Ways-1:0]              candidate_less;
  logic         [  Ways-1:0]                          winner;
  logic         [  WayW-1:0]                          winner_way;
  logic                                               replace;
  logic         [  WayW-1:0]                          replace_way;
  logic                                               emit;
  logic                                               sink_ready;
  logic                                               quad_killed;

  logic                                               out_valid_q;
  rec_t                                               out_rec_q;
  info_t                                              out_info_q;
  logic                                               out_first_q;
  logic                                               out_last_q;

  // collect groups
  assign group_drop = group_valid_i && killed_i[group_info_i.slot];
  assign group_take = group_valid_i && !group_drop && bank_state_q[fill_bank_q] != BankFull;
  assign group_close = group_info_i.run_last || fill_way_q == WayW'(Ways - 1);
  assign group_ready_o = group_drop || group_take;

  always_ff @(posedge clk_i) begin
    if (group_take) begin
      bank_recs_q[fill_bank_q][fill_way_q] <= group_recs_i;
    end
  end

  // merge the four groups of a bank
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      logic [PtrW-1:0] next_ptr;
      head[way]            = bank_recs_q[merge_bank_q][way][ptr_q[way][PtrW-2:0]];
      head_valid[way]      = inserted_q[way] && ptr_q[way] < bank_count_q[merge_bank_q][way];
      next_ptr             = merge_state_q == MergeLoad ? '0 : ptr_q[way] + 1'b1;
      candidate[way]       = bank_recs_q[merge_bank_q][way][next_ptr[PtrW-2:0]];
      candidate_valid[way] = next_ptr < bank_count_q[merge_bank_q][way];
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      for (int unsigned other = 0; other < Ways; other++) begin
        candidate_less[way][other] = !head_valid[other] || candidate[way] < head[other];
      end
    end
  end

  always_comb begin
    winner     = '0;
    winner_way = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      winner[way] = head_valid[way];
      for (int unsigned other = 0; other < Ways; other++) begin
        if (other != way) begin
          winner[way] = winner[way] && less_q[way][other];
        end
      end
      if (winner[way]) begin
        winner_way = WayW'(way);
      end
    end
  end

  assign quad_killed = merge_state_q != MergeIdle && killed_i[bank_info_q[merge_bank_q].slot];
  assign sink_ready  = !out_valid_q || out_ready_i;

  always_comb begin
    replace     = 1'b0;
    replace_way = winner_way;
    emit        = 1'b0;
    if (!quad_killed) begin
      if (merge_state_q == MergeLoad) begin
        replace     = 1'b1;
        replace_way = load_way_q;
      end else if (merge_state_q == MergeRun && head_valid != '0) begin
        emit    = sink_ready;
        replace = emit;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_count_q    <= '0;
      bank_info_q     <= '0;
      bank_run_last_q <= '0;
      bank_total_q    <= '0;
      bank_state_q    <= {BankEmpty, BankEmpty};
      fill_bank_q     <= 1'b0;
      fill_way_q      <= '0;
      merge_state_q   <= MergeIdle;
      merge_bank_q    <= 1'b0;
      load_way_q      <= '0;
      inserted_q      <= '0;
      ptr_q           <= '0;
      less_q          <= '0;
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

      // order matrix follows every head change
      if (replace) begin
        for (int unsigned other = 0; other < Ways; other++) begin
          if (other != 32'(replace_way)) begin
            less_q[replace_way][other] <= candidate_valid[replace_way] &&
                candidate_less[replace_way][other];
            less_q[other][replace_way] <= head_valid[other] &&
                (!candidate_valid[replace_way] || !candidate_less[replace_way][other]);
          end
        end
      end

      unique case (merge_state_q)
        MergeIdle: begin
          if (bank_state_q[merge_bank_q] == BankFull && !killed_i[bank_info_q[merge_bank_q].slot]) begin
            merge_state_q <= MergeLoad;
            load_way_q    <= '0;
            inserted_q    <= '0;
            ptr_q         <= '0;
            emitted_q     <= '0;
          end
        end
        MergeLoad: begin
          if (replace) begin
            inserted_q[load_way_q] <= 1'b1;
            load_way_q             <= load_way_q + 1'b1;
            if (load_way_q == WayW'(Ways - 1)) begin
              merge_state_q <= MergeRun;
            end
          end
        end
        MergeRun: begin
          if (emit) begin
            ptr_q[winner_way] <= ptr_q[winner_way] + 1'b1;
            emitted_q         <= emitted_q + 1'b1;
          end
          if (head_valid == '0) begin
            bank_state_q[merge_bank_q] <= BankEmpty;
            merge_bank_q               <= !merge_bank_q;
            merge_state_q              <= MergeIdle;
          end
        end
        default: ;
      endcase

      // killed quads are released in bank order so the two pointers stay in step
      if (bank_state_q[fill_bank_q] == BankFilling && killed_i[bank_info_q[fill_bank_q].slot]) begin
        bank_state_q[fill_bank_q] <= BankEmpty;
        fill_way_q                <= '0;
      end
      if ((merge_state_q == MergeIdle && bank_state_q[merge_bank_q] == BankFull &&
           killed_i[bank_info_q[merge_bank_q].slot]) || quad_killed) begin
        bank_state_q[merge_bank_q] <= BankEmpty;
        merge_bank_q               <= !merge_bank_q;
        merge_state_q              <= MergeIdle;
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
        out_rec_q <= head[winner_way];
        out_info_q <= bank_info_q[merge_bank_q];
        out_first_q <= bank_info_q[merge_bank_q].run_first && emitted_q == '0;
        out_last_q  <= bank_run_last_q[merge_bank_q] &&
            emitted_q + 1'b1 == bank_total_q[merge_bank_q];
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_state_q == MergeRun |-> $onehot0(
      winner
  ))
  else $error("rh_rungen_premerge: heads not in a strict order");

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
