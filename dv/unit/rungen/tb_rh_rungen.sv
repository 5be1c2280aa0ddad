// model arithmetic mixes int, longint and field widths freely
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module tb_rh_rungen;
  import rh_pkg::*;

  parameter int unsigned TbLanes = 4;

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: TbLanes, max_key: 40};
  localparam int unsigned Lanes = TbLanes;
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned MaxBurstBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned SeedDefault = 32'h0052_4e47;
  localparam logic [RhAddrW-1:0] RegionBase = 48'h10_0000_0000;
  localparam logic [RhAddrW-1:0] RegionStride = 48'h00_0100_0000;

  typedef struct {
    int unsigned        slot;
    int unsigned        count;
    int unsigned        rec_code;
    int unsigned        run_log2;
    int unsigned        key_len;
    logic [RhAddrW-1:0] dst_base;
    int                 kill_after_beats;
    int                 kill_after_keys;
    int                 error_burst;
    int unsigned        error_bursts;
    logic [1:0]         error_resp;
    int unsigned        error_kill_delay;
    int unsigned        duplicates;
    bit                 partial_beats;
  } job_t;

  typedef struct {
    logic [RhAddrW-1:0] addr;
    int unsigned        beats;
    int unsigned        slot;
    int unsigned        job;
    logic [1:0]         resp;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [RhTagW-1:0] tag;
    logic [1:0] resp;
  } response_t;

  typedef struct {
    int job;
    longint unsigned due;
  } error_kill_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned slot;
  } quiet_event_t;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  longint unsigned                 cycle = 0;
  int unsigned                     errors = 0;
  int unsigned                     seed;

  // device ports
  logic                            cmd_valid;
  logic                            cmd_ready;
  rh_rungen_cmd_t                  cmd;
  logic                            key_valid;
  logic                            key_ready;
  rh_key_rec_t     [    Lanes-1:0] key_recs;
  logic            [    Lanes-1:0] key_mask;
  logic            [  RhSlotW-1:0] key_slot;
  logic                            key_last;
  logic                            wr_req_valid;
  logic                            wr_req_ready;
  rh_mem_req_t                     wr_req;
  logic                            wr_data_valid;
  logic                            wr_data_ready;
  logic            [ BeatBits-1:0] wr_data;
  logic            [BeatBytes-1:0] wr_strb;
  logic                            wr_data_last;
  logic                            wr_rsp_valid;
  rh_wr_rsp_t                      wr_rsp;
  logic                            rpt_valid;
  rh_report_t                      rpt;
  logic                            kill_valid;
  logic            [  RhSlotW-1:0] kill_slot;
  logic                            stream_kill_valid;
  logic            [  RhSlotW-1:0] stream_kill_slot;
  logic                            timed_kill_valid;
  logic            [  RhSlotW-1:0] timed_kill_slot;
  logic                            quiet_valid;
  logic                            probe_kill_valid;
  logic                            error_kill_valid;
  logic            [  RhSlotW-1:0] error_kill_slot;
  logic                            edge_kill_valid;
  logic                            behind_kill_valid;
  logic            [  RhSlotW-1:0] behind_kill_slot;
  logic            [  RhSlotW-1:0] edge_kill_slot;
  logic            [  RhSlotW-1:0] probe_kill_slot;
  logic            [  RhSlotW-1:0] quiet_slot;

  rh_rungen #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .key_valid_i    (key_valid),
      .key_ready_o    (key_ready),
      .key_recs_i     (key_recs),
      .key_mask_i     (key_mask),
      .key_slot_i     (key_slot),
      .key_last_i     (key_last),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .wr_strb_o      (wr_strb),
      .wr_data_last_o (wr_data_last),
      .wr_rsp_valid_i (wr_rsp_valid),
      .wr_rsp_i       (wr_rsp),
      .rpt_valid_o    (rpt_valid),
      .rpt_o          (rpt),
      .kill_valid_i   (kill_valid),
      .kill_slot_i    (kill_slot),
      .quiet_valid_o  (quiet_valid),
      .quiet_slot_o   (quiet_slot)
  );

  always #5 clk = !clk;

  assign kill_valid = stream_kill_valid || timed_kill_valid || probe_kill_valid ||
      error_kill_valid || edge_kill_valid || behind_kill_valid;
  assign kill_slot = behind_kill_valid ? behind_kill_slot : edge_kill_valid ? edge_kill_slot :
      error_kill_valid ? error_kill_slot :
      probe_kill_valid ? probe_kill_slot : (timed_kill_valid ? timed_kill_slot : stream_kill_slot);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // jobs, their keys and the slots they use
  job_t jobs[$];
  logic [RhKeyW-1:0] job_keys[int][$];
  int slot_job[RhSlots];
  bit job_reported[int];
  bit job_error_reported[int];
  bit slot_failed[RhSlots];
  longint unsigned first_error_cycle[int];
  error_kill_t error_kills[$];
  quiet_event_t quiet_log[$];
  bit job_quiet[int];
  bit job_killed[int];
  int unsigned slot_busy[RhSlots];

  function automatic int unsigned rec_bytes(int unsigned code);
    return 16 * (code + 1);
  endfunction

  function automatic int unsigned key_width(int unsigned code);
    return code == 0 ? 8 : (code == 1 ? 24 : 40);
  endfunction

  function automatic logic [RhKeyW-1:0] random_key(job_t job);
    logic [RhKeyW-1:0] key;
    key = '0;
    for (int unsigned b = 0; b < job.key_len; b++) begin
      if (b == job.key_len - 1 || b < 2 || $urandom_range(3) == 0) begin
        key[RhKeyW-1-8*b-:8] = 8'($urandom_range(job.duplicates - 1));
      end
    end
    return key;
  endfunction

  int unsigned next_job = 0;

  function automatic void add_job(
      int unsigned count, int unsigned rec_code, int unsigned run_log2, int kill_after_beats = -1,
      int kill_after_keys = -1, int error_burst = -1, int unsigned duplicates = 4,
      bit partial_beats = 1'b1, int slot = -1, int unsigned error_bursts = 1,
      logic [1:0] error_resp = AxiRespSlverr, int unsigned error_kill_delay = 3);
    job_t job;
    job.slot = slot >= 0 ? slot : next_job % RhSlots;
    job.count = count;
    job.rec_code = rec_code;
    job.run_log2 = run_log2;
    job.key_len =
        $urandom_range(key_width(rec_code), rec_code == 0 ? 1 : key_width(rec_code - 1) + 1);
    job.dst_base = RegionBase + RhAddrW'(next_job) * RegionStride;
    job.kill_after_beats = kill_after_beats;
    job.kill_after_keys = kill_after_keys;
    job.error_burst = error_burst;
    job.error_bursts = error_bursts;
    job.error_resp = error_resp;
    job.error_kill_delay = error_kill_delay;
    job.duplicates = duplicates;
    job.partial_beats = partial_beats;
    jobs.push_back(job);
    for (int unsigned i = 0; i < count; i++) begin
      job_keys[next_job].push_back(random_key(job));
    end
    next_job++;
  endfunction

  // traffic knobs
  int unsigned key_gap_percent = 20;
  int unsigned req_ready_percent = 70;
  int unsigned data_ready_percent = 70;
  int unsigned rsp_latency_max = 40;
  int unsigned rsp_latency_min = 0;
  // the write multiplexer's client buffer of two requests and its hold at a change of slot
  bit          mux_model = 1'b0;

  // commands, in job order, each once its slot is free
  int unsigned cmd_next = 0;

  initial begin
    cmd_valid = 1'b0;
    cmd       = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
        cmd_next++;
      end else if (cmd_valid && job_killed[cmd_next]) begin
        // rh_jobseq withdraws the command of a slot that it kills
        cmd_valid <= 1'b0;
        cmd_next++;
      end else if (!cmd_valid && cmd_next < jobs.size() &&
                   slot_busy[jobs[cmd_next].slot] == 0 && $urandom_range(
              99
          ) >= 20) begin
        job_t job;
        job = jobs[cmd_next];
        slot_busy[job.slot] = 1;
        slot_job[job.slot] = cmd_next;
        cmd_valid    <= 1'b1;
        cmd.slot     <= RhSlotW'(job.slot);
        cmd.count    <= RhCountW'(job.count);
        cmd.rec_code <= 2'(job.rec_code);
        cmd.run_log2 <= RhRunLog2W'(job.run_log2);
        cmd.dst_base <= job.dst_base;
      end
    end
  end

  // key stream, with a kill where the job asks for one
  int unsigned key_job = 0;
  longint unsigned first_key_cycle[int];
  longint unsigned last_data_cycle[int];
  longint unsigned keys_done_cycle[int];
  longint unsigned report_cycle[int];

  initial begin
    key_valid = 1'b0;
    key_recs = '0;
    key_mask = '0;
    key_slot = '0;
    key_last = 1'b0;
    stream_kill_valid = 1'b0;
    stream_kill_slot = '0;
    wait (rst_n);
    while (1) begin
      int unsigned sent;
      int unsigned beats;
      job_t job;
      @(posedge clk);
      if (key_job >= jobs.size()) continue;
      if (key_job >= cmd_next + (cmd_valid ? 1 : 0)) continue;
      job   = jobs[key_job];
      sent  = 0;
      beats = 0;
      while (sent < job.count) begin
        int unsigned take;
        if (job.kill_after_beats >= 0 && beats == job.kill_after_beats) begin
          key_valid         <= 1'b0;
          stream_kill_valid <= 1'b1;
          stream_kill_slot  <= RhSlotW'(job.slot);
          job_killed[key_job] = 1'b1;
          @(posedge clk);
          stream_kill_valid <= 1'b0;
          break;
        end
        // a job killed by a timed kill stops its key stream, as extraction does
        if (job_killed[key_job]) begin
          key_valid <= 1'b0;
          break;
        end
        take = Lanes;
        if (job.partial_beats && $urandom_range(99) < 15) take = $urandom_range(Lanes, 1);
        if (take > job.count - sent) take = job.count - sent;
        if ($urandom_range(99) < key_gap_percent) begin
          key_valid <= 1'b0;
          @(posedge clk);
          continue;
        end
        key_valid <= 1'b1;
        key_slot  <= RhSlotW'(job.slot);
        key_last  <= sent + take == job.count;
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (lane < take) begin
            key_recs[lane].key   <= job_keys[key_job][sent+lane];
            key_recs[lane].index <= 32'(sent + lane);
            key_mask[lane]       <= 1'b1;
          end else begin
            key_recs[lane] <= rh_key_rec_t'({
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom
            });
            key_mask[lane] <= 1'b0;
          end
        end
        do @(posedge clk); while (!key_ready && !job_killed[key_job]);
        if (beats == 0) first_key_cycle[key_job] = cycle;
        sent += take;
        beats++;
      end
      key_valid <= 1'b0;
      key_last  <= 1'b0;
      keys_done_cycle[key_job] = cycle;
      if (job.kill_after_keys >= 0 && !job_killed[key_job]) begin
        int unsigned waited;
        waited = 0;
        while (waited < job.kill_after_keys) begin
          @(posedge clk);
          waited++;
        end
        stream_kill_valid <= 1'b1;
        stream_kill_slot  <= RhSlotW'(job.slot);
        job_killed[key_job] = 1'b1;
        @(posedge clk);
        stream_kill_valid <= 1'b0;
      end
      key_job++;
    end
  end

  // timed kills: after a number of cycles from another job's kill
  longint unsigned kill_cycle[int];
  longint unsigned last_kill_cycle[int];
  longint unsigned quiet_cycle[int];
  int timed_kill_job = -1;
  int timed_kill_after_job = -1;
  int timed_kill_delay = 0;
  bit timed_kill_from_key = 1'b0;
  bit timed_kill_again = 1'b0;

  always @(posedge clk) begin
    if (rst_n && kill_valid) begin
      if (32'(stream_kill_valid) + 32'(timed_kill_valid) + 32'(probe_kill_valid) +
          32'(error_kill_valid) + 32'(edge_kill_valid) + 32'(behind_kill_valid) > 1) begin
        fail("two kills in one cycle");
      end
      for (int index = 0; index < jobs.size(); index++) begin
        if (job_killed[index] && jobs[index].slot == kill_slot && !job_quiet[index] &&
            !job_reported[index]) begin
          if (!kill_cycle.exists(index)) kill_cycle[index] = cycle;
          last_kill_cycle[index] = cycle;
        end
      end
    end
  end

  // the reference is another job's first kill, or its first key
  function automatic bit timed_reference_known();
    return timed_kill_from_key ? first_key_cycle.exists(timed_kill_after_job) :
        kill_cycle.exists(timed_kill_after_job);
  endfunction

  function automatic longint unsigned timed_reference();
    return timed_kill_from_key ? first_key_cycle[timed_kill_after_job] :
        kill_cycle[timed_kill_after_job];
  endfunction

  initial begin
    timed_kill_valid = 1'b0;
    timed_kill_slot  = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      timed_kill_valid <= 1'b0;
      if (timed_kill_job >= 0 && timed_reference_known() &&
          cycle + 1 == timed_reference() + timed_kill_delay) begin
        timed_kill_valid <= 1'b1;
        timed_kill_slot  <= RhSlotW'(jobs[timed_kill_job].slot);
        if (!timed_kill_again) job_killed[timed_kill_job] = 1'b1;
        timed_kill_job = -1;
      end
    end
  end

  // probe kills, timed from the device's state: with both key input registers holding beats of
  // the job and the second one its last, or in the cycle after a refused write request, with
  // every request refused until eight cycles after the kill
  int probe_queued_job = -1;
  int probe_refused_job = -1;
  int probe_hold_cycles = 0;
  bit probe_queued_done = 1'b0;
  bit probe_refused_done = 1'b0;
  bit probe_refused_taken = 1'b0;
  bit probe_refused_watch = 1'b0;
  int unsigned probe_refused_requests = 0;
  rh_mem_req_t probe_refused_req;
  int probe_move_job = -1;
  bit probe_move_done = 1'b0;

  // a leaf still reads the job's run while the next job's run is the target and holds a block for
  // that leaf, so the leaf moves to it in the cycles after a kill of the job
  function automatic bit leaf_behind_target();
    int unsigned next_slot;
    next_slot = jobs[probe_move_job+1].slot;
    if (!u_dut.u_merge.target_valid_q ||
        u_dut.u_merge.half_run_q[u_dut.u_merge.target_half_q].slot != RhSlotW'(next_slot)) begin
      return 1'b0;
    end
    for (int unsigned way = 0; way < 8; way++) begin
      if (u_dut.u_merge.leaf_gen_q[way] != u_dut.u_merge.target_gen_q &&
          !u_dut.u_merge.marker_sent_q[way] &&
          u_dut.u_merge.load_start[way] != u_dut.u_merge.load_end[way]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    probe_kill_valid = 1'b0;
    probe_kill_slot  = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      probe_kill_valid <= 1'b0;
      if (probe_queued_job >= 0 && !job_killed[probe_queued_job] &&
          slot_job[jobs[probe_queued_job].slot] == probe_queued_job &&
          u_dut.u_beat.u_fifo.count_q == 2'd2 &&
          u_dut.u_beat.u_fifo.gen_gated.storage_q[!u_dut.u_beat.u_fifo.read_ptr_q].last &&
          u_dut.u_beat.u_fifo.gen_gated.storage_q[!u_dut.u_beat.u_fifo.read_ptr_q].slot ==
              RhSlotW'(jobs[probe_queued_job].slot) &&
          u_dut.u_beat.u_fifo.gen_gated.storage_q[u_dut.u_beat.u_fifo.read_ptr_q].slot ==
              RhSlotW'(jobs[probe_queued_job].slot)) begin
        probe_kill_valid <= 1'b1;
        probe_kill_slot  <= RhSlotW'(jobs[probe_queued_job].slot);
        job_killed[probe_queued_job] = 1'b1;
        probe_queued_done = 1'b1;
        probe_queued_job = -1;
      end
      if (probe_move_job >= 0 && !job_killed[probe_move_job] &&
          slot_job[jobs[probe_move_job].slot] == probe_move_job &&
          leaf_behind_target()) begin
        probe_kill_valid <= 1'b1;
        probe_kill_slot  <= RhSlotW'(jobs[probe_move_job].slot);
        job_killed[probe_move_job] = 1'b1;
        probe_move_done = 1'b1;
        probe_move_job = -1;
      end
      if (probe_refused_watch && wr_req_valid && wr_req_ready && wr_req == probe_refused_req) begin
        probe_refused_taken = 1'b1;
        probe_refused_watch = 1'b0;
      end
      if (probe_hold_cycles > 0) begin
        if (!wr_req_valid || wr_req != probe_refused_req) begin
          fail("presented write request withdrawn or changed after the kill");
        end
        probe_hold_cycles--;
        if (probe_hold_cycles == 0) req_ready_percent = 70;
      end
      if (probe_refused_job >= 0 && !job_killed[probe_refused_job] && wr_req_valid &&
          !wr_req_ready && wr_req.slot == RhSlotW'(jobs[probe_refused_job].slot)) begin
        probe_kill_valid <= 1'b1;
        probe_kill_slot  <= RhSlotW'(jobs[probe_refused_job].slot);
        job_killed[probe_refused_job] = 1'b1;
        probe_refused_req = wr_req;
        probe_refused_requests = requests_of_slot[jobs[probe_refused_job].slot];
        probe_hold_cycles = 8;
        probe_refused_watch = 1'b1;
        probe_refused_done = 1'b1;
        probe_refused_job = -1;
      end
    end
  end

  // memory model
  logic [7:0] memory[longint unsigned];
  int unsigned written[longint unsigned];
  burst_t accepted[$];
  burst_t mux_buffer[$];
  int unsigned mux_open = 0;
  int unsigned mux_open_slot = 0;
  response_t responses[$];
  int unsigned beat_in_burst = 0;
  int unsigned bursts_of_job[int];
  int unsigned requests_of_slot[RhSlots];
  int unsigned responses_of_slot[RhSlots];
  int unsigned max_burst_seen = 0;
  longint unsigned run_done_cycle[int][int];
  longint unsigned first_request_cycle[int];

  function automatic int job_of_slot(int unsigned slot);
    return slot_job[slot];
  endfunction

  initial begin
    wr_req_ready  = 1'b0;
    wr_data_ready = 1'b0;
    wr_rsp_valid  = 1'b0;
    wr_rsp        = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);

      // requests
      if (wr_req_valid && wr_req_ready) begin
        burst_t          burst;
        job_t            job;
        int              index;
        longint unsigned start;
        longint unsigned stop;
        index       = job_of_slot(wr_req.slot);
        job         = jobs[index];
        burst.addr  = wr_req.addr;
        burst.beats = wr_req.len + 1;
        burst.slot  = wr_req.slot;
        burst.job   = index;
        burst.resp  = AxiRespOkay;
        if (job.error_burst >= 0 && bursts_of_job[index] >= job.error_burst &&
            bursts_of_job[index] < job.error_burst + job.error_bursts) begin
          burst.resp = job.error_resp;
        end
        bursts_of_job[index]++;
        if (!first_request_cycle.exists(index)) first_request_cycle[index] = cycle;
        requests_of_slot[wr_req.slot]++;
        if (job_quiet[index]) fail("request after quiet");
        if (wr_req.tag[RhSlotW-1:0] != wr_req.slot) fail("tag does not carry the slot");
        start = wr_req.addr;
        stop  = start + burst.beats * BeatBytes;
        if (start % BeatBytes != 0) fail("request not beat aligned");
        if (burst.beats * BeatBytes > RhMaxBurstBytes) fail("burst over 1 KiB");
        if (start / 4096 != (stop - 1) / 4096) fail("burst crosses 4 KiB");
        if (start < job.dst_base || stop > job.dst_base + (job.count * rec_bytes(
                job.rec_code
            ) + BeatBytes - 1) / BeatBytes * BeatBytes) begin
          fail($sformatf("request %h outside the job's runs", wr_req.addr));
        end
        if (burst.beats > max_burst_seen) max_burst_seen = burst.beats;
        if (mux_model) mux_buffer.push_back(burst);
        else accepted.push_back(burst);
      end

      // grant in request order, a new slot only once the open one is answered
      if (mux_model && mux_buffer.size() > 0 &&
          (mux_open == 0 || mux_buffer[0].slot == mux_open_slot)) begin
        mux_open_slot = mux_buffer[0].slot;
        mux_open++;
        accepted.push_back(mux_buffer.pop_front());
      end

      // data
      if (wr_data_valid && wr_data_ready) begin
        if (accepted.size() == 0) begin
          fail("data beat before its request");
        end else begin
          burst_t burst;
          burst = accepted[0];
          if (wr_data_last != (beat_in_burst + 1 == burst.beats)) fail("last flag misplaced");
          for (int unsigned b = 0; b < BeatBytes; b++) begin
            longint unsigned address;
            address = burst.addr + beat_in_burst * BeatBytes + b;
            if (wr_strb[b]) begin
              memory[address] = wr_data[8*b+:8];
              written[address]++;
              if (address >= jobs[burst.job].dst_base) begin
                run_done_cycle[burst.job][
                    int'((address-jobs[burst.job].dst_base)/
                         (rec_bytes(jobs[burst.job].rec_code)<<jobs[burst.job].run_log2))] = cycle;
              end
            end
          end
          last_data_cycle[burst.job] = cycle;
          beat_in_burst++;
          if (beat_in_burst == burst.beats) begin
            response_t response;
            response.due = cycle + (rsp_latency_min == 0 ? $urandom_range(rsp_latency_max) :
                                    $urandom_range(rsp_latency_max, rsp_latency_min));
            response.tag = RhTagW'(burst.slot);
            response.resp = burst.resp;
            responses.push_back(response);
            void'(accepted.pop_front());
            beat_in_burst = 0;
          end
        end
      end

      // responses in order, each after its latency
      wr_rsp_valid <= 1'b0;
      if (responses.size() > 0 && responses[0].due <= cycle) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp.tag   <= responses[0].tag;
        wr_rsp.resp  <= responses[0].resp;
        responses_of_slot[responses[0].tag[RhSlotW-1:0]]++;
        if (mux_model) mux_open--;
        void'(responses.pop_front());
      end

      wr_req_ready  <= $urandom_range(99) < req_ready_percent;
      wr_data_ready <= $urandom_range(99) < data_ready_percent;
      if (mux_model && mux_buffer.size() >= 2) wr_req_ready <= 1'b0;
      if (mux_model && accepted.size() == 0) wr_data_ready <= 1'b0;
    end
  end

  // reference model: each run sorted on (key, index); a job ended by a bus error is checked only
  // where it wrote
  function automatic void check_job(int index, bit partial = 1'b0);
    job_t job;
    int unsigned run_len;
    int unsigned bytes;
    int unsigned mismatches;
    job        = jobs[index];
    run_len    = 1 << job.run_log2;
    bytes      = rec_bytes(job.rec_code);
    mismatches = 0;
    for (int unsigned start = 0; start < job.count; start += run_len) begin
      logic [RhKeyW+RhIndexW-1:0] run[$];
      int unsigned stop;
      stop = start + run_len > job.count ? job.count : start + run_len;
      for (int unsigned i = start; i < stop; i++) begin
        run.push_back({job_keys[index][i], 32'(i)});
      end
      run.sort();
      for (int unsigned k = 0; k < run.size(); k++) begin
        for (int unsigned b = 0; b < bytes; b++) begin
          longint unsigned address;
          logic [7:0] expected;
          address = job.dst_base + (start + k) * bytes + b;
          if (b < key_width(job.rec_code)) begin
            expected = run[k][RhKeyW+RhIndexW-1-8*b-:8];
          end else if (b < key_width(job.rec_code) + 4) begin
            expected = run[k][8*(b-key_width(job.rec_code))+:8];
          end else begin
            expected = 8'h00;
          end
          if (partial && !written.exists(address)) continue;
          if (!written.exists(
                  address
              ) || written[address] != 1 || memory[address] !== expected) begin
            if (mismatches < 5) begin
              fail($sformatf(
                   "job %0d byte %h: wrote %0d times, got %h, expected %h",
                   index,
                   address,
                   written.exists(
                       address
                   ) ? written[address] : 0,
                   memory.exists(
                       address
                   ) ? memory[address] : 8'hxx,
                   expected
                   ));
            end
            mismatches++;
          end
        end
      end
    end
    // nothing written past the job's records
    for (int unsigned b = 0; b < 2 * BeatBytes; b++) begin
      longint unsigned address;
      address = job.dst_base + job.count * bytes + b;
      if (written.exists(address))
        fail($sformatf("job %0d wrote past its end at %h", index, address));
    end
    if (mismatches != 0) fail($sformatf("job %0d: %0d bytes wrong", index, mismatches));
  endfunction

  // reports and quiet pulses
  initial begin
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (rpt_valid) begin
        int   index;
        job_t job;
        index = slot_job[rpt.slot];
        job   = jobs[index];
        if (slot_busy[rpt.slot] == 0) fail("report for an idle slot");
        if (job_reported[index] || job_error_reported[index]) begin
          fail($sformatf("second report for job %0d", index));
        end
        if (job_killed[index]) fail($sformatf("report for killed job %0d", index));
        if (first_error_cycle.exists(index)) begin
          // a bus error is reported two cycles after its response, or up to three later behind
          // reports of lower slots, and the kill follows as rh_jobseq sends it
          longint unsigned delay;
          error_kill_t kill;
          delay = cycle - first_error_cycle[index];
          if (rpt.status != StatusBusError || rpt.detail != {18'd0, 4'd2, job.error_resp}) begin
            fail($sformatf(
                 "job %0d: report %h/%h, expected a bus error", index, rpt.status, rpt.detail));
          end
          if (delay < 2 || delay > 2 + RhSlots - 1) begin
            fail($sformatf(
                 "job %0d: bus error reported %0d cycles after its response, expected 2 to %0d",
                 index,
                 delay,
                 2 + RhSlots - 1
                 ));
          end
          job_error_reported[index] = 1'b1;
          report_cycle[index] = cycle;
          kill.job = index;
          kill.due = cycle + job.error_kill_delay;
          error_kills.push_back(kill);
          $display("job %0d bus error reported %0d cycles after the response, cycle %0d", index,
                   delay, cycle);
        end else begin
          if (requests_of_slot[rpt.slot] != responses_of_slot[rpt.slot]) begin
            fail($sformatf("job %0d reported before its responses", index));
          end
          if (job.error_burst >= 0 && rpt.status == StatusOk) begin
            fail($sformatf("job %0d reported OK before its error response", index));
          end
          if (rpt.status != StatusOk || rpt.detail != '0) begin
            fail($sformatf("job %0d: report status %h/%h", index, rpt.status, rpt.detail));
          end
          check_job(index);
          job_reported[index] = 1'b1;
          report_cycle[index] = cycle;
          slot_busy[rpt.slot] = 0;
          $display("job %0d done: slot %0d, %0d records of %0d bytes, runs of %0d, cycle %0d",
                   index, rpt.slot, job.count, rec_bytes(job.rec_code), 1 << job.run_log2, cycle);
        end
      end
      if (quiet_valid) begin
        int index;
        index = slot_job[quiet_slot];
        if (!job_killed[index] || job_quiet[index]) begin
          fail($sformatf("unexpected quiet for slot %0d", quiet_slot));
        end else begin
          if (requests_of_slot[quiet_slot] != responses_of_slot[quiet_slot]) begin
            fail($sformatf("quiet for slot %0d before the responses of its bursts", quiet_slot));
          end
          job_quiet[index]   = 1'b1;
          quiet_cycle[index] = cycle;
          quiet_log.push_back('{cycle: cycle, slot: quiet_slot});
          slot_busy[quiet_slot]   = 0;
          slot_failed[quiet_slot] = 1'b0;
          if (job_error_reported[index]) check_job(index, .partial(1'b1));
          $display("job %0d killed and quiet at cycle %0d", index, cycle);
        end
      end
    end
  end

  // a killed slot neither reports nor starts a write burst from the cycle of its kill on; a
  // request already waiting for ready must stay, so it is allowed
  logic request_waiting = 1'b0;

  always @(posedge clk) begin
    if (rst_n && kill_valid) begin
      if (rpt_valid && rpt.slot == kill_slot) begin
        fail($sformatf("report for slot %0d in the cycle of its kill", kill_slot));
      end
      if (wr_req_valid && wr_req.slot == kill_slot && !request_waiting) begin
        fail($sformatf("new write request for slot %0d in the cycle of its kill", kill_slot));
      end
    end
    request_waiting <= rst_n && wr_req_valid && !wr_req_ready;
  end

  // once an error response of a slot is in, the slot presents no new write request, only one
  // that waited for ready
  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_req_valid && slot_failed[wr_req.slot] && !request_waiting) begin
        fail($sformatf("new write request of slot %0d after its error response", wr_req.slot));
      end
      if (wr_rsp_valid && wr_rsp.resp != AxiRespOkay) begin
        int index;
        index = slot_job[wr_rsp.tag[RhSlotW-1:0]];
        if (!slot_failed[wr_rsp.tag[RhSlotW-1:0]] && !job_killed[index]) begin
          first_error_cycle[index] = cycle;
        end
        slot_failed[wr_rsp.tag[RhSlotW-1:0]] = 1'b1;
      end
    end
  end

  // kills after bus error reports, each sent as rh_jobseq would; they are driven from the falling
  // edge, where the other kill sources for the next rising edge are known, so no two meet
  // A probe kills one job around its first error response instead: in the cycle after its error
  // burst's request is taken (offset -1), so that the response follows the kill, or the given number
  // of cycles after the response (0 to 2), before its report can leave.
  int error_probe_job = -1;
  int error_probe_offset = 0;
  longint unsigned error_probe_due = 0;
  bit error_probe_armed = 1'b0;

  initial begin
    error_kill_valid = 1'b0;
    error_kill_slot  = '0;
    forever begin
      @(negedge clk);
      error_kill_valid = 1'b0;
      if (error_probe_job >= 0 && !error_probe_armed && !job_killed[error_probe_job] &&
          slot_job[jobs[error_probe_job].slot] == error_probe_job) begin
        job_t job;
        job = jobs[error_probe_job];
        if (error_probe_offset < 0 && wr_req_valid && wr_req_ready &&
            wr_req.slot == RhSlotW'(job.slot) && bursts_of_job.exists(
                error_probe_job
            ) && bursts_of_job[error_probe_job] == job.error_burst) begin
          error_probe_armed = 1'b1;
          error_probe_due   = cycle + 1;
        end else if (error_probe_offset >= 0 && wr_rsp_valid && wr_rsp.resp != AxiRespOkay &&
                     wr_rsp.tag[RhSlotW-1:0] == RhSlotW'(job.slot)) begin
          error_probe_armed = 1'b1;
          error_probe_due   = cycle + longint'(error_probe_offset);
        end
      end
      if (stream_kill_valid || timed_kill_valid || probe_kill_valid) continue;
      if (error_probe_armed && cycle >= error_probe_due) begin
        error_kill_valid = 1'b1;
        error_kill_slot = RhSlotW'(jobs[error_probe_job].slot);
        job_killed[error_probe_job] = 1'b1;
        error_probe_armed = 1'b0;
        error_probe_job = -1;
      end else if (error_kills.size() > 0 && cycle >= error_kills[0].due) begin
        error_kill_valid = 1'b1;
        error_kill_slot = RhSlotW'(jobs[error_kills[0].job].slot);
        job_killed[error_kills[0].job] = 1'b1;
        void'(error_kills.pop_front());
      end
    end
  end

  // kills of a job that waits behind an older job's command, key beats, run or write bursts,
  // each armed with the killed job and the older job
  int behind_job = -1;
  int behind_older = -1;
  int behind_mode = 0;
  bit behind_done = 1'b0;
  int unsigned behind_stall = 0;
  int behind_open_slot = -1;
  int unsigned stall_cycles = 0;

  localparam int BehindCommand = 0;
  localparam int BehindPort = 1;
  localparam int BehindBeat = 2;
  localparam int BehindHalf = 3;
  localparam int BehindWriter = 4;
  localparam int BehindPresented = 5;

  function automatic bit older_at_command_head();
    return u_dut.u_cmd.count_q == 2'd2 && u_dut.job.slot == RhSlotW'(jobs[behind_older].slot);
  endfunction

  // the older job's last beat waits for a credit at the head of the key input queue with the
  // killed job's first beat behind it, and the credit is at least five cycles away
  function automatic bit older_last_beat_waits();
    int unsigned head;
    head = u_dut.u_beat.u_fifo.read_ptr_q;
    return u_dut.u_beat.u_fifo.count_q == 2'd2 &&
        u_dut.u_beat.u_fifo.gen_gated.storage_q[head].last &&
        u_dut.u_beat.u_fifo.gen_gated.storage_q[head].slot == RhSlotW'(jobs[behind_older].slot) &&
        u_dut.u_beat.u_fifo.gen_gated.storage_q[1-head].slot == RhSlotW'(jobs[behind_job].slot) &&
        u_dut.credits_used_q == 2'd2 && u_dut.u_cut.count_q != '0 &&
        32'(u_dut.u_cut.group.info.count) >= 32'(u_dut.u_cut.index_q) + 6;
  endfunction

  // the killed job's run is the leaves' target while some leaves still read the older job's run
  function automatic bit leaves_on_both_halves();
    bit on_target;
    bit on_older;
    on_target = 1'b0;
    on_older  = 1'b0;
    if (!u_dut.u_merge.target_valid_q ||
        u_dut.u_merge.half_run_q[u_dut.u_merge.target_half_q].slot !=
            RhSlotW'(jobs[behind_job].slot) ||
        u_dut.u_merge.half_run_q[!u_dut.u_merge.target_half_q].slot !=
            RhSlotW'(jobs[behind_older].slot)) begin
      return 1'b0;
    end
    for (int unsigned way = 0; way < 8; way++) begin
      if (!u_dut.u_merge.marker_sent_q[way]) begin
        if (u_dut.u_merge.leaf_gen_q[way] == u_dut.u_merge.target_gen_q) on_target = 1'b1;
        else on_older = 1'b1;
      end
    end
    return on_target && on_older;
  endfunction

  // the multiplexer model still waits for the responses of the given slot
  function automatic bit open_slot_ok();
    return behind_open_slot < 0 || (mux_open != 0 && mux_open_slot == behind_open_slot);
  endfunction

  function automatic bit behind_ready();
    int unsigned slot;
    slot = jobs[behind_job].slot;
    case (behind_mode)
      BehindCommand: return cmd_next > behind_job && older_at_command_head();
      BehindPort: return cmd_valid && cmd_next == behind_job && older_at_command_head();
      BehindBeat: return older_last_beat_waits();
      BehindHalf: return leaves_on_both_halves();
      BehindWriter:
      return open_slot_ok() && u_dut.u_writer.pending_q[slot] != '0 && wr_req_valid &&
          !wr_req_ready && wr_req.slot != RhSlotW'(slot);
      BehindPresented: return open_slot_ok() && wr_req_valid && wr_req.slot == RhSlotW'(slot);
      default: return 1'b0;
    endcase
  endfunction

  initial begin
    behind_kill_valid = 1'b0;
    behind_kill_slot  = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      behind_kill_valid <= 1'b0;
      if (stall_cycles > 0) begin
        stall_cycles--;
        if (stall_cycles == 0) begin
          req_ready_percent  = 100;
          data_ready_percent = 100;
        end
      end
      if (behind_job >= 0 && !job_killed[behind_job] &&
          (behind_mode == BehindPort || slot_job[jobs[behind_job].slot] == behind_job) &&
          behind_ready()) begin
        behind_kill_valid <= 1'b1;
        behind_kill_slot  <= RhSlotW'(jobs[behind_job].slot);
        job_killed[behind_job] = 1'b1;
        behind_done = 1'b1;
        behind_job = -1;
        if (behind_stall > 0) begin
          stall_cycles       = behind_stall;
          req_ready_percent  = 0;
          data_ready_percent = 0;
        end
      end
    end
  end

  // kills timed against the drain root from the falling edge: in the cycle in which the older
  // run's end marker enters the root output, so the killed run moves to the root in the next
  // cycle, or in the cycle of that move
  int edge_job = -1;
  int edge_older = -1;
  bit edge_at_move = 1'b0;
  bit edge_done = 1'b0;

  initial begin
    edge_kill_valid = 1'b0;
    edge_kill_slot  = '0;
    forever begin
      @(negedge clk);
      edge_kill_valid = 1'b0;
      if (edge_job >= 0 && rst_n && !job_killed[edge_job] &&
          slot_job[jobs[edge_job].slot] == edge_job && u_dut.u_merge.root_active_q &&
          u_dut.u_merge.root_next_q &&
          u_dut.u_merge.root_run_q.slot == RhSlotW'(jobs[edge_older].slot) &&
          u_dut.u_merge.next_run_q.slot == RhSlotW'(jobs[edge_job].slot) &&
          (edge_at_move ? u_dut.u_merge.group_done :
                          u_dut.u_merge.u_root.fire && u_dut.u_merge.u_root.both_markers)) begin
        edge_kill_valid = 1'b1;
        edge_kill_slot = RhSlotW'(jobs[edge_job].slot);
        job_killed[edge_job] = 1'b1;
        edge_done = 1'b1;
        edge_job = -1;
      end
    end
  end

  function automatic int unsigned quiets_between(int unsigned slot, longint unsigned from,
                                                 longint unsigned to);
    int unsigned count;
    count = 0;
    foreach (quiet_log[i]) begin
      if (quiet_log[i].slot != slot && quiet_log[i].cycle > from && quiet_log[i].cycle < to) begin
        count++;
      end
    end
    return count;
  endfunction

  // quiet within the bound, one cycle later for each other slot reported quiet first
  function automatic void check_kill_quiet(string name, int index, longint unsigned bound);
    longint unsigned delay;
    int unsigned     others;
    if (!kill_cycle.exists(index) || !job_quiet[index]) begin
      fail($sformatf("%s: job %0d not killed or not quiet", name, index));
      return;
    end
    delay  = quiet_cycle[index] - kill_cycle[index];
    others = quiets_between(jobs[index].slot, kill_cycle[index], quiet_cycle[index]);
    $display("CASE %s: job %0d quiet %0d cycles after the kill, bound %0d, %0d other slots first",
             name, index, delay, bound, others);
    if (delay > bound + others) begin
      fail($sformatf("%s: quiet %0d cycles after the kill, bound %0d", name, delay, bound + others
           ));
    end
  endfunction

  function automatic void check_reported(string name, int index);
    if (!job_reported[index]) fail($sformatf("%s: job %0d not reported", name, index));
  endfunction

  task automatic wait_all_done();
    bit done;
    do begin
      @(posedge clk);
      done = key_job == jobs.size() && cmd_next == jobs.size();
      for (int index = 0; index < jobs.size(); index++) begin
        if (!(job_reported[index] || job_quiet[index])) done = 0;
      end
    end while (!done);
  endtask

  // cut without a group while a beat waits
  // A credit returned with a group's last record must bring the next group to the cut before the
  // other group register has been cut, so at full key speed the cut never runs dry.
  bit          cut_watch = 1'b0;
  bit          cut_started = 1'b0;
  int unsigned cut_dry_cycles = 0;

  always @(posedge clk) begin
    if (cut_watch) begin
      if (cut_started && u_dut.u_cut.count_q == '0 && u_dut.beat_valid) cut_dry_cycles++;
      if (u_dut.u_cut.take) cut_started = 1'b1;
    end
  end

  // rate over runs of one record size: first key to last write, and run completion to completion
  task automatic measure_runs(int unsigned rec_code, int unsigned runs, int unsigned run_log2,
                              bit check_cut = 1'b0);
    int unsigned     index;
    int unsigned     run_len;
    longint unsigned total;
    longint unsigned steady;
    string           label;
    run_len        = 1 << run_log2;
    label          = run_log2 == 12 - rec_code ? "" : $sformatf(" runs%0d", run_len);
    index          = next_job;
    cut_watch      = check_cut;
    cut_started    = 1'b0;
    cut_dry_cycles = 0;
    add_job(runs * run_len, rec_code, run_log2, .partial_beats(1'b0), .duplicates(256));
    wait_all_done();
    cut_watch = 1'b0;
    if (check_cut) begin
      $display("CUT lanes %0d rec%0d: %0d cycles without a sorted group while a beat waits", Lanes,
               rec_bytes(rec_code), cut_dry_cycles);
      if (cut_dry_cycles != 0) begin
        fail($sformatf("rungen_cut_gapless: the cut ran dry in %0d cycles", cut_dry_cycles));
      end
    end
    total  = last_data_cycle[index] - first_key_cycle[index] + 1;
    steady = run_done_cycle[index][runs-1] - run_done_cycle[index][0];
    $display("RATE lanes %0d rec%0d%s: %0d runs of %0d in %0d cycles, %0.3f records per cycle",
             Lanes, rec_bytes(rec_code), label, runs, run_len, total,
             real'(runs * run_len) / real'(total));
    $display(
        "RATE lanes %0d rec%0d%s steady: %0d runs of %0d, one every %0.1f cycles, %0.4f records per cycle",
        Lanes, rec_bytes(rec_code), label, runs - 1, run_len, real'(steady) / real'(runs - 1),
        real'((runs - 1) * run_len) / real'(steady));
  endtask

  // a kill of another slot, or the same slot again, around a job's quiet cycle
  task automatic kill_near_quiet(int quiet_delay, int offset, bit same_slot);
    int unsigned     first;
    longint unsigned expected;
    first = next_job;
    add_job(2 * 4096, 0, 12, .kill_after_keys(1500), .partial_beats(1'b0), .duplicates(1));
    if (!same_slot) add_job(2000, 1, 11, .partial_beats(1'b0), .duplicates(1));
    timed_kill_after_job = first;
    timed_kill_delay     = quiet_delay + offset;
    timed_kill_again     = same_slot;
    timed_kill_job       = same_slot ? first : first + 1;
    wait_all_done();
    if (timed_kill_job >= 0) fail("timed kill never sent");
    if (!job_quiet[first]) fail($sformatf("job %0d not quiet", first));
    expected = kill_cycle[first] + longint'(quiet_delay + offset);
    if (same_slot) begin
      if (last_kill_cycle[first] != expected) begin
        fail($sformatf(
             "job %0d: second kill at %0d, expected %0d", first, last_kill_cycle[first], expected));
      end
      if (quiet_cycle[first] <= last_kill_cycle[first]) begin
        fail($sformatf(
             "job %0d quiet at %0d, not after its second kill at %0d",
             first,
             quiet_cycle[first],
             last_kill_cycle[first]
             ));
      end
    end else begin
      if (!job_quiet[first+1]) fail($sformatf("job %0d not quiet", first + 1));
      if (!kill_cycle.exists(first + 1) || kill_cycle[first+1] != expected) begin
        fail($sformatf("job %0d: kill not at %0d", first + 1, expected));
      end
    end
    $display("kill of %s %0d cycles after the first kill, quiet %0d cycles after the first kill",
             same_slot ? "the same slot" : "another slot", quiet_delay + offset,
             quiet_cycle[first] - kill_cycle[first]);
  endtask

  initial begin
    int unsigned rate_job;
    int unsigned steady_job;
    int unsigned probe_job;
    int          report_delay;
    int          quiet_delay;
    int          drain_delay;
    if (!$value$plusargs("seed=%d", seed)) seed = SeedDefault;
    void'($urandom(seed));
    for (int slot = 0; slot < RhSlots; slot++) begin
      slot_busy[slot] = 0;
      slot_failed[slot] = 1'b0;
      slot_job[slot] = 0;
      requests_of_slot[slot] = 0;
      responses_of_slot[slot] = 0;
    end

    // short runs and odd counts
    add_job(1, 0, 4);
    add_job(3, 1, 4);
    add_job(17, 2, 4);
    add_job(100, 0, 4);
    add_job(15, 1, 4);
    add_job(16, 2, 4);
    add_job(63, 0, 6);
    add_job(64, 1, 6);
    add_job(65, 2, 6);
    add_job(100, 1, 5, .duplicates(2));
    add_job(255, 2, 8);
    add_job(3 * 256 + 5, 0, 8);
    add_job(3 * 64 + 5, 1, 6, .duplicates(1));
    add_job(1023, 2, 10);
    add_job(1025, 0, 10);
    add_job(2049, 1, 11);
    add_job(4095, 0, 12);
    add_job(3 * 1024 + 5, 2, 10);

    // bus error, then kills during input and during merging
    add_job(300, 0, 6, .error_burst(1));
    add_job(2000, 0, 10, .kill_after_beats(100));
    add_job(40, 1, 4);
    add_job(1500, 2, 10, .kill_after_keys(300));
    add_job(77, 0, 4);
    add_job(3 * 4096 + 5, 0, 12);

    // kills long after the last key of jobs with several runs
    add_job(2 * 4096, 0, 12, .kill_after_keys(1500));
    add_job(40, 2, 4);
    add_job(2 * 2048 + 100, 1, 11, .kill_after_keys(1000));
    add_job(3 * 1024 + 7, 2, 10);

    $display("rh_rungen test, lanes %0d, seed %0d, %0d jobs", Lanes, seed, jobs.size());
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_all_done();
    if (max_burst_seen * BeatBytes != RhMaxBurstBytes) begin
      fail($sformatf("longest burst %0d beats, expected some of 1 KiB", max_burst_seen));
    end

    // rate over one run of 4,096 16-byte records, then over four runs
    key_gap_percent    = 0;
    req_ready_percent  = 100;
    data_ready_percent = 100;
    rsp_latency_max    = 4;
    rate_job           = next_job;
    add_job(4096, 0, 12, .partial_beats(1'b0), .duplicates(256));
    wait_all_done();
    steady_job = next_job;
    add_job(4 * 4096, 0, 12, .partial_beats(1'b0), .duplicates(256));
    wait_all_done();
    $display(
        "RATE lanes %0d: one run of 4096 16-byte records in %0d cycles, %0.3f records per cycle",
        Lanes, last_data_cycle[rate_job] - first_key_cycle[rate_job] + 1,
        4096.0 / real'(last_data_cycle[rate_job] - first_key_cycle[rate_job] + 1));
    $display(
        "RATE lanes %0d: four runs of 4096 16-byte records in %0d cycles, %0.3f records per cycle",
        Lanes, last_data_cycle[steady_job] - first_key_cycle[steady_job] + 1,
        16384.0 / real'(last_data_cycle[steady_job] - first_key_cycle[steady_job] + 1));

    // kills in the cycles up to the report of a short job; fixed traffic and equal keys give each
    // job the delay from its last key to its report that a first job without a kill shows
    rsp_latency_max = 0;
    probe_job = next_job;
    add_job(40, 0, 4, .partial_beats(1'b0), .duplicates(1));
    wait_all_done();
    report_delay = int'(report_cycle[probe_job] - keys_done_cycle[probe_job]);
    for (int wait_cycles = report_delay - 8; wait_cycles < report_delay; wait_cycles++) begin
      if (wait_cycles < 0) continue;
      add_job(40, 0, 4, .kill_after_keys(wait_cycles), .partial_beats(1'b0), .duplicates(1));
      wait_all_done();
    end
    $display("kills up to %0d cycles after the last key, report %0d cycles after it",
             report_delay - 1, report_delay);

    // a run and one record, and a job ending inside a block, under the usual traffic
    key_gap_percent    = 20;
    req_ready_percent  = 70;
    data_ready_percent = 70;
    rsp_latency_max    = 40;
    add_job(4097, 0, 12);
    add_job(2048 + 9, 1, 11);
    add_job(1024 + 40, 2, 10);
    wait_all_done();

    // a job shorter than its run, whose keys arrive slowly
    key_gap_percent = 85;
    add_job(1371, 0, 12);
    add_job(1371, 0, 12);
    wait_all_done();
    key_gap_percent = 20;

    // eight runs of each record size at full speed
    key_gap_percent    = 0;
    req_ready_percent  = 100;
    data_ready_percent = 100;
    rsp_latency_max    = 4;
    for (int unsigned rec_code = 0; rec_code < 3; rec_code++) begin
      measure_runs(rec_code, 8, 12 - rec_code, .check_cut(1'b1));
    end

    // short runs of the larger records, where a run costs its handover more often
    for (int unsigned rec_code = 1; rec_code < 3; rec_code++) begin
      measure_runs(rec_code, 64, 4);
      measure_runs(rec_code, 32, 5);
    end

    // kills in the quiet cycle of a killed job and one cycle either side
    rsp_latency_max = 0;
    probe_job = next_job;
    add_job(2 * 4096, 0, 12, .kill_after_keys(1500), .partial_beats(1'b0), .duplicates(1));
    wait_all_done();
    quiet_delay = int'(quiet_cycle[probe_job] - kill_cycle[probe_job]);
    $display("killed job quiet %0d cycles after its kill", quiet_delay);
    for (int offset = -1; offset <= 1; offset++) begin
      kill_near_quiet(quiet_delay, offset, 1'b0);
    end
    for (int offset = -1; offset <= 0; offset++) begin
      kill_near_quiet(quiet_delay, offset, 1'b1);
    end

    // kills at every beat of a group's entry, a quarter of them in the beat that ends a run, each
    // with another job right behind
    rsp_latency_max = 4;
    for (int unsigned run_log2 = 4; run_log2 <= 5; run_log2++) begin
      for (int beats = 8; beats < 16; beats++) begin
        add_job(300, 0, run_log2, .kill_after_beats(beats), .partial_beats(1'b0));
        add_job(50, 2, 4, .partial_beats(1'b0));
      end
    end
    wait_all_done();

    // short runs across a change of record size, with a kill while several runs are in flight
    add_job(200, 0, 4, .kill_after_keys(3), .partial_beats(1'b0));
    add_job(200, 2, 4, .partial_beats(1'b0));
    add_job(150, 1, 4, .partial_beats(1'b0));
    add_job(150, 0, 4, .partial_beats(1'b0));
    wait_all_done();

    // kills around the start of a run's drain and during it, with another job's run right behind
    probe_job = next_job;
    add_job(2 * 4096, 0, 12, .partial_beats(1'b0), .duplicates(256));
    wait_all_done();
    drain_delay = int'(first_request_cycle[probe_job] - first_key_cycle[probe_job]);
    $display("first write request %0d cycles after the first key", drain_delay);
    for (int offset = -96; offset <= 2000; offset += offset < -60 ? 3 : 1000) begin
      int unsigned first;
      first = next_job;
      add_job(2 * 4096, 0, 12, .partial_beats(1'b0), .duplicates(256));
      add_job(3000, 1, 11, .partial_beats(1'b0));
      timed_kill_after_job = first;
      timed_kill_delay     = drain_delay + offset;
      timed_kill_again     = 1'b0;
      timed_kill_from_key  = 1'b1;
      timed_kill_job       = first;
      wait_all_done();
      if (timed_kill_job >= 0) fail("timed kill never sent");
    end
    timed_kill_from_key = 1'b0;

    // rungen_kill_queued_last_beats: a kill while both key input registers hold beats of the run,
    // the second its last, with the next job of the same slot right behind; the last group is one
    // beat, so its beat queues behind the previous group's closing beat
    key_gap_percent     = 0;
    req_ready_percent   = 100;
    data_ready_percent  = 100;
    rsp_latency_max     = 4;
    probe_job           = next_job;
    add_job(2 * 4096 - 16 + Lanes, 0, 12, .partial_beats(1'b0), .duplicates(16));
    add_job(600, 0, 6, .slot(int'(jobs[probe_job].slot)));
    probe_queued_job = probe_job;
    wait_all_done();
    if (!probe_queued_done || !job_quiet[probe_job] || !job_reported[probe_job+1]) begin
      fail("rungen_kill_queued_last_beats: kill not sent, no quiet or next job not reported");
    end
    $display("CASE rungen_kill_queued_last_beats: quiet %0d cycles after the kill",
             quiet_cycle[probe_job] - kill_cycle[probe_job]);

    // rungen_kill_refused_request: a kill in the cycle after a refused write request of the job,
    // which must stay up until taken and be answered before the quiet
    key_gap_percent    = 20;
    data_ready_percent = 70;
    rsp_latency_max    = 40;
    probe_job          = next_job;
    add_job(3000, 1, 11);
    add_job(200, 2, 4, .slot(int'(jobs[probe_job].slot)));
    req_ready_percent = 0;
    probe_refused_job = probe_job;
    wait_all_done();
    if (!probe_refused_done || !probe_refused_taken || !job_quiet[probe_job] ||
        !job_reported[probe_job+1]) begin
      fail("rungen_kill_refused_request: kill not sent, request not taken or no quiet");
    end
    $display("CASE rungen_kill_refused_request: quiet %0d cycles after the kill",
             quiet_cycle[probe_job] - kill_cycle[probe_job]);

    // rungen_kill_leaf_move: a kill while leaves still read the job's run and the next run, of
    // another job, is already their target; that job's first write burst gets SLVERR, so its bus
    // error must be reported and its kill must drain it
    key_gap_percent    = 0;
    req_ready_percent  = 100;
    data_ready_percent = 100;
    rsp_latency_max    = 4;
    probe_job          = next_job;
    add_job(2048, 1, 11, .partial_beats(1'b0), .duplicates(16));
    add_job(600, 1, 11, .error_burst(0), .partial_beats(1'b0));
    probe_move_job = probe_job;
    fork
      wait_all_done();
      repeat (50_000) @(posedge clk);
    join_any
    disable fork;
    if (!probe_move_done || !job_quiet[probe_job] || !job_error_reported[probe_job+1] ||
        !job_quiet[probe_job+1]) begin
      fail("rungen_kill_leaf_move: kill not sent, no quiet or next job's error not reported");
    end else begin
      $display("CASE rungen_kill_leaf_move: quiet %0d cycles after the kill, next job reported %0d",
               quiet_cycle[probe_job] - kill_cycle[probe_job],
               report_cycle[probe_job+1] - kill_cycle[probe_job]);
    end

    // rungen_error_early_report: DECERR on the third write burst of a job of two full runs and on
    // the bursts after it, with slow responses so that several are in flight, and the kill held
    // back 200 cycles; the error is reported at once, once, and the job of another slot behind it
    // stays exact
    key_gap_percent = 0;
    rsp_latency_max = 200;
    probe_job       = next_job;
    add_job(2 * 4096, 0, 12, .error_burst(2), .error_bursts(4), .error_resp(AxiRespDecerr),
            .error_kill_delay(200), .partial_beats(1'b0), .duplicates(256));
    add_job(2000, 1, 11, .partial_beats(1'b0));
    wait_all_done();
    if (!job_error_reported[probe_job] || !job_quiet[probe_job] || !job_reported[probe_job+1]) begin
      fail("rungen_error_early_report: error not reported, no quiet or next job not reported");
    end else begin
      $display(
          "CASE rungen_error_early_report: reported %0d cycles after the error response, %0d of %0d bursts sent, quiet %0d cycles after the response",
          report_cycle[probe_job] - first_error_cycle[probe_job], bursts_of_job[probe_job],
          2 * 4096 * 16 / RhMaxBurstBytes, quiet_cycle[probe_job] - first_error_cycle[probe_job]);
      if (quiet_cycle[probe_job] - first_error_cycle[probe_job] > 4096) begin
        fail("rungen_error_early_report: quiet more than 4,096 cycles after the error response");
      end
    end

    // rungen_error_near_kill: the job is killed while its SLVERR burst is in flight, or in the
    // cycle of the error response or up to two cycles after it; no report may leave, and the
    // next job in the same slot must be reported OK and exact, so the error left no mark
    rsp_latency_max = 40;
    for (int offset = -1; offset <= 2; offset++) begin
      probe_job = next_job;
      add_job(3000, 0, 10, .error_burst(3), .partial_beats(1'b0));
      add_job(600, 0, 6, .slot(int'(jobs[probe_job].slot)));
      error_probe_job    = probe_job;
      error_probe_offset = offset;
      wait_all_done();
      if (error_probe_job >= 0 || !job_quiet[probe_job] || job_error_reported[probe_job] ||
          !job_reported[probe_job+1]) begin
        fail($sformatf(
             "rungen_error_near_kill offset %0d: no kill, no quiet, a report or next job not reported",
             offset
             ));
      end else begin
        $display("CASE rungen_error_near_kill offset %0d: quiet %0d cycles after the kill", offset,
                 quiet_cycle[probe_job] - kill_cycle[probe_job]);
      end
    end

    // rungen_error_last_burst: SLVERR on the last burst of a one-run job, where the error and the
    // end of the job meet, and on the tenth burst of a longer job with another job right behind
    rsp_latency_max = 40;
    probe_job       = next_job;
    add_job(4096, 0, 12, .error_burst(4096 * 16 / RhMaxBurstBytes - 1), .partial_beats(1'b0));
    add_job(3 * 4096 + 5, 0, 12, .error_burst(9));
    add_job(3000, 1, 11);
    wait_all_done();
    if (!job_error_reported[probe_job] || !job_quiet[probe_job] ||
        !job_error_reported[probe_job+1] || !job_quiet[probe_job+1] || !job_reported[probe_job+2])
    begin
      fail("rungen_error_last_burst: errors not reported, no quiet or next job not reported");
    end else begin
      $display(
          "CASE rungen_error_last_burst: reported %0d and %0d cycles after the error responses",
          report_cycle[probe_job] - first_error_cycle[probe_job],
          report_cycle[probe_job+1] - first_error_cycle[probe_job+1]);
    end

    // rungen_kill_queued_command: a job whose command waits in the command queue behind a long
    // job's command is killed, and the next job of its slot follows
    key_gap_percent    = 0;
    req_ready_percent  = 100;
    data_ready_percent = 100;
    rsp_latency_max    = 4;
    probe_job          = next_job;
    add_job(2 * 4096, 0, 12, .partial_beats(1'b0), .duplicates(256), .slot(0));
    add_job(2000, 1, 11, .partial_beats(1'b0), .slot(1));
    add_job(300, 2, 4, .slot(1));
    behind_older = probe_job;
    behind_job   = probe_job + 1;
    behind_mode  = BehindCommand;
    behind_done  = 1'b0;
    wait_all_done();
    if (!behind_done) fail("rungen_kill_queued_command: the case was never met");
    check_kill_quiet("rungen_kill_queued_command", probe_job + 1, 2);
    check_reported("rungen_kill_queued_command", probe_job);
    check_reported("rungen_kill_queued_command", probe_job + 2);

    // rungen_kill_waiting_command: as above, and the next job of the slot is killed while its
    // command waits at the port behind the older job's command and the dead one; the job after
    // it in the slot must be exact
    probe_job = next_job;
    add_job(2 * 4096, 0, 12, .partial_beats(1'b0), .duplicates(256), .slot(0));
    add_job(2000, 1, 11, .partial_beats(1'b0), .slot(1));
    add_job(500, 0, 6, .slot(1));
    add_job(300, 2, 4, .slot(1));
    behind_older = probe_job;
    behind_job   = probe_job + 1;
    behind_mode  = BehindCommand;
    behind_done  = 1'b0;
    wait (behind_done);
    behind_job  = probe_job + 2;
    behind_mode = BehindPort;
    behind_done = 1'b0;
    wait_all_done();
    if (!behind_done) fail("rungen_kill_waiting_command: the case was never met");
    check_kill_quiet("rungen_kill_waiting_command", probe_job + 1, 2);
    check_kill_quiet("rungen_kill_waiting_command", probe_job + 2, 2);
    if (bursts_of_job.exists(probe_job + 2)) begin
      fail("rungen_kill_waiting_command: the killed job at the port wrote");
    end
    check_reported("rungen_kill_waiting_command", probe_job);
    check_reported("rungen_kill_waiting_command", probe_job + 3);

    // rungen_kill_queued_beats: the killed job's first key beat waits in the key input queue
    // behind the older job's last beat, which waits for a credit at least five cycles away; the
    // older job's length moves the phase of its last beat until the case is met
    behind_done = 1'b0;
    for (int attempt = 0; attempt < 16 && !behind_done; attempt++) begin
      int unsigned first;
      first = next_job;
      add_job(600 + Lanes * attempt, 0, 6, .partial_beats(1'b0), .slot(0));
      add_job(300, 0, 6, .partial_beats(1'b0), .slot(1));
      add_job(200, 1, 5, .slot(1));
      behind_older = first;
      behind_job   = first + 1;
      behind_mode  = BehindBeat;
      wait_all_done();
      behind_job = -1;
      if (behind_done) begin
        check_kill_quiet("rungen_kill_queued_beats", first + 1, 2);
        check_reported("rungen_kill_queued_beats", first);
        check_reported("rungen_kill_queued_beats", first + 2);
      end
    end
    if (!behind_done) fail("rungen_kill_queued_beats: the case was never met");

    // rungen_kill_dead_half: the killed job's run is the drain's target and some leaves read it
    // while the others still read the older job's last run; writes then stall for 3,000 cycles,
    // and the next job of the slot takes the freed half. Equal keys put the older run's blocks in
    // index order, so the first leaves move early and the last ones hold most of the run.
    probe_job = next_job;
    add_job(2 * 4096, 0, 12, .partial_beats(1'b0), .duplicates(1), .slot(0));
    add_job(600, 1, 11, .partial_beats(1'b0), .slot(1));
    add_job(3000, 1, 11, .partial_beats(1'b0), .slot(1));
    behind_older = probe_job;
    behind_job   = probe_job + 1;
    behind_mode  = BehindHalf;
    behind_stall = 3000;
    behind_done  = 1'b0;
    wait_all_done();
    behind_stall = 0;
    if (!behind_done) fail("rungen_kill_dead_half: the case was never met");
    check_kill_quiet("rungen_kill_dead_half", probe_job + 1, 2);
    check_reported("rungen_kill_dead_half", probe_job);
    check_reported("rungen_kill_dead_half", probe_job + 2);

    // rungen_kill_root_next and rungen_kill_root_move: the killed job's run is the root's next run,
    // and the kill comes in the cycle before the older run's end marker leaves the root, so the
    // run moves to the root in the cycle after the kill, or in the cycle of that move
    for (int at_move = 0; at_move < 2; at_move++) begin
      string name;
      name = at_move != 0 ? "rungen_kill_root_move" : "rungen_kill_root_next";
      probe_job = next_job;
      add_job(2 * 4096, 0, 12, .partial_beats(1'b0), .duplicates(256), .slot(0));
      add_job(600, 1, 11, .partial_beats(1'b0), .slot(1));
      add_job(500, 2, 10, .slot(1));
      edge_older   = probe_job;
      edge_job     = probe_job + 1;
      edge_at_move = at_move != 0;
      edge_done    = 1'b0;
      wait_all_done();
      if (!edge_done) fail($sformatf("%s: the case was never met", name));
      check_kill_quiet(name, probe_job + 1, 2);
      check_reported(name, probe_job);
      check_reported(name, probe_job + 2);
    end

    // rungen_kill_writer_queued and rungen_kill_writer_presented: jobs of three other slots ahead
    // of the killed job in the run writer, against a model of the write multiplexer's client
    // buffer and slot hold. The killed job has no presented burst behind the third job's four
    // bursts, or one presented burst behind three one-burst jobs, and the kill comes while the
    // first job's burst waits for its response. Responses take 150 cycles, so that the runs reach
    // the run writer within that wait.
    mux_model       = 1'b1;
    rsp_latency_min = 150;
    rsp_latency_max = 150;
    for (int presented = 0; presented < 2; presented++) begin
      string           name;
      longint unsigned bound;
      name = presented != 0 ? "rungen_kill_writer_presented" : "rungen_kill_writer_queued";
      probe_job = next_job;
      add_job(16, 0, 4, .partial_beats(1'b0), .slot(1));
      add_job(16, 0, 4, .partial_beats(1'b0), .slot(2));
      add_job(presented != 0 ? 16 : 64, 0, 4, .partial_beats(1'b0), .slot(3));
      add_job(presented != 0 ? 16 : 64, 0, 4, .partial_beats(1'b0), .slot(0));
      behind_older = probe_job + 2;
      behind_job = probe_job + 3;
      behind_mode = presented != 0 ? BehindPresented : BehindWriter;
      behind_open_slot = 1;
      behind_done = 1'b0;
      wait_all_done();
      if (!behind_done) fail($sformatf("%s: the case was never met", name));
      // the model's round trip is its response latency and four cycles, and no other client
      bound = 2 + 2 * MaxBurstBeats + (presented != 0 ? 4 : 2) * (rsp_latency_max + 4);
      check_kill_quiet(name, probe_job + 3, bound);
      for (int index = probe_job; index < probe_job + 3; index++) check_reported(name, index);
    end
    mux_model        = 1'b0;
    rsp_latency_min  = 0;
    behind_open_slot = -1;

    repeat (50) @(posedge clk);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS: rh_rungen lanes %0d, %0d jobs", Lanes, jobs.size());
    $finish;
  end

endmodule
