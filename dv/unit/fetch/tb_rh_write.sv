module tb_rh_write;
  import rh_pkg::*;

  parameter int unsigned Lanes = 4;
  parameter int unsigned Seed = 1;

  localparam rh_cfg_t Cfg = '{fan_in: 8, lanes: Lanes, max_key: 40};
  localparam int unsigned Banks = 8;
  localparam int unsigned BeatBytes = Lanes * 16;
  localparam int unsigned BeatBits = Lanes * 128;
  localparam int unsigned MaxBeats = 1024 / BeatBytes;
  localparam int unsigned Groups = 10;
  localparam int unsigned KillTrials = 8;
  localparam int unsigned InFlightTrials = 2;
  localparam int unsigned RateTrials = 6;
  localparam int unsigned LateTrials = 1;
  localparam int unsigned BehindTrials = 9;
  localparam int unsigned BehindQuietBound = 3;
  localparam int unsigned ErrorTrials = 6;
  localparam int unsigned LateKillCycles = 300;
  localparam int unsigned PerfTrials = 2;
  localparam int unsigned MeetTrials = 4;
  localparam int unsigned WatchdogCycles = 300000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  logic                                                  cmd_valid_i;
  logic                                                  cmd_ready_o;
  rh_group_cmd_t                                         cmd_i;
  logic                                                  root_valid_i;
  logic                                                  root_ready_o;
  logic                                                  root_end_i;
  logic               [  RhSlotW-1:0]                    root_slot_i;
  rh_tree_rec_t       [    Lanes-1:0]                    root_recs_i;
  logic               [    Lanes-1:0]                    granule_req_valid_o;
  rh_granule_req_t    [    Lanes-1:0]                    granule_req_o;
  logic               [    Lanes-1:0][RhWordCreditW-1:0] granule_credit_i;
  logic               [    Lanes-1:0]                    granule_rsp_valid_i;
  logic               [    Lanes-1:0][            127:0] granule_rsp_i;
  logic               [    Lanes-1:0]                    free_valid_o;
  rh_free_t           [    Lanes-1:0]                    free_o;
  logic                                                  wr_req_valid_o;
  logic                                                  wr_req_ready_i;
  rh_mem_req_t                                           wr_req_o;
  logic                                                  wr_data_valid_o;
  logic                                                  wr_data_ready_i;
  logic               [ BeatBits-1:0]                    wr_data_o;
  logic               [BeatBytes-1:0]                    wr_strb_o;
  logic                                                  wr_data_last_o;
  logic                                                  wr_rsp_valid_i;
  rh_wr_rsp_t                                            wr_rsp_i;
  logic                                                  chk_valid;
  logic                                                  chk_ready;
  logic               [  RhSlotW-1:0]                    chk_slot;
  logic               [    Lanes-1:0]                    chk_mask;
  rh_joined_t         [    Lanes-1:0]                    chk_recs;
  logic                                                  chk_last;
  logic                                                  rpt_valid_o;
  rh_report_t                                            rpt_o;
  logic               [          7:0]                    perf_records_o;
  logic                                                  check_cmd_valid;
  logic                                                  check_cmd_ready;
  rh_check_cmd_t                                         check_cmd;
  logic                                                  check_rpt_valid;
  rh_extract_report_t                                    check_rpt;
  logic                                                  kill_valid;
  logic               [  RhSlotW-1:0]                    kill_slot;
  // rh_write registers the kill before its quiet tracker
  localparam int unsigned KillLatency = 1;
  logic               kill_seen_valid = 1'b0;
  logic [RhSlotW-1:0] kill_seen_slot = '0;

  always @(posedge clk_i) begin
    kill_seen_valid <= rst_ni && kill_valid;
    kill_seen_slot  <= kill_slot;
  end
  logic               quiet_valid;
  logic [RhSlotW-1:0] quiet_slot;

  rh_write #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready_o),
      .cmd_i              (cmd_i),
      .root_valid_i       (root_valid_i),
      .root_ready_o       (root_ready_o),
      .root_end_i         (root_end_i),
      .root_slot_i        (root_slot_i),
      .root_recs_i        (root_recs_i),
      .granule_req_valid_o(granule_req_valid_o),
      .granule_req_o      (granule_req_o),
      .granule_credit_i   (granule_credit_i),
      .granule_rsp_valid_i(granule_rsp_valid_i),
      .granule_rsp_i      (granule_rsp_i),
      .free_valid_o       (free_valid_o),
      .free_o             (free_o),
      .wr_req_valid_o     (wr_req_valid_o),
      .wr_req_ready_i     (wr_req_ready_i),
      .wr_req_o           (wr_req_o),
      .wr_data_valid_o    (wr_data_valid_o),
      .wr_data_ready_i    (wr_data_ready_i),
      .wr_data_o          (wr_data_o),
      .wr_strb_o          (wr_strb_o),
      .wr_data_last_o     (wr_data_last_o),
      .wr_rsp_valid_i     (wr_rsp_valid_i),
      .wr_rsp_i           (wr_rsp_i),
      .chk_valid_o        (chk_valid),
      .chk_ready_i        (chk_ready),
      .chk_slot_o         (chk_slot),
      .chk_mask_o         (chk_mask),
      .chk_recs_o         (chk_recs),
      .chk_last_o         (chk_last),
      .rpt_valid_o        (rpt_valid_o),
      .rpt_o              (rpt_o),
      .perf_records_o     (perf_records_o),
      .kill_valid_i       (kill_valid),
      .kill_slot_i        (kill_slot),
      .quiet_valid_o      (quiet_valid),
      .quiet_slot_o       (quiet_slot)
  );

  rh_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (check_cmd_valid),
      .cmd_ready_o  (check_cmd_ready),
      .cmd_i        (check_cmd),
      .chk_valid_i  (chk_valid),
      .chk_ready_o  (chk_ready),
      .chk_slot_i   (chk_slot),
      .chk_mask_i   (chk_mask),
      .chk_recs_i   (chk_recs),
      .chk_last_i   (chk_last),
      .rpt_valid_o  (check_rpt_valid),
      .rpt_o        (check_rpt),
      .kill_valid_i (kill_valid),
      .kill_slot_i  (kill_slot),
      .quiet_valid_o(),
      .quiet_slot_o ()
  );

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(string msg);
    $display("FAIL %0t: %s", $time, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  always @(posedge clk_i) cycle <= cycle + 1;

  // records of the sorted merge model
  typedef struct {
    int unsigned     bank;
    longint unsigned granule;
    byte unsigned    bytes[48];
    logic [31:0]     index;
  } rec_t;

  typedef struct {
    rh_group_cmd_t   cmd;
    int unsigned     rec_bytes;
    rec_t            recs[$];
    longint unsigned out_bytes;
  } group_t;

  group_t groups[$];
  bit group_killed[int];
  longint unsigned loaded_at[logic [31:0]];
  localparam int unsigned AllGroups = Groups + RateTrials + LateTrials + 2 * KillTrials
                                       + 2 * InFlightTrials + 2 * BehindTrials + 3 * ErrorTrials
                                       + 2 * PerfTrials + 2 * MeetTrials;
  int unsigned group_pending[AllGroups];
  int unsigned group_requests[AllGroups];
  int b_group[$];
  int b_tag[$];
  int unsigned responses_overtaken = 0;

  // behavioral stream buffers, absolute granule positions
  byte unsigned buffer[Banks][256][16];
  longint unsigned bank_write[Banks];
  longint unsigned bank_free[Banks];
  rec_t load_queue[Banks][$];
  rec_t free_expect[Banks][$];

  function automatic bit rec_before(rec_t a, rec_t b, int unsigned key_len);
    for (int unsigned i = 0; i < key_len; i++) begin
      if (a.bytes[i] != b.bytes[i]) return a.bytes[i] < b.bytes[i];
    end
    return a.index < b.index;
  endfunction

  task automatic add_group(int unsigned slot, bit final_pass, int unsigned rec_bytes,
                           longint unsigned dst, int unsigned max_count = 60,
                           int unsigned min_count = 1, int unsigned min_runs = 1);
    group_t      g;
    rec_t        runs      [Banks][$];
    int unsigned key_len;
    int unsigned runs_used;
    key_len = rec_bytes == 16 ? $urandom_range(1, 8) :
        rec_bytes == 32 ? $urandom_range(9, 24) : $urandom_range(25, 40);
    runs_used = $urandom_range(min_runs, Banks);
    g.cmd = '0;
    g.cmd.slot = RhSlotW'(slot);
    g.cmd.rec_code = 2'(rec_bytes / 16 - 1);
    g.cmd.key_len = 6'(key_len);
    g.cmd.final_pass = final_pass;
    g.cmd.dst_base = RhAddrW'(dst);
    g.rec_bytes = rec_bytes;
    for (int unsigned b = 0; b < runs_used; b++) begin
      int unsigned count;
      count = b == 1 || max_count == 0 ? 0 : $urandom_range(min_count, max_count);
      for (int unsigned k = 0; k < count; k++) begin
        rec_t r;
        r.bank  = b;
        r.index = 32'(groups.size() * 100000 + b * 1000 + k);
        for (int unsigned i = 0; i < 48; i++) r.bytes[i] = 8'h0;
        for (int unsigned i = 0; i < key_len; i++)
        r.bytes[i] = i < 2 ? 8'($urandom_range(0, 2)) : 8'($urandom);
        for (int unsigned i = 0; i < 4; i++) r.bytes[rec_bytes-8+i] = r.index[8*i+:8];
        runs[b].push_back(r);
      end
      // a run is sorted by (key, index)
      for (int unsigned i = 1; i < runs[b].size(); i++) begin
        for (int unsigned j = i; j > 0 && rec_before(runs[b][j], runs[b][j-1], key_len); j--) begin
          rec_t t;
          t = runs[b][j];
          runs[b][j] = runs[b][j-1];
          runs[b][j-1] = t;
        end
      end
      for (int unsigned k = 0; k < runs[b].size(); k++) load_queue[b].push_back(runs[b][k]);
      load_queue[b].push_back('{bank: 1000, granule: 0, bytes: '{default: 0}, index: 0});
    end
    // merge
    forever begin
      int best;
      best = -1;
      for (int unsigned b = 0; b < Banks; b++) begin
        if (runs[b].size() != 0 && (best < 0 || rec_before(runs[b][0], runs[best][0], key_len)))
          best = int'(b);
      end
      if (best < 0) break;
      g.recs.push_back(runs[best].pop_front());
    end
    g.cmd.total = RhCountW'(g.recs.size());
    g.out_bytes = final_pass ? 4 * g.recs.size() : rec_bytes * g.recs.size();
    groups.push_back(g);
  endtask

  // the merge model's records enter the buffers in run order as room allows
  task automatic load_buffers();
    for (int unsigned b = 0; b < Banks; b++) begin
      while (load_queue[b].size() != 0) begin
        rec_t r;
        r = load_queue[b][0];
        if (r.bank == 1000) begin
          // run end: the next run starts on a row boundary
          bank_write[b] = (bank_write[b] + Lanes - 1) / Lanes * Lanes;
          void'(load_queue[b].pop_front());
        end else begin
          int unsigned gran;
          int unsigned rec_bytes;
          rec_bytes = 0;
          for (int unsigned g = 0; g < groups.size(); g++) begin
            if (32'(groups[g].recs.size()) != 0 && r.index / 100000 == g)
              rec_bytes = groups[g].rec_bytes;
          end
          gran = rec_bytes / 16;
          if (bank_write[b] + gran - bank_free[b] > 256) break;
          for (int unsigned j = 0; j < gran; j++) begin
            for (int unsigned i = 0; i < 16; i++)
            buffer[b][(bank_write[b]+j)%256][i] = r.bytes[16*j+i];
            owner[b][(bank_write[b]+j)%256] = int'(r.index);
            owner_part[b][(bank_write[b]+j)%256] = j;
          end
          loaded_at[r.index] = bank_write[b];
          bank_write[b] += gran;
          void'(load_queue[b].pop_front());
        end
      end
    end
  endtask


  // root blocks; as at the top level, a group's blocks follow the first cycle its command is shown
  bit          rate_mode = 1'b0;
  int unsigned cmd_shown = 0;
  int unsigned root_group = 0;
  int unsigned root_pos = 0;
  int unsigned root_taken = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      root_valid_i <= 1'b0;
    end else begin
      if (root_valid_i && root_ready_o) begin
        if (root_end_i) begin
          root_group++;
          root_pos = 0;
        end else begin
          root_pos += root_taken;
        end
      end
      load_buffers();
      if (!(root_valid_i && !root_ready_o)) begin
        while (root_group < groups.size() && group_dead(
            root_group
        )) begin
          root_group++;
          root_pos = 0;
        end
        root_valid_i <= 1'b0;
        if (root_group < cmd_shown && (rate_mode || $urandom_range(0, 4) != 0)) begin
          group_t g;
          bit     ready;
          g     = groups[root_group];
          ready = 1'b1;
          if (root_pos >= g.recs.size()) begin
            root_valid_i <= 1'b1;
            root_end_i   <= 1'b1;
            root_slot_i  <= g.cmd.slot;
            root_recs_i  <= '0;
          end else begin
            rh_tree_rec_t [Lanes-1:0] recs;
            bit [Lanes-1:0] real_lane;
            int unsigned    want;
            int unsigned    n;
            // most blocks are full; some carry pads between real records
            want      = !rate_mode && $urandom_range(0, 3) == 0 ? $urandom_range(1, Lanes) : Lanes;
            real_lane = '1;
            if (want < Lanes) begin
              real_lane = '0;
              for (int unsigned placed = 0; placed < want;) begin
                int unsigned l;
                l = $urandom_range(0, Lanes - 1);
                if (!real_lane[l]) begin
                  real_lane[l] = 1'b1;
                  placed++;
                end
              end
            end
            recs = '0;
            n    = 0;
            for (int unsigned l = 0; l < Lanes; l++) begin
              if (real_lane[l] && root_pos + n < g.recs.size()) begin
                rec_t r;
                r = g.recs[root_pos+n];
                n++;
                if (!loaded_at.exists(r.index)) begin
                  ready = 1'b0;
                end else begin
                  recs[l].pad = 1'b0;
                  recs[l].run = RhRunW'(r.bank);
                  recs[l].seq = RhSeqW'(loaded_at[r.index]);
                  for (int unsigned b = 0; b < 8; b++) recs[l].prefix[63-8*b-:8] = r.bytes[b];
                end
              end else begin
                recs[l].pad    = 1'b1;
                recs[l].prefix = {$urandom, $urandom};
              end
            end
            if (ready) begin
              root_valid_i <= 1'b1;
              root_end_i   <= 1'b0;
              root_slot_i  <= g.cmd.slot;
              root_recs_i  <= recs;
              root_taken = n;
              for (int unsigned k = 0; k < n; k++) begin
                free_expect[g.recs[root_pos+k].bank].push_back(g.recs[root_pos+k]);
              end
            end
          end
        end
      end
    end
  end

  // Granule ports as rh_fetch_granule_port serves them: reads answered in order two cycles after
  // the grant, every read granted when presented at 2 and 4 lanes, and at 8 lanes an ordered
  // two-entry buffer behind a registered credit, with grants refused at random but never for
  // write_bound cycles in a row.
  localparam int unsigned PortEntries = RhWordOtherEntries;
  localparam int unsigned GrantBound = 3 * Lanes;

  typedef struct {
    int unsigned bank;
    int unsigned granule;
  } read_t;

  typedef struct {
    bit           valid;
    logic [127:0] data;
    int           record;
    int unsigned  part;
  } answer_t;

  read_t           port_buffer                           [  Lanes]          [  $];
  answer_t         port_pipe                             [  Lanes];
  answer_t         port_answer                           [  Lanes];
  int unsigned     port_refused                          [  Lanes];
  longint unsigned hold_until                            [  Lanes];
  int unsigned     grant_percent = Lanes == 8 ? 60 : 100;
  longint unsigned granule_reads = 0;
  longint unsigned credit_short_cycles = 0;
  longint unsigned credit_zero_cycles = 0;
  longint unsigned refusals = 0;

  // owner of every loaded buffer granule, granules of each record answered, reads in flight
  int              owner                                 [  Banks]          [256];
  int unsigned     owner_part                            [  Banks]          [256];
  int unsigned     answered                              [logic     [31:0]];
  int unsigned     inflight                              [RhSlots];
  longint unsigned last_answer                           [RhSlots];

  // read rate of one group, from the cycles in which its reads are presented
  int              rate_group = -1;
  longint unsigned rate_cycles                           [      $];

  function automatic int unsigned slot_of_record(int record);
    return int'(groups[record/100000].cmd.slot);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      granule_credit_i    <= '0;
      granule_rsp_valid_i <= '0;
      granule_rsp_i       <= '0;
      foreach (port_pipe[j]) port_pipe[j].valid <= 1'b0;
      foreach (port_answer[j]) port_answer[j].valid = 1'b0;
    end else begin
      // reads presented in this cycle are in flight in it
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (granule_req_valid_o[j]) begin
          int unsigned b;
          int unsigned g;
          b = int'(granule_req_o[j].leaf);
          g = int'(granule_req_o[j].granule);
          if (granule_credit_i[j] == '0)
            fail($sformatf("port %0d: read presented with no credit", j));
          if (b >= Banks) begin
            fail($sformatf("port %0d: read of leaf %0d", j, b));
          end else if (((g + 256 - bank_free[b] % 256) % 256) >= bank_write[b] - bank_free[b]
                       || owner[b][g] < 0) begin
            fail($sformatf("port %0d: read of granule %0d of bank %0d outside its records", j, g, b
                 ));
          end else begin
            inflight[slot_of_record(owner[b][g])]++;
            if (owner[b][g] / 100000 == rate_group) rate_cycles.push_back(cycle);
          end
          granule_reads++;
        end
        if (Lanes == 8 && granule_credit_i[j] != RhWordCreditW'(PortEntries)) credit_short_cycles++;
        if (Lanes == 8 && granule_credit_i[j] == '0) credit_zero_cycles++;
      end

      // a slot is quiet only once none of its reads is in flight
      if (quiet_valid && inflight[quiet_slot] != 0)
        fail($sformatf(
             "quiet of slot %0d with %0d granule reads in flight", quiet_slot, inflight[quiet_slot]
             ));

      // granules answered in this cycle
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (port_answer[j].valid && port_answer[j].record >= 0) begin
          int unsigned slot;
          slot = slot_of_record(port_answer[j].record);
          inflight[slot]--;
          last_answer[slot] = cycle;
          answered[port_answer[j].record] |= 1 << port_answer[j].part;
        end
      end

      // grants, buffer and credit
      for (int unsigned j = 0; j < Lanes; j++) begin
        bit    buffered;
        bit    presented;
        bit    grant;
        read_t head;
        buffered  = port_buffer[j].size() != 0;
        presented = buffered || granule_req_valid_o[j];
        if (buffered) begin
          head = port_buffer[j][0];
        end else begin
          head.bank    = int'(granule_req_o[j].leaf);
          head.granule = int'(granule_req_o[j].granule);
        end
        grant = presented;
        if (Lanes == 8 && presented && port_refused[j] + 2 < GrantBound) begin
          grant = cycle >= hold_until[j] && (rate_mode || $urandom_range(0, 99) < grant_percent);
        end
        if (grant) begin
          answer_t a;
          a.valid  = 1'b1;
          a.record = -1;
          a.part   = 0;
          a.data   = {8{16'hdead}};
          if (head.bank < Banks) begin
            for (int unsigned i = 0; i < 16; i++)
            a.data[8*i+:8] = buffer[head.bank][head.granule%256][i];
            a.record = owner[head.bank][head.granule%256];
            a.part   = owner_part[head.bank][head.granule%256];
          end
          port_pipe[j] <= a;
          port_refused[j] = 0;
          if (buffered) void'(port_buffer[j].pop_front());
        end else begin
          port_pipe[j].valid <= 1'b0;
          if (presented) begin
            port_refused[j]++;
            refusals++;
          end
        end
        if (granule_req_valid_o[j] && (buffered || !grant)) begin
          port_buffer[j].push_back('{bank: int'(granule_req_o[j].leaf),
                                   granule: int'(granule_req_o[j].granule)});
          if (port_buffer[j].size() > PortEntries) fail($sformatf("port %0d: buffer overrun", j));
        end
        granule_credit_i[j] <= RhWordCreditW'(PortEntries - port_buffer[j].size());
        port_answer[j] = port_pipe[j];
        granule_rsp_valid_i[j] <= port_pipe[j].valid;
        granule_rsp_i[j]       <= port_pipe[j].valid ? port_pipe[j].data : {8{16'hbeef}};
      end
    end
  end

  // frees in run order, after the record was read
  longint unsigned frees = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (free_valid_o[l]) begin
          int unsigned b;
          rec_t        r;
          int unsigned gran;
          b = int'(free_o[l].bank);
          // a killed group may leave some of its records unfreed, so its frees are matched by
          // position among its own records
          if (b < Banks && free_expect[b].size() != 0 && group_dead(
                  free_expect[b][0].index / 100000
              )) begin
            int unsigned killed_group;
            bit          matched;
            killed_group = free_expect[b][0].index / 100000;
            matched = 1'b0;
            for (int q = 0; q < free_expect[b].size() && !matched; q++) begin
              r    = free_expect[b][q];
              gran = groups[r.index/100000].rec_bytes / 16;
              if (r.index / 100000 == killed_group &&
                  free_o[l].seq_end == RhSeqW'(loaded_at[r.index] + gran)) begin
                for (int d = q; d >= 0; d--) begin
                  if (free_expect[b][d].index / 100000 == killed_group) free_expect[b].delete(d);
                end
                bank_free[b] = loaded_at[r.index] + gran;
                matched = 1'b1;
              end
            end
            if (!matched) fail($sformatf("free of bank %0d outside the killed group", b));
            frees++;
          end else if (b >= Banks || free_expect[b].size() == 0) begin
            fail($sformatf("unexpected free of bank %0d", b));
          end else begin
            r    = free_expect[b].pop_front();
            gran = groups[r.index/100000].rec_bytes / 16;
            if (!answered.exists(r.index) || answered[r.index] != (1 << gran) - 1)
              fail($sformatf(
                   "record %0d freed before all %0d of its granules were answered", r.index, gran));
            if (free_o[l].seq_end != RhSeqW'(loaded_at[r.index] + gran))
              fail($sformatf(
                   "free bank %0d seq_end %0d, expected %0d",
                   b,
                   free_o[l].seq_end,
                   RhSeqW'(loaded_at[r.index] + gran)
                   ));
            if (free_o[l].slot != groups[r.index/100000].cmd.slot) fail("free with the wrong slot");
            bank_free[b] = loaded_at[r.index] + gran;
            frees++;
          end
        end
      end
    end
  end

  // write memory: random ready, in-order data, responses after a random delay
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
  } burst_t;

  byte unsigned    out_mem             [longint unsigned];
  int              hold_group = -1;
  burst_t          aw_queue            [$];
  longint unsigned b_due               [$];
  int unsigned     outstanding = 0;
  int unsigned     max_outstanding = 0;
  longint unsigned perf_total = 0;
  int unsigned     short_first = 0;

  // Write error injection. The responses of error_group wait until two of its bursts are
  // outstanding and while error_hold is set. The first one then given carries error_resp and its
  // later ones the other error code, and they are held for ErrorHold cycles after the first error.
  // With error_stall the address channel is held for ErrorStallCycles once two bursts of the group
  // are outstanding, so that its bursts queue, and it is released in the cycle of the error.
  localparam int unsigned ErrorHold = 50;
  localparam int unsigned ErrorStallCycles = 150;
  localparam int unsigned WriterUnit = 4;
  int                    error_group = -1;
  logic            [1:0] error_resp;
  bit                    error_given = 1'b0;
  longint unsigned       error_drive_cycle;
  bit                    aw_stall = 1'b0;
  bit                    error_hold = 1'b0;
  bit                    error_stall = 1'b0;
  longint unsigned       error_stall_end = 0;
  longint unsigned       index_words         [AllGroups];
  longint unsigned       w_beats             [AllGroups];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_req_ready_i  <= 1'b0;
      wr_data_ready_i <= 1'b0;
      wr_rsp_valid_i  <= 1'b0;
      wr_rsp_i        <= '0;
    end else begin
      perf_total += perf_records_o;
      if (wr_req_valid_o && wr_req_ready_i) begin
        longint unsigned addr;
        addr = longint'(wr_req_o.addr);
        if (addr % BeatBytes != 0) fail("unaligned write");
        if (int'(wr_req_o.len) + 1 > MaxBeats) fail("write burst over 1 KiB");
        if (addr % 4096 + (longint'(wr_req_o.len) + 1) * BeatBytes > 4096)
          fail("write burst crosses 4 KiB");
        aw_queue.push_back('{addr: addr, beats: int'(wr_req_o.len) + 1, sent: 0});
        begin
          int owner;
          owner = -1;
          foreach (groups[g]) begin
            if (addr + BeatBytes > longint'(groups[g].cmd.dst_base)
                && addr < longint'(groups[g].cmd.dst_base) + groups[g].out_bytes)
              owner = int'(g);
          end
          if (owner < 0) begin
            fail($sformatf("write burst at %h outside every output range", addr));
            owner = 0;
          end
          group_pending[owner]++;
          group_requests[owner]++;
          b_group.push_back(owner);
          b_tag.push_back(int'(wr_req_o.tag));
        end
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > RhWrBursts) fail("more than 16 write bursts outstanding");
      end
      if (wr_data_valid_o && wr_data_ready_i) begin
        if (aw_queue.size() == 0) begin
          fail("write data before its request");
        end else begin
          burst_t b;
          int     beat_owner;
          b = aw_queue[0];
          beat_owner = owner_of(b.addr + longint'(b.sent) * BeatBytes);
          if (beat_owner >= 0) begin
            w_beats[beat_owner]++;
            if (groups[beat_owner].cmd.final_pass) begin
              for (int unsigned j = 0; j < BeatBytes; j += 4)
              index_words[beat_owner] += wr_strb_o[j];
            end
          end
          for (int unsigned j = 0; j < BeatBytes; j++) begin
            if (wr_strb_o[j]) begin
              longint unsigned a;
              a = b.addr + longint'(b.sent) * BeatBytes + j;
              if (out_mem.exists(a)) fail($sformatf("byte %h written twice", a));
              out_mem[a] = wr_data_o[8*j+:8];
            end
          end
          if (wr_data_last_o != (b.sent + 1 == b.beats)) fail("wrong last flag");
          aw_queue[0].sent++;
          if (b.sent + 1 == b.beats) begin
            void'(aw_queue.pop_front());
            b_due.push_back(cycle + longint'(rate_mode ? $urandom_range(1, 20) : $urandom_range(
                            1, 200)));
          end
        end
      end
      // the first due response whose tag has no older burst waiting, so tags overtake each other
      wr_rsp_valid_i <= 1'b0;
      for (int k = 0; k < b_due.size(); k++) begin
        bit older;
        older = 1'b0;
        for (int j = 0; j < k; j++) if (b_tag[j] == b_tag[k]) older = 1'b1;
        if (!older && b_due[k] <= cycle && b_group[k] != hold_group
            && !(b_group[k] == error_group && !error_given
                 && (group_pending[b_group[k]] < 2 || error_hold || error_stall
                     && (error_stall_end == 0 || cycle < error_stall_end)))
            && !(b_group[k] == error_group && error_given
                 && cycle < error_drive_cycle + ErrorHold)) begin
          group_pending[b_group[k]]--;
          wr_rsp_valid_i <= 1'b1;
          wr_rsp_i.resp  <= AxiRespOkay;
          if (b_group[k] == error_group && error_given) begin
            wr_rsp_i.resp <= error_resp == AxiRespSlverr ? AxiRespDecerr : AxiRespSlverr;
          end else if (b_group[k] == error_group && group_pending[error_group] != 0) begin
            wr_rsp_i.resp <= error_resp;
            error_given = 1'b1;
            error_drive_cycle = cycle;
            if (error_stall) aw_stall = 1'b0;
          end
          wr_rsp_i.tag <= RhTagW'(b_tag[k]);
          b_due.delete(k);
          b_group.delete(k);
          b_tag.delete(k);
          outstanding--;
          if (k != 0) responses_overtaken++;
          break;
        end
      end
      if (error_stall && !error_given && error_stall_end == 0 && error_group >= 0
          && group_pending[error_group] >= 2) begin
        aw_stall = 1'b1;
        error_stall_end = cycle + ErrorStallCycles;
      end
      wr_req_ready_i <= !aw_stall && (rate_mode || error_given && error_stall || $urandom_range(
          0, 3
      ) != 0);
      wr_data_ready_i <= rate_mode || $urandom_range(0, 4) != 0;
    end
  end

  // a group killed by the bench, or failed by its write error, delivers and frees no more records
  function automatic bit group_dead(int unsigned index);
    return group_killed.exists(index) || int'(index) == error_group && error_given;
  endfunction

  // a killed final group gets no check command
  function automatic bit check_wanted(int unsigned index);
    return groups[index].cmd.final_pass && !group_killed.exists(index);
  endfunction

  // commands
  int unsigned   cmd_next = 0;
  bit            sweep_active = 1'b0;
  bit            sweep_cmd_valid = 1'b0;
  rh_group_cmd_t sweep_cmd;
  int unsigned   check_next = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_i     <= 1'b0;
      check_cmd_valid <= 1'b0;
    end else begin
      if (cmd_valid_i && !sweep_active && cmd_next >= cmd_shown) cmd_shown = cmd_next + 1;
      if (cmd_valid_i && cmd_ready_o && !sweep_active) cmd_next++;
      if (sweep_active) begin
        cmd_valid_i <= sweep_cmd_valid;
        cmd_i       <= sweep_cmd;
      end else if (!(cmd_valid_i && !cmd_ready_o)) begin
        cmd_valid_i <= cmd_next < groups.size() && $urandom_range(0, 1) != 0;
        cmd_i       <= groups[cmd_next<groups.size()?cmd_next : 0].cmd;
      end
      if (check_cmd_valid && check_cmd_ready) check_next++;
      while (check_next < groups.size() && !check_wanted(check_next)) check_next++;
      if (!(check_cmd_valid && !check_cmd_ready)) begin
        check_cmd_valid <= 1'b0;
        if (check_next < groups.size()) begin
          logic [31:0] sum;
          sum = '0;
          foreach (groups[check_next].recs[k])
          sum += rh_index_hash(groups[check_next].recs[k].index);
          check_cmd_valid    <= 1'b1;
          check_cmd.slot     <= groups[check_next].cmd.slot;
          check_cmd.enable   <= 1'b1;
          check_cmd.count    <= RhCountW'(groups[check_next].recs.size());
          check_cmd.checksum <= sum;
          check_cmd.key_len  <= groups[check_next].cmd.key_len;
        end
      end
    end
  end

  // reports and output check
  int unsigned reports = 0;
  int unsigned check_reports = 0;
  int unsigned finals = 0;
  bit check_done[int];
  int unsigned error_reports = 0;
  longint unsigned error_report_cycle;
  longint unsigned ok_report_cycle[int];

  always @(posedge clk_i) begin
    if (rst_ni && rpt_valid_o && sweep_active) begin
      fail($sformatf("report for slot %0d during the kill sweep", rpt_o.slot));
    end else if (rst_ni && rpt_valid_o && rpt_o.status != StatusOk) begin
      // an error report names the group's slot and the first error response, and comes in the
      // cycle after that response
      if (error_group < 0 || !error_given) begin
        fail($sformatf("error report for slot %0d with no write error given", rpt_o.slot));
      end else begin
        if (rpt_o.slot != groups[error_group].cmd.slot || rpt_o.status != StatusBusError
            || rpt_o.detail != 24'({4'(WriterUnit), error_resp}))
          fail($sformatf(
               "error report: slot %0d status %h detail %h, expected slot %0d detail %h",
               rpt_o.slot,
               rpt_o.status,
               rpt_o.detail,
               groups[error_group].cmd.slot,
               24'({
                 4'(WriterUnit), error_resp
               })
               ));
        if (cycle != error_drive_cycle + 2)
          fail($sformatf(
               "error report %0d cycles after the error response, expected in the next cycle",
               longint'(cycle) - longint'(error_drive_cycle) - 1
               ));
        if (error_reports != 0) fail($sformatf("second error report of group %0d", error_group));
      end
      error_reports++;
      error_report_cycle = cycle;
    end else if (rst_ni && rpt_valid_o) begin
      group_t g;
      g = groups[reports];
      if (int'(reports) == error_group)
        fail($sformatf("report of group %0d after its write error", error_group));
      ok_report_cycle[reports] = cycle;
      if (rpt_o.slot != g.cmd.slot || rpt_o.status != StatusOk)
        fail($sformatf("report %0d: slot %0d status %h", reports, rpt_o.slot, rpt_o.status));
      if (group_pending[reports] != 0)
        fail($sformatf(
             "report %0d with %0d of its writes outstanding", reports, group_pending[reports]));
      for (int unsigned k = 0; k < g.recs.size(); k++) begin
        if (g.cmd.final_pass) begin
          for (int unsigned i = 0; i < 4; i++) begin
            longint unsigned a;
            a = longint'(g.cmd.dst_base) + 4 * k + i;
            if (!out_mem.exists(a) || out_mem[a] != g.recs[k].index[8*i+:8])
              fail($sformatf("group %0d index %0d byte %0d wrong at %h", reports, k, i, a));
          end
        end else begin
          for (int unsigned i = 0; i < g.rec_bytes; i++) begin
            longint unsigned a;
            a = longint'(g.cmd.dst_base) + longint'(g.rec_bytes) * k + i;
            if (!out_mem.exists(a) || out_mem[a] != g.recs[k].bytes[i])
              fail($sformatf("group %0d record %0d byte %0d wrong at %h", reports, k, i, a));
          end
        end
      end
      reports++;
    end
    if (rst_ni && check_rpt_valid) begin
      // the oldest final group not yet checked, a killed group that was not checked skipped
      int gi;
      gi = -1;
      foreach (groups[g]) begin
        if (gi < 0 && groups[g].cmd.final_pass && !check_done.exists(g) && !group_killed.exists(g))
          gi = g;
      end
      if (gi < 0) begin
        fail("check report with no final group waiting");
        gi = 0;
      end
      check_done[gi] = 1'b1;
      if (check_rpt.slot != groups[gi].cmd.slot)
        fail($sformatf(
             "check report %0d: slot %0d, expected %0d",
             check_reports,
             check_rpt.slot,
             groups[gi].cmd.slot
             ));
      if (check_rpt.status != StatusOk || check_rpt.count != RhCountW'(groups[gi].recs.size()))
        fail($sformatf(
             "check report %0d: status %h detail %h count %0d",
             check_reports,
             check_rpt.status,
             check_rpt.detail,
             check_rpt.count
             ));
      check_reports++;
    end
  end

  // kills: one group at a time, killed a given number of cycles after its command, then a group
  // on the same slot that must complete normally
  int unsigned     kills_pending          [RhSlots];
  int unsigned     quiets = 0;
  int              killed_index = -1;
  longint unsigned kill_cycle;
  bit              request_waiting = 1'b0;

  function automatic int owner_of(longint unsigned addr);
    int owner;
    owner = -1;
    foreach (groups[g]) begin
      if (addr + BeatBytes > longint'(groups[g].cmd.dst_base)
          && addr < longint'(groups[g].cmd.dst_base) + groups[g].out_bytes)
        owner = int'(g);
    end
    return owner;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && !sweep_active) begin
      if (quiet_valid) begin
        if (kills_pending[quiet_slot] == 0) begin
          fail($sformatf("quiet for slot %0d without a kill", quiet_slot));
        end else begin
          kills_pending[quiet_slot]--;
          quiets++;
          if (killed_index >= 0 && group_pending[killed_index] != 0)
            fail($sformatf(
                 "quiet for slot %0d with %0d writes outstanding",
                 quiet_slot,
                 group_pending[killed_index]
                 ));
        end
      end
      if (killed_index >= 0 && cycle > kill_cycle) begin
        if (rpt_valid_o && rpt_o.slot == groups[killed_index].cmd.slot && reports == killed_index)
          fail($sformatf("report for group %0d after its kill", killed_index));
        if (wr_req_valid_o && !request_waiting && owner_of(longint'(wr_req_o.addr)) == killed_index)
          fail($sformatf("new write burst for group %0d after its kill", killed_index));
      end
      // no new request of a failed slot from the cycle after its error response
      if (error_group >= 0 && error_given && cycle >= error_drive_cycle + 2 && wr_req_valid_o
          && !request_waiting && wr_req_o.slot == groups[error_group].cmd.slot)
        fail($sformatf(
             "new write burst of slot %0d %0d cycles after its error response",
             wr_req_o.slot,
             cycle - error_drive_cycle - 1
             ));
      if (kill_valid) begin
        kills_pending[kill_slot]++;
      end
    end
    request_waiting <= rst_ni && wr_req_valid_o && !wr_req_ready_i;
  end

  // With in_flight set the kill lands in a cycle in which the group presents granule reads, and at
  // 8 lanes every port then holds its grants for 16 cycles, so the reads stay in flight well past
  // the quiet that the kill alone would give.
  task automatic kill_trial(int unsigned slot, int unsigned delay, longint unsigned dst,
                            bit in_flight = 1'b0);
    int unsigned     index;
    int unsigned     quiets_before;
    longint unsigned start;
    index = groups.size();
    add_group(slot, 1'b0, in_flight ? 48 : 16 * $urandom_range(1, 3), dst, 60, in_flight ? 30 : 1);
    start = cycle;
    while (cmd_next <= index && cycle < start + 10000) @(posedge clk_i);
    quiets_before = quiets;
    if (in_flight) begin
      bit              seen;
      longint unsigned kill_at;
      int unsigned     reads_at_kill;
      seen = 1'b0;
      while (!seen && cycle < start + 20000) begin
        @(negedge clk_i);
        for (int unsigned j = 0; j < Lanes; j++) begin
          if (granule_req_valid_o[j] && granule_req_o[j].leaf < Banks
              && owner[granule_req_o[j].leaf][granule_req_o[j].granule] / 100000 == int'(index))
            seen = 1'b1;
        end
      end
      if (!seen) fail("kill with reads in flight: the group presented no read");
      if (Lanes == 8) foreach (hold_until[j]) hold_until[j] = cycle + 16;
      main_kill_valid = 1'b1;
      main_kill_slot  = RhSlotW'(slot);
      kill_at         = cycle;
      @(negedge clk_i);
      main_kill_valid     = 1'b0;
      reads_at_kill       = inflight[slot];
      kill_cycle          = cycle;
      killed_index        = int'(index);
      group_killed[index] = 1'b1;
      if (reads_at_kill == 0) fail("kill with reads in flight: no read in flight at the kill");
      start = cycle;
      while (quiets == quiets_before && cycle < start + 20000) @(posedge clk_i);
      if (quiets == quiets_before) fail($sformatf("no quiet for slot %0d after its kill", slot));
      if (last_answer[slot] < kill_at)
        fail("kill with reads in flight: no granule answered after the kill");
      $display(
          "kill with %0d granule reads in flight: last granule %0d cycles after the kill, quiet after %0d",
          reads_at_kill, last_answer[slot] - kill_at, cycle - kill_at);
    end else begin
      repeat (delay) @(posedge clk_i);
      main_kill_valid <= 1'b1;
      main_kill_slot  <= RhSlotW'(slot);
      @(posedge clk_i);
      kill_cycle = cycle;
      killed_index = int'(index);
      group_killed[index] = 1'b1;
      main_kill_valid <= 1'b0;
      start = cycle;
      while (quiets == quiets_before && cycle < start + 20000) @(posedge clk_i);
      if (quiets == quiets_before) fail($sformatf("no quiet for slot %0d after its kill", slot));
      if (reports > index)
        $display(
            "kill of slot %0d %0d cycles after its command: reported before the kill", slot, delay
        );
      else
        $display(
            "kill of slot %0d %0d cycles after its command: dropped, quiet after %0d cycles",
            slot,
            delay,
            cycle - start
        );
    end
    // the group is done either way, reported before the kill or dropped
    if (reports == index) reports++;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int q = 0; q < free_expect[b].size(); q++) begin
        if (free_expect[b][q].index / 100000 == index) begin
          free_expect[b].delete(q);
          q--;
        end
      end
      bank_free[b] = bank_write[b];
    end
    repeat (20) @(posedge clk_i);
    killed_index = -1;
    if (quiets != quiets_before + 1)
      fail($sformatf("%0d quiet pulses for one kill", quiets - quiets_before));

    // the slot is free again
    index = groups.size();
    add_group(slot, 1'b0, 16 * $urandom_range(1, 3), dst + 64'h10_0000);
    start = cycle;
    while (reports <= index && cycle < start + 20000) @(posedge clk_i);
    if (reports <= index)
      fail($sformatf("group %0d after a kill of slot %0d never reported", index, slot));
  endtask

  // kills behind an older group: the older group's write responses are held, so it stays at the
  // head of the queue until the killed group's quiet has been seen
  bit              behind_check = 1'b0;
  bit              behind_model_killed [RhSlots];
  longint unsigned behind_release;
  longint unsigned behind_delay;
  longint unsigned behind_kill_cycle;
  int              behind_offset;
  int unsigned     behind_second;
  int unsigned     behind_quiets;
  longint unsigned behind_first_quiet;
  int              behind_head = -1;

  always @(posedge clk_i) begin
    if (rst_ni && behind_check) begin
      int pick;
      pick = -1;
      for (int s = 0; s < RhSlots; s++) begin
        if (pick < 0 && behind_model_killed[s] && !(kill_seen_valid && kill_seen_slot == RhSlotW'(s))
            && (s != SweepSlot || cycle >= behind_release)) begin
          pick = s;
        end
      end
      if (quiet_valid != (pick >= 0) || quiet_valid && quiet_slot != RhSlotW'(pick))
        fail($sformatf(
             "behind offset %0d slot %0d: quiet %0d slot %0d in cycle %0d, expected %0d",
             behind_offset,
             behind_second,
             quiet_valid,
             quiet_slot,
             cycle - behind_kill_cycle,
             pick
             ));
      if (quiet_valid) behind_model_killed[quiet_slot] = 1'b0;
      if (kill_seen_valid) behind_model_killed[kill_seen_slot] = 1'b1;
    end
    if (rst_ni && quiet_valid) begin
      if (behind_quiets == 0) behind_first_quiet = cycle;
      behind_quiets++;
      if (behind_head >= 0 && reports > behind_head)
        fail($sformatf(
             "quiet for slot %0d after the older group %0d retired", quiet_slot, behind_head));
    end
  end

  // started: the killed group has written some bursts; otherwise it never reaches the root. A
  // check trial puts a second kill at the reference release plus the offset.
  task automatic behind_trial(bit started, bit check, int offset, int unsigned second,
                              bit final_head, longint unsigned dst);
    int unsigned     head_index;
    int unsigned     index;
    longint unsigned start;
    head_index = groups.size();
    add_group(0, final_head, 16 * $urandom_range(1, 3), dst, 20);
    if (final_head) finals++;
    hold_group = int'(head_index);
    behind_head = int'(head_index);
    index = groups.size();
    add_group(SweepSlot, 1'b0, 16 * $urandom_range(1, 3), dst + 64'h10_0000, started ? 60 : 0);
    if (!started) group_killed[index] = 1'b1;

    // the older group ends at the root and the killed one is queued, or has written bursts
    start = cycle;
    while ((cmd_next <= index || root_group <= head_index || group_requests[head_index] == 0
            || started && group_requests[index] < 2) && cycle < start + 20000)
      @(posedge clk_i);
    if (cycle >= start + 20000) fail("behind trial: setup timed out");
    if (reports > head_index) fail("behind trial: the older group retired before the kill");

    behind_offset = offset;
    behind_second = second;
    behind_quiets = 0;
    foreach (behind_model_killed[s]) behind_model_killed[s] = 1'b0;
    behind_check = check;
    main_kill_valid <= 1'b1;
    main_kill_slot  <= RhSlotW'(SweepSlot);
    behind_kill_cycle = cycle + 1;
    if (check) behind_release = behind_kill_cycle + behind_delay;
    @(posedge clk_i);
    kill_cycle = cycle;
    killed_index = int'(index);
    group_killed[index] = 1'b1;
    main_kill_valid <= 1'b0;
    if (check) begin
      if (behind_delay < 2) fail("behind trial: the slot is released too early");
      while (longint'(cycle) + 1 < longint'(behind_release) + offset) @(posedge clk_i);
      main_kill_valid <= 1'b1;
      main_kill_slot  <= RhSlotW'(second);
      @(posedge clk_i);
      main_kill_valid <= 1'b0;
      repeat (40) @(posedge clk_i);
      behind_check = 1'b0;
      if (behind_quiets != (second == SweepSlot && offset + int'(KillLatency) <= 0 ? 1 : 2))
        fail($sformatf("behind offset %0d slot %0d: %0d quiet pulses", offset, second, behind_quiets
             ));
      foreach (behind_model_killed[s])
      if (behind_model_killed[s])
        fail($sformatf("behind offset %0d: slot %0d never quiet", offset, s));
    end else begin
      start = cycle;
      while (behind_quiets == 0 && cycle < start + 2000) @(posedge clk_i);
      if (behind_quiets == 0) begin
        fail($sformatf("behind trial: no quiet for slot %0d while the older group waits", SweepSlot
             ));
      end else begin
        if (!started) begin
          behind_delay = behind_first_quiet - behind_kill_cycle;
          if (behind_delay > BehindQuietBound)
            fail($sformatf("behind trial: quiet %0d cycles after the kill", behind_delay));
        end
        $display("kill behind an older group, %0s: quiet after %0d cycles, older group unretired",
                 started ? "started" : "queued", behind_first_quiet - behind_kill_cycle);
      end
      repeat (5) @(posedge clk_i);
    end
    if (reports > head_index) fail("behind trial: the older group retired before the quiet");

    // the older group completes exactly once its responses return
    behind_head = -1;
    hold_group = -1;
    start = cycle;
    while (reports <= head_index && cycle < start + 20000) @(posedge clk_i);
    if (reports <= head_index) fail("behind trial: the older group never reported");
    if (reports == index) reports++;
    repeat (20) @(posedge clk_i);
    killed_index = -1;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int q = 0; q < free_expect[b].size(); q++) begin
        if (free_expect[b][q].index / 100000 == index) begin
          free_expect[b].delete(q);
          q--;
        end
      end
      bank_free[b] = bank_write[b];
    end
  endtask

  // a killed group's records leave the model, those not yet loaded included
  task automatic forget_group(int unsigned index);
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int q = 0; q < load_queue[b].size(); q++) begin
        if (load_queue[b][q].bank != 1000 && load_queue[b][q].index / 100000 == index) begin
          load_queue[b].delete(q);
          q--;
        end
      end
      for (int q = 0; q < free_expect[b].size(); q++) begin
        if (free_expect[b][q].index / 100000 == index) begin
          free_expect[b].delete(q);
          q--;
        end
      end
      bank_free[b] = bank_write[b];
    end
  endtask

  // a group on a slot after its kill must complete normally
  task automatic follow_group(int unsigned slot, longint unsigned dst);
    int unsigned     index;
    longint unsigned start;
    index = groups.size();
    add_group(slot, 1'b0, 16 * $urandom_range(1, 3), dst);
    start = cycle;
    while (reports <= index && cycle < start + 20000) @(posedge clk_i);
    if (reports <= index)
      fail($sformatf("group %0d after a kill of slot %0d never reported", index, slot));
  endtask

  // Write errors. A group of many bursts gets an error response while another of its bursts is
  // outstanding, at the head of the queue or behind an older group whose responses are held. The
  // error must be reported in the next cycle and only once, and no new request of the slot may be
  // presented from the cycle after the response. The slot is then killed in the third cycle after
  // the report, as rh_jobseq does, or kill_delay cycles after it, and its PERF_RECORDS count must
  // equal the entries strobed in its W beats.
  task automatic error_trial(bit behind, bit final_pass, int unsigned kill_delay, bit stall,
                             logic [1:0] resp, longint unsigned dst);
    int unsigned     head_index;
    int unsigned     index;
    int unsigned     quiets_before;
    longint unsigned perf_before;
    longint unsigned start;
    string           where;
    head_index = 0;
    if (behind) begin
      head_index = groups.size();
      add_group(0, 1'b0, 16 * $urandom_range(1, 3), dst, 8);
      hold_group = int'(head_index);
    end
    index = groups.size();
    add_group(SweepSlot, final_pass, 16 * $urandom_range(1, 3), dst + 64'h10_0000, 300, 150, Banks);
    perf_before     = perf_total;
    quiets_before   = quiets;
    error_resp      = resp;
    error_given     = 1'b0;
    error_reports   = 0;
    error_stall     = stall;
    error_stall_end = 0;
    error_group     = int'(index);
    start           = cycle;
    while (error_reports == 0 && cycle < start + 20000) @(posedge clk_i);
    if (!error_given)
      fail($sformatf("error trial: group %0d never had two bursts outstanding", index));
    else if (error_reports == 0) fail($sformatf("write error of group %0d never reported", index));
    if (behind && reports > head_index)
      fail("error trial: the older group retired before the error report");

    while (cycle < error_report_cycle + (kill_delay == 0 ? 2 : kill_delay)) @(posedge clk_i);
    main_kill_valid <= 1'b1;
    main_kill_slot  <= RhSlotW'(SweepSlot);
    @(posedge clk_i);
    kill_cycle = cycle;
    killed_index = int'(index);
    group_killed[index] = 1'b1;
    main_kill_valid <= 1'b0;
    while (quiets == quiets_before && cycle < start + 60000) @(posedge clk_i);
    if (quiets == quiets_before) fail($sformatf("no quiet for slot %0d after its kill", SweepSlot));
    where = behind ? "behind an older group" : "at the head";
    if (stall) where = {where, " with its bursts queued"};
    if (error_reports != 0)
      $display(
          "write error %0s, group of %0d records %0s: reported %0d cycle after the response, kill %0d cycles later, quiet after %0d",
          where,
          groups[index].recs.size(),
          final_pass ? "final" : "intermediate",
          error_report_cycle - error_drive_cycle - 1,
          kill_cycle - error_report_cycle,
          cycle - kill_cycle
      );
    repeat (20) @(posedge clk_i);
    if (error_reports != 1) fail($sformatf("%0d error reports for one group", error_reports));
    if (behind && reports > head_index) fail("error trial: the older group retired while held");

    if (behind) begin
      hold_group = -1;
      while (reports <= head_index && cycle < start + 80000) @(posedge clk_i);
      if (reports <= head_index) fail("error trial: the older group never reported");
    end
    if (reports == index) reports++;
    if (final_pass && check_done.exists(index)) finals++;
    if (final_pass && perf_total - perf_before != index_words[index])
      fail($sformatf(
           "perf records grew by %0d, %0d entries strobed",
           perf_total - perf_before,
           index_words[index]
           ));
    killed_index = -1;
    error_group  = -1;
    error_stall  = 1'b0;
    forget_group(index);
    follow_group(SweepSlot, dst + 64'h18_0000);
  endtask

  // Report port conflict. A group of slot 0 waits for its held responses at the head, a second
  // group of slot 0 behind it has completed, and a group of another slot with bursts outstanding
  // follows. Both holds are released together, so the head's last response is followed at once
  // by the error response of the third group. The second group is then ready to report in the
  // cycle of the error report and must report, once, in the cycle after it.
  task automatic conflict_trial(longint unsigned dst);
    int unsigned     head_index;
    int unsigned     ready_index;
    int unsigned     index;
    int unsigned     quiets_before;
    longint unsigned start;
    head_index = groups.size();
    add_group(0, 1'b0, 16 * $urandom_range(1, 3), dst, 8);
    hold_group  = int'(head_index);
    ready_index = groups.size();
    add_group(0, 1'b0, 16 * $urandom_range(1, 3), dst + 64'h08_0000, 8);
    index = groups.size();
    add_group(SweepSlot, 1'b0, 16 * $urandom_range(1, 3), dst + 64'h10_0000, 300, 150, Banks);
    quiets_before = quiets;
    error_resp    = AxiRespSlverr;
    error_given   = 1'b0;
    error_reports = 0;
    error_hold    = 1'b1;
    error_group   = int'(index);
    start         = cycle;
    while ((root_group <= ready_index || group_pending[index] < 2) && cycle < start + 20000)
      @(posedge clk_i);
    repeat (300) @(posedge clk_i);
    if (group_pending[ready_index] != 0 || group_pending[index] < 2 || reports > head_index)
      fail("conflict trial: setup not reached");
    hold_group = -1;
    error_hold = 1'b0;
    while ((error_reports == 0 || reports <= ready_index) && cycle < start + 40000)
      @(posedge clk_i);
    if (error_reports == 0 || reports <= ready_index) begin
      fail("conflict trial: a report is missing");
    end else if (ok_report_cycle[ready_index] != error_report_cycle + 1) begin
      fail($sformatf(
           "conflict trial: the waiting group reported %0d cycles after the error report",
           longint'(ok_report_cycle[ready_index]) - longint'(error_report_cycle)
           ));
    end
    $display("report port conflict: error report in cycle %0d, waiting head report in cycle %0d",
             error_report_cycle - start, ok_report_cycle[ready_index] - start);
    repeat (2) @(posedge clk_i);
    main_kill_valid <= 1'b1;
    main_kill_slot  <= RhSlotW'(SweepSlot);
    @(posedge clk_i);
    kill_cycle = cycle;
    killed_index = int'(index);
    group_killed[index] = 1'b1;
    main_kill_valid <= 1'b0;
    while (quiets == quiets_before && cycle < start + 60000) @(posedge clk_i);
    if (quiets == quiets_before) fail($sformatf("no quiet for slot %0d after its kill", SweepSlot));
    repeat (20) @(posedge clk_i);
    if (error_reports != 1) fail($sformatf("%0d error reports for one group", error_reports));
    if (reports == index) reports++;
    killed_index = -1;
    error_group  = -1;
    forget_group(index);
    follow_group(SweepSlot, dst + 64'h18_0000);
  endtask

  // Error response against the kill. The responses of a group are held with two bursts
  // outstanding, and the first, an error, is released so that rh_write sees it offset cycles after
  // the kill of its slot (negative: before it). An error response seen before the kill is
  // reported in the next cycle, and one seen in the kill's cycle or later is never reported. A
  // group of the same slot after the quiet must write exact.
  task automatic kill_meet_trial(int offset, longint unsigned dst);
    int unsigned     index;
    int unsigned     quiets_before;
    int              seen;
    longint unsigned start;
    index = groups.size();
    add_group(SweepSlot, 1'b0, 16 * $urandom_range(1, 3), dst, 300, 150, Banks);
    quiets_before = quiets;
    error_resp    = AxiRespSlverr;
    error_given   = 1'b0;
    error_reports = 0;
    error_hold    = 1'b1;
    error_group   = int'(index);
    start         = cycle;
    while (group_pending[index] < 2 && cycle < start + 20000) @(posedge clk_i);
    repeat (300) @(posedge clk_i);
    if (group_pending[index] < 2 || error_given) fail("kill meet trial: setup not reached");

    // the hold is released offset - 1 cycles after the kill is driven
    for (int t = 0; t <= 4; t++) begin
      if (t == 1 + offset) error_hold <= 1'b0;
      if (t == 2) begin
        main_kill_valid <= 1'b1;
        main_kill_slot  <= RhSlotW'(SweepSlot);
      end
      if (t == 3) begin
        kill_cycle = cycle;
        killed_index = int'(index);
        group_killed[index] = 1'b1;
        main_kill_valid <= 1'b0;
      end
      @(posedge clk_i);
    end
    while (quiets == quiets_before && cycle < start + 60000) @(posedge clk_i);
    if (quiets == quiets_before) fail($sformatf("no quiet for slot %0d after its kill", SweepSlot));
    repeat (20) @(posedge clk_i);
    if (!error_given) begin
      fail("kill meet trial: no error response given");
    end else begin
      seen = int'(longint'(error_drive_cycle) + 1 - longint'(kill_cycle));
      if (seen != offset)
        fail($sformatf(
             "kill meet trial: error response %0d cycles after the kill, meant %0d", seen, offset));
      if (error_reports != (offset < 0 ? 1 : 0))
        fail($sformatf(
             "kill meet trial: %0d error reports for a response %0d cycles after the kill",
             error_reports,
             offset
             ));
      $display("error response %0d cycles after the kill: %0d error reports, quiet after %0d",
               offset, error_reports, cycle - kill_cycle - 20);
    end
    if (reports == index) reports++;
    error_hold   = 1'b0;
    killed_index = -1;
    error_group  = -1;
    forget_group(index);
    follow_group(SweepSlot, dst + 64'h18_0000);
  endtask

  // Record count with a kill in mid-output. A final group of many bursts is killed after four of
  // its W beats and a long hold of the address channel, so that bursts wait behind the presented
  // one. PERF_RECORDS must grow by exactly the entries strobed in its W beats.
  localparam int unsigned PerfStallCycles = 200;

  task automatic perf_trial(int unsigned slot, longint unsigned dst);
    int unsigned     index;
    int unsigned     quiets_before;
    longint unsigned perf_before;
    longint unsigned start;
    index = groups.size();
    add_group(slot, 1'b1, 16 * $urandom_range(1, 3), dst, 400, 300, Banks);
    perf_before   = perf_total;
    quiets_before = quiets;
    start         = cycle;
    while (w_beats[index] < 4 && cycle < start + 20000) @(posedge clk_i);
    if (w_beats[index] < 4) fail("perf trial: the group sent no four W beats");
    aw_stall = 1'b1;
    repeat (PerfStallCycles) @(posedge clk_i);
    main_kill_valid <= 1'b1;
    main_kill_slot  <= RhSlotW'(slot);
    @(posedge clk_i);
    kill_cycle = cycle;
    killed_index = int'(index);
    group_killed[index] = 1'b1;
    main_kill_valid <= 1'b0;
    repeat (5) @(posedge clk_i);
    aw_stall = 1'b0;
    while (quiets == quiets_before && cycle < start + 40000) @(posedge clk_i);
    if (quiets == quiets_before) fail($sformatf("no quiet for slot %0d after its kill", slot));
    repeat (20) @(posedge clk_i);
    if (index_words[index] == 0 || index_words[index] >= groups[index].recs.size())
      fail($sformatf(
           "perf trial: %0d of %0d entries written, not a kill in mid-output",
           index_words[index],
           groups[index].recs.size()
           ));
    if (perf_total - perf_before != index_words[index])
      fail($sformatf(
           "perf records grew by %0d, %0d entries strobed",
           perf_total - perf_before,
           index_words[index]
           ));
    $display("kill in mid-output: %0d of %0d index entries strobed, perf records grew by %0d",
             index_words[index], groups[index].recs.size(), perf_total - perf_before);
    if (check_done.exists(index)) finals++;
    if (reports == index) reports++;
    killed_index = -1;
    forget_group(index);
    follow_group(slot, dst + 64'h18_0000);
  endtask

  // kill sweep
  function automatic rh_group_cmd_t sweep_command(logic [RhSlotW-1:0] slot);
    rh_group_cmd_t cmd;
    cmd          = '0;
    cmd.slot     = slot;
    cmd.total    = RhCountW'(64);
    cmd.rec_code = 2'd1;
    cmd.key_len  = 6'd24;
    cmd.dst_base = RhAddrW'(64'h7000_0000);
    return cmd;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && sweep_active && wr_req_valid_o) fail("write request during the kill sweep");
  end

  `include "tb_kill_sweep.svh"

  // every written byte lies in_range a group's exact output range
  task automatic check_extents();
    foreach (out_mem[a]) begin
      bit in_range;
      in_range = 1'b0;
      foreach (groups[g]) begin
        if (a >= longint'(groups[g].cmd.dst_base) && a < longint'(groups[g].cmd.dst_base) + groups[g].out_bytes)
          in_range = 1'b1;
      end
      if (!in_range) fail($sformatf("byte %h written outside every output range", a));
    end
  endtask

  // Read rate in steady state: a group of full blocks with the write channel always ready, over the
  // middle 90 % of its granule reads. The table figures hold at 4 lanes.
  localparam real RateTable[3] = '{4.00, 2.00, 1.33};
  localparam real RateMargin = 0.95;

  task automatic rate_trial(bit final_pass, int unsigned rec_bytes, longint unsigned dst);
    int unsigned     index;
    int unsigned     gran;
    int unsigned     low;
    int unsigned     high;
    int unsigned     reads;
    longint unsigned start;
    real             rate;
    index = groups.size();
    add_group(index % RhSlots, final_pass, rec_bytes, dst, 300, 150);
    if (final_pass) finals++;
    rate_cycles.delete();
    rate_group = int'(index);
    rate_mode  = 1'b1;
    start      = cycle;
    while ((reports <= index || check_reports < finals) && cycle < start + 50000) @(posedge clk_i);
    rate_mode  = 1'b0;
    rate_group = -1;
    if (reports <= index || check_reports < finals) begin
      fail($sformatf("rate group %0d never reported", index));
      return;
    end
    gran  = rec_bytes / 16;
    low   = rate_cycles.size() / 20;
    high  = rate_cycles.size() - 1 - low;
    reads = 0;
    foreach (rate_cycles[k])
      if (rate_cycles[k] >= rate_cycles[low] && rate_cycles[k] < rate_cycles[high]) reads++;
    rate = real'(reads) / real'(gran) / real'(rate_cycles[high] - rate_cycles[low]);
    $display(
        "MEASURE write_read_rate_rec%0d_%0s %0.2f records per cycle at %0d lanes (%0d records)",
        rec_bytes, final_pass ? "final" : "intermediate", rate, Lanes, groups[index].recs.size());
    if (Lanes == 4 && rate < RateMargin * RateTable[gran-1])
      fail($sformatf(
           "read rate of %0d-byte records %0.2f below %0.2f less 5 %%",
           rec_bytes,
           rate,
           RateTable[gran-1]
           ));
  endtask

  // Late granules at 8 lanes: once a group's first reads are out, the last port grants nothing for
  // 16 cycles while the others run on, and later every port holds for 12 cycles. Its blocks must
  // wait for the held granules, and the credit of the held ports must reach zero.
  task automatic late_trial(longint unsigned dst);
    int unsigned     index;
    longint unsigned start;
    longint unsigned zero_before;
    index = groups.size();
    add_group(index % RhSlots, 1'b0, 48, dst, 60, 30);
    rate_cycles.delete();
    rate_group  = int'(index);
    zero_before = credit_zero_cycles;
    start       = cycle;
    while (rate_cycles.size() == 0 && cycle < start + 20000) @(posedge clk_i);
    hold_until[Lanes-1] = cycle + 16;
    repeat (40) @(posedge clk_i);
    foreach (hold_until[j]) hold_until[j] = cycle + 12;
    while (reports <= index && cycle < start + 20000) @(posedge clk_i);
    rate_group = -1;
    if (reports <= index) fail("late granules: the group never reported");
    if (credit_zero_cycles == zero_before) fail("late granules: no port credit reached zero");
    $display("late granules: %0d port cycles at zero credit, group of %0d records exact",
             credit_zero_cycles - zero_before, groups[index].recs.size());
  endtask

  bit finished = 1'b0;

  initial begin
    longint unsigned dst;
    void'($urandom(Seed));
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_write[b] = 0;
      bank_free[b]  = 0;
      for (int unsigned g = 0; g < 256; g++) owner[b][g] = -1;
    end
    foreach (hold_until[j]) hold_until[j] = 0;
    foreach (port_refused[j]) port_refused[j] = 0;
    foreach (inflight[s]) inflight[s] = 0;
    foreach (last_answer[s]) last_answer[s] = 0;
    root_end_i      = 1'b0;
    root_slot_i     = '0;
    main_kill_valid = 1'b0;
    main_kill_slot  = '0;
    kills_pending   = '{default: 0};
    root_recs_i     = '0;
    cmd_i           = '0;
    check_cmd       = '0;
    dst             = 64'h4000_0000;
    for (int unsigned g = 0; g < Groups; g++) begin
      bit final_pass;
      int unsigned rec_bytes;
      final_pass = $urandom_range(0, 1);
      rec_bytes  = 16 * $urandom_range(1, 3);
      if (final_pass) begin
        add_group(g % RhSlots, 1'b1, rec_bytes, dst + 4 * $urandom_range(0, 300));
        finals++;
      end else begin
        add_group(g % RhSlots, 1'b0, rec_bytes, dst + BeatBytes * $urandom_range(0, 70));
      end
      dst += 64'h10_0000;
    end

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    for (longint unsigned c = 0; c < WatchdogCycles && !finished; c++) begin
      @(posedge clk_i);
      finished = reports == groups.size() && check_reports == finals;
    end
    if (!finished)
      $fatal(
          1,
          "FAIL tb_rh_write: watchdog (reports %0d of %0d, root group %0d)",
          reports,
          groups.size(),
          root_group
      );
    foreach (RateTable[k]) begin
      rate_trial(1'b0, 16 * (k + 1), dst);
      dst += 64'h10_0000;
      rate_trial(1'b1, 16 * (k + 1), dst);
      dst += 64'h10_0000;
    end
    if (Lanes == 8) begin
      late_trial(dst);
      dst += 64'h10_0000;
    end
    begin
      int unsigned delays[KillTrials] = '{0, 1, 3, 10, 40, 100, 200, 400};
      foreach (delays[k]) begin
        kill_trial(k % RhSlots, delays[k], dst);
        dst += 64'h20_0000;
      end
      for (int unsigned k = 0; k < InFlightTrials; k++) begin
        kill_trial(k % RhSlots, 0, dst, 1'b1);
        dst += 64'h20_0000;
      end
      if (quiets != KillTrials + InFlightTrials)
        fail($sformatf("%0d quiet pulses for %0d kills", quiets, KillTrials + InFlightTrials));
    end
    behind_trial(1'b0, 1'b0, 0, SweepSlot, 1'b0, dst);
    dst += 64'h20_0000;
    for (int offset = -1; offset <= 1; offset++) begin
      behind_trial(1'b0, 1'b1, offset, SweepSlot, offset == 0, dst);
      dst += 64'h20_0000;
      behind_trial(1'b0, 1'b1, offset, SweepOther, offset != 0, dst);
      dst += 64'h20_0000;
    end
    behind_trial(1'b1, 1'b0, 0, SweepSlot, 1'b1, dst);
    dst += 64'h20_0000;
    behind_trial(1'b1, 1'b0, 0, SweepSlot, 1'b0, dst);
    dst += 64'h20_0000;
    error_trial(1'b0, 1'b0, 0, 1'b1, AxiRespSlverr, dst);
    dst += 64'h20_0000;
    error_trial(1'b0, 1'b1, 0, 1'b0, AxiRespDecerr, dst);
    dst += 64'h20_0000;
    error_trial(1'b0, 1'b0, LateKillCycles, 1'b0, AxiRespSlverr, dst);
    dst += 64'h20_0000;
    error_trial(1'b1, 1'b0, 0, 1'b1, AxiRespDecerr, dst);
    dst += 64'h20_0000;
    error_trial(1'b1, 1'b1, LateKillCycles, 1'b0, AxiRespSlverr, dst);
    dst += 64'h20_0000;
    conflict_trial(dst);
    dst += 64'h20_0000;
    for (int offset = -1; offset + 1 < MeetTrials; offset++) begin
      kill_meet_trial(offset, dst);
      dst += 64'h20_0000;
    end
    for (int unsigned k = 0; k < PerfTrials; k++) begin
      perf_trial(k % RhSlots, dst);
      dst += 64'h20_0000;
    end
    kill_sweep();
    check_extents();
    begin
      longint unsigned final_records;
      final_records = 0;
      foreach (groups[g]) begin
        if (groups[g].cmd.final_pass)
          final_records += group_killed.exists(g) ? index_words[g] : groups[g].recs.size();
      end
      if (perf_total != final_records)
        fail($sformatf("perf records %0d, expected %0d", perf_total, final_records));
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      if (free_expect[b].size() != 0)
        fail($sformatf("bank %0d: %0d records never freed", b, free_expect[b].size()));
    end
    repeat (10) @(posedge clk_i);
    if (responses_overtaken == 0) fail("no write response overtook an older one");
    if (errors != 0) $fatal(1, "FAIL tb_rh_write: %0d errors", errors);
    $display(
        "PASS tb_rh_write lanes %0d: %0d groups, %0d frees, %0d granule reads, %0d refused, max %0d bursts outstanding, %0d responses out of order",
        Lanes, groups.size(), frees, granule_reads, refusals, max_outstanding, responses_overtaken);
    $finish;
  end

endmodule
