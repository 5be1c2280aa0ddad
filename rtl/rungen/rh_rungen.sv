module rh_rungen
  import rh_pkg::*;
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
  localparam int unsigned KeyBytes = Cfg.max_key <= 8 ? 8 : (Cfg.max_key <= 24 ? 24 : 40);
  localparam int unsigned KeyBits = 8 * KeyBytes;
  localparam int unsigned Records = 16;
  localparam int unsigned FillW = $clog2(Records + Lanes);
  localparam int unsigned PosW = $clog2(RhHalfBytes / RhGranuleBytes);
  localparam int unsigned GroupCredits = 3;
  localparam int unsigned CreditW = $clog2(GroupCredits + 1);
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned PremergeLog2 = 6;
  localparam int unsigned BlockStages = 2;

  typedef struct packed {
    logic                pad;
    logic [KeyBits-1:0]  key;
    logic [RhIndexW-1:0] index;
  } rec_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [1:0]         rec_code;
    logic [4:0]         count;
    logic               run_first;
    logic               run_last;
    logic               job_last;
    logic [RhAddrW-1:0] run_addr;
  } info_t;

  typedef struct packed {
    info_t              info;
    rec_t [Records-1:0] recs;
  } group_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [1:0]         rec_code;
    logic [RhAddrW-1:0] run_addr;
    logic               job_last;
    logic [PosW:0]      count;
  } run_t;

  // kills stay visible until the slot gets a new command
  logic [RhSlots-1:0] killed_q;
  logic [RhSlots-1:0] killed;
  logic [RhSlots-1:0] quiet_pending_q;
  logic [RhSlots-1:0] quiet_pick;
  logic [RhSlots-1:0] holds;
  logic [RhSlots-1:0] merge_holds;
  logic [RhSlots-1:0] writer_holds;
  logic               quiet_valid_q;
  logic [RhSlotW-1:0] quiet_slot_q;

  always_comb begin
    killed = killed_q;
    if (kill_valid_i) begin
      killed[kill_slot_i] = 1'b1;
    end
  end

  // commands
  logic                              cmd_push;
  logic                              job_valid;
  logic                              job_pop;
  // the job ends on key_last, so its count is not used here
  // verilator lint_off UNUSEDSIGNAL
  rh_rungen_cmd_t                    job;
  // verilator lint_on UNUSEDSIGNAL
  logic           [RhSlots-1:0][1:0] cmd_count_q;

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
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // group assembly
  rec_t  [Records-1:0]              fill_q;
  logic  [  FillW-1:0]              fill_count_q;
  logic                             flush_q;
  logic                             job_fresh_q;
  logic  [     PosW:0]              in_run_q;
  logic  [RhAddrW-1:0]              run_addr_q;
  logic  [CreditW-1:0]              credits_used_q;
  logic  [RhSlots-1:0][CreditW-1:0] slot_groups_q;

  rec_t  [  Lanes-1:0]              lane_recs;
  logic  [  LaneW-1:0]              lane_count;
  logic                             job_killed;
  logic                             credit_ok;
  logic                             beat_drop;
  logic                             beat_take;
  logic  [  FillW-1:0]              total;
  logic                             emit;
  logic                             job_end;
  rec_t  [Records-1:0]              emit_recs;
  info_t                            emit_info;
  logic  [     PosW:0]              run_len;
  logic  [     PosW:0]              run_filled;
  logic  [RhAddrW-1:0]              run_bytes;
  logic  [RhAddrW-1:0]              run_addr;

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

  always_comb begin
    lane_count = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_recs[lane].pad   = 1'b0;
      lane_recs[lane].key   = key_of(key_recs_i[lane].key, job.rec_code);
      lane_recs[lane].index = key_recs_i[lane].index;
      lane_count            = lane_count + LaneW'(key_mask_i[lane]);
    end
  end

  assign job_killed = job_valid && killed[job.slot];
  assign credit_ok = 32'(credits_used_q) < GroupCredits;
  assign beat_drop = killed[key_slot_i];
  assign key_ready_o = beat_drop ||
      (job_valid && !job_killed && !flush_q && credit_ok && key_slot_i == job.slot);
  assign beat_take = key_valid_i && key_ready_o && !beat_drop;
  assign total = fill_count_q + FillW'(lane_count);

  assign emit    = !job_killed && ((flush_q && credit_ok) ||
      (beat_take && (32'(total) >= Records || key_last_i)));
  assign job_end = !job_killed && ((flush_q && credit_ok) ||
      (beat_take && key_last_i && 32'(total) <= Records));
  assign job_pop = job_end || job_killed;

  // positions below the fill count come from the held records, then from the beat
  always_comb begin
    for (int unsigned position = 0; position < Records; position++) begin
      emit_recs[position]     = '0;
      emit_recs[position].pad = 1'b1;
      if (position < 32'(fill_count_q)) begin
        emit_recs[position] = fill_q[position];
      end else if (!flush_q) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (position == 32'(fill_count_q) + lane && lane < 32'(lane_count)) begin
            emit_recs[position] = lane_recs[lane];
          end
        end
      end
    end
  end

  assign run_len    = (PosW + 1)'(1) << job.run_log2;
  assign run_bytes  = RhAddrW'(job.rec_code + 2'd1) << (job.run_log2 + 4);
  assign run_filled = job_fresh_q ? '0 : in_run_q;
  assign run_addr   = job_fresh_q ? job.dst_base : run_addr_q;

  always_comb begin
    emit_info.slot = job.slot;
    emit_info.rec_code = job.rec_code;
    emit_info.count     = flush_q ? 5'(fill_count_q) :
        (32'(total) >= Records ? 5'(Records) : 5'(total));
    emit_info.run_first = run_filled == '0;
    emit_info.job_last = job_end;
    emit_info.run_last = job_end || run_filled + (PosW + 1)'(emit_info.count) == run_len;
    emit_info.run_addr = run_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_count_q <= '0;
      flush_q      <= 1'b0;
      job_fresh_q  <= 1'b1;
      in_run_q     <= '0;
      run_addr_q   <= '0;
    end else if (job_pop) begin
      fill_count_q <= '0;
      flush_q      <= 1'b0;
      job_fresh_q  <= 1'b1;
    end else begin
      if (emit) begin
        job_fresh_q <= 1'b0;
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
          flush_q      <= key_last_i && 32'(total) > Records;
        end else begin
          fill_count_q <= total;
        end
      end
    end
  end

  // held records, including a beat's overflow past a closed group
  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      for (int unsigned position = 0; position < Records; position++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (32'(total) >= Records) begin
            if (position + Records == 32'(fill_count_q) + lane) begin
              fill_q[position] <= lane_recs[lane];
            end
          end else if (position == 32'(fill_count_q) + lane) begin
            fill_q[position] <= lane_recs[lane];
          end
        end
      end
    end
  end

  // sort network and its output buffer
  logic                 sorted_valid;
  rec_t   [Records-1:0] sorted_recs;
  info_t                sorted_info;
  group_t               sorted_group;
  logic                 group_valid;
  logic                 group_in_ready;
  logic                 group_ready;
  group_t               group;

  rh_rungen_sort16 #(
      .rec_t (rec_t),
      .info_t(info_t)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_recs_i  (emit_recs),
      .in_info_i  (emit_info),
      .out_valid_o(sorted_valid),
      .out_recs_o (sorted_recs),
      .out_info_o (sorted_info)
  );

  assign sorted_group.info = sorted_info;
  assign sorted_group.recs = sorted_recs;

  rh_fifo #(
      .T    (group_t),
      .Depth(GroupCredits)
  ) u_group (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sorted_valid),
      .in_ready_o (group_in_ready),
      .in_data_i  (sorted_group),
      .out_valid_o(group_valid),
      .out_ready_i(group_ready),
      .out_data_o (group),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_used_q <= '0;
      slot_groups_q  <= '0;
      cmd_count_q    <= '0;
    end else begin
      credits_used_q <= credits_used_q + CreditW'(emit) - CreditW'(group_valid && group_ready);
      for (int unsigned slot = 0; slot < RhSlots; slot++) begin
        slot_groups_q[slot] <= slot_groups_q[slot] +
            CreditW'(emit && job.slot == slot[RhSlotW-1:0]) -
            CreditW'(group_valid && group_ready && group.info.slot == slot[RhSlotW-1:0]);
        cmd_count_q[slot] <= cmd_count_q[slot] +
            2'(cmd_push && cmd_i.slot == slot[RhSlotW-1:0]) -
            2'(job_pop && job.slot == slot[RhSlotW-1:0]);
      end
    end
  end

  // groups merged by four on the way into a half
  logic fill_valid;
  logic fill_ready;
  rec_t fill_rec;
  info_t fill_info;
  logic fill_first;
  logic fill_last;
  logic [RhSlots-1:0] premerge_holds;

  rh_rungen_premerge #(
      .rec_t (rec_t),
      .info_t(info_t)
  ) u_premerge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .group_recs_i (group.recs),
      .group_info_i (group.info),
      .out_valid_o  (fill_valid),
      .out_ready_i  (fill_ready),
      .out_rec_o    (fill_rec),
      .out_info_o   (fill_info),
      .out_first_o  (fill_first),
      .out_last_o   (fill_last),
      .killed_i     (killed),
      .holds_o      (premerge_holds)
  );

  // blocks merged by four twice more, so the halves start from blocks of 1,024
  logic  [  BlockStages:0]              block_valid;
  logic  [  BlockStages:0]              block_ready;
  rec_t  [  BlockStages:0]              block_rec;
  info_t [  BlockStages:0]              block_info;
  logic  [  BlockStages:0]              block_first;
  logic  [  BlockStages:0]              block_last;
  logic  [BlockStages-1:0][RhSlots-1:0] blockmerge_holds;

  assign block_valid[0] = fill_valid;
  assign fill_ready     = block_ready[0];
  assign block_rec[0]   = fill_rec;
  assign block_info[0]  = fill_info;
  assign block_first[0] = fill_first;
  assign block_last[0]  = fill_last;

  for (genvar stage = 0; stage < BlockStages; stage++) begin : gen_blockmerge
    rh_rungen_blockmerge #(
        .rec_t    (rec_t),
        .info_t   (info_t),
        .BlockLog2(PremergeLog2 + 2 * stage)
    ) u_blockmerge (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (block_valid[stage]),
        .in_ready_o (block_ready[stage]),
        .in_rec_i   (block_rec[stage]),
        .in_info_i  (block_info[stage]),
        .in_first_i (block_first[stage]),
        .in_last_i  (block_last[stage]),
        .out_valid_o(block_valid[stage+1]),
        .out_ready_i(block_ready[stage+1]),
        .out_rec_o  (block_rec[stage+1]),
        .out_info_o (block_info[stage+1]),
        .out_first_o(block_first[stage+1]),
        .out_last_o (block_last[stage+1]),
        .killed_i   (killed),
        .holds_o    (blockmerge_holds[stage])
    );
  end

  // local merge and run writes
  logic merge_valid;
  logic merge_ready;
  rec_t merge_rec;
  run_t merge_run;
  logic merge_first;
  logic merge_last;

  rh_rungen_merge #(
      .rec_t    (rec_t),
      .info_t   (info_t),
      .run_t    (run_t),
      .KeyBytes (KeyBytes),
      .BlockLog2(PremergeLog2 + 2 * BlockStages)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_valid_i(block_valid[BlockStages]),
      .fill_ready_o(block_ready[BlockStages]),
      .fill_rec_i  (block_rec[BlockStages]),
      .fill_info_i (block_info[BlockStages]),
      .fill_first_i(block_first[BlockStages]),
      .fill_last_i (block_last[BlockStages]),
      .out_valid_o (merge_valid),
      .out_ready_i (merge_ready),
      .out_rec_o   (merge_rec),
      .out_run_o   (merge_run),
      .out_first_o (merge_first),
      .out_last_o  (merge_last),
      .killed_i    (killed),
      .holds_o     (merge_holds)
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
      .holds_o        (writer_holds)
  );

  // quiet once nothing of a killed slot is left
  always_comb begin
    for (int unsigned slot = 0; slot < RhSlots; slot++) begin
      holds[slot] = cmd_count_q[slot] != '0 || slot_groups_q[slot] != '0 ||
          premerge_holds[slot] || merge_holds[slot] || writer_holds[slot];
      for (int unsigned stage = 0; stage < BlockStages; stage++) begin
        holds[slot] = holds[slot] || blockmerge_holds[stage][slot];
      end
    end
  end

  always_comb begin
    quiet_pick = '0;
    for (int slot = RhSlots - 1; slot >= 0; slot--) begin
      if (quiet_pending_q[slot] && !holds[slot]) begin
        quiet_pick       = '0;
        quiet_pick[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q        <= '0;
      quiet_pending_q <= '0;
      quiet_valid_q   <= 1'b0;
      quiet_slot_q    <= '0;
    end else begin
      quiet_valid_q <= quiet_pick != '0;
      for (int unsigned slot = 0; slot < RhSlots; slot++) begin
        if (quiet_pick[slot]) begin
          quiet_slot_q          <= slot[RhSlotW-1:0];
          quiet_pending_q[slot] <= 1'b0;
        end
        if (cmd_push && cmd_i.slot == slot[RhSlotW-1:0]) begin
          killed_q[slot] <= 1'b0;
        end
        if (kill_valid_i && kill_slot_i == slot[RhSlotW-1:0]) begin
          killed_q[slot]        <= 1'b1;
          quiet_pending_q[slot] <= 1'b1;
        end
      end
    end
  end

  assign quiet_valid_o = quiet_valid_q;
  assign quiet_slot_o  = quiet_slot_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_valid_i && !killed[key_slot_i] && job_valid && !job_killed && !flush_q |->
        key_slot_i == job.slot)
  else $error("rh_rungen: key stream slot differs from the command");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_valid_i |-> key_mask_i[0] && ((key_mask_i & (key_mask_i + 1'b1)) == '0))
  else $error("rh_rungen: key mask not a run of low lanes");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_valid_i && !key_ready_o |=> key_valid_i)
  else $error("rh_rungen: key beat withdrawn");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sorted_valid |-> group_in_ready && 32'(credits_used_q) != 0)
  else $error("rh_rungen: group without a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_push |-> !quiet_pending_q[cmd_i.slot])
  else $error("rh_rungen: command for a slot still draining");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
