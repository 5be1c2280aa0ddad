module rh_write
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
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

    output logic        [2*Cfg.lanes-1:0]                    row_req_valid_o,
    output rh_row_req_t [2*Cfg.lanes-1:0]                    row_req_o,
    input  logic        [2*Cfg.lanes-1:0]                    row_gnt_i,
    input  logic        [2*Cfg.lanes-1:0][Cfg.lanes*128-1:0] row_data_i,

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
  localparam int unsigned Ports = 2 * Lanes;
  localparam int unsigned GranuleBits = 8 * RhGranuleBytes;
  localparam int unsigned LaneLog2 = $clog2(Lanes);
  localparam int unsigned GranIdxW = RhSeqW - 1;
  localparam int unsigned RecBits = 3 * GranuleBits;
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
    logic [1:0]    resp;
    rh_group_cmd_t cmd;
  } group_t;

  logic [RhSlots-1:0] killing;
  logic [RhSlots-1:0] dropping_q;
  logic [Groups-1:0] group_killed;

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
  block_t rq_q;
  block_t d1_q;
  block_t d2_q;
  block_t jn_q;
  logic [Ports-1:0] rq_got_q;
  logic [BlockW-1:0] next_id_q;

  logic rq_done;
  logic rq_adv;
  logic d1_adv;
  logic d2_adv;
  logic jn_done;
  logic root_take;
  logic root_drop;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_killed[g] = group_q[g].killed;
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
        if (killing[s]) begin
          dropping_q[s] <= 1'b1;
        end else if (cmd_valid_i && cmd_i.slot == RhSlotW'(s)) begin
          dropping_q[s] <= 1'b0;
        end
      end
    end
  end

  // root intake
  assign root_drop = root_valid_i && dropping_q[root_slot_i];
  assign root_take    = root_valid_i && !root_drop && cur_valid && !cur_entry.killed
                        && (!rq_q.valid || rq_adv);
  assign root_ready_o = root_take || root_drop;

  // row requests of the block in the request stage
  logic [Lanes-1:0][GranIdxW-1:0] rq_first_gran;
  logic [Lanes-1:0][GranIdxW-1:0] rq_last_gran;
  logic [Lanes-1:0]               rq_two_rows;
  logic [Ports-1:0]               rq_need;
  logic [      1:0]               rq_granules;
  logic                           rq_killed;

  assign rq_granules = granules_of(group_q[rq_q.group].cmd.rec_code);
  assign rq_killed   = group_killed[rq_q.group];

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      rq_first_gran[l] = rq_q.recs[l].seq[GranIdxW-1:0];
      rq_last_gran[l] = rq_first_gran[l] + GranIdxW'(rq_granules) - 1'b1;
      rq_two_rows[l]   = rq_first_gran[l][GranIdxW-1:LaneLog2] != rq_last_gran[l][GranIdxW-1:LaneLog2];
      rq_need[2*l] = rq_q.valid && !rq_q.end_marker && !rq_q.recs[l].pad;
      rq_need[2*l+1] = rq_need[2*l] && rq_two_rows[l];
      row_req_valid_o[2*l] = rq_need[2*l] && !rq_got_q[2*l] && !rq_killed;
      row_req_valid_o[2*l+1] = rq_need[2*l+1] && !rq_got_q[2*l+1] && !rq_killed;
      row_req_o[2*l].bank = rq_q.recs[l].run;
      row_req_o[2*l].row = RhRowW'(rq_first_gran[l][GranIdxW-1:LaneLog2]);
      row_req_o[2*l+1].bank = rq_q.recs[l].run;
      row_req_o[2*l+1].row = RhRowW'(rq_last_gran[l][GranIdxW-1:LaneLog2]);
    end
  end

  assign rq_done = rq_q.valid && (rq_killed || (rq_need & ~(rq_got_q | row_gnt_i)) == '0);

  // stage moves
  assign d2_adv  = d2_q.valid && (!jn_q.valid || jn_done);
  assign d1_adv  = d1_q.valid && (!d2_q.valid || d2_adv);
  assign rq_adv  = rq_done && (!d1_q.valid || d1_adv);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_q      <= '0;
      d1_q      <= '0;
      d2_q      <= '0;
      jn_q      <= '0;
      rq_got_q  <= '0;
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
      if (rq_q.valid && !rq_adv) begin
        rq_got_q <= rq_got_q | row_gnt_i;
      end
      if (root_take) begin
        rq_q.valid      <= 1'b1;
        rq_q.end_marker <= root_end_i;
        rq_q.slot       <= root_slot_i;
        rq_q.group      <= cur_group;
        rq_q.id         <= next_id_q;
        rq_q.recs       <= root_recs_i;
        rq_got_q        <= '0;
        next_id_q       <= next_id_q + 1'b1;
      end
    end
  end

  // row data arrives two cycles after the grant
  logic [RhRowLatency-1:0][ Ports-1:0]               gnt_pipe_q;
  logic [RhRowLatency-1:0][BlockW-1:0]               id_pipe_q;
  logic [      Blocks-1:0][ Lanes-1:0][LaneLog2-1:0] offset_q;
  logic [      Blocks-1:0][ Lanes-1:0][ RecBits-1:0] rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_pipe_q <= '0;
      id_pipe_q  <= '0;
    end else begin
      gnt_pipe_q[0] <= rq_q.valid ? row_gnt_i & row_req_valid_o : '0;
      id_pipe_q[0]  <= rq_q.id;
      for (int unsigned d = 1; d < RhRowLatency; d++) begin
        gnt_pipe_q[d] <= gnt_pipe_q[d-1];
        id_pipe_q[d]  <= id_pipe_q[d-1];
      end
    end
  end

  // Record granule g of a lane sits at granule offset + g of its first row, or past the row's
  // end in the second row. Each granule is written once from its own row, so nothing is cleared
  // and the granules a record does not use keep stale bytes that no output reads.
  localparam int unsigned RecGranules = RecBits / GranuleBits;

  logic [BlockW-1:0] arrive_id;
  logic [ Ports-1:0] arrive_gnt;

  assign arrive_id  = id_pipe_q[RhRowLatency-1];
  assign arrive_gnt = gnt_pipe_q[RhRowLatency-1];

  logic [Lanes-1:0][RecGranules-1:0][GranuleBits-1:0] arrive_gran;
  logic [Lanes-1:0][RecGranules-1:0]                  arrive_write;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned g = 0; g < RecGranules; g++) begin
        arrive_gran[l][g]  = '0;
        arrive_write[l][g] = 1'b0;
        for (int unsigned o = 0; o < Lanes; o++) begin
          if (32'(offset_q[arrive_id][l]) == o) begin
            if (o + g < Lanes) begin
              arrive_gran[l][g]  = row_data_i[2*l][GranuleBits*(o+g)+:GranuleBits];
              arrive_write[l][g] = arrive_gnt[2*l];
            end else begin
              arrive_gran[l][g]  = row_data_i[2*l+1][GranuleBits*(o+g-Lanes)+:GranuleBits];
              arrive_write[l][g] = arrive_gnt[2*l+1];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_take) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        offset_q[next_id_q][l] <= root_recs_i[l].seq[LaneLog2-1:0];
      end
    end
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned g = 0; g < RecGranules; g++) begin
        if (arrive_write[l][g]) begin
          rec_q[arrive_id][l][GranuleBits*g+:GranuleBits] <= arrive_gran[l][g];
        end
      end
    end
  end

  // join stage
  logic                                          jn_killed;
  logic                                          jn_final;
  logic       [                1:0]              jn_granules;
  logic       [          Lanes-1:0]              jn_real;
  logic       [$clog2(Lanes+1)-1:0]              jn_count;
  logic       [          StepW-1:0]              jn_step_q;
  logic       [          StepW-1:0]              jn_last_step;
  logic       [          Lanes-1:0][RecBits-1:0] jn_rec;
  rh_joined_t [          Lanes-1:0]              jn_joined;

  assign jn_entry    = group_q[jn_q.group];
  assign jn_killed   = group_killed[jn_q.group];
  assign jn_final    = jn_entry.cmd.final_pass;
  assign jn_granules = granules_of(jn_entry.cmd.rec_code);
  assign jn_rec      = rec_q[jn_q.id];

  // real records in lane order, packed to the front
  logic [Lanes-1:0][LaneLog2-1:0] jn_order;

  always_comb begin
    jn_count = '0;
    jn_order = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      jn_real[l] = !jn_q.end_marker && !jn_q.recs[l].pad;
      if (jn_real[l]) begin
        jn_order[jn_count[LaneLog2-1:0]] = LaneLog2'(l);
      end
      jn_count = jn_count + jn_real[l];
    end
  end

  // key bytes below key_len, then the little-endian index after the key field; pads stay zero
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      jn_joined[l] = '0;
      for (int unsigned b = 0; b < RhKeyBytes; b++) begin
        if (jn_real[l] && b < 32'(jn_entry.cmd.key_len)) begin
          jn_joined[l].key[RhKeyW-1-8*b-:8] = jn_rec[l][8*b+:8];
        end
      end
      if (jn_real[l]) begin
        case (jn_entry.cmd.rec_code)
          2'd1: jn_joined[l].index = jn_rec[l][8*24+:32];
          2'd2: jn_joined[l].index = jn_rec[l][8*40+:32];
          default: jn_joined[l].index = jn_rec[l][8*8+:32];
        endcase
      end
    end
  end

  // granule j of a step is granule step * lanes + j of the records in order; the record and its
  // granule come from a table over the step and the record size, then one select takes the data
  logic [Lanes-1:0]               step_used;
  logic [Lanes-1:0][LaneLog2-1:0] step_lane;
  logic [Lanes-1:0][         1:0] step_gran;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      step_used[j] = 1'b0;
      step_lane[j] = '0;
      step_gran[j] = '0;
      for (int unsigned r = 1; r <= 3; r++) begin
        for (int unsigned k = 0; k < 3; k++) begin
          if (32'(jn_granules) == r && 32'(jn_step_q) == k && (k * Lanes + j) / r < Lanes) begin
            step_used[j] = 1'b1;
            step_lane[j] = jn_order[(k*Lanes+j)/r];
            step_gran[j] = 2'((k * Lanes + j) % r);
          end
        end
      end
    end
  end

  // words of one step; real records sit in the low lanes of a root block
  logic [     Words-1:0][31:0] step_words;
  logic [WordCountW-1:0]       step_count;
  logic [    GranIdxW:0]       total_granules;
  logic [    GranIdxW:0]       done_granules;

  always_comb begin
    total_granules = (GranIdxW + 1)'(jn_count) * (GranIdxW + 1)'(jn_granules);
    done_granules  = (GranIdxW + 1)'(jn_step_q) << LaneLog2;
    jn_last_step   = '0;
    if (!jn_final && total_granules > (GranIdxW + 1)'(Lanes)) begin
      jn_last_step = total_granules > (GranIdxW + 1)'(2 * Lanes) ? 2'd2 : 2'd1;
    end
    step_words = '0;
    step_count = '0;
    if (jn_final) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        step_words[l] = jn_joined[jn_order[l]].index;
      end
      step_count = WordCountW'(jn_count);
    end else begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (step_used[j]) begin
          step_words[4*j+:4] = jn_rec[step_lane[j]][GranuleBits*32'(step_gran[j])+:GranuleBits];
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
  // or with its step, and an offer already made stays up through a kill of its slot.
  logic chk_fire;
  logic chk_done_q;
  logic chk_waiting_q;

  assign jn_live = jn_q.valid && !jn_killed;
  assign chk_valid_o = jn_q.valid && jn_final && !chk_done_q && (!jn_killed || chk_waiting_q);
  assign chk_fire = chk_valid_o && chk_ready_i;
  assign step_valid = jn_live && (!jn_final || chk_done_q || chk_fire);
  assign step_fire = step_valid && step_ready;
  assign jn_done     = jn_q.valid && (jn_killed ? !chk_waiting_q || chk_ready_i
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

  // frees leave with the first step
  logic first_fire;

  assign first_fire = step_fire && jn_step_q == '0;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      free_valid_o[l]   = first_fire && jn_real[l];
      free_o[l].slot    = jn_q.slot;
      free_o[l].bank    = jn_q.recs[l].run;
      free_o[l].seq_end = jn_q.recs[l].seq + RhSeqW'(jn_granules);
    end
  end

  assign chk_slot_o     = jn_q.slot;
  assign chk_mask_o     = jn_real;
  assign chk_recs_o     = jn_joined;
  assign chk_last_o     = jn_q.end_marker;
  assign perf_records_o = first_fire && jn_final ? 8'(jn_count) : '0;

  // packer and bursts
  logic              cut_valid;
  logic [GroupW-1:0] cut_group;
  logic              done_valid;
  logic [GroupW-1:0] done_group;
  logic [       1:0] done_resp;
  logic              skip_valid;
  logic [GroupW-1:0] skip_group;
  logic              sent_valid;
  logic [GroupW-1:0] sent_group;
  logic [Groups-1:0] pack_holds;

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
      .holds_group_o  (pack_holds)
  );

  // group bookkeeping
  logic head_report;
  logic head_retire;
  logic head_blocks;
  logic cur_skip;

  assign head_report = head_valid && head_ptr_q != cur_ptr_q && head_entry.ended
                       && head_entry.bursts == '0 && !head_entry.killed;
  assign head_blocks = rq_q.valid && rq_q.group == head_group || d1_q.valid && d1_q.group == head_group
                       || d2_q.valid && d2_q.group == head_group
                       || jn_q.valid && jn_q.group == head_group;
  assign head_retire = head_report || head_valid && head_ptr_q != cur_ptr_q
                       && head_entry.bursts == '0 && head_entry.killed && !pack_holds[head_group]
                       && !head_blocks;
  assign cur_skip = cur_valid && cur_entry.killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q     <= '0;
      alloc_ptr_q <= '0;
      cur_ptr_q   <= '0;
      head_ptr_q  <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        if (kill_valid_i && group_q[g].cmd.slot == kill_slot_i) begin
          group_q[g].killed <= 1'b1;
        end
        group_q[g].bursts <= group_q[g].bursts + 5'(cut_valid && cut_group == GroupW'(g))
                             - 5'(done_valid && done_group == GroupW'(g))
                             - 5'(skip_valid && skip_group == GroupW'(g));
        group_q[g].sent <= group_q[g].sent + 5'(sent_valid && sent_group == GroupW'(g))
                           - 5'(done_valid && done_group == GroupW'(g));
        if (done_valid && done_group == GroupW'(g) && done_resp != AxiRespOkay && !group_q[g].error) begin
          group_q[g].error <= 1'b1;
          group_q[g].resp  <= done_resp;
        end
      end
      if (first_fire) begin
        group_q[jn_q.group].started <= 1'b1;
      end
      if (step_fire && jn_q.end_marker) begin
        group_q[jn_q.group].ended <= 1'b1;
      end
      if (root_take && root_end_i || cur_skip) begin
        cur_ptr_q <= cur_ptr_q + 1'b1;
      end
      if (head_retire) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (cmd_valid_i && cmd_ready_o) begin
        group_q[alloc_ptr_q[GroupW-1:0]] <= '{
            killed: killing[cmd_i.slot],
            started: 1'b0,
            ended: 1'b0,
            bursts: '0,
            sent: '0,
            error: 1'b0,
            resp: '0,
            cmd: cmd_i
        };
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  always_comb begin
    rpt_valid_o  = head_report;
    rpt_o        = '0;
    rpt_o.slot   = head_entry.cmd.slot;
    rpt_o.status = StatusOk;
    if (head_entry.error) begin
      rpt_o.status = StatusBusError;
      rpt_o.detail = 24'({4'(UnitWrite), head_entry.resp});
    end
  end

  // kill and quiet; a killed group holds its slot only for its own bursts granted or presented
  // and its open burst, wherever it sits in the queue
  logic [ Groups-1:0] group_holds;
  logic [RhSlots-1:0] slot_held;
  logic [RhSlots-1:0] slot_held_q;

  always_comb begin
    slot_held = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_holds[g] = group_valid(GroupW'(g)) &&
          (!group_q[g].killed || group_q[g].sent != '0 || pack_holds[g]);
      if (group_holds[g]) begin
        slot_held[group_q[g].cmd.slot] = 1'b1;
      end
    end
    if (chk_valid_o) begin
      slot_held[jn_q.slot] = 1'b1;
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
      .kill_valid_i (kill_valid_i),
      .kill_slot_i  (kill_slot_i),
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

  assert property (@(posedge clk_i) disable iff (!rst_ni) (row_gnt_i & ~row_req_valid_o) == '0)
  else $error("rh_write: grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) jn_q.valid |-> group_valid(jn_q.group))
  else $error("rh_write: block of a retired group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_take |-> root_slot_i == cur_entry.cmd.slot)
  else $error("rh_write: root block taken for a group of another slot");

  // a slot reported quiet has no burst outstanding or presented, no live group or block and no
  // check entry
  logic quiet_clean;

  always_comb begin
    quiet_clean = !(chk_valid_o && chk_slot_o == quiet_slot_o)
        && !(wr_req_valid_o && wr_req_o.slot == quiet_slot_o);
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_valid(
              GroupW'(g)
          ) && group_q[g].cmd.slot == quiet_slot_o &&
              (!group_q[g].killed || group_q[g].sent != '0 || pack_holds[g])) begin
        quiet_clean = 1'b0;
      end
    end
    if (rq_q.valid && !rq_killed && rq_q.slot == quiet_slot_o) quiet_clean = 1'b0;
    if (d1_q.valid && !group_killed[d1_q.group] && d1_q.slot == quiet_slot_o) quiet_clean = 1'b0;
    if (d2_q.valid && !group_killed[d2_q.group] && d2_q.slot == quiet_slot_o) quiet_clean = 1'b0;
    if (jn_q.valid && !jn_killed && jn_q.slot == quiet_slot_o) quiet_clean = 1'b0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_valid_o |-> quiet_clean)
  else $error("rh_write: quiet while the slot still holds a burst, a group or a block");

  for (genvar g = 0; g < Groups; g++) begin : gen_group_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) group_q[g].sent <= group_q[g].bursts)
    else $error("rh_write: more bursts sent than cut");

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
