module rh_jobseq
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       desc_valid_i,
    output logic       desc_ready_o,
    input  rh_desc_t   desc_i,
    output logic       slot_free_o,
    input  rh_global_t global_i,

    output logic    cpl_valid_o,
    input  logic    cpl_ready_i,
    output rh_cpl_t cpl_o,

    input  logic        abort_valid_i,
    input  logic [31:0] abort_tag_i,
    output logic        abort_miss_o,

    output logic             [RhSlots-1:0]      slots_busy_o,
    output rh_slot_windows_t [RhSlots-1:0]      windows_o,
    output logic             [RhSlots-1:0][5:0] slot_key_len_o,
    output logic             [RhSlots-1:0][1:0] slot_rec_code_o,

    output logic            extract_cmd_valid_o,
    input  logic            extract_cmd_ready_i,
    output rh_extract_cmd_t extract_cmd_o,

    output logic           rungen_cmd_valid_o,
    input  logic           rungen_cmd_ready_i,
    output rh_rungen_cmd_t rungen_cmd_o,

    output logic          fetch_cmd_valid_o,
    input  logic          fetch_cmd_ready_i,
    output rh_group_cmd_t fetch_cmd_o,

    output logic          write_cmd_valid_o,
    input  logic          write_cmd_ready_i,
    output rh_group_cmd_t write_cmd_o,

    output logic          check_cmd_valid_o,
    input  logic          check_cmd_ready_i,
    output rh_check_cmd_t check_cmd_o,

    output logic           gather_cmd_valid_o,
    input  logic           gather_cmd_ready_i,
    output rh_gather_cmd_t gather_cmd_o,

    input logic               extract_rpt_valid_i,
    input rh_extract_report_t extract_rpt_i,
    input logic               rungen_rpt_valid_i,
    input rh_report_t         rungen_rpt_i,
    input logic               fetch_rpt_valid_i,
    input rh_report_t         fetch_rpt_i,
    input logic               write_rpt_valid_i,
    input rh_report_t         write_rpt_i,
    input logic               gather_rpt_valid_i,
    input rh_report_t         gather_rpt_i,
    input logic               check_rpt_valid_i,
    input rh_extract_report_t check_rpt_i,

    input logic [1:0]              fault_valid_i,
    input logic [1:0][RhSlotW-1:0] fault_slot_i,
    input logic [1:0][        3:0] fault_unit_i,

    output logic                            kill_valid_o,
    output logic [RhSlotW-1:0]              kill_slot_o,
    input  logic [        7:0]              quiet_valid_i,
    input  logic [        7:0][RhSlotW-1:0] quiet_slot_i,

    // read requests taken by the read multiplexer and not yet sent or answered, per slot
    input logic [RhSlots-1:0] rd_pending_i
);

  localparam int unsigned Units = 8;
  localparam int unsigned Faults = 2;

  typedef enum logic [2:0] {
    SlotFree,
    SlotCheck,
    SlotFront,
    SlotMerge,
    SlotGather,
    SlotGatherWait,
    SlotDone,
    SlotKill
  } slot_e;

  slot_e [RhSlots-1:0] state_q;
  slot_e [RhSlots-1:0] state_d;

  // slot contents
  logic [RhSlots-1:0][31:0] tag_q;
  logic [RhSlots-1:0] check_enable_q;
  logic [RhSlots-1:0] gather_on_q;
  logic [RhSlots-1:0][RhCountW-1:0] count_q;
  logic [RhSlots-1:0][5:0] key_len_q;
  logic [RhSlots-1:0][1:0] rec_code_q;
  logic [RhSlots-1:0][RhAddrW-1:0] region_q;
  rh_slot_windows_t [RhSlots-1:0] windows_q;
  rh_extract_cmd_t [RhSlots-1:0] extract_cmd_q;
  rh_rungen_cmd_t [RhSlots-1:0] rungen_cmd_q;
  rh_gather_cmd_t [RhSlots-1:0] gather_cmd_q;
  logic [RhSlots-1:0][RhSlots-1:0] older_q;
  logic [RhSlots-1:0][RhAddrW-1:0] scratch_base;
  logic [RhSlots-1:0][RhAddrW-1:0] index_base;

  // progress and results
  logic [RhSlots-1:0] extract_done_q;
  logic [RhSlots-1:0] rungen_done_q;
  logic [RhSlots-1:0] check_done_q;
  logic [RhSlots-1:0][RhCountW-1:0] in_count_q;
  logic [RhSlots-1:0][31:0] in_checksum_q;
  rh_extract_report_t [RhSlots-1:0] check_result_q;
  rh_cpl_t [RhSlots-1:0] cpl_q;
  logic [RhSlots-1:0] kill_pending_q;
  logic [RhSlots-1:0][Units-1:0] quiet_q;

  // report stage, whose error details are read in rh_jobseq_report
  // verilator lint_off UNUSEDSIGNAL
  logic extract_valid_q;
  rh_extract_report_t extract_q;
  logic rungen_valid_q;
  rh_report_t rungen_q;
  logic fetch_valid_q;
  rh_report_t fetch_q;
  logic write_valid_q;
  rh_report_t write_q;
  logic gather_valid_q;
  rh_report_t gather_q;
  logic check_valid_q;
  rh_extract_report_t check_q;
  // verilator lint_on UNUSEDSIGNAL

  logic kill_valid_q;
  logic [RhSlotW-1:0] kill_slot_q;
  logic abort_miss_q;

  // validation
  logic check_idle;
  logic check_done;
  logic [RhSlotW-1:0] check_slot;
  logic [7:0] check_status;
  logic [5:0] check_key_len;
  logic [1:0] check_rec_code;
  logic [RhRunLog2W-1:0] check_run_log2;
  logic [RhCountW-1:0] check_runs;
  logic [RhAddrW-1:0] check_region;
  logic check_gather;
  rh_slot_windows_t check_windows;
  rh_extract_cmd_t check_extract_cmd;
  rh_rungen_cmd_t check_rungen_cmd;
  rh_gather_cmd_t check_gather_cmd;

  logic [RhSlots-1:0] free;
  logic [RhSlots-1:0] live;
  logic [RhSlots-1:0] dead;
  logic [RhSlots-1:0] alloc;
  logic [RhSlotW-1:0] alloc_slot;
  logic accept;
  logic [RhSlots-1:0] setup;

  logic [RhSlots-1:0] front_req;
  logic [RhSlots-1:0] gather_req;
  logic [RhSlots-1:0] front_take;
  logic [RhSlots-1:0] gather_take;
  logic [RhSlots-1:0] merged;
  logic [RhSlots-1:0] pass_ready;
  logic write_ok;
  logic fetch_ok;

  logic [RhSlots-1:0] done;
  logic [RhSlots-1:0] cpl_grant;
  logic [RhSlotW-1:0] cpl_slot;
  logic commit;

  logic [RhSlots-1:0] abort_match;
  logic [RhSlots-1:0] abort_pick;
  logic [RhSlots-1:0] kill_now;
  logic [RhSlots-1:0] kill_emit;
  logic [RhSlotW-1:0] kill_emit_slot;

  logic [RhSlots-1:0] error_hit;
  logic [RhSlots-1:0][7:0] error_status;
  logic [RhSlots-1:0][23:0] error_detail;
  logic [RhSlots-1:0] fault_hit;
  logic [RhSlots-1:0][23:0] fault_detail;

  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      free[s] = state_q[s] == SlotFree;
      live[s] = state_q[s] != SlotFree;
      dead[s] = state_q[s] == SlotKill;
      done[s] = state_q[s] == SlotDone;
      front_req[s] = state_q[s] == SlotFront;
      gather_req[s] = state_q[s] == SlotGather;
      scratch_base[s] = rungen_cmd_q[s].dst_base;
      index_base[s] = gather_cmd_q[s].index_base;
      pass_ready[s] = state_q[s] == SlotMerge && extract_done_q[s] && rungen_done_q[s];
    end
  end

  // acceptance into the lowest free slot
  always_comb begin
    alloc = '0;
    alloc_slot = '0;
    for (int s = RhSlots - 1; s >= 0; s--) begin
      if (free[s]) begin
        alloc = '0;
        alloc[s] = 1'b1;
        alloc_slot = RhSlotW'(s);
      end
    end
  end

  assign desc_ready_o = |free && check_idle;
  assign accept = desc_valid_i && desc_ready_o;
  assign slot_free_o = |free;
  assign slots_busy_o = live;

  rh_jobseq_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept),
      .slot_i        (alloc_slot),
      .desc_i        (desc_i),
      .run_cap_log2_i(global_i.run_cap_log2),
      .idle_o        (check_idle),
      .done_o        (check_done),
      .done_slot_o   (check_slot),
      .status_o      (check_status),
      .key_len_o     (check_key_len),
      .rec_code_o    (check_rec_code),
      .run_log2_o    (check_run_log2),
      .runs_o        (check_runs),
      .region_bytes_o(check_region),
      .gather_o      (check_gather),
      .windows_o     (check_windows),
      .extract_cmd_o (check_extract_cmd),
      .rungen_cmd_o  (check_rungen_cmd),
      .gather_cmd_o  (check_gather_cmd)
  );

  // a validated job with records goes to the front
  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      setup[s] = check_done && check_slot == RhSlotW'(s) && state_q[s] == SlotCheck
              && !kill_now[s] && check_status == StatusOk && check_extract_cmd.count != '0;
    end
  end

  rh_jobseq_dispatch u_dispatch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .front_req_i        (front_req),
      .gather_req_i       (gather_req),
      .dead_i             (dead),
      .older_i            (older_q),
      .extract_cmd_i      (extract_cmd_q),
      .rungen_cmd_i       (rungen_cmd_q),
      .gather_cmd_i       (gather_cmd_q),
      .front_take_o       (front_take),
      .gather_take_o      (gather_take),
      .extract_cmd_valid_o(extract_cmd_valid_o),
      .extract_cmd_ready_i(extract_cmd_ready_i),
      .extract_cmd_o      (extract_cmd_o),
      .rungen_cmd_valid_o (rungen_cmd_valid_o),
      .rungen_cmd_ready_i (rungen_cmd_ready_i),
      .rungen_cmd_o       (rungen_cmd_o),
      .gather_cmd_valid_o (gather_cmd_valid_o),
      .gather_cmd_ready_i (gather_cmd_ready_i),
      .gather_cmd_o       (gather_cmd_o)
  );

  assign write_ok = write_valid_q && write_q.status == StatusOk && state_q[write_q.slot] == SlotMerge;
  assign fetch_ok = fetch_valid_q && fetch_q.status == StatusOk && state_q[fetch_q.slot] == SlotMerge;

  rh_jobseq_plan #(
      .Cfg(Cfg)
  ) u_plan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .setup_i          (setup),
      .setup_run_log2_i (check_run_log2),
      .setup_runs_i     (check_runs),
      .ready_i          (pass_ready),
      .dead_i           (dead),
      .older_i          (older_q),
      .write_done_i     (write_ok),
      .write_done_slot_i(write_q.slot),
      .fetch_done_i     (fetch_ok),
      .fetch_done_slot_i(fetch_q.slot),
      .count_i          (count_q),
      .rec_code_i       (rec_code_q),
      .key_len_i        (key_len_q),
      .scratch_base_i   (scratch_base),
      .region_bytes_i   (region_q),
      .index_base_i     (index_base),
      .check_enable_i   (check_enable_q),
      .in_count_i       (in_count_q),
      .in_checksum_i    (in_checksum_q),
      .fetch_cmd_valid_o(fetch_cmd_valid_o),
      .fetch_cmd_ready_i(fetch_cmd_ready_i),
      .fetch_cmd_o      (fetch_cmd_o),
      .write_cmd_valid_o(write_cmd_valid_o),
      .write_cmd_ready_i(write_cmd_ready_i),
      .write_cmd_o      (write_cmd_o),
      .check_cmd_valid_o(check_cmd_valid_o),
      .check_cmd_ready_i(check_cmd_ready_i),
      .check_cmd_o      (check_cmd_o),
      .merged_o         (merged)
  );

  // completions round robin
  rh_rr_arb #(
      .N(RhSlots)
  ) u_cpl_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (done),
      .take_i (commit),
      .gnt_o  (cpl_grant),
      .idx_o  (cpl_slot),
      .valid_o(cpl_valid_o)
  );

  assign cpl_o  = cpl_q[cpl_slot];
  assign commit = cpl_valid_o && cpl_ready_i;

  // abort matching, after this cycle's commit
  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      abort_match[s] = abort_valid_i && live[s] && tag_q[s] == abort_tag_i
                    && !(commit && cpl_grant[s]);
    end
    for (int unsigned s = 0; s < RhSlots; s++) begin
      logic has_older;
      has_older = 1'b0;
      for (int unsigned j = 0; j < RhSlots; j++) begin
        if (abort_match[j] && older_q[j][s]) begin
          has_older = 1'b1;
        end
      end
      abort_pick[s] = abort_match[s] && !has_older;
    end
  end

  // registered reports, and the errors they raise
  rh_jobseq_report #(
      .Faults(Faults)
  ) u_report (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .extract_rpt_valid_i(extract_rpt_valid_i),
      .extract_rpt_i      (extract_rpt_i),
      .rungen_rpt_valid_i (rungen_rpt_valid_i),
      .rungen_rpt_i       (rungen_rpt_i),
      .fetch_rpt_valid_i  (fetch_rpt_valid_i),
      .fetch_rpt_i        (fetch_rpt_i),
      .write_rpt_valid_i  (write_rpt_valid_i),
      .write_rpt_i        (write_rpt_i),
      .gather_rpt_valid_i (gather_rpt_valid_i),
      .gather_rpt_i       (gather_rpt_i),
      .check_rpt_valid_i  (check_rpt_valid_i),
      .check_rpt_i        (check_rpt_i),
      .fault_valid_i      (fault_valid_i),
      .fault_slot_i       (fault_slot_i),
      .fault_unit_i       (fault_unit_i),
      .extract_valid_o    (extract_valid_q),
      .extract_o          (extract_q),
      .rungen_valid_o     (rungen_valid_q),
      .rungen_o           (rungen_q),
      .fetch_valid_o      (fetch_valid_q),
      .fetch_o            (fetch_q),
      .write_valid_o      (write_valid_q),
      .write_o            (write_q),
      .gather_valid_o     (gather_valid_q),
      .gather_o           (gather_q),
      .check_valid_o      (check_valid_q),
      .check_o            (check_q),
      .error_hit_o        (error_hit),
      .error_status_o     (error_status),
      .error_detail_o     (error_detail),
      .fault_hit_o        (fault_hit),
      .fault_detail_o     (fault_detail)
  );

  // kill decisions
  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      kill_now[s] = 1'b0;
      unique case (state_q[s])
        SlotCheck, SlotFront, SlotDone: kill_now[s] = abort_pick[s];
        SlotMerge, SlotGather, SlotGatherWait: kill_now[s] = abort_pick[s] || error_hit[s];
        default: kill_now[s] = 1'b0;
      endcase
    end
  end

  // one kill pulse per cycle
  always_comb begin
    kill_emit = '0;
    kill_emit_slot = '0;
    for (int s = RhSlots - 1; s >= 0; s--) begin
      if (kill_pending_q[s]) begin
        kill_emit = '0;
        kill_emit[s] = 1'b1;
        kill_emit_slot = RhSlotW'(s);
      end
    end
  end

  // slot state
  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      state_d[s] = state_q[s];
      unique case (state_q[s])
        SlotFree: begin
          if (accept && alloc[s]) begin
            state_d[s] = SlotCheck;
          end
        end
        SlotCheck: begin
          if (check_done && check_slot == RhSlotW'(s)) begin
            state_d[s] = setup[s] ? SlotFront : SlotDone;
          end
        end
        SlotFront: begin
          if (front_take[s]) begin
            state_d[s] = SlotMerge;
          end
        end
        SlotMerge: begin
          if (merged[s] && check_done_q[s]) begin
            if (check_result_q[s].status == StatusOk && gather_on_q[s]) begin
              state_d[s] = SlotGather;
            end else begin
              state_d[s] = SlotDone;
            end
          end
        end
        SlotGather: begin
          if (gather_take[s]) begin
            state_d[s] = SlotGatherWait;
          end
        end
        SlotGatherWait: begin
          if (gather_valid_q && gather_q.slot == RhSlotW'(s) && gather_q.status == StatusOk) begin
            state_d[s] = SlotDone;
          end
        end
        SlotDone: begin
          if (commit && cpl_grant[s]) begin
            state_d[s] = SlotFree;
          end
        end
        SlotKill: begin
          if (!kill_pending_q[s] && &quiet_q[s] && !rd_pending_i[s]) begin
            state_d[s] = SlotDone;
          end
        end
        default: state_d[s] = SlotFree;
      endcase
      if (kill_now[s]) begin
        state_d[s] = SlotKill;
      end
    end
  end

  // slot registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {RhSlots{SlotFree}};
      tag_q          <= '0;
      check_enable_q <= '0;
      gather_on_q    <= '0;
      count_q        <= '0;
      key_len_q      <= '0;
      rec_code_q     <= '0;
      region_q       <= '0;
      windows_q      <= '0;
      extract_cmd_q  <= '0;
      rungen_cmd_q   <= '0;
      gather_cmd_q   <= '0;
      older_q        <= '0;
      extract_done_q <= '0;
      rungen_done_q  <= '0;
      check_done_q   <= '0;
      in_count_q     <= '0;
      in_checksum_q  <= '0;
      check_result_q <= '0;
      cpl_q          <= '0;
      kill_pending_q <= '0;
      quiet_q        <= '0;
    end else begin
      state_q <= state_d;
      for (int unsigned s = 0; s < RhSlots; s++) begin
        // acceptance
        if (accept && alloc[s]) begin
          tag_q[s]          <= desc_i.tag;
          check_enable_q[s] <= global_i.check_enable;
          extract_done_q[s] <= 1'b0;
          rungen_done_q[s]  <= 1'b0;
          check_done_q[s]   <= 1'b0;
          kill_pending_q[s] <= 1'b0;
          quiet_q[s]        <= '0;
          for (int unsigned j = 0; j < RhSlots; j++) begin
            older_q[s][j] <= 1'b0;
            if (j != s) begin
              older_q[j][s] <= live[j];
            end
          end
        end

        // validation result
        if (state_q[s] == SlotCheck && check_done && check_slot == RhSlotW'(s)) begin
          key_len_q[s]     <= check_key_len;
          rec_code_q[s]    <= check_rec_code;
          count_q[s]       <= check_extract_cmd.count;
          region_q[s]      <= check_region;
          gather_on_q[s]   <= check_gather;
          extract_cmd_q[s] <= check_extract_cmd;
          rungen_cmd_q[s]  <= check_rungen_cmd;
          gather_cmd_q[s]  <= check_gather_cmd;
          cpl_q[s]         <= '0;
          cpl_q[s].tag     <= tag_q[s];
          cpl_q[s].status  <= check_status;
          if (setup[s]) begin
            windows_q[s] <= check_windows;
          end
        end

        // unit reports
        if (state_q[s] == SlotMerge) begin
          if (extract_valid_q && extract_q.slot == RhSlotW'(s) && extract_q.status == StatusOk) begin
            extract_done_q[s] <= 1'b1;
            in_count_q[s]     <= extract_q.count;
            in_checksum_q[s]  <= extract_q.checksum;
          end
          if (rungen_valid_q && rungen_q.slot == RhSlotW'(s) && rungen_q.status == StatusOk) begin
            rungen_done_q[s] <= 1'b1;
          end
          if (check_valid_q && check_q.slot == RhSlotW'(s)
              && (check_q.status == StatusOk || check_q.status == StatusCheckError)) begin
            check_done_q[s]   <= 1'b1;
            check_result_q[s] <= check_q;
          end
        end

        // normal completion
        if (state_q[s] == SlotMerge && state_d[s] == SlotDone) begin
          cpl_q[s] <= '0;
          cpl_q[s].tag <= tag_q[s];
          cpl_q[s].status <= check_result_q[s].status;
          if (check_result_q[s].status == StatusOk) begin
            cpl_q[s].count    <= check_result_q[s].count;
            cpl_q[s].checksum <= check_result_q[s].checksum;
          end else begin
            cpl_q[s].detail <= check_result_q[s].detail;
          end
        end
        if (state_q[s] == SlotGatherWait && state_d[s] == SlotDone) begin
          cpl_q[s]          <= '0;
          cpl_q[s].tag      <= tag_q[s];
          cpl_q[s].status   <= StatusOk;
          cpl_q[s].count    <= check_result_q[s].count;
          cpl_q[s].checksum <= check_result_q[s].checksum;
        end

        // kill and drain
        if (kill_emit[s]) begin
          kill_pending_q[s] <= 1'b0;
        end
        if (state_q[s] == SlotKill) begin
          for (int unsigned u = 0; u < Units; u++) begin
            if (quiet_valid_i[u] && quiet_slot_i[u] == RhSlotW'(s)) begin
              quiet_q[s][u] <= 1'b1;
            end
          end
          if (fault_hit[s] && cpl_q[s].status == StatusBusError) begin
            cpl_q[s].status <= StatusWindowFault;
            cpl_q[s].detail <= fault_detail[s];
          end
        end
        if (kill_now[s]) begin
          kill_pending_q[s] <= 1'b1;
          quiet_q[s]        <= '0;
          cpl_q[s]          <= '0;
          cpl_q[s].tag      <= tag_q[s];
          if (error_hit[s] && state_q[s] != SlotCheck && state_q[s] != SlotFront
              && state_q[s] != SlotDone) begin
            cpl_q[s].status <= error_status[s];
            cpl_q[s].detail <= error_detail[s];
          end else begin
            cpl_q[s].status <= StatusAborted;
          end
        end

        // release
        if (state_q[s] == SlotDone && state_d[s] == SlotFree) begin
          windows_q[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_valid_q <= 1'b0;
      kill_slot_q  <= '0;
      abort_miss_q <= 1'b0;
    end else begin
      kill_valid_q <= |kill_emit;
      kill_slot_q  <= kill_emit_slot;
      abort_miss_q <= abort_valid_i && !(|abort_match);
    end
  end

  assign kill_valid_o    = kill_valid_q;
  assign kill_slot_o     = kill_slot_q;
  assign abort_miss_o    = abort_miss_q;
  assign windows_o       = windows_q;
  assign slot_key_len_o  = key_len_q;
  assign slot_rec_code_o = rec_code_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  logic [RhSlots-1:0] open_q;

  // one completion per accepted descriptor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int unsigned s = 0; s < RhSlots; s++) begin
        if (accept && alloc[s]) begin
          open_q[s] <= 1'b1;
        end
        if (commit && cpl_grant[s]) begin
          open_q[s] <= 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < RhSlots; s++) begin : gen_slot_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept && alloc[s] |-> !open_q[s])
    else $error("rh_jobseq: slot %0d accepted while its job is open", s);

    assert property (@(posedge clk_i) disable iff (!rst_ni) commit && cpl_grant[s] |-> open_q[s])
    else $error("rh_jobseq: slot %0d completed twice", s);

    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q[s] == live[s])
    else $error("rh_jobseq: slot %0d state disagrees with its open job", s);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit && cpl_grant[s] |-> state_q[s] == SlotDone)
    else $error("rh_jobseq: slot %0d completed before it was done", s);
  end

  // no command for a free, killed or unvalidated slot
  assert property (@(posedge clk_i) disable iff (!rst_ni) extract_cmd_valid_o
    |-> state_q[extract_cmd_o.slot] inside {SlotMerge})
  else $error("rh_jobseq: extract command for a slot not running");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rungen_cmd_valid_o
    |-> state_q[rungen_cmd_o.slot] inside {SlotMerge})
  else $error("rh_jobseq: run generation command for a slot not running");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_cmd_valid_o
    |-> state_q[fetch_cmd_o.slot] == SlotMerge)
  else $error("rh_jobseq: fetch command for a slot not merging");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_cmd_valid_o
    |-> state_q[write_cmd_o.slot] == SlotMerge)
  else $error("rh_jobseq: write command for a slot not merging");

  assert property (@(posedge clk_i) disable iff (!rst_ni) check_cmd_valid_o
    |-> state_q[check_cmd_o.slot] == SlotMerge)
  else $error("rh_jobseq: check command for a slot not merging");

  assert property (@(posedge clk_i) disable iff (!rst_ni) gather_cmd_valid_o
    |-> state_q[gather_cmd_o.slot] == SlotGatherWait)
  else $error("rh_jobseq: gather command for a slot not gathering");

  // kill and quiet
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_valid_o
    |-> state_q[kill_slot_o] == SlotKill)
  else $error("rh_jobseq: kill pulse for a slot not being killed");

  for (genvar u = 0; u < Units; u++) begin : gen_quiet_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_valid_i[u]
      |-> state_q[quiet_slot_i[u]] == SlotKill && !kill_pending_q[quiet_slot_i[u]]
          && !quiet_q[quiet_slot_i[u]][u])
    else $error("rh_jobseq: unexpected quiet from unit %0d", u);
  end

  // reports only for slots with work in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) extract_valid_q
    |-> state_q[extract_q.slot] inside {SlotMerge, SlotKill})
  else $error("rh_jobseq: extract report for an idle slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rungen_valid_q
    |-> state_q[rungen_q.slot] inside {SlotMerge, SlotKill})
  else $error("rh_jobseq: run generation report for an idle slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_q
    |-> state_q[write_q.slot] inside {SlotMerge, SlotKill})
  else $error("rh_jobseq: write report for an idle slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_q
    |-> state_q[fetch_q.slot] inside {SlotMerge, SlotKill})
  else $error("rh_jobseq: fetch report for an idle slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid_q
    |-> state_q[check_q.slot] inside {SlotMerge, SlotKill})
  else $error("rh_jobseq: check report for an idle slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) gather_valid_q
    |-> state_q[gather_q.slot] inside {SlotGatherWait, SlotKill})
  else $error("rh_jobseq: gather report for an idle slot");

  // completion handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o |-> state_q[cpl_slot] == SlotDone)
  else $error("rh_jobseq: completion offered for a slot not done");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> check_idle && |free)
  else $error("rh_jobseq: descriptor accepted without a free slot");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
