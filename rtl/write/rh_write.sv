module rh_write
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type granule_req_t = rh_granule_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  rh_group_cmd_t cmd_i,

    input  logic                         root_valid_i,
    output logic                         root_ready_o,
    input  logic                         root_end_i,
    input  logic         [  RhSlotW-1:0] root_slot_i,
    input  rh_tree_rec_t [Cfg.lanes-1:0] root_recs_i,

    output logic         [Cfg.lanes-1:0]                    granule_req_valid_o,
    output granule_req_t [Cfg.lanes-1:0]                    granule_req_o,
    input  logic         [Cfg.lanes-1:0][RhWordCreditW-1:0] granule_credit_i,
    input  logic         [Cfg.lanes-1:0]                    granule_rsp_valid_i,
    input  logic         [Cfg.lanes-1:0][            127:0] granule_rsp_i,

    output logic     [Cfg.lanes-1:0] free_valid_o,
    output rh_free_t [Cfg.lanes-1:0] free_o,

    output logic                            wr_req_valid_o,
    input  logic                            wr_req_ready_i,
    output rh_mem_req_t                     wr_req_o,
    output logic                            wr_data_valid_o,
    input  logic                            wr_data_ready_i,
    output logic        [Cfg.lanes*128-1:0] wr_data_o,
    output logic        [ Cfg.lanes*16-1:0] wr_strb_o,
    output logic                            wr_data_last_o,
    input  logic                            wr_rsp_valid_i,
    input  rh_wr_rsp_t                      wr_rsp_i,

    output logic                       chk_valid_o,
    input  logic                       chk_ready_i,
    output logic       [  RhSlotW-1:0] chk_slot_o,
    output logic       [Cfg.lanes-1:0] chk_mask_o,
    output rh_joined_t [Cfg.lanes-1:0] chk_recs_o,
    output logic                       chk_last_o,

    output logic             rpt_valid_o,
    output rh_report_t       rpt_o,
    output logic       [7:0] perf_records_o,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned GranuleBits = 8 * RhGranuleBytes;
  localparam int unsigned LaneLog2 = $clog2(Lanes);
  localparam int unsigned GranIdxW = RhSeqW - 1;
  localparam int unsigned RecSteps = 3;
  localparam int unsigned RecBits = RecSteps * GranuleBits;
  localparam int unsigned Words = 4 * Lanes;
  localparam int unsigned WordCountW = $clog2(Words + 1);
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupW = 2;
  localparam int unsigned Blocks = 4;
  localparam int unsigned BlockW = 2;
  localparam int unsigned StepW = 2;
  localparam int unsigned UnitWrite = 4;

  typedef struct packed {
    logic                     valid;
    logic                     end_marker;
    logic [RhSlotW-1:0]       slot;
    logic [GroupW-1:0]        group;
    logic [BlockW-1:0]        id;
    rh_tree_rec_t [Lanes-1:0] recs;
  } block_t;

  typedef struct packed {
    logic          killed;
    logic          started;
    logic          ended;
    logic [4:0]    bursts;
    logic [4:0]    sent;
    logic          error;
    logic          reported;
    logic [1:0]    resp;
    rh_group_cmd_t cmd;
  } group_t;

  logic [RhSlots-1:0] killing;
  logic [RhSlots-1:0] failing;
  logic [RhSlots-1:0] dropping_q;
  logic [Groups-1:0] group_killed;
  logic [Groups-1:0] kill_hit;
  logic [Groups-1:0] group_final;

  // group table
  group_t [Groups-1:0] group_q;
  logic [GroupW:0] alloc_ptr_q;
  logic [GroupW:0] cur_ptr_q;
  logic [GroupW:0] head_ptr_q;
  logic [GroupW-1:0] cur_group;
  logic [GroupW-1:0] head_group;
  logic cur_valid;
  logic head_valid;
  // each user reads only some fields of an entry
  // verilator lint_off UNUSEDSIGNAL
  group_t cur_entry;
  group_t head_entry;
  group_t jn_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign cur_group   = cur_ptr_q[GroupW-1:0];
  assign head_group  = head_ptr_q[GroupW-1:0];
  assign cur_valid   = cur_ptr_q != alloc_ptr_q;
  assign head_valid  = head_ptr_q != alloc_ptr_q;
  assign cur_entry   = group_q[cur_group];
  assign head_entry  = group_q[head_group];
  assign cmd_ready_o = (alloc_ptr_q ^ head_ptr_q) != {1'b1, {GroupW{1'b0}}};

  function automatic logic group_valid(logic [GroupW-1:0] group);
    logic [GroupW-1:0] offset;
    logic [  GroupW:0] live;
    offset = group - head_ptr_q[GroupW-1:0];
    live   = alloc_ptr_q - head_ptr_q;
    return {1'b0, offset} < live;
  endfunction

  function automatic logic [1:0] granules_of(logic [1:0] code);
    case (code)
      2'd1: return 2'd2;
      2'd2: return 2'd3;
      default: return 2'd1;
    endcase
  endfunction

  // pipeline registers
  block_t               rq_q;
  block_t               d1_q;
  block_t               d2_q;
  block_t               jn_q;
  logic   [ BlockW-1:0] next_id_q;

  logic                 rq_done;
  logic                 rq_adv;
  logic                 d1_adv;
  logic                 d2_adv;
  logic                 jn_done;
  logic                 root_take;
  logic                 root_drop;
  logic                 read_take_ready;
  logic                 rq_more;
  logic                 rq_killed;

  // kill register
  logic                 kill_valid_q;
  logic   [RhSlotW-1:0] kill_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_valid_q <= 1'b0;
      kill_slot_q  <= '0;
    end else begin
      kill_valid_q <= kill_valid_i;
      kill_slot_q  <= kill_slot_i;
    end
  end

  // The registered kill is applied at once to the groups of its slot, so a kill acts in the cycle
  // after it arrives, as an unregistered kill acted through the killed flags.
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      kill_hit[g]     = kill_valid_q && group_q[g].cmd.slot == kill_slot_q;
      group_killed[g] = group_q[g].killed || kill_hit[g];
      group_final[g]  = group_q[g].cmd.final_pass;
    end
  end

  // root skid register, served ahead of the port
  logic                       skid_valid_q;
  logic                       skid_end_q;
  logic         [RhSlotW-1:0] skid_slot_q;
  rh_tree_rec_t [  Lanes-1:0] skid_recs_q;
  logic                       root_valid;
  logic                       root_end;
  logic         [RhSlotW-1:0] root_slot;
  rh_tree_rec_t [  Lanes-1:0] root_recs;

  assign root_valid   = skid_valid_q || root_valid_i;
  assign root_end     = skid_valid_q ? skid_end_q : root_end_i;
  assign root_slot    = skid_valid_q ? skid_slot_q : root_slot_i;
  assign root_recs    = skid_valid_q ? skid_recs_q : root_recs_i;
  assign root_ready_o = !skid_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !(root_take || root_drop);
    end else begin
      skid_valid_q <= root_valid_i && !(root_take || root_drop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q) begin
      skid_end_q  <= root_end_i;
      skid_slot_q <= root_slot_i;
      skid_recs_q <= root_recs_i;
    end
  end

  // A killed slot can be reported quiet while the tree still holds some of its blocks behind an
  // older group, so its blocks are dropped until the slot's next group command is presented. That
  // command comes only after every unit has reported the slot quiet, long before its first block
  // can reach the root.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q <= '0;
    end else begin
      for (int unsigned s = 0; s < RhSlots; s++) begin
        if (killing[s] || failing[s]) begin
          dropping_q[s] <= 1'b1;
        end else if (cmd_valid_i && cmd_i.slot == RhSlotW'(s)) begin
          dropping_q[s] <= 1'b0;
        end
      end
    end
  end

  // The first read step of a block is loaded as the block is taken, so a block of one step moves
  // on in every cycle.
  assign root_drop = root_valid && (dropping_q[root_slot] || kill_valid_q && root_slot == kill_slot_q);
  assign root_take = root_valid && !root_drop && cur_valid && !group_killed[cur_group]
                     && (!rq_q.valid || rq_adv) && read_take_ready;

  assign rq_killed = group_killed[rq_q.group];
  assign rq_done = rq_q.valid && (rq_killed || !rq_more);

  // stage moves
  assign d2_adv = d2_q.valid && (!jn_q.valid || jn_done);
  assign d1_adv = d1_q.valid && (!d2_q.valid || d2_adv);
  assign rq_adv = rq_done && (!d1_q.valid || d1_adv);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_q      <= '0;
      d1_q      <= '0;
      d2_q      <= '0;
      jn_q      <= '0;
      next_id_q <= '0;
    end else begin
      if (jn_done) begin
        jn_q.valid <= 1'b0;
      end
      if (d2_adv) begin
        jn_q       <= d2_q;
        d2_q.valid <= 1'b0;
      end
      if (d1_adv) begin
        d2_q       <= d1_q;
        d1_q.valid <= 1'b0;
      end
      if (rq_adv) begin
        d1_q       <= rq_q;
        rq_q.valid <= 1'b0;
      end
      if (root_take) begin
        rq_q.valid      <= 1'b1;
        rq_q.end_marker <= root_end;
        rq_q.slot       <= root_slot;
        rq_q.group      <= cur_group;
        rq_q.id         <= next_id_q;
        rq_q.recs       <= root_recs;
        next_id_q       <= next_id_q + 1'b1;
      end
    end
  end

  // granule reads into the block entries
  logic [  Blocks-1:0]                               entry_busy;
  logic [  Blocks-1:0][RhSlotW-1:0]                  entry_slot;
  logic [RecSteps-1:0][  Lanes-1:0][GranuleBits-1:0] jn_granules;

  rh_write_read #(
      .Cfg          (Cfg),
      .granule_req_t(granule_req_t),
      .Blocks       (Blocks)
  ) u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .take_i             (root_take),
      .take_ready_o       (read_take_ready),
      .take_recs_i        (root_recs),
      .take_end_i         (root_end),
      .take_code_i        (cur_entry.cmd.rec_code),
      .take_id_i          (next_id_q),
      .take_slot_i        (root_slot),
      .rq_live_i          (rq_q.valid && !rq_killed),
      .rq_recs_i          (rq_q.recs),
      .rq_code_i          (group_q[rq_q.group].cmd.rec_code),
      .rq_id_i            (rq_q.id),
      .rq_more_o          (rq_more),
      .granule_req_valid_o(granule_req_valid_o),
      .granule_req_o      (granule_req_o),
      .granule_credit_i   (granule_credit_i),
      .granule_rsp_valid_i(granule_rsp_valid_i),
      .granule_rsp_i      (granule_rsp_i),
      .busy_o             (entry_busy),
      .entry_slot_o       (entry_slot),
      .join_id_i          (jn_q.id),
      .join_granules_o    (jn_granules)
  );

  // join stage
  logic                                          jn_killed;
  logic                                          jn_arrived;
  logic                                          jn_final;
  logic       [                1:0]              jn_granule_count;
  logic       [          Lanes-1:0]              jn_real;
  logic       [          Lanes-1:0]              jn_packed;
  logic       [$clog2(Lanes+1)-1:0]              jn_count;
  logic       [          StepW-1:0]              jn_step_q;
  logic       [          StepW-1:0]              jn_last_step;
  logic       [          Lanes-1:0][RecBits-1:0] jn_rec;
  rh_joined_t [          Lanes-1:0]              jn_joined;

  assign jn_entry         = group_q[jn_q.group];
  assign jn_killed        = group_killed[jn_q.group];
  assign jn_arrived       = !entry_busy[jn_q.id];
  assign jn_final         = jn_entry.cmd.final_pass;
  assign jn_granule_count = granules_of(jn_entry.cmd.rec_code);

  always_comb begin
    jn_count = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      jn_real[l] = !jn_q.end_marker && !jn_q.recs[l].pad;
      jn_count   = jn_count + jn_real[l];
    end
    for (int unsigned l = 0; l < Lanes; l++) begin
      jn_packed[l] = 32'(l) < 32'(jn_count);
    end
  end

  // Real record i of the block, in lane order, holds granules i x r to i x r + r - 1 of the entry,
  // so the records come out packed into the low lanes. Granules a record does not use keep stale
  // bytes that no output reads.
  logic [RecSteps*Lanes-1:0][GranuleBits-1:0] jn_flat;

  assign jn_flat = jn_granules;

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      case (jn_entry.cmd.rec_code)
        2'd1: jn_rec[i] = {jn_flat[3*i+2], jn_flat[2*i+1], jn_flat[2*i]};
        2'd2: jn_rec[i] = {jn_flat[3*i+2], jn_flat[3*i+1], jn_flat[3*i]};
        default: jn_rec[i] = {jn_flat[3*i+2], jn_flat[2*i+1], jn_flat[i]};
      endcase
    end
  end

  // key bytes below key_len, then the little-endian index after the key field; lanes past the
  // real records stay zero
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      jn_joined[l] = '0;
      for (int unsigned b = 0; b < RhKeyBytes; b++) begin
        if (jn_packed[l] && b < 32'(jn_entry.cmd.key_len)) begin
          jn_joined[l].key[RhKeyW-1-8*b-:8] = jn_rec[l][8*b+:8];
        end
      end
      if (jn_packed[l]) begin
        case (jn_entry.cmd.rec_code)
          2'd1: jn_joined[l].index = jn_rec[l][8*24+:32];
          2'd2: jn_joined[l].index = jn_rec[l][8*40+:32];
          default: jn_joined[l].index = jn_rec[l][8*8+:32];
        endcase
      end
    end
  end

  // words of one step, an intermediate step k taking row k of the entry
  logic [     Words-1:0][31:0] step_words;
  logic [WordCountW-1:0]       step_count;
  logic [    GranIdxW:0]       total_granules;
  logic [    GranIdxW:0]       done_granules;

  always_comb begin
    total_granules = (GranIdxW + 1)'(jn_count) * (GranIdxW + 1)'(jn_granule_count);
    done_granules  = (GranIdxW + 1)'(jn_step_q) << LaneLog2;
    jn_last_step   = '0;
    if (!jn_final && total_granules > (GranIdxW + 1)'(Lanes)) begin
      jn_last_step = total_granules > (GranIdxW + 1)'(2 * Lanes) ? 2'd2 : 2'd1;
    end
    step_words = '0;
    step_count = '0;
    if (jn_final) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        step_words[l] = jn_joined[l].index;
      end
      step_count = WordCountW'(jn_count);
    end else begin
      for (int unsigned k = 0; k < RecSteps; k++) begin
        if (32'(jn_step_q) == k) begin
          step_words = jn_granules[k];
        end
      end
      if (total_granules - done_granules >= (GranIdxW + 1)'(Lanes)) begin
        step_count = WordCountW'(Words);
      end else begin
        step_count = WordCountW'((total_granules - done_granules) << 2);
      end
    end
  end

  logic step_valid;
  logic step_ready;
  logic step_fire;
  logic jn_live;

  // The check port reads the join stage itself. A final-pass block is offered to rh_check before
  // or with its step, and an offer already made stays up through a kill of its slot. Nothing of a
  // block leaves, and a killed block does not give up its entry, before its last granule is in.
  logic chk_fire;
  logic chk_done_q;
  logic chk_waiting_q;

  assign jn_live = jn_q.valid && !jn_killed;
  assign chk_valid_o = jn_q.valid && jn_arrived && jn_final && !chk_done_q
                       && (!jn_killed || chk_waiting_q);
  assign chk_fire = chk_valid_o && chk_ready_i;
  assign step_valid = jn_live && jn_arrived && (!jn_final || chk_done_q || chk_fire);
  assign step_fire = step_valid && step_ready;
  assign jn_done     = jn_q.valid && jn_arrived && (jn_killed ? !chk_waiting_q || chk_ready_i
                                                : step_fire && jn_step_q == jn_last_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jn_step_q     <= '0;
      chk_done_q    <= 1'b0;
      chk_waiting_q <= 1'b0;
    end else begin
      chk_waiting_q <= chk_valid_o && !chk_ready_i;
      if (jn_done) begin
        jn_step_q  <= '0;
        chk_done_q <= 1'b0;
      end else begin
        if (step_fire) begin
          jn_step_q <= jn_step_q + 1'b1;
        end
        if (chk_fire) begin
          chk_done_q <= 1'b1;
        end
      end
    end
  end

  // frees leave in the cycle after the first step
  logic                 first_fire;
  logic     [Lanes-1:0] free_valid_q;
  rh_free_t [Lanes-1:0] free_q;

  assign first_fire = step_fire && jn_step_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= '0;
      free_q       <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        free_valid_q[l] <= first_fire && jn_real[l];
        if (first_fire) begin
          free_q[l].slot    <= jn_q.slot;
          free_q[l].bank    <= jn_q.recs[l].run;
          free_q[l].seq_end <= jn_q.recs[l].seq + RhSeqW'(jn_granule_count);
        end
      end
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_o       = free_q;

  assign chk_slot_o   = jn_q.slot;
  assign chk_mask_o   = jn_packed;
  assign chk_recs_o   = jn_joined;
  assign chk_last_o   = jn_q.end_marker;

  // packer and bursts
  logic                  cut_valid;
  logic [    GroupW-1:0] cut_group;
  logic                  done_valid;
  logic [    GroupW-1:0] done_group;
  logic [           1:0] done_resp;
  logic                  skip_valid;
  logic [    GroupW-1:0] skip_group;
  logic                  sent_valid;
  logic [    GroupW-1:0] sent_group;
  logic [    Groups-1:0] pack_holds;
  logic [WordCountW-1:0] index_words;

  rh_write_pack #(
      .Cfg   (Cfg),
      .GroupW(GroupW)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_valid_i   (step_valid),
      .step_ready_o   (step_ready),
      .step_first_i   (!jn_entry.started && jn_step_q == '0),
      .step_flush_i   (jn_q.end_marker),
      .step_base_i    (jn_entry.cmd.dst_base),
      .step_slot_i    (jn_q.slot),
      .step_group_i   (jn_q.group),
      .step_count_i   (step_count),
      .step_words_i   (step_words),
      .group_killed_i (group_killed),
      .group_final_i  (group_final),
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
      .cut_valid_o    (cut_valid),
      .cut_group_o    (cut_group),
      .done_valid_o   (done_valid),
      .done_group_o   (done_group),
      .done_resp_o    (done_resp),
      .skip_valid_o   (skip_valid),
      .skip_group_o   (skip_group),
      .sent_valid_o   (sent_valid),
      .sent_group_o   (sent_group),
      .holds_group_o  (pack_holds),
      .index_words_o  (index_words)
  );

  assign perf_records_o = 8'(index_words);

  // A write error marks its slot failed at once, and the slot is then handled as killed, so no new
  // request of it is presented while the report travels to rh_jobseq and its kill comes back.
  // The kill clears the mark.
  logic               fail_now;
  logic [RhSlotW-1:0] fail_slot;
  logic [RhSlots-1:0] failed_q;

  assign fail_slot = group_q[done_group].cmd.slot;
  assign fail_now = done_valid && done_resp != AxiRespOkay && group_valid(
      done_group
  ) && !group_killed[done_group] && !killing[fail_slot];

  always_comb begin
    failing = failed_q;
    if (fail_now) begin
      failing[fail_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
    end else begin
      failed_q <= failing & ~killing;
    end
  end

  // error reports, at most one new per cycle
  logic [Groups-1:0] error_pending;
  logic              error_report;
  logic [GroupW-1:0] error_group;

  always_comb begin
    error_report = 1'b0;
    error_group  = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      error_pending[g] = group_valid(GroupW'(g)) && group_q[g].error && !group_q[g].reported &&
          !kill_hit[g];
      if (error_pending[g]) begin
        error_report = 1'b1;
        error_group  = GroupW'(g);
      end
    end
  end

  // group bookkeeping
  logic head_report;
  logic head_retire;
  logic head_blocks;
  logic head_closed;
  logic cur_skip;

  // a head ready to report waits while an error report holds the port
  assign head_closed = head_valid && head_ptr_q != cur_ptr_q && head_entry.ended
                       && head_entry.bursts == '0 && !group_killed[head_group];
  assign head_report = head_closed && !error_report;
  assign head_blocks = rq_q.valid && rq_q.group == head_group || d1_q.valid && d1_q.group == head_group
                       || d2_q.valid && d2_q.group == head_group
                       || jn_q.valid && jn_q.group == head_group;
  assign head_retire = head_report || head_valid && head_ptr_q != cur_ptr_q
                       && head_entry.bursts == '0 && group_killed[head_group] && !pack_holds[head_group]
                       && !head_blocks;
  assign cur_skip = cur_valid && group_killed[cur_group];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q     <= '0;
      alloc_ptr_q <= '0;
      cur_ptr_q   <= '0;
      head_ptr_q  <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        if (kill_hit[g] || fail_now && group_q[g].cmd.slot == fail_slot) begin
          group_q[g].killed <= 1'b1;
        end
        if (kill_hit[g]) begin
          group_q[g].reported <= 1'b1;
        end
        group_q[g].bursts <= group_q[g].bursts + 5'(cut_valid && cut_group == GroupW'(g))
                             - 5'(done_valid && done_group == GroupW'(g))
                             - 5'(skip_valid && skip_group == GroupW'(g));
        group_q[g].sent <= group_q[g].sent + 5'(sent_valid && sent_group == GroupW'(g))
                           - 5'(done_valid && done_group == GroupW'(g));
      end
      if (fail_now) begin
        group_q[done_group].error <= 1'b1;
        group_q[done_group].resp  <= done_resp;
      end
      if (error_report) begin
        group_q[error_group].reported <= 1'b1;
      end
      if (first_fire) begin
        group_q[jn_q.group].started <= 1'b1;
      end
      if (step_fire && jn_q.end_marker) begin
        group_q[jn_q.group].ended <= 1'b1;
      end
      if (root_take && root_end || cur_skip) begin
        cur_ptr_q <= cur_ptr_q + 1'b1;
      end
      if (head_retire) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (cmd_valid_i && cmd_ready_o) begin
        group_q[alloc_ptr_q[GroupW-1:0]] <= '{
            killed: killing[cmd_i.slot] || failing[cmd_i.slot],
            started: 1'b0,
            ended: 1'b0,
            bursts: '0,
            sent: '0,
            error: 1'b0,
            reported: 1'b0,
            resp: '0,
            cmd: cmd_i
        };
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  always_comb begin
    rpt_valid_o  = error_report || head_report;
    rpt_o        = '0;
    rpt_o.slot   = head_entry.cmd.slot;
    rpt_o.status = StatusOk;
    if (error_report) begin
      rpt_o.slot   = group_q[error_group].cmd.slot;
      rpt_o.status = StatusBusError;
      rpt_o.detail = 24'({4'(UnitWrite), group_q[error_group].resp});
    end
  end

  // kill and quiet; a killed group holds its slot only for its own bursts granted or presented,
  // its open burst and the granule reads of its blocks, wherever it sits in the queue
  logic [ Groups-1:0] group_holds;
  logic [RhSlots-1:0] slot_held;
  logic [RhSlots-1:0] slot_held_q;

  always_comb begin
    slot_held = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_holds[g] = group_valid(GroupW'(g)) &&
          (!group_killed[g] || group_q[g].sent != '0 || pack_holds[g]);
      if (group_holds[g]) begin
        slot_held[group_q[g].cmd.slot] = 1'b1;
      end
    end
    for (int unsigned b = 0; b < Blocks; b++) begin
      if (entry_busy[b]) begin
        slot_held[entry_slot[b]] = 1'b1;
      end
    end
    if (chk_valid_o) begin
      slot_held[jn_q.slot] = 1'b1;
    end
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (free_valid_q[l]) begin
        slot_held[free_q[l].slot] = 1'b1;
      end
    end
    if (skid_valid_q) begin
      slot_held[skid_slot_q] = 1'b1;
    end
  end

  // registered for timing; a killed slot never becomes held again, so the copy is safe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_held_q <= '0;
    end else begin
      slot_held_q <= slot_held;
    end
  end

  rh_quiet_track u_quiet (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_valid_i (kill_valid_q),
      .kill_slot_i  (kill_slot_q),
      .held_i       (slot_held_q),
      // the group entries keep their own killed flags
      // verilator lint_off PINCONNECTEMPTY
      .killed_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .killing_o    (killing),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_valid_i && !root_ready_o |=> root_valid_i && $stable(
      root_recs_i
  ) && $stable(
      root_end_i
  ))
  else $error("rh_write: root block changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_valid_o && !chk_ready_i |=> chk_valid_o && $stable(
      chk_slot_o
  ) && $stable(
      chk_mask_o
  ) && $stable(
      chk_recs_o
  ) && $stable(
      chk_last_o
  ))
  else $error("rh_write: check entry changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) jn_done |-> !(chk_valid_o && !chk_ready_i))
  else $error("rh_write: join stage left with a check entry offered");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jn_q.valid && (step_fire || chk_valid_o || jn_done) |-> !entry_busy[jn_q.id])
  else $error("rh_write: block joined with granule reads outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o != '0 |-> $past(jn_arrived))
  else $error("rh_write: entries freed before the block's granules arrived");

  // a block that the request stage cannot take at the port waits in the skid register
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_valid_i && root_ready_o && !root_take && !root_drop |=> skid_valid_q && skid_recs_q == $past(
      root_recs_i
  ) && skid_slot_q == $past(
      root_slot_i
  ) && skid_end_q == $past(
      root_end_i
  ))
  else $error("rh_write: root block lost at the skid register");

  assert property (@(posedge clk_i) disable iff (!rst_ni) jn_q.valid |-> group_valid(jn_q.group))
  else $error("rh_write: block of a retired group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_take |-> root_slot == cur_entry.cmd.slot)
  else $error("rh_write: root block taken for a group of another slot");

  // a slot reported quiet has no burst outstanding or presented, no live group or block, no
  // check entry and no granule read in flight
  logic quiet_clean;

  always_comb begin
    quiet_clean = !(chk_valid_o && chk_slot_o == quiet_slot_o)
        && !(wr_req_valid_o && wr_req_o.slot == quiet_slot_o);
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_valid(
              GroupW'(g)
          ) && group_q[g].cmd.slot == quiet_slot_o &&
              (!group_killed[g] || group_q[g].sent != '0 || pack_holds[g])) begin
        quiet_clean = 1'b0;
      end
    end
    for (int unsigned b = 0; b < Blocks; b++) begin
      if (entry_busy[b] && entry_slot[b] == quiet_slot_o) quiet_clean = 1'b0;
    end
    if (rq_q.valid && !rq_killed && rq_q.slot == quiet_slot_o) quiet_clean = 1'b0;
    if (skid_valid_q && skid_slot_q == quiet_slot_o) quiet_clean = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (free_valid_o[l] && free_o[l].slot == quiet_slot_o) quiet_clean = 1'b0;
    end
    if (d1_q.valid && !group_killed[d1_q.group] && d1_q.slot == quiet_slot_o) quiet_clean = 1'b0;
    if (d2_q.valid && !group_killed[d2_q.group] && d2_q.slot == quiet_slot_o) quiet_clean = 1'b0;
    if (jn_q.valid && !jn_killed && jn_q.slot == quiet_slot_o) quiet_clean = 1'b0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_valid_o |-> quiet_clean)
  else $error("rh_write: quiet while the slot still holds a burst, a group, a block or a read");

  // the first error response of a live group is reported in the next cycle unless the registered
  // kill of its slot arrives then, and its group is killed from then on, so it never reports again
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_now
    |=> rpt_valid_o && rpt_o.status == StatusBusError && rpt_o.slot == $past(
      fail_slot
  ) || kill_valid_q && kill_slot_q == $past(
      fail_slot
  ))
  else $error("rh_write: write error not reported in the cycle after its response");

  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_q != '0 |-> !(wr_req_valid_o
      && failed_q[wr_req_o.slot] && !$past(
      wr_req_valid_o && !wr_req_ready_i
  )))
  else $error("rh_write: new request of a failed slot");

  for (genvar g = 0; g < Groups; g++) begin : gen_group_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) group_q[g].sent <= group_q[g].bursts)
    else $error("rh_write: more bursts sent than cut");

    assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid(
        GroupW'(g)
    ) && group_q[g].error |-> group_q[g].killed)
    else $error("rh_write: group with a write error still live");

    assert property (@(posedge clk_i) disable iff (!rst_ni) group_q[g].killed && group_valid(
        GroupW'(g)
    ) |=> group_q[g].killed || !group_valid(
        GroupW'(g)
    ))
    else $error("rh_write: killed group revived");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
