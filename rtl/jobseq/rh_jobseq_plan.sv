module rh_jobseq_plan
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // new job
    input logic [   RhSlots-1:0] setup_i,
    input logic [RhRunLog2W-1:0] setup_run_log2_i,
    input logic [  RhCountW-1:0] setup_runs_i,

    // slot state
    input logic [RhSlots-1:0]              ready_i,
    input logic [RhSlots-1:0]              dead_i,
    input logic [RhSlots-1:0][RhSlots-1:0] older_i,
    input logic                            write_done_i,
    input logic [RhSlotW-1:0]              write_done_slot_i,
    input logic                            fetch_done_i,
    input logic [RhSlotW-1:0]              fetch_done_slot_i,

    // job fields
    input logic [RhSlots-1:0][RhCountW-1:0] count_i,
    input logic [RhSlots-1:0][         1:0] rec_code_i,
    input logic [RhSlots-1:0][         5:0] key_len_i,
    input logic [RhSlots-1:0][ RhAddrW-1:0] scratch_base_i,
    input logic [RhSlots-1:0][ RhAddrW-1:0] region_bytes_i,
    input logic [RhSlots-1:0][ RhAddrW-1:0] index_base_i,
    input logic [RhSlots-1:0]               check_enable_i,
    input logic [RhSlots-1:0][RhCountW-1:0] in_count_i,
    input logic [RhSlots-1:0][        31:0] in_checksum_i,

    output logic          fetch_cmd_valid_o,
    input  logic          fetch_cmd_ready_i,
    output rh_group_cmd_t fetch_cmd_o,

    output logic          write_cmd_valid_o,
    input  logic          write_cmd_ready_i,
    output rh_group_cmd_t write_cmd_o,

    output logic          check_cmd_valid_o,
    input  logic          check_cmd_ready_i,
    output rh_check_cmd_t check_cmd_o,

    output logic [RhSlots-1:0] merged_o
);

  localparam int unsigned FanIn = Cfg.fan_in;
  localparam int unsigned FanLog2 = $clog2(Cfg.fan_in);
  localparam int unsigned LenW = RhCountW + 1;
  localparam int unsigned GroupW = RhCountW + 7;
  localparam int unsigned RunsW = RhRunW + 1;

  typedef enum logic [2:0] {
    IssIdle,
    IssPrepare,
    IssCheckSend,
    IssLimit,
    IssSize,
    IssRuns,
    IssSend
  } issue_e;

  issue_e state_q;

  // per-slot pass progress
  logic [RhSlots-1:0][RhRunLog2W-1:0] in_log2_q;
  logic [RhSlots-1:0][RhCountW-1:0] runs_in_q;
  logic [RhSlots-1:0] region_in_q;
  logic [RhSlots-1:0] final_done_q;
  logic [RhSlots-1:0][RhCountW-1:0] outstanding_q;
  logic [RhSlots-1:0][RhCountW-1:0] reads_q;

  // pass being issued
  logic [RhSlotW-1:0] slot_q;
  logic [RhRunLog2W-1:0] log2_q;
  logic [RhCountW-1:0] pass_runs_q;
  logic region_q;
  logic final_q;
  logic [1:0] rec_code_q;
  logic [5:0] key_len_q;
  logic [RhAddrW-1:0] scratch_base_q;
  logic [RhAddrW-1:0] region_bytes_q;
  logic [RhAddrW-1:0] index_base_q;
  logic [GroupW-1:0] group_records_q;
  logic [RhAddrW-1:0] group_bytes_q;
  logic [LenW-1:0] run_mask_q;
  logic [RhAddrW-1:0] src_q;
  logic [RhAddrW-1:0] dst_q;
  logic [RhCountW-1:0] remaining_q;
  logic [RhCountW-1:0] groups_q;

  // group being issued
  logic last_q;
  logic [RhCountW-1:0] total_q;
  logic [LenW-1:0] padded_q;
  logic [LenW-1:0] tail_q;
  logic [RunsW-1:0] group_runs_q;
  logic [RhCountW-1:0] last_count_q;

  // command registers
  logic fetch_valid_q;
  logic write_valid_q;
  logic check_valid_q;
  rh_group_cmd_t group_cmd_q;
  rh_check_cmd_t check_cmd_q;

  logic [RhSlots-1:0] candidate;
  logic [RhSlots-1:0] oldest;
  logic [RhSlotW-1:0] pick;
  logic pick_valid;
  logic [RhAddrW-1:0] record_unit;
  logic slot_dead;
  logic outputs_free;
  logic send;
  logic [RhSlots-1:0] sent_slot;
  logic [RhSlots-1:0] done_slot;
  logic [RhSlots-1:0] read_slot;

  // oldest ready job
  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      candidate[s] = ready_i[s] && !dead_i[s] && outstanding_q[s] == '0 && !final_done_q[s];
    end
    oldest = '0;
    pick   = '0;
    for (int unsigned s = 0; s < RhSlots; s++) begin
      logic has_older;
      has_older = 1'b0;
      for (int unsigned j = 0; j < RhSlots; j++) begin
        if (candidate[j] && older_i[j][s]) begin
          has_older = 1'b1;
        end
      end
      oldest[s] = candidate[s] && !has_older;
    end
    for (int unsigned s = 0; s < RhSlots; s++) begin
      if (oldest[s]) begin
        pick = RhSlotW'(s);
      end
    end
    pick_valid = |candidate;
  end

  // record size in 16-byte units
  always_comb begin
    unique case (rec_code_q)
      Rec16:   record_unit = RhAddrW'(1);
      Rec32:   record_unit = RhAddrW'(2);
      default: record_unit = RhAddrW'(3);
    endcase
  end

  assign slot_dead = dead_i[slot_q];
  assign outputs_free = (!fetch_valid_q || fetch_cmd_ready_i) && (!write_valid_q || write_cmd_ready_i);
  assign send = state_q == IssSend && outputs_free && !slot_dead;

  // group counters per slot
  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      sent_slot[s] = send && slot_q == RhSlotW'(s);
      done_slot[s] = write_done_i && write_done_slot_i == RhSlotW'(s);
      read_slot[s] = fetch_done_i && fetch_done_slot_i == RhSlotW'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_log2_q     <= '0;
      runs_in_q     <= '0;
      region_in_q   <= '0;
      final_done_q  <= '0;
      outstanding_q <= '0;
      reads_q       <= '0;
    end else begin
      for (int unsigned s = 0; s < RhSlots; s++) begin
        if (setup_i[s]) begin
          in_log2_q[s]     <= setup_run_log2_i;
          runs_in_q[s]     <= setup_runs_i;
          region_in_q[s]   <= 1'b0;
          final_done_q[s]  <= 1'b0;
          outstanding_q[s] <= '0;
          reads_q[s]       <= '0;
        end else begin
          if (sent_slot[s] && !read_slot[s]) begin
            reads_q[s] <= reads_q[s] + 1'b1;
          end else if (read_slot[s] && !sent_slot[s]) begin
            reads_q[s] <= reads_q[s] - 1'b1;
          end
          if (sent_slot[s] && !done_slot[s]) begin
            outstanding_q[s] <= outstanding_q[s] + 1'b1;
          end else if (done_slot[s] && !sent_slot[s]) begin
            outstanding_q[s] <= outstanding_q[s] - 1'b1;
          end
          if (sent_slot[s] && last_q) begin
            in_log2_q[s]    <= log2_q + RhRunLog2W'(FanLog2);
            runs_in_q[s]    <= groups_q + 1'b1;
            region_in_q[s]  <= !region_q;
            final_done_q[s] <= final_q;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      merged_o[s] = final_done_q[s] && outstanding_q[s] == '0 && reads_q[s] == '0;
    end
  end

  // issuer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= IssIdle;
      slot_q          <= '0;
      log2_q          <= '0;
      pass_runs_q     <= '0;
      region_q        <= 1'b0;
      final_q         <= 1'b0;
      rec_code_q      <= '0;
      key_len_q       <= '0;
      scratch_base_q  <= '0;
      region_bytes_q  <= '0;
      index_base_q    <= '0;
      group_records_q <= '0;
      group_bytes_q   <= '0;
      run_mask_q      <= '0;
      src_q           <= '0;
      dst_q           <= '0;
      remaining_q     <= '0;
      groups_q        <= '0;
      last_q          <= 1'b0;
      total_q         <= '0;
      padded_q        <= '0;
      tail_q          <= '0;
      group_runs_q    <= '0;
      last_count_q    <= '0;
      fetch_valid_q   <= 1'b0;
      write_valid_q   <= 1'b0;
      check_valid_q   <= 1'b0;
      group_cmd_q     <= '0;
      check_cmd_q     <= '0;
    end else begin
      // command handshakes, dropped for a dead slot
      if (fetch_cmd_ready_i || dead_i[group_cmd_q.slot]) begin
        fetch_valid_q <= 1'b0;
      end
      if (write_cmd_ready_i || dead_i[group_cmd_q.slot]) begin
        write_valid_q <= 1'b0;
      end
      if (check_cmd_ready_i || dead_i[check_cmd_q.slot]) begin
        check_valid_q <= 1'b0;
      end

      unique case (state_q)
        IssIdle: begin
          if (pick_valid) begin
            slot_q         <= pick;
            log2_q         <= in_log2_q[pick];
            pass_runs_q    <= runs_in_q[pick];
            region_q       <= region_in_q[pick];
            rec_code_q     <= rec_code_i[pick];
            key_len_q      <= key_len_i[pick];
            scratch_base_q <= scratch_base_i[pick];
            region_bytes_q <= region_bytes_i[pick];
            index_base_q   <= index_base_i[pick];
            remaining_q    <= count_i[pick];
            groups_q       <= '0;
            state_q        <= IssPrepare;
          end
        end

        IssPrepare: begin
          final_q <= (pass_runs_q <= RhCountW'(FanIn));
          group_records_q <= GroupW'(1) << (log2_q + RhRunLog2W'(FanLog2));
          run_mask_q <= (LenW'(1) << log2_q) - 1'b1;
          group_bytes_q <= record_unit << (log2_q + RhRunLog2W'(FanLog2 + 4));
          src_q <= region_q ? scratch_base_q + region_bytes_q : scratch_base_q;
          if (pass_runs_q <= RhCountW'(FanIn)) begin
            dst_q   <= index_base_q;
            state_q <= IssCheckSend;
          end else begin
            dst_q   <= region_q ? scratch_base_q : scratch_base_q + region_bytes_q;
            state_q <= IssLimit;
          end
        end

        // the group commands do not wait for rh_check to take this command, so the final pass
        // starts while rh_check still checks the previous job's output
        IssCheckSend: begin
          if (!check_valid_q) begin
            check_valid_q        <= 1'b1;
            check_cmd_q.slot     <= slot_q;
            check_cmd_q.enable   <= check_enable_i[slot_q];
            check_cmd_q.count    <= in_count_i[slot_q];
            check_cmd_q.checksum <= in_checksum_i[slot_q];
            check_cmd_q.key_len  <= key_len_q;
            state_q              <= IssLimit;
          end
        end

        IssLimit: begin
          last_q  <= (GroupW'(remaining_q) <= group_records_q);
          state_q <= IssSize;
        end

        IssSize: begin
          total_q  <= last_q ? remaining_q : group_records_q[RhCountW-1:0];
          padded_q <= LenW'(remaining_q) + run_mask_q;
          tail_q   <= LenW'(remaining_q) & run_mask_q;
          state_q  <= IssRuns;
        end

        IssRuns: begin
          if (last_q) begin
            group_runs_q <= RunsW'(padded_q >> log2_q);
            last_count_q <= tail_q == '0 ? RhCountW'(run_mask_q + 1'b1) : RhCountW'(tail_q);
          end else begin
            group_runs_q <= RunsW'(FanIn);
            last_count_q <= RhCountW'(run_mask_q + 1'b1);
          end
          state_q <= IssSend;
        end

        IssSend: begin
          if (outputs_free) begin
            fetch_valid_q          <= 1'b1;
            write_valid_q          <= 1'b1;
            group_cmd_q.slot       <= slot_q;
            group_cmd_q.src_base   <= src_q;
            group_cmd_q.run_log2   <= log2_q;
            group_cmd_q.runs       <= group_runs_q;
            group_cmd_q.last_count <= last_count_q;
            group_cmd_q.total      <= total_q;
            group_cmd_q.rec_code   <= rec_code_q;
            group_cmd_q.key_len    <= key_len_q;
            group_cmd_q.final_pass <= final_q;
            group_cmd_q.dst_base   <= dst_q;
            remaining_q            <= remaining_q - total_q;
            groups_q               <= groups_q + 1'b1;
            src_q                  <= src_q + group_bytes_q;
            dst_q                  <= dst_q + group_bytes_q;
            state_q                <= last_q ? IssIdle : IssLimit;
          end
        end

        default: state_q <= IssIdle;
      endcase

      // a killed job leaves the issuer at once
      if (state_q != IssIdle && slot_dead) begin
        state_q <= IssIdle;
      end
    end
  end

  assign fetch_cmd_valid_o = fetch_valid_q && !dead_i[group_cmd_q.slot];
  assign write_cmd_valid_o = write_valid_q && !dead_i[group_cmd_q.slot];
  assign check_cmd_valid_o = check_valid_q && !dead_i[check_cmd_q.slot];
  assign fetch_cmd_o = group_cmd_q;
  assign write_cmd_o = group_cmd_q;
  assign check_cmd_o = check_cmd_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_q && !fetch_cmd_ready_i
    && !dead_i[group_cmd_q.slot] |=> fetch_valid_q && $stable(
      group_cmd_q
  ))
  else $error("rh_jobseq_plan: fetch command changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_q && !write_cmd_ready_i
    && !dead_i[group_cmd_q.slot] |=> write_valid_q && $stable(
      group_cmd_q
  ))
  else $error("rh_jobseq_plan: write command changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send |-> group_runs_q != '0 && group_runs_q <= RunsW'(FanIn))
  else $error("rh_jobseq_plan: group run count out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> total_q != '0)
  else $error("rh_jobseq_plan: empty group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_done_i |-> outstanding_q[write_done_slot_i] != '0 || sent_slot[write_done_slot_i])
  else $error("rh_jobseq_plan: write report without a group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_done_i |-> reads_q[fetch_done_slot_i] != '0 || sent_slot[fetch_done_slot_i])
  else $error("rh_jobseq_plan: fetch report without a group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send && final_q |-> last_q && groups_q == '0)
  else $error("rh_jobseq_plan: final pass with more than one group");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
