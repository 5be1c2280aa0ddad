module tb_rh_fetch;
  import rh_pkg::*;

  parameter int unsigned FanIn = 8;
  parameter int unsigned Lanes = 4;
  parameter int unsigned Scenario = 0;
  parameter int unsigned Seed = 1;

  localparam rh_cfg_t Cfg = '{fan_in: FanIn, lanes: Lanes, max_key: 40};
  localparam int unsigned BeatBytes = Lanes * 16;
  localparam int unsigned BeatBits = Lanes * 128;
  localparam int unsigned Rows = 4096 / BeatBytes;
  localparam int unsigned MaxBeats = 1024 / BeatBytes;
  localparam int unsigned Levels = $clog2(FanIn);
  localparam int unsigned HoldCap = 2 * Lanes;
  localparam int unsigned WatchdogCycles = 400000;

  // scenarios
  localparam int unsigned ScenarioRandom = 0;
  localparam int unsigned ScenarioOneSmallRun = 1;
  localparam int unsigned ScenarioBusError = 2;
  localparam int unsigned ScenarioKill = 3;
  localparam int unsigned ScenarioKillBehind = 4;
  localparam int unsigned ScenarioGranuleMap = 5;
  localparam int unsigned ScenarioPortPriority = 6;
  localparam int unsigned ScenarioGrantCases = 7;
  localparam int unsigned ScenarioKillHeld = 8;
  localparam int unsigned ScenarioBusErrorHead = 9;
  localparam bit FullRate = Scenario == ScenarioGranuleMap || Scenario == ScenarioPortPriority;

  // Read errors. One beat of the error group gets SLVERR: in the head group with more of its beats
  // to come, or in group 1 while the head group still has beats to come. The bench kills the slot
  // ErrorKillDelay cycles after the report, later than rh_jobseq would, so that the unit must stop
  // issuing for the slot on its own.
  localparam bit BusError = Scenario == ScenarioBusError || Scenario == ScenarioBusErrorHead;
  localparam longint unsigned ErrorKillDelay = 20;

  // Record queue fill, after the small run. The last leaf gets empty runs in three groups, and it is
  // held back while their end markers fill its output stage, so that no row leaves its record queue.
  // The fourth group gives it a run of 16-byte records as long as its stream buffer.
  localparam bit QueueFill = Scenario == ScenarioOneSmallRun;

  // Killed bursts held by the memory. At the kill, the memory holds every burst of the killed group
  // for HoldCycles, and the bursts behind them on the same AXI ID wait too. The quiet must come
  // within QuietBound cycles of the kill, and the group that reuses the slot must read exactly.
  localparam bit KillHeld = Scenario == ScenarioKillHeld;
  localparam bit KillAhead = Scenario == ScenarioKillBehind || KillHeld;
  localparam longint unsigned HoldCycles = 20000;
  localparam longint unsigned QuietBound = 4;
  localparam int unsigned FillFirst = 1;
  localparam int unsigned FillGroup = FillFirst + 3;
  localparam int unsigned FillLeaf = FanIn - 1;
  localparam int unsigned FillCycles = 100000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  // dut ports
  logic                                                       cmd_valid_i;
  logic                                                       cmd_ready_o;
  rh_group_cmd_t                                              cmd_i;
  logic                                                       rd_req_valid_o;
  logic                                                       rd_req_ready_i;
  rh_mem_req_t                                                rd_req_o;
  logic                                                       rd_rsp_valid_i;
  rh_rd_rsp_t                                                 rd_rsp_i;
  logic            [         BeatBits-1:0]                    rd_data_i;
  logic            [            FanIn-1:0]                    leaf_valid_o;
  logic            [            FanIn-1:0]                    leaf_ready_i;
  logic            [            FanIn-1:0]                    leaf_end_o;
  logic            [            FanIn-1:0][      RhSlotW-1:0] leaf_slot_o;
  rh_tree_rec_t    [            FanIn-1:0][        Lanes-1:0] leaf_recs_o;
  logic            [RhEngineWordPorts-1:0]                    word_req_valid_i;
  rh_word_req_t    [RhEngineWordPorts-1:0]                    word_req_i;
  rh_word_credit_t [RhEngineWordPorts-1:0]                    word_credit_o;
  logic            [RhEngineWordPorts-1:0]                    word_rsp_valid_o;
  rh_word_rsp_t    [RhEngineWordPorts-1:0]                    word_rsp_o;
  logic            [            Lanes-1:0]                    granule_req_valid_i;
  rh_granule_req_t [            Lanes-1:0]                    granule_req_i;
  logic            [            Lanes-1:0][RhWordCreditW-1:0] granule_credit_o;
  logic            [            Lanes-1:0]                    granule_rsp_valid_o;
  logic            [            Lanes-1:0][            127:0] granule_rsp_o;
  logic            [            Lanes-1:0]                    free_valid_i;
  rh_free_t        [            Lanes-1:0]                    free_i;
  logic                                                       rpt_valid_o;
  rh_report_t                                                 rpt_o;
  logic                                                       kill_valid;
  logic            [          RhSlotW-1:0]                    kill_slot;
  // the leaves act on the kill in its own cycle
  localparam int unsigned KillLatency = 0;
  logic               kill_seen_valid;
  logic [RhSlotW-1:0] kill_seen_slot;

  assign kill_seen_valid = kill_valid;
  assign kill_seen_slot  = kill_slot;
  logic               quiet_valid;
  logic [RhSlotW-1:0] quiet_slot;

  rh_fetch #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready_o),
      .cmd_i              (cmd_i),
      .rd_req_valid_o     (rd_req_valid_o),
      .rd_req_ready_i     (rd_req_ready_i),
      .rd_req_o           (rd_req_o),
      .rd_rsp_valid_i     (rd_rsp_valid_i),
      .rd_rsp_i           (rd_rsp_i),
      .rd_data_i          (rd_data_i),
      .leaf_valid_o       (leaf_valid_o),
      .leaf_ready_i       (leaf_ready_i),
      .leaf_end_o         (leaf_end_o),
      .leaf_slot_o        (leaf_slot_o),
      .leaf_recs_o        (leaf_recs_o),
      .word_req_valid_i   (word_req_valid_i),
      .word_req_i         (word_req_i),
      .word_credit_o      (word_credit_o),
      .word_rsp_valid_o   (word_rsp_valid_o),
      .word_rsp_o         (word_rsp_o),
      .granule_req_valid_i(granule_req_valid_i),
      .granule_req_i      (granule_req_i),
      .granule_credit_o   (granule_credit_o),
      .granule_rsp_valid_o(granule_rsp_valid_o),
      .granule_rsp_o      (granule_rsp_o),
      .free_valid_i       (free_valid_i),
      .free_i             (free_i),
      .rpt_valid_o        (rpt_valid_o),
      .rpt_o              (rpt_o),
      .kill_valid_i       (kill_valid),
      .kill_slot_i        (kill_slot),
      .quiet_valid_o      (quiet_valid),
      .quiet_slot_o       (quiet_slot)
  );

  // memory model
  byte unsigned mem[longint unsigned];

  function automatic byte unsigned mem_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'(addr * 7 + 3);
  endfunction

  // groups and the expected leaf streams
  typedef struct {
    rh_group_cmd_t   cmd;
    int unsigned     rec_bytes;
    bit              killed;
    bit              after_quiet;
    bit              error_sent;
    longint unsigned error_cycle;
    bit              error_reported;
    longint unsigned error_report_cycle;
  } group_t;

  typedef struct {
    int unsigned            group;
    bit                     end_marker;
    bit [Lanes-1:0]         pad;
    logic [Lanes-1:0][63:0] prefix;
    logic [Lanes-1:0][8:0]  seq;
    longint unsigned        addr[Lanes];
  } block_t;

  typedef struct {
    int unsigned     group;
    longint unsigned addr;
    longint unsigned beats;
  } run_t;

  group_t groups[$];
  int unsigned merge_group = 0;
  int unsigned kill_group = Scenario == ScenarioBusErrorHead ? 0 : KillAhead || BusError ? 1 : 2;
  bit kill_done = 1'b0;
  longint unsigned kill_cycle = 0;
  int unsigned quiet_pulses = 0;
  longint unsigned quiet_cycle = 0;
  int unsigned reports_at_kill = 0;
  bit kill_slot_reused = 1'b0;
  block_t expect_blocks[FanIn][$];
  // the killed run's beats in each leaf, and those requested, which place the later runs
  longint unsigned kill_run_beats[FanIn];
  longint unsigned kill_requested[FanIn];
  run_t leaf_runs[FanIn][$];
  longint unsigned leaf_granule[FanIn];
  longint unsigned run_requested[FanIn];

  function automatic int unsigned granules_of(int unsigned rec_bytes);
    return rec_bytes / 16;
  endfunction

  // a run's records are written to memory with ascending keys
  task automatic add_group(int unsigned slot, int unsigned runs, int unsigned run_log2,
                           int unsigned last_count, int unsigned rec_bytes, longint unsigned base,
                           bit small_first);
    group_t          g;
    int unsigned     gi;
    longint unsigned run_bytes;
    gi                   = groups.size();
    g.cmd                = '0;
    g.cmd.slot           = RhSlotW'(slot);
    g.cmd.src_base       = RhAddrW'(base);
    g.cmd.run_log2       = RhRunLog2W'(run_log2);
    g.cmd.runs           = (RhRunW + 1)'(runs);
    g.cmd.last_count     = RhCountW'(last_count);
    g.cmd.total          = RhCountW'((runs - 1) * (1 << run_log2) + last_count);
    g.cmd.rec_code       = 2'(rec_bytes / 16 - 1);
    g.cmd.key_len        = 6'(rec_bytes == 16 ? 8 : rec_bytes == 32 ? 24 : 40);
    g.rec_bytes          = rec_bytes;
    g.killed             = 1'b0;
    g.after_quiet        = 1'b0;
    g.error_sent         = 1'b0;
    g.error_cycle        = 0;
    g.error_reported     = 1'b0;
    g.error_report_cycle = 0;
    groups.push_back(g);
    run_bytes = longint'(rec_bytes) << run_log2;
    for (int unsigned i = 0; i < FanIn; i++) begin
      int unsigned count;
      longint unsigned key;
      longint unsigned addr;
      longint unsigned beats;
      count = i + 1 < runs ? (1 << run_log2) : i + 1 == runs ? last_count : 0;
      addr = base + longint'(i) * run_bytes;
      beats = (longint'(count) * rec_bytes + BeatBytes - 1) / BeatBytes;
      key   = small_first && i == 0 ? 64'h0 : small_first ? 64'h4000_0000_0000_0000 : {$urandom, $urandom} >> 4;
      for (int unsigned k = 0; k < count; k++) begin
        key = key + 64'($urandom_range(0, 3));
        for (int unsigned b = 0; b < 8; b++) begin
          mem[addr+k*rec_bytes+b] = key[63-8*b-:8];
        end
        for (int unsigned b = 8; b < rec_bytes; b++) begin
          mem[addr+k*rec_bytes+b] = 8'($urandom);
        end
      end
      if (count != 0) begin
        leaf_runs[i].push_back('{group: gi, addr: addr, beats: beats});
      end
      for (int unsigned k = 0; k < count; k += Lanes) begin
        block_t blk;
        blk.group      = gi;
        blk.end_marker = 1'b0;
        blk.pad        = '0;
        blk.prefix     = '0;
        blk.seq        = '0;
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (k + l < count) begin
            for (int unsigned b = 0; b < 8; b++) begin
              blk.prefix[l][63-8*b-:8] = mem[addr+(k+l)*rec_bytes+b];
            end
            blk.seq[l]  = 9'(leaf_granule[i] + (k + l) * granules_of(rec_bytes));
            blk.addr[l] = addr + (k + l) * rec_bytes;
          end else begin
            blk.pad[l] = 1'b1;
          end
        end
        expect_blocks[i].push_back(blk);
      end
      begin
        block_t blk;
        blk.group      = gi;
        blk.end_marker = 1'b1;
        blk.pad        = '0;
        blk.prefix     = '0;
        blk.seq        = '0;
        expect_blocks[i].push_back(blk);
      end
      if (gi == kill_group) kill_run_beats[i] = beats;
      leaf_granule[i] += beats * Lanes;
    end
  endtask

  // command driver
  int unsigned   cmd_next = 0;
  bit            sweep_active = 1'b0;
  bit            sweep_cmd_valid = 1'b0;
  rh_group_cmd_t sweep_cmd;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_i <= 1'b0;
    end else begin
      if (cmd_valid_i && cmd_ready_o && !sweep_active) begin
        if (cmd_next > kill_group && cmd_i.slot == groups[kill_group].cmd.slot)
          kill_slot_reused = 1'b1;
        cmd_next++;
      end
      if (sweep_active) begin
        cmd_valid_i <= sweep_cmd_valid;
        cmd_i       <= sweep_cmd;
      end else if (!(cmd_valid_i && !cmd_ready_o)) begin
        if (cmd_next < groups.size() && !(groups[cmd_next].after_quiet && quiet_pulses == 0)
            && $urandom_range(
                0, 3
            ) != 0) begin
          cmd_valid_i <= 1'b1;
          cmd_i       <= groups[cmd_next].cmd;
        end else begin
          cmd_valid_i <= 1'b0;
        end
      end
    end
  end

  // read requests and responses
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned ready_at;
    int unsigned     group;
  } burst_t;

  burst_t          tag_queue             [FanIn] [$];
  longint unsigned cycle = 0;
  int unsigned     in_flight = 0;
  int unsigned     prefetch_reads = 0;
  int unsigned     max_in_flight = 0;
  int unsigned     group_beats_left      [    $];
  int unsigned     group_beats_done      [    $];
  int unsigned     errors = 0;
  int unsigned     late_errors = 0;
  int unsigned     fill_beats = 0;
  bit              fill_hold = 1'b0;
  bit              fill_reached = 1'b0;
  bit              fill_released = 1'b0;
  longint unsigned fill_start = 0;
  longint unsigned fill_full_at = 0;
  int unsigned     held_at_kill = 0;
  int unsigned     reuse_behind_held = 0;
  longint unsigned kill_seen_cycle = 0;
  longint unsigned held_release = 0;

  // bursts of the killed group not yet answered
  function automatic int unsigned held_left();
    int unsigned count;
    count = 0;
    for (int unsigned t = 0; t < FanIn; t++) begin
      foreach (tag_queue[t][k]) if (tag_queue[t][k].group == kill_group) count++;
    end
    return count;
  endfunction

  task automatic fail(string msg);
    $display("FAIL %0t: %s", $time, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // A request of the error group's slot is first presented at most two cycles after the error beat.
  bit          req_held = 1'b0;
  int unsigned error_slot_requests = 0;

  always @(posedge clk_i) begin
    if (rst_ni && BusError && rd_req_valid_o && !req_held && groups[kill_group].error_sent
        && !kill_slot_reused && rd_req_o.slot == groups[kill_group].cmd.slot
        && cycle > groups[kill_group].error_cycle) begin
      error_slot_requests++;
      if (cycle > groups[kill_group].error_cycle + 2)
        fail($sformatf(
             "read request of slot %0d first presented %0d cycles after its error beat",
             rd_req_o.slot,
             cycle - groups[kill_group].error_cycle
             ));
    end
    req_held = rst_ni && rd_req_valid_o && !rd_req_ready_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      rd_req_ready_i <= 1'b0;
      rd_rsp_valid_i <= 1'b0;
    end else begin
      // accept a request
      if (rd_req_valid_o && rd_req_ready_i) begin
        burst_t b;
        int unsigned leaf;
        longint unsigned addr;
        leaf = int'(rd_req_o.tag);
        addr = longint'(rd_req_o.addr);
        if (leaf >= FanIn) fail($sformatf("tag %0d out of range", leaf));
        if (addr % BeatBytes != 0) fail("unaligned read");
        if (int'(rd_req_o.len) + 1 > MaxBeats) fail("burst over 1 KiB");
        if ((addr % 4096) + (longint'(rd_req_o.len) + 1) * BeatBytes > 4096)
          fail("burst crosses 4 KiB");
        while (leaf_runs[leaf].size() != 0 && groups[leaf_runs[leaf][0].group].killed
               && addr != leaf_runs[leaf][0].addr + run_requested[leaf] * BeatBytes) begin
          void'(leaf_runs[leaf].pop_front());
          run_requested[leaf] = 0;
        end
        if (kill_done && cycle > kill_cycle + 2 && !kill_slot_reused
            && rd_req_o.slot == groups[kill_group].cmd.slot)
          fail("read request of a killed slot");
        if (leaf_runs[leaf].size() == 0) begin
          fail($sformatf("read for leaf %0d without a run", leaf));
        end else begin
          run_t r;
          r = leaf_runs[leaf][0];
          if (addr != r.addr + run_requested[leaf] * BeatBytes)
            fail($sformatf(
                 "leaf %0d read at %h, expected %h",
                 leaf,
                 addr,
                 r.addr + run_requested[leaf] * BeatBytes
                 ));
          run_requested[leaf] += longint'(rd_req_o.len) + 1;
          if (run_requested[leaf] > r.beats) fail($sformatf("leaf %0d reads past its run", leaf));
          b.group = r.group;
          if (r.group == kill_group) kill_requested[leaf] += longint'(rd_req_o.len) + 1;
          if (run_requested[leaf] >= r.beats) begin
            void'(leaf_runs[leaf].pop_front());
            run_requested[leaf] = 0;
          end
        end
        if (groups[b.group].cmd.slot != rd_req_o.slot) fail("request slot differs from its group");
        // the slot is part of the AXI ID, so one leaf never has bursts of two slots in flight
        foreach (tag_queue[leaf][k])
        if (groups[tag_queue[leaf][k].group].cmd.slot != rd_req_o.slot)
          fail($sformatf(
               "leaf %0d reads for slot %0d with a burst of another slot in flight",
               leaf,
               rd_req_o.slot
               ));
        b.addr = addr;
        b.beats = int'(rd_req_o.len) + 1;
        b.sent = 0;
        b.ready_at = cycle + longint'($urandom_range(2, Scenario == ScenarioOneSmallRun ? 40 : 80));
        // the burst issued in the cycle of the kill is held as well
        if (KillHeld && kill_done && b.group == kill_group) b.ready_at = kill_cycle + HoldCycles;
        if (KillHeld && b.group == kill_group + 1) begin
          foreach (tag_queue[leaf][k])
          if (tag_queue[leaf][k].group == kill_group) begin
            reuse_behind_held++;
            break;
          end
        end
        tag_queue[leaf].push_back(b);
        if (b.group > merge_group) prefetch_reads++;
        group_beats_left[b.group] += b.beats;
        in_flight++;
        if (in_flight > max_in_flight) max_in_flight = in_flight;
        if (in_flight > RhRdBursts) fail("more than 32 bursts in flight");
      end
      rd_req_ready_i <= $urandom_range(0, 3) != 0;

      // send one beat of a random ready burst, interleaving tags
      rd_rsp_valid_i <= 1'b0;
      if ($urandom_range(0, 7) != 0) begin
        int unsigned candidates[$];
        candidates.delete();
        for (int unsigned t = 0; t < FanIn; t++) begin
          if (tag_queue[t].size() != 0 && tag_queue[t][0].ready_at <= cycle)
            candidates.push_back(t);
        end
        if (candidates.size() != 0) begin
          int unsigned t;
          burst_t b;
          logic [BeatBits-1:0] data;
          bit error_beat;
          t = candidates[$urandom_range(0, candidates.size()-1)];
          b = tag_queue[t][0];
          for (int unsigned j = 0; j < BeatBytes; j++) begin
            data[8*j+:8] = mem_byte(b.addr + longint'(b.sent) * BeatBytes + j);
          end
          if (t == FillLeaf && b.group == FillGroup) fill_beats++;
          if (KillHeld && b.group == kill_group) held_release = cycle;

          // the error beat, and late beats of a killed group, which must never be reported
          error_beat = 1'b0;
          if (BusError && b.group == kill_group && !groups[b.group].error_sent
              && (b.group == 0 ? group_beats_left[0] > 1 : group_beats_left[0] != 0)) begin
            error_beat = 1'b1;
            groups[b.group].error_sent = 1'b1;
            groups[b.group].error_cycle = cycle + 1;
          end
          if (kill_done && b.group == kill_group && cycle > kill_cycle) begin
            error_beat = 1'b1;
            late_errors++;
          end

          rd_rsp_valid_i <= 1'b1;
          rd_rsp_i.tag   <= RhTagW'(t);
          rd_rsp_i.resp  <= error_beat ? AxiRespSlverr : AxiRespOkay;
          rd_rsp_i.last  <= b.sent + 1 == b.beats;
          rd_data_i      <= data;
          group_beats_left[b.group]--;
          group_beats_done[b.group]++;
          tag_queue[t][0].sent++;
          if (b.sent + 1 == b.beats) begin
            void'(tag_queue[t].pop_front());
            in_flight--;
          end
        end
      end
    end
  end

  // merge consumer: holds at most HoldCap records per leaf, like the tree's input queues
  typedef struct {
    int unsigned leaf;
    logic [63:0] prefix;
    logic [8:0] seq;
    int unsigned group;
    longint unsigned addr;
  } rec_t;

  rec_t            hold               [FanIn] [$];
  int unsigned     leaf_group         [FanIn];
  rec_t            write_queue        [    $];
  longint unsigned records_merged = 0;

  function automatic bit rec_less(rec_t a, rec_t b);
    if (a.prefix != b.prefix) return a.prefix < b.prefix;
    if (a.leaf != b.leaf) return a.leaf < b.leaf;
    return a.seq < b.seq;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      leaf_ready_i <= '0;
    end else begin
      // blocks taken this cycle
      for (int unsigned i = 0; i < FanIn; i++) begin
        if (leaf_valid_o[i] && kill_done && cycle > kill_cycle + 1 && !kill_slot_reused
            && leaf_slot_o[i] == groups[kill_group].cmd.slot) begin
          fail($sformatf("leaf %0d offers a block of the killed slot", i));
        end
        if (leaf_valid_o[i] && leaf_ready_i[i] && kill_done && !kill_slot_reused
            && leaf_slot_o[i] == groups[kill_group].cmd.slot) begin
          // taken in the cycle of the kill
        end else if (leaf_valid_o[i] && leaf_ready_i[i]) begin
          block_t want;
          if (expect_blocks[i].size() == 0) begin
            fail($sformatf("leaf %0d gave an unexpected block", i));
          end else begin
            want = expect_blocks[i].pop_front();
            // a killed run reserves only the rows it requested, so the later runs start earlier
            if (kill_done && want.group > kill_group) begin
              for (int unsigned l = 0; l < Lanes; l++) begin
                want.seq[l] = 9'(int'(want.seq[l]) - int'(kill_run_beats[i] - kill_requested[i]) * Lanes);
              end
            end
            if (leaf_end_o[i] != want.end_marker)
              fail($sformatf(
                   "leaf %0d group %0d: end marker %0d, expected %0d",
                   i,
                   want.group,
                   leaf_end_o[i],
                   want.end_marker
                   ));
            if (leaf_slot_o[i] != groups[want.group].cmd.slot)
              fail(
                  $sformatf(
                  "leaf %0d: slot %0d, expected %0d", i, leaf_slot_o[i], groups[want.group].cmd.slot
                  ));
            if (!want.end_marker) begin
              for (int unsigned l = 0; l < Lanes; l++) begin
                rh_tree_rec_t got;
                got = leaf_recs_o[i][l];
                if (got.pad != want.pad[l]) begin
                  fail($sformatf(
                       "leaf %0d lane %0d: pad %0d, expected %0d", i, l, got.pad, want.pad[l]));
                end else if (!got.pad) begin
                  if (got.prefix != want.prefix[l] || got.seq != want.seq[l] || got.run != RhRunW'(i))
                    fail($sformatf(
                         "leaf %0d lane %0d: record %h/%0d/%0d, expected %h/%0d",
                         i,
                         l,
                         got.prefix,
                         got.seq,
                         got.run,
                         want.prefix[l],
                         want.seq[l]
                         ));
                  hold[i].push_back('{leaf: i, prefix: got.prefix, seq: got.seq,
                                    group: want.group, addr: want.addr[l]});
                end
              end
            end else begin
              leaf_group[i]++;
              while (leaf_group[i] < groups.size() && groups[leaf_group[i]].killed) leaf_group[i]++;
            end
          end
        end
      end

      // merge up to Lanes records of the current group
      for (int unsigned n = 0; n < Lanes; n++) begin
        bit ready;
        int best;
        ready = 1'b1;
        best  = -1;
        for (int unsigned i = 0; i < FanIn; i++) begin
          if (hold[i].size() == 0) begin
            if (leaf_group[i] <= merge_group) ready = 1'b0;
          end else if (best < 0 || rec_less(hold[i][0], hold[best][0])) begin
            best = int'(i);
          end
        end
        if (ready && best >= 0 && write_queue.size() < 4 * Lanes) begin
          write_queue.push_back(hold[best].pop_front());
          records_merged++;
        end
      end
      begin
        bit all_done;
        while (merge_group < groups.size() && groups[merge_group].killed) merge_group++;
        all_done = merge_group < groups.size();
        for (int unsigned i = 0; i < FanIn; i++) begin
          if (hold[i].size() != 0 || leaf_group[i] <= merge_group) all_done = 1'b0;
        end
        if (all_done) merge_group++;
      end

      // the fill leaf is held from its first empty run until its queue has been full a while
      if (QueueFill && !fill_hold && !fill_released && leaf_group[FillLeaf] >= FillFirst) begin
        fill_hold  = 1'b1;
        fill_start = cycle;
      end
      if (fill_hold && !fill_reached && fill_beats == Rows) begin
        fill_reached = 1'b1;
        fill_full_at = cycle;
      end
      if (fill_hold && (fill_reached && cycle > fill_full_at + 64 || cycle > fill_start + FillCycles)) begin
        fill_hold     = 1'b0;
        fill_released = 1'b1;
      end

      for (int unsigned i = 0; i < FanIn; i++) begin
        leaf_ready_i[i] <= leaf_group[i] == merge_group && hold[i].size() + Lanes <= HoldCap
                           && $urandom_range(0, 7) != 0 && !(fill_hold && i == FillLeaf);
      end
    end
  end

  // word and granule port model: request buffers, bank map and grant order as specified
  localparam int unsigned Ports = RhEngineWordPorts;
  localparam int unsigned Classes = RhLeafWordOutputs;
  localparam int unsigned Banks = RhLeafWordBanks;
  localparam int unsigned OtherEntries = RhWordPortEntries;
  localparam int unsigned GranuleEntries = RhWordOtherEntries;

  typedef struct {
    rh_word_req_t    req;
    bit              live;
    int unsigned     group;
    longint unsigned mem_addr;
    longint unsigned id;
  } word_read_t;

  typedef struct {
    longint unsigned due;
    rh_word_tag_t    tag;
    bit              live;
    int unsigned     group;
    int unsigned     leaf;
    int unsigned     seq;
    longint unsigned mem_addr;
  } word_expect_t;

  typedef struct {
    rh_granule_req_t req;
    int unsigned     rec;
    int unsigned     part;
  } granule_read_t;

  typedef struct {
    longint unsigned due;
    int unsigned     rec;
    int unsigned     part;
  } granule_expect_t;

  localparam int unsigned RootEntries = RhWordRootEntries;
  word_read_t      root_entry                [Ports]            [  $];
  word_read_t      other_entry               [Ports]            [  $];
  word_expect_t    word_expect               [Ports]            [  $];
  granule_read_t   granule_entry             [Lanes]            [  $];
  granule_expect_t granule_expect            [Lanes]            [  $];
  rh_word_credit_t model_credit              [Ports];
  int unsigned     model_granule_credit      [Lanes];
  // reads written but not answered, per leaf and granule position
  int unsigned     reads_open                [FanIn]            [256];
  word_read_t      word_pending              [Ports];
  bit              word_pending_valid        [Ports];
  granule_read_t   granule_pending           [Lanes];
  // present and in-flight registers of each port, and the grants decided for the reads presented
  bit              present_valid             [Ports];
  word_read_t      present_read              [Ports];
  bit              flight_valid              [Ports];
  word_read_t      flight_read               [Ports];
  bit              flight_granted            [Ports];
  bit              present_again             [Ports];
  bit              last_granted              [Ports];
  bit              read_refused              [longint unsigned];
  bit              granule_pending_valid     [Lanes];

  longint unsigned word_reads_written = 0;
  longint unsigned word_reads_checked = 0;
  longint unsigned word_refusals = 0;
  longint unsigned word_shared = 0;
  longint unsigned word_killed_reads = 0;
  longint unsigned granule_reads_checked = 0;
  longint unsigned granule_refusals = 0;
  longint unsigned root_refused = 0;
  longint unsigned word_read_id = 0;
  longint unsigned refused_granted = 0;
  longint unsigned class_conflicts = 0;
  longint unsigned class_shared_rows = 0;
  longint unsigned first_picker_cases = 0;
  longint unsigned again_granted = 0;
  longint unsigned kill_reads_in_flight = 0;
  longint unsigned frees_sent = 0;
  int unsigned     word_rate = 2;
  int unsigned     word_tag_next = 0;
  bit              start_granules            [    4];

  function automatic int unsigned bank_of(int unsigned word);
    return 2 * ((word / 2) % 4) + ((word % 2) ^ ((word / 8) % 2));
  endfunction

  function automatic int unsigned row_of(int unsigned word);
    return Lanes == 8 ? word / 16 : word / 8;
  endfunction

  // writer: a batch of one group's records, read granule by granule on the write ports
  rec_t        batch          [$];
  int unsigned batch_granules;
  int unsigned batch_sent;
  int unsigned batch_got;
  int unsigned batch_part_rec [$];
  int unsigned batch_part_idx [$];

  // byte 0 most significant
  // word reads of a group still waiting in the request buffers
  function automatic int unsigned buffered_of(int unsigned group);
    int unsigned count;
    count = 0;
    for (int unsigned p = 0; p < Ports; p++) begin
      foreach (root_entry[p][e]) if (root_entry[p][e].group == group) count++;
      foreach (other_entry[p][e]) if (other_entry[p][e].group == group) count++;
    end
    return count;
  endfunction

  // Grant cases on ports 0 to 7, written in one cycle while those ports are idle, so that they are
  // presented together in the next. Word w is word 0 of a record held from leaf l, and w + 16 and
  // w + 32 lie in the same bank two and four rows further on. Case a: ports 0 and 4 (class 0) and
  // port 1 (class 1) read w and share it, port 2 (class 2) reads w + 16 and is refused, then
  // presented again. Case b: class 0 takes the bank at w + 16, class 1 at w is refused, class 2 at
  // w + 16 is granted, class 3 at w + 32 is refused twice. Case c: ports 0 and 4 of class 0 read w
  // and w + 2 in two banks, and port 4, refused, is granted when presented again in the next cycle.
  localparam int unsigned CasePorts = 8;
  longint unsigned grant_cases = 0;

  task automatic grant_case();
    int          leaf;
    bit          idle;
    rec_t        h;
    int unsigned w;
    int          addr [CasePorts];
    leaf = -1;
    for (int unsigned i = 0; i < FanIn; i++) if (leaf < 0 && hold[i].size() != 0) leaf = int'(i);
    if (leaf < 0) return;
    idle = 1'b1;
    for (int unsigned p = 0; p < CasePorts; p++) begin
      if (root_entry[p].size() != 0 || other_entry[p].size() != 0 || present_valid[p] || flight_valid[p]
          || word_pending_valid[p])
        idle = 1'b0;
    end
    if (!idle) return;
    h = hold[leaf][0];
    w = (2 * int'(h.seq)) % 512;
    for (int unsigned p = 0; p < CasePorts; p++) addr[p] = -1;
    if (grant_cases % 3 == 0) begin
      addr[0] = w;
      addr[4] = w;
      addr[1] = w;
      addr[2] = (w + 16) % 512;
    end else if (grant_cases % 3 == 2) begin
      addr[0] = w;
      addr[4] = (w + 2) % 512;
    end else begin
      addr[0] = (w + 16) % 512;
      addr[1] = w;
      addr[2] = (w + 16) % 512;
      addr[3] = (w + 32) % 512;
    end
    grant_cases++;
    for (int unsigned p = 0; p < CasePorts; p++) begin
      if (addr[p] >= 0) begin
        word_read_t r;
        r.req.leaf = RhRunW'(leaf);
        r.req.addr = RhWordAddrW'(addr[p]);
        r.req.root = 1'b0;
        r.req.tag = rh_word_tag_t'(word_tag_next);
        r.live = addr[p] == int'(w) || addr[p] == (w + 2) % 512 && groups[h.group].rec_bytes >= 32;
        r.group = h.group;
        r.mem_addr = addr[p] == int'(w) ? h.addr : h.addr + 16;
        r.id = word_read_id++;
        word_tag_next++;
        if (r.live) reads_open[leaf][(int'(r.req.addr)/2)%256]++;
        word_req_valid_i[p] <= 1'b1;
        word_req_i[p] <= r.req;
        word_pending[p] = r;
        word_pending_valid[p] = 1'b1;
        word_reads_written++;
      end
    end
  endtask

  // word reads of a group in a present or in-flight register
  function automatic int unsigned in_flight_of(int unsigned group);
    int unsigned count;
    count = 0;
    for (int unsigned p = 0; p < Ports; p++) begin
      if (present_valid[p] && present_read[p].group == group) count++;
      if (flight_valid[p] && flight_read[p].group == group) count++;
    end
    return count;
  endfunction

  // A read asks its leaf when presented, except a read presented again after its grant.
  function automatic bit asks(int unsigned p, int unsigned leaf);
    return present_valid[p] && int'(present_read[p].req.leaf) == leaf
           && !(present_again[p] && last_granted[p]);
  endfunction

  function automatic logic [63:0] mem_word(longint unsigned addr);
    logic [63:0] word;
    for (int unsigned b = 0; b < 8; b++) word[63-8*b-:8] = mem_byte(addr + b);
    return word;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      word_req_valid_i    <= '0;
      granule_req_valid_i <= '0;
      free_valid_i        <= '0;
      for (int unsigned p = 0; p < Ports; p++) begin
        root_entry[p].delete();
        other_entry[p].delete();
        word_expect[p].delete();
        present_valid[p]  = 1'b0;
        flight_valid[p]   = 1'b0;
        flight_granted[p] = 1'b0;
        present_again[p]  = 1'b0;
        last_granted[p]   = 1'b0;
        model_credit[p]   = '{root: 1'b1, other: RhWordCreditW'(OtherEntries)};
      end
      for (int unsigned n = 0; n < Lanes; n++) begin
        granule_entry[n].delete();
        granule_expect[n].delete();
        model_granule_credit[n] = GranuleEntries;
      end
    end else begin
      bit            word_granted[Ports];
      bit            gran_present[Lanes];
      granule_read_t gran_head   [Lanes];
      bit            gran_granted[Lanes];
      bit            pair_held   [FanIn] [Banks/2];
      int unsigned   pair_row    [FanIn] [Banks/2];
      bit            bank_taken  [FanIn] [  Banks];
      int unsigned   bank_row    [FanIn] [  Banks];

      // responses and credit seen in this cycle
      for (int unsigned p = 0; p < Ports; p++) begin
        bit due;
        due = word_expect[p].size() != 0 && word_expect[p][0].due == cycle;
        if (word_expect[p].size() != 0 && word_expect[p][0].due < cycle)
          fail($sformatf("port %0d: word of tag %h missing", p, word_expect[p][0].tag));
        if (word_rsp_valid_o[p] != due) begin
          fail($sformatf("port %0d: response valid %0d, expected %0d", p, word_rsp_valid_o[p], due
               ));
        end else if (due) begin
          word_expect_t e;
          e = word_expect[p].pop_front();
          if (word_rsp_o[p].tag != e.tag)
            fail($sformatf("port %0d: tag %h, expected %h", p, word_rsp_o[p].tag, e.tag));
          if (e.live && !groups[e.group].killed) begin
            logic [63:0] want;
            want = mem_word(e.mem_addr);
            if (word_rsp_o[p].word != want)
              fail($sformatf(
                   "port %0d leaf %0d: word %h, expected %h", p, e.leaf, word_rsp_o[p].word, want));
            word_reads_checked++;
          end else begin
            word_killed_reads++;
          end
          if (e.live) reads_open[e.leaf][e.seq]--;
        end
        if (word_credit_o[p] != model_credit[p])
          fail($sformatf(
               "port %0d: credit %0d/%0d, expected %0d/%0d",
               p,
               word_credit_o[p].root,
               word_credit_o[p].other,
               model_credit[p].root,
               model_credit[p].other
               ));
      end
      for (int unsigned n = 0; n < Lanes; n++) begin
        bit due;
        due = granule_expect[n].size() != 0 && granule_expect[n][0].due == cycle;
        if (granule_rsp_valid_o[n] != due) begin
          fail($sformatf(
               "write port %0d: granule valid %0d, expected %0d", n, granule_rsp_valid_o[n], due));
        end else if (due) begin
          granule_expect_t e;
          rec_t r;
          e = granule_expect[n].pop_front();
          r = batch[e.rec];
          if (!groups[r.group].killed) begin
            for (int unsigned b = 0; b < 16; b++) begin
              if (granule_rsp_o[n][8*b+:8] != mem_byte(r.addr + 16 * e.part + b))
                fail($sformatf(
                     "write port %0d leaf %0d seq %0d granule %0d byte %0d: %h, expected %h",
                     n,
                     r.leaf,
                     r.seq,
                     e.part,
                     b,
                     granule_rsp_o[n][8*b+:8],
                     mem_byte(
                         r.addr + 16 * e.part + b
                     )
                     ));
            end
          end
          granule_reads_checked++;
          batch_got++;
        end
        if (int'(granule_credit_o[n]) != model_granule_credit[n])
          fail($sformatf(
               "write port %0d: credit %0d, expected %0d",
               n,
               granule_credit_o[n],
               model_granule_credit[n]
               ));
      end

      // the reads in the present registers in this cycle, decided by the leaves
      for (int unsigned p = 0; p < Ports; p++) word_granted[p] = 1'b0;
      for (int unsigned n = 0; n < Lanes; n++) begin
        gran_granted[n] = 1'b0;
        gran_present[n] = granule_entry[n].size() != 0 || granule_pending_valid[n];
        if (granule_entry[n].size() != 0) gran_head[n] = granule_entry[n][0];
        else gran_head[n] = granule_pending[n];
      end

      for (int unsigned leaf = 0; leaf < FanIn; leaf++) begin
        int refused_row[Banks];
        for (int unsigned b = 0; b < Banks; b++) begin
          bank_taken[leaf][b] = 1'b0;
          bank_row[leaf][b]   = 0;
          refused_row[b]      = -1;
        end
        // write granule reads first, the lowest port per pair, ports on its row share
        for (int unsigned q = 0; q < Banks / 2; q++) begin
          pair_held[leaf][q] = 1'b0;
          pair_row[leaf][q]  = 0;
          for (int unsigned n = 0; n < Lanes; n++) begin
            int unsigned g;
            g = int'(gran_head[n].req.granule);
            if (gran_present[n] && int'(gran_head[n].req.leaf) == leaf && g % 4 == q) begin
              if (!pair_held[leaf][q]) begin
                pair_held[leaf][q] = 1'b1;
                pair_row[leaf][q]  = row_of(2 * g);
              end
              if (pair_row[leaf][q] == row_of(2 * g)) gran_granted[n] = 1'b1;
            end
          end
        end
        // then one engine read per class in class order, the root first, then the lowest port;
        // a read on a pair held by a write read takes no part
        for (int unsigned c = 0; c < Classes; c++) begin
          int pick;
          pick = -1;
          for (int unsigned p = c; p < Ports; p += Classes) begin
            if (asks(p, leaf) && !pair_held[leaf][bank_of(int'(present_read[p].req.addr))/2]) begin
              if (pick < 0 || present_read[p].req.root && !present_read[pick].req.root)
                pick = int'(p);
            end
          end
          if (pick >= 0) begin
            int unsigned w;
            int unsigned b;
            w = int'(present_read[pick].req.addr);
            b = bank_of(w);
            if (!bank_taken[leaf][b] || bank_row[leaf][b] == row_of(w)) begin
              int unsigned shared;
              if (bank_taken[leaf][b]) class_shared_rows++;
              if (refused_row[b] >= 0) first_picker_cases++;
              bank_taken[leaf][b] = 1'b1;
              bank_row[leaf][b] = row_of(w);
              shared = 0;
              for (int unsigned p = c; p < Ports; p += Classes) begin
                if (asks(p, leaf) && int'(present_read[p].req.addr) == w) begin
                  word_granted[p] = 1'b1;
                  shared++;
                end
              end
              if (shared > 1) word_shared++;
              for (int unsigned p = c; p < Ports; p += Classes) begin
                if (word_granted[p] && present_again[p]) again_granted++;
              end
            end else begin
              class_conflicts++;
              refused_row[b] = int'(row_of(w));
            end
          end
        end
      end

      // grants seen in this cycle free their entries, and their words are due in the next cycle
      for (int unsigned p = 0; p < Ports; p++) begin
        if (flight_valid[p] && flight_granted[p]) begin
          word_read_t r;
          r = flight_read[p];
          word_expect[p].push_back('{due: cycle + RhWordLatency - 1, tag: r.req.tag,
                                   live: r.live, group: r.group, leaf: int'(r.req.leaf),
                                   seq: (int'(r.req.addr) / 2) % 256, mem_addr: r.mem_addr});
          if (read_refused.exists(r.id)) begin
            refused_granted++;
            read_refused.delete(r.id);
          end
          begin
            int found_root;
            int found_other;
            found_root  = -1;
            found_other = -1;
            foreach (root_entry[p][e]) if (root_entry[p][e].id == r.id) found_root = e;
            foreach (other_entry[p][e]) if (other_entry[p][e].id == r.id) found_other = e;
            if (found_root >= 0) root_entry[p].delete(found_root);
            else if (found_other >= 0) other_entry[p].delete(found_other);
            else fail($sformatf("port %0d: model lost the entry of a granted read", p));
          end
        end else if (flight_valid[p]) begin
          word_refusals++;
          read_refused[flight_read[p].id] = 1'b1;
          if (flight_read[p].req.root) root_refused++;
        end
      end
      for (int unsigned n = 0; n < Lanes; n++) begin
        if (gran_granted[n]) begin
          granule_expect[n].push_back('{due: cycle + 2, rec: gran_head[n].rec,
                                      part: gran_head[n].part});
          if (granule_entry[n].size() != 0) void'(granule_entry[n].pop_front());
          else granule_pending_valid[n] = 1'b0;
        end else if (gran_present[n]) begin
          granule_refusals++;
          if (Lanes <= 4) fail($sformatf("write port %0d: read refused at %0d lanes", n, Lanes));
        end
        if (granule_pending_valid[n]) begin
          granule_entry[n].push_back(granule_pending[n]);
          granule_pending_valid[n] = 1'b0;
        end
        if (granule_entry[n].size() > GranuleEntries)
          fail($sformatf("write port %0d: buffer overrun", n));
        model_granule_credit[n] = Lanes == 8 ? GranuleEntries - granule_entry[n].size() : GranuleEntries;
      end

      // reads written in this cycle
      for (int unsigned p = 0; p < Ports; p++) begin
        if (word_pending_valid[p]) begin
          if (word_pending[p].req.root) begin
            if (root_entry[p].size() >= RootEntries)
              fail($sformatf("port %0d: model wrote a full root entry", p));
            root_entry[p].push_back(word_pending[p]);
          end else begin
            other_entry[p].push_back(word_pending[p]);
          end
          word_pending_valid[p] = 1'b0;
        end
        if (other_entry[p].size() > OtherEntries) fail($sformatf("port %0d: buffer overrun", p));
        model_credit[p] = '{
            root: root_entry[p].size() < RootEntries,
            other: RhWordCreditW'(OtherEntries - other_entry[p].size())
        };

        // The read presented in this cycle is in flight in the next, unless the grant just seen
        // freed its entry. Root reads go before the others, and within each kind the oldest read
        // other than the one just presented, else that one again.
        begin
          bit         held;
          bit         chosen;
          word_read_t current;
          held = 1'b0;
          foreach (root_entry[p][e])
          if (present_valid[p] && root_entry[p][e].id == present_read[p].id) held = 1'b1;
          foreach (other_entry[p][e])
          if (present_valid[p] && other_entry[p][e].id == present_read[p].id) held = 1'b1;
          current           = present_read[p];
          flight_valid[p]   = present_valid[p] && held;
          flight_read[p]    = present_read[p];
          flight_granted[p] = word_granted[p];
          last_granted[p]   = word_granted[p];
          chosen            = 1'b0;
          for (int unsigned kind = 0; kind < 2 && !chosen; kind++) begin
            word_read_t candidates[$];
            candidates = kind == 0 ? root_entry[p] : other_entry[p];
            foreach (candidates[e]) begin
              if (!chosen && !(held && candidates[e].id == current.id)) begin
                chosen           = 1'b1;
                present_read[p]  = candidates[e];
                present_again[p] = 1'b0;
              end
            end
            foreach (candidates[e]) begin
              if (!chosen && held && candidates[e].id == current.id) begin
                chosen           = 1'b1;
                present_read[p]  = candidates[e];
                present_again[p] = 1'b1;
              end
            end
          end
          present_valid[p] = chosen;
        end
      end

      // frees once every granule of the batch returned and no word read of it is open
      free_valid_i <= '0;
      if (batch.size() != 0 && batch_got == batch_granules) begin
        bit open;
        open = 1'b0;
        foreach (batch[l]) begin
          for (int unsigned j = 0; j < granules_of(groups[batch[l].group].rec_bytes); j++) begin
            if (reads_open[batch[l].leaf][(int'(batch[l].seq)+j)%256] != 0) open = 1'b1;
          end
        end
        if (!open) begin
          for (int unsigned l = 0; l < batch.size(); l++) begin
            if (!groups[batch[l].group].killed) begin
              free_valid_i[l] <= 1'b1;
              free_i[l].slot <= groups[batch[l].group].cmd.slot;
              free_i[l].bank <= RhRunW'(batch[l].leaf);
              free_i[l].seq_end <= 9'(int'(batch[l].seq) + granules_of(
                  groups[batch[l].group].rec_bytes
              ));
              frees_sent++;
            end
          end
          batch.delete();
        end
      end else if (batch.size() == 0 && write_queue.size() != 0 && (FullRate || $urandom_range(
              0, 3
          ) != 0)) begin
        int unsigned take;
        int unsigned group;
        // Every fourth batch at full rate is short, 1 to lanes - 1 records in turn, and moves the
        // start granule of the batches after it. Short batches drawn at random can miss a start
        // granule, which the granule map case requires.
        if (FullRate) take = batch_count % 4 == 3 ? 1 + (batch_count / 4) % (Lanes - 1) : Lanes;
        else take = $urandom_range(1, Lanes);
        batch_count++;
        group = write_queue[0].group;
        batch_granules = 0;
        batch_sent = 0;
        batch_got = 0;
        batch_part_rec.delete();
        batch_part_idx.delete();
        for (int unsigned l = 0; l < take; l++) begin
          if (write_queue.size() != 0 && write_queue[0].group == group) begin
            rec_t r;
            r = write_queue.pop_front();
            for (int unsigned j = 0; j < granules_of(groups[r.group].rec_bytes); j++) begin
              batch_part_rec.push_back(batch.size());
              batch_part_idx.push_back(j);
              batch_granules++;
            end
            batch.push_back(r);
          end
        end
      end

      // write granule reads of the next cycle, a whole row of ports at a time
      granule_req_valid_i <= '0;
      if (batch.size() != 0 && batch_sent < batch_granules && (FullRate || $urandom_range(
              0, 3
          ) != 0)) begin
        bit room;
        room = 1'b1;
        for (int unsigned n = 0; n < Lanes; n++) if (model_granule_credit[n] == 0) room = 1'b0;
        if (room) begin
          for (int unsigned n = 0; n < Lanes && batch_sent < batch_granules; n++) begin
            rec_t r;
            granule_read_t g;
            r = batch[batch_part_rec[batch_sent]];
            g.rec = batch_part_rec[batch_sent];
            g.part = batch_part_idx[batch_sent];
            g.req.leaf = RhRunW'(r.leaf);
            g.req.granule = RhGranuleAddrW'((int'(r.seq) + g.part) % 256);
            if (n == 0) start_granules[(int'(r.seq)+g.part)%4] = 1'b1;
            granule_req_valid_i[n] <= 1'b1;
            granule_req_i[n] <= g.req;
            granule_pending[n] = g;
            granule_pending_valid[n] = 1'b1;
            batch_sent++;
          end
        end
      end

      // engine word reads of the next cycle, each at a word of a record held by the consumer
      word_req_valid_i <= '0;
      if (Scenario == ScenarioGrantCases && cycle % 32 == 0) grant_case();
      for (int unsigned p = 0; p < Ports; p++) begin
        int unsigned leaf;
        leaf = $urandom_range(0, FanIn - 1);
        // every fourth run of the reads crowds one leaf, for bank conflicts
        if ((cycle / 512) % 4 == 1) leaf = 0;
        // before the kill, reads of the killed group crowd leaf 0 so that some are buffered
        if (Scenario == ScenarioKill && !kill_done && merge_group == kill_group) leaf = 0;
        if (Scenario == ScenarioGranuleMap || Scenario == ScenarioGrantCases && p < CasePorts) begin
          // write reads alone, or ports kept for the grant cases
        end else if (Scenario == ScenarioPortPriority) begin
          // Every port reads the bank of a write read of this batch two entries away, so each read
          // meets a write read of another row. Those words are not checked, since the entry may
          // be free.
          if (batch.size() != 0 && model_credit[p].other != 0) begin
            word_read_t r;
            rec_t       h;
            h          = batch[p%batch.size()];
            r.req.leaf = RhRunW'(h.leaf);
            r.req.addr = RhWordAddrW'((2 * int'(h.seq) + p % 2 + 16 * (1 + p % 3)) % 512);
            r.req.root = p % 8 == 0 && model_credit[p].root;
            r.req.tag  = rh_word_tag_t'(word_tag_next);
            r.live     = 1'b0;
            r.group    = h.group;
            r.mem_addr = 0;
            r.id       = word_read_id++;
            if (!r.req.root || model_credit[p].root) begin
              word_tag_next++;
              word_req_valid_i[p] <= 1'b1;
              word_req_i[p] <= r.req;
              word_pending[p] = r;
              word_pending_valid[p] = 1'b1;
              word_reads_written++;
            end
          end
        end else if (hold[leaf].size() != 0 && $urandom_range(0, 9) < word_rate) begin
          bit root;
          root = $urandom_range(0, 3) == 0;
          if (root ? model_credit[p].root : model_credit[p].other != 0) begin
            word_read_t  r;
            rec_t        h;
            int unsigned k;
            h          = hold[leaf][$urandom_range(0, hold[leaf].size()-1)];
            k          = $urandom_range(0, groups[h.group].rec_bytes / 8 - 1);
            r.req.leaf = RhRunW'(leaf);
            r.req.addr = RhWordAddrW'((2 * int'(h.seq) + k) % 512);
            r.req.root = root;
            r.req.tag  = rh_word_tag_t'(word_tag_next);
            r.live     = 1'b1;
            r.group    = h.group;
            r.mem_addr = h.addr + 8 * k;
            r.id       = word_read_id++;
            word_tag_next++;
            reads_open[leaf][(int'(r.req.addr)/2)%256]++;
            word_req_valid_i[p] <= 1'b1;
            word_req_i[p] <= r.req;
            word_pending[p] = r;
            word_pending_valid[p] = 1'b1;
            word_reads_written++;
          end
        end
      end
    end
  end

  // Reports. A group reports OK in order after all of its reads returned. A group with a read
  // error instead reports the error once, at most ErrorReportBound cycles after the cycle in which
  // its error beat was on rd_rsp_valid_i, and never reports OK.
  localparam longint unsigned ErrorReportBound = 2;
  int unsigned reports = 0;

  function automatic bit silent(int unsigned g);
    return groups[g].killed || groups[g].error_reported;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && kill_valid && !sweep_active) kill_seen_cycle = cycle;
    if (rst_ni && quiet_valid && !sweep_active) begin
      quiet_pulses++;
      quiet_cycle = cycle;
      if (!kill_done || quiet_slot != groups[kill_group].cmd.slot) fail("unexpected quiet pulse");
      if (KillHeld && quiet_cycle - kill_seen_cycle > QuietBound)
        fail($sformatf(
             "quiet %0d cycles after the kill, bound %0d", quiet_cycle - kill_seen_cycle, QuietBound
             ));
      if (KillHeld && held_left() == 0) fail("quiet after the held bursts were answered");
      // the killed group sits behind a live one, whose report must not come first
      if (KillAhead && (reports != reports_at_kill || rpt_valid_o))
        fail(
            $sformatf(
            "quiet of the killed group after %0d reports, at the kill %0d", reports, reports_at_kill
            ));
    end
    while (reports < groups.size() && silent(reports)) reports++;
    if (rst_ni && rpt_valid_o && rpt_o.status == StatusBusError) begin
      int found;
      found = -1;
      foreach (groups[g])
      if (found < 0 && groups[g].error_sent && !groups[g].error_reported && !groups[g].killed
          && groups[g].cmd.slot == rpt_o.slot)
        found = g;
      if (found < 0) begin
        fail($sformatf("bus error report of slot %0d without an error beat to report", rpt_o.slot));
      end else begin
        if (cycle - groups[found].error_cycle > ErrorReportBound)
          fail($sformatf(
               "group %0d: bus error reported %0d cycles after its error beat, bound %0d",
               found,
               cycle - groups[found].error_cycle,
               ErrorReportBound
               ));
        if (rpt_o.detail != 24'({4'd3, AxiRespSlverr}))
          fail($sformatf("group %0d: bus error detail %h", found, rpt_o.detail));
        groups[found].error_reported = 1'b1;
        groups[found].error_report_cycle = cycle;
      end
    end else if (rst_ni && rpt_valid_o) begin
      group_t g;
      if (reports >= groups.size()) begin
        fail("report without a group");
      end else begin
        g = groups[reports];
        if (rpt_o.slot != g.cmd.slot) fail($sformatf("report %0d slot %0d", reports, rpt_o.slot));
        if (group_beats_left[reports] != 0)
          fail($sformatf("report %0d before its reads returned", reports));
        if (g.error_sent) fail($sformatf("report %0d: OK for a group with an error beat", reports));
        if (rpt_o.status != StatusOk)
          fail($sformatf("report %0d: status %h", reports, rpt_o.status));
      end
      reports++;
    end
  end

  // kill sweep
  function automatic rh_group_cmd_t sweep_command(logic [RhSlotW-1:0] slot);
    rh_group_cmd_t cmd;
    cmd            = '0;
    cmd.slot       = slot;
    cmd.src_base   = RhAddrW'(64'h7000_0000);
    cmd.run_log2   = RhRunLog2W'(4);
    cmd.runs       = (RhRunW + 1)'(FanIn);
    cmd.last_count = RhCountW'(16);
    cmd.total      = RhCountW'(16 * FanIn);
    return cmd;
  endfunction

  `include "tb_kill_sweep.svh"

  task automatic wait_idle();
    bit idle;
    idle = 1'b0;
    for (longint unsigned c = 0; c < WatchdogCycles && !idle; c++) begin
      @(posedge clk_i);
      while (reports < groups.size() && silent(reports)) reports++;
      idle = reports == groups.size() && merge_group == groups.size() && write_queue.size() == 0
             && batch.size() == 0;
      for (int unsigned i = 0; i < FanIn; i++) begin
        if (expect_blocks[i].size() != 0) idle = 1'b0;
      end
    end
    if (!idle) $fatal(1, "FAIL tb_rh_fetch: watchdog with group %0d unfinished", merge_group);
  endtask

  // The sweep again with a live group ahead of the killed command, still being merged. The quiet
  // pulses must come in the cycles of the sweep without it, and before the group ahead reports.
  task automatic kill_sweep_behind();
    for (int offset = -1; offset <= 1; offset++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        int unsigned     older;
        longint unsigned merged;
        older = groups.size();
        add_group(2 * k, FanIn, 9, 6, 16, 64'h4000_0000 + 64'h100_0000 * older, 1'b0);
        group_beats_left.push_back(0);
        group_beats_done.push_back(0);
        merged = records_merged;
        while (cmd_next <= older || records_merged < merged + 40) @(posedge clk_i);
        sweep_active = 1'b1;
        sweep_trial(1'b1, offset, k == 0 ? SweepSlot : SweepOther);
        sweep_active = 1'b0;
        if (reports > older)
          fail($sformatf(
               "sweep behind offset %0d: the group ahead reported before the trial ended", offset));
        wait_idle();
      end
    end
  endtask

  // batches formed by the writer
  int unsigned batch_count = 0;

  // stimulus
  bit finished = 1'b0;

  initial begin
    longint unsigned base;
    void'($urandom(Seed));
    for (int unsigned i = 0; i < FanIn; i++) begin
      leaf_granule[i]  = 0;
      run_requested[i] = 0;
      kill_run_beats[i] = 0;
      kill_requested[i] = 0;
      leaf_group[i]    = 0;
    end
    main_kill_valid = 1'b0;
    main_kill_slot  = '0;
    cmd_i           = '0;
    rd_rsp_i        = '0;
    rd_data_i       = '0;
    free_i          = '0;
    word_req_i      = '0;
    granule_req_i   = '0;
    for (int unsigned i = 0; i < FanIn; i++) begin
      for (int unsigned g = 0; g < 256; g++) reads_open[i][g] = 0;
    end
    for (int unsigned p = 0; p < RhEngineWordPorts; p++) word_pending_valid[p] = 1'b0;
    for (int unsigned n = 0; n < Lanes; n++) granule_pending_valid[n] = 1'b0;

    base = 64'h10_0000;
    if (Scenario == ScenarioOneSmallRun) begin
      // every record of leaf 0 sorts first, the other leaves hold full buffers meanwhile
      add_group(1, FanIn, 8, 200, 48, base, 1'b1);
      for (int unsigned g = FillFirst; g <= FillGroup; g++) begin
        base += 64'h100_0000;
        if (g < FillGroup) add_group((g + 1) % RhSlots, FanIn - 1, 4, 16, 16, base, 1'b0);
        else add_group((g + 1) % RhSlots, FanIn, 8, 256, 16, base, 1'b0);
      end
    end else if (Scenario == ScenarioKillBehind) begin
      // Runs of twice a buffer ahead of the killed group, whose last leaf has a short run, so that
      // leaf loads the killed group behind its end marker while the others still stream. The last
      // group reuses the killed slot once it is quiet.
      add_group(0, FanIn, 9, 6, 16, base, 1'b0);
      for (int unsigned g = 1; g < 5; g++) begin
        base += 64'h100_0000;
        add_group(g == 4 ? 1 : g, g == kill_group ? FanIn : $urandom_range(1, FanIn), 5,
                  $urandom_range(1, 32), 16 * $urandom_range(1, 3),
                  base + BeatBytes * $urandom_range(0, 4096 / BeatBytes - 1), 1'b0);
      end
      groups[4].after_quiet = 1'b1;
    end else if (KillHeld) begin
      // A long group ahead, the killed group in every leaf, then a group that reuses the killed slot
      // in every leaf while the killed bursts are held, and one more job.
      add_group(0, FanIn, 9, 6, 16, base, 1'b0);
      for (int unsigned g = 1; g < 4; g++) begin
        base += 64'h100_0000;
        add_group(g == 3 ? 2 : 1, g == 3 ? $urandom_range(1, FanIn) : FanIn, g == 1 ? 6 : 5,
                  $urandom_range(1, 32), 16 * $urandom_range(1, 3),
                  base + BeatBytes * $urandom_range(0, 4096 / BeatBytes - 1), 1'b0);
      end
      groups[2].after_quiet = 1'b1;
    end else if (FullRate) begin
      // one run and two runs of every record size, at random start granules
      for (int unsigned g = 0; g < 6; g++) begin
        int unsigned rec_bytes;
        rec_bytes = 16 * (1 + g / 2);
        add_group(g % RhSlots, 1 + g % 2, 6, $urandom_range(1, 64), rec_bytes,
                  base + BeatBytes * $urandom_range(0, 4096 / BeatBytes - 1), 1'b0);
        base += 64'h100_0000;
      end
    end else begin
      for (int unsigned g = 0; g < 6; g++) begin
        int unsigned runs;
        int unsigned run_log2;
        int unsigned rec_bytes;
        int unsigned last_count;
        runs     = Scenario == ScenarioKill && g == kill_group ? FanIn : $urandom_range(1, FanIn);
        run_log2 = Scenario == ScenarioKill && g == kill_group ? 7 : $urandom_range(4, 6);
        // A long head group with empty runs in half the leaves, which start group 1 at once, and a
        // group 1 whose runs exceed the stream buffers, so both still have bursts to issue at the
        // error beat.
        if (BusError && g <= 1) begin
          runs     = g == 0 ? FanIn / 2 : FanIn;
          run_log2 = g == 0 ? 8 : 9;
        end
        rec_bytes  = 16 * $urandom_range(1, 3);
        last_count = g == 2 && Scenario != ScenarioKill ? 0 : $urandom_range(1, 1 << run_log2);
        add_group(g % RhSlots, runs, run_log2, last_count, rec_bytes,
                  base + BeatBytes * $urandom_range(0, 4096 / BeatBytes - 1), 1'b0);
        base += 64'h100_0000;
      end
      // the next job of the error slot comes after the kill's quiet
      if (BusError) groups[kill_group+RhSlots].after_quiet = 1'b1;
    end
    for (int unsigned g = 0; g < groups.size(); g++) begin
      group_beats_left.push_back(0);
      group_beats_done.push_back(0);
      $display("group %0d: slot %0d runs %0d run_log2 %0d last %0d rec %0d base %h", g,
               groups[g].cmd.slot, groups[g].cmd.runs, groups[g].cmd.run_log2,
               groups[g].cmd.last_count, groups[g].rec_bytes, groups[g].cmd.src_base);
    end

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    for (longint unsigned c = 0; c < WatchdogCycles && !finished; c++) begin
      @(posedge clk_i);
      while (reports < groups.size() && silent(reports)) reports++;
      finished = reports == groups.size() && merge_group == groups.size() && write_queue.size() == 0
                 && batch.size() == 0
                 && (Scenario != ScenarioKill && !KillAhead && !BusError || quiet_pulses == 1);

      // Kill one group's slot once its command was taken and its merge has started. In the other
      // kill scenario the group is second in the queue, some of its data is in a leaf, and the group
      // ahead is still being merged and has not reported.
      if (Scenario == ScenarioKill && !kill_done && cmd_next > kill_group && merge_group == kill_group
          && records_merged > 40 && buffered_of(
              kill_group
          ) > 1 && in_flight_of(
              kill_group
          ) != 0 || KillAhead && !kill_done && cmd_next > kill_group && merge_group == 0 &&
              reports == 0 && !rpt_valid_o && records_merged > 40 &&
              group_beats_done[kill_group] != 0 && (!KillHeld || held_left() != 0) ||
              BusError && !kill_done && groups[kill_group].error_reported &&
              cycle >= groups[kill_group].error_report_cycle + ErrorKillDelay) begin
        reports_at_kill = reports;
        kill_reads_in_flight = in_flight_of(kill_group);
        main_kill_valid <= 1'b1;
        main_kill_slot  <= groups[kill_group].cmd.slot;
        kill_done    = 1'b1;
        kill_cycle   = cycle;
        groups[kill_group].killed = 1'b1;
        if (KillHeld) begin
          held_at_kill = held_left();
          for (int unsigned t = 0; t < FanIn; t++) begin
            foreach (tag_queue[t][k])
            if (tag_queue[t][k].group == kill_group) tag_queue[t][k].ready_at = cycle + HoldCycles;
          end
        end
        for (int unsigned i = 0; i < FanIn; i++) begin
          block_t kept[$];
          kept.delete();
          foreach (expect_blocks[i][b])
          if (expect_blocks[i][b].group != kill_group) kept.push_back(expect_blocks[i][b]);
          expect_blocks[i] = kept;
          while (hold[i].size() != 0 && hold[i][0].group == kill_group) void'(hold[i].pop_front());
          if (leaf_group[i] == kill_group) leaf_group[i]++;
        end
        begin
          rec_t kept[$];
          kept.delete();
          foreach (write_queue[k])
          if (write_queue[k].group != kill_group) kept.push_back(write_queue[k]);
          write_queue = kept;
        end
      end else begin
        main_kill_valid <= 1'b0;
      end
      for (int unsigned i = 0; i < FanIn; i++) begin
        if (expect_blocks[i].size() != 0) finished = 1'b0;
      end
    end
    if (!finished) begin
      $display("FAIL tb_rh_fetch: watchdog after %0d cycles (merged %0d, reports %0d, group %0d)",
               WatchdogCycles, records_merged, reports, merge_group);
      for (int unsigned i = 0; i < FanIn; i++) begin
        $display("  leaf %0d: %0d blocks expected, %0d held, group %0d", i,
                 expect_blocks[i].size(), hold[i].size(), leaf_group[i]);
      end
      $fatal(1, "watchdog");
    end
    // every word read left in a buffer is granted and answered once the write reads stop
    begin
      bit drained;
      drained = 1'b0;
      for (int unsigned c = 0; c < 200 && !drained; c++) begin
        @(posedge clk_i);
        drained = 1'b1;
        for (int unsigned p = 0; p < Ports; p++) begin
          if (root_entry[p].size() != 0 || other_entry[p].size() != 0 || word_expect[p].size() != 0)
            drained = 1'b0;
        end
      end
      if (!drained) fail("word reads still buffered 200 cycles after the write reads stopped");
    end
    repeat (20) @(posedge clk_i);
    if (Scenario == ScenarioGranuleMap) begin
      foreach (start_granules[q])
      if (!start_granules[q])
        fail($sformatf("granule map: no cycle started at granule %0d mod 4", q));
    end
    if (Scenario == ScenarioPortPriority && (word_refusals == 0 || granule_reads_checked == 0))
      fail("port priority: no word read met a write read");
    if ((Scenario == ScenarioKill || KillAhead) && !kill_done) fail("the kill was never issued");
    if (BusError) begin
      if (!groups[kill_group].error_sent) fail("no error beat was sent");
      else if (!groups[kill_group].error_reported) fail("the error was never reported");
      if (!kill_done) fail("the slot of the error was never killed");
      $display(
          "bus error in group %0d (%s): reported %0d cycles after its error beat, %0d requests of its slot first presented after the beat, %0d late error beats",
          kill_group, kill_group == 0 ? "at the head" : "behind the head",
          groups[kill_group].error_report_cycle - groups[kill_group].error_cycle,
          error_slot_requests, late_errors);
    end
    if (KillHeld && late_errors == 0) fail("no late beat of the killed group carried an error");
    if (KillHeld && held_at_kill == 0) fail("no burst of the killed group in flight at the kill");
    if (KillHeld && reuse_behind_held == 0)
      fail("no burst of the reusing group issued behind a held burst of the same leaf");
    if (KillHeld && held_release < kill_cycle + HoldCycles)
      fail("a held burst was answered before its release");
    if (KillHeld)
      $display(
          "kill held: quiet %0d cycles after the kill, %0d bursts held for %0d cycles, %0d bursts of the reusing group issued behind them",
          quiet_cycle - kill_seen_cycle,
          held_at_kill,
          HoldCycles,
          reuse_behind_held
      );
    if (QueueFill && !fill_reached)
      fail($sformatf(
           "record queue fill: leaf %0d got %0d of %0d beats of its run while held",
           FillLeaf,
           fill_beats,
           Rows
           ));
    if (QueueFill)
      $display(
          "record queue fill: leaf %0d held back for %0d cycles, its %0d beats in after %0d",
          FillLeaf,
          fill_full_at + 65 - fill_start,
          Rows,
          fill_full_at - fill_start
      );
    if (Scenario == ScenarioKillBehind)
      $display("kill behind: quiet %0d cycles after the kill", quiet_cycle - kill_cycle);
    if (Scenario == ScenarioKill) kill_sweep();
    if (Scenario == ScenarioKillBehind) begin
      kill_sweep();
      kill_sweep_behind();
    end
    if (Scenario == ScenarioKill && word_killed_reads == 0)
      fail("no word read of the killed group was buffered at the kill");
    if (Scenario == ScenarioKill && kill_reads_in_flight == 0)
      fail("no word read of the killed group was presented or in flight at the kill");
    if (Scenario == ScenarioGrantCases && (grant_cases < 30 || refused_granted == 0 || class_conflicts == 0
        || class_shared_rows == 0 || first_picker_cases == 0 || again_granted == 0))
      fail($sformatf(
           "grant cases: %0d written, %0d refused reads granted later, %0d class conflicts, %0d rows shared by classes, %0d granted past a refused class, %0d granted when presented again",
           grant_cases,
           refused_granted,
           class_conflicts,
           class_shared_rows,
           first_picker_cases,
           again_granted
           ));
    if (Scenario != ScenarioGranuleMap && Scenario != ScenarioPortPriority
        && (word_refusals == 0 || word_shared == 0))
      fail("no refused or shared word read");
    if (Scenario == ScenarioRandom && prefetch_reads == 0)
      fail("no read of a later group before the merge reached it");
    if (errors != 0) $fatal(1, "FAIL tb_rh_fetch: %0d errors", errors);
    $display(
        "PASS tb_rh_fetch fan_in %0d lanes %0d scenario %0d: %0d groups, %0d records, %0d granule reads, %0d word reads checked of %0d (%0d unchecked, of killed runs or free entries), %0d refusals (%0d root, %0d granted later), %0d shared, %0d class conflicts, %0d rows shared by classes, %0d granted past a refused class, %0d granted when presented again, %0d reads of the killed group in flight at the kill, %0d write refusals, max %0d bursts in flight, %0d prefetch reads",
        FanIn, Lanes, Scenario, groups.size(), records_merged, granule_reads_checked,
        word_reads_checked, word_reads_written, word_killed_reads, word_refusals, root_refused,
        refused_granted, word_shared, class_conflicts, class_shared_rows, first_picker_cases,
        again_granted, kill_reads_in_flight, granule_refusals, max_in_flight, prefetch_reads);
    $finish;
  end

endmodule
