`include "rh_axi_typedef.svh"

`ifndef RH_FAN_IN
`define RH_FAN_IN 32
`endif
`ifndef RH_LANES
`define RH_LANES 4
`endif
`ifndef RH_MAX_KEY
`define RH_MAX_KEY 40
`endif

module tb_top;

  import rh_pkg::*;
  import rh_tb_pkg::*;
  import rh_host_pkg::*;

  localparam rh_cfg_t Cfg = '{fan_in: `RH_FAN_IN, lanes: `RH_LANES, max_key: `RH_MAX_KEY};
  localparam int unsigned BeatBytes = Cfg.lanes * 16;

  `RH_AXI_TYPEDEF(rh_axi, 48, RhAxiIdW, Cfg.lanes * 128)

  logic clk;
  logic mem_rst_n;
  rh_axi_req_t axi_req;
  rh_axi_rsp_t axi_rsp;

  rh_tb_if tbif (.clk(clk));

  rh_top #(
      .Cfg(Cfg),
      .axi_req_t(rh_axi_req_t),
      .axi_rsp_t(rh_axi_rsp_t),
      .axil_req_t(rh_axil_req_t),
      .axil_rsp_t(rh_axil_rsp_t)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(tbif.rst_n),
      .reg_req_i(tbif.req),
      .reg_rsp_o(tbif.rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o(tbif.irq)
  );

  rh_axi_mem_model #(
      .axi_req_t(rh_axi_req_t),
      .axi_rsp_t(rh_axi_rsp_t),
      .BeatBytes(BeatBytes)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(mem_rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  rh_port_monitor #(
      .axi_req_t(rh_axi_req_t),
      .axi_rsp_t(rh_axi_rsp_t),
      .BeatBytes(BeatBytes)
  ) u_monitor (
      .clk_i (clk),
      .rst_ni(tbif.rst_n),
      .req_i (axi_req),
      .rsp_i (axi_rsp)
  );

  // clock and watchdog
  longint unsigned watchdog_limit = 2_000_000;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) tb_watchdog($sformatf("cycle limit %0d reached", watchdog_limit));
  end

  // outputs quiet in reset and at the first three edges after it
  int unsigned since_reset;
  bit powered;

  // The first edge of the power-up reset is not checked, and assertions are off until it has
  // passed. Flops reset by a derived reset that starts at 0 from random initial state see no
  // falling edge and only reset at that clock edge, which silicon does at once.
  always @(posedge clk) begin
    bit quiet;
    if (!tbif.rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
    quiet = !tbif.rst_n || since_reset < 3;
    if (!powered) begin
      powered <= 1'b1;
    end else if (quiet) begin
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready
          || axi_req.b_ready)
        tb_error(
            "RESET_QUIET", $sformatf(
            "AXI valid or ready high in reset or %0d cycles after it", tbif.rst_n ? since_reset : 0
            ));
      if (tbif.rsp.ar_ready || tbif.rsp.aw_ready || tbif.rsp.w_ready || tbif.rsp.r_valid
          || tbif.rsp.b_valid)
        tb_error("RESET_QUIET", $sformatf(
                 "register port valid or ready high in reset or %0d cycles after it",
                 tbif.rst_n ? since_reset : 0
                 ));
    end else if (!axi_req.r_ready || !axi_req.b_ready) begin
      tb_error("READY_LOW", $sformatf(
               "RREADY %0d BREADY %0d out of reset", axi_req.r_ready, axi_req.b_ready));
    end
  end

  // case script
  rh_host host;
  int case_fd;

  function automatic job_t new_job(int uid, int unsigned tag);
    job_t job = new();
    job.uid = uid;
    job.tag = tag;
    env.jobs.push_back(job);
    return job;
  endfunction

  function automatic win_kind_e kind_of(string name);
    case (name)
      "header":  return KindHeader;
      "trace":   return KindTrace;
      "scratch": return KindScratch;
      "index":   return KindIndex;
      default:   return KindTraceOut;
    endcase
  endfunction

  function automatic longint unsigned round_down(longint unsigned value);
    return value / BeatBytes * BeatBytes;
  endfunction

  function automatic longint unsigned round_up(longint unsigned value);
    return (value + BeatBytes - 1) / BeatBytes * BeatBytes;
  endfunction

  // a block reset alone leaves the memory running, so nothing may be outstanding in it
  task automatic apply_reset(int unsigned low_cycles, bit block_only = 0);
    @(negedge clk);
    if (block_only && env.mem_outstanding != 0)
      tb_error("RESET_OUTSTANDING", $sformatf(
               "%0d transactions outstanding in the memory at a block reset", env.mem_outstanding));
    tbif.rst_n = 1'b0;
    if (!block_only) mem_rst_n = 1'b0;
    host.reset_state();
    host.drive();
    repeat (low_cycles) @(tbif.cb);
    foreach (env.jobs[j]) env.jobs[j].active = 0;
    env.ring_valid = '{0, 0};
    env.cpl_valid  = 0;
    @(tbif.cb);
    #1 tbif.rst_n = 1'b1;
    mem_rst_n = 1'b1;
    @(tbif.cb);
  endtask

  function automatic void dump(longint unsigned addr, longint unsigned length);
    longint unsigned offset = 0;
    $fdisplay(log_fd, "DUMP %012h %0d", addr, length);
    while (offset < length) begin
      int unsigned chunk = (length - offset) > LineBytes ? LineBytes : int'(length - offset);
      string text = "";
      line_t value;
      for (int i = 0; i < chunk; i++)
      value[8*(LineBytes-1-i)+:8] = mem.read_byte(addr + offset + i);
      text = $sformatf("%0128h", value);
      $fdisplay(log_fd, "D %s", text.substr(0, 2 * chunk - 1));
      offset += chunk;
    end
  endfunction

  task automatic write_abort(logic [31:0] tag);
    job_t job = env.find_active_tag(tag);
    host.write(RegAbort, tag);
    if (job != null) begin
      job.aborted = 1;
      job.abort_cycle = cycle;
    end
    foreach (env.jobs[j]) begin
      env.jobs[j].rungen_bytes_at_abort  = env.jobs[j].rungen_bytes;
      env.jobs[j].index_bytes_at_abort   = env.jobs[j].index_bytes;
      env.jobs[j].scratch_reads_at_abort = 0;
      foreach (env.jobs[j].windows[w])
      if (env.jobs[j].windows[w].kind == KindScratch)
        env.jobs[j].scratch_reads_at_abort += env.jobs[j].windows[w].read_events;
    end
    tb_note($sformatf("ABORT %08h %0d %0d", tag, cycle, job != null));
  endtask

  // gated errors held in the memory and ready to be presented
  task automatic wait_gates(int first, int second, longint unsigned limit);
    longint unsigned start = cycle;
    if (first >= mem_cfg.nth_gate.size() || second >= mem_cfg.nth_gate.size()
        || !mem_cfg.nth_gate[first] || !mem_cfg.nth_gate[second])
      tb_watchdog($sformatf("errors %0d and %0d are not both gated", first, second));
    while (!mem_cfg.gate_ready[first] || !mem_cfg.gate_ready[second]) begin
      if (cycle - start > limit)
        tb_watchdog($sformatf(
                    "gated errors %0d and %0d not ready after %0d cycles (%0d and %0d bursts to go)",
                    first,
                    second,
                    limit,
                    mem_cfg.nth_left[first],
                    mem_cfg.nth_left[second]
                    ));
      @(tbif.cb);
    end
  endtask

  task automatic run_case(string path);
    string command;
    int code;
    case_fd = $fopen(path, "r");
    if (case_fd == 0) $fatal(1, "cannot open case file %s", path);
    forever begin
      code = $fscanf(case_fd, "%s", command);
      if (code != 1) begin
        tb_error("CASE_FILE", "case file ended without END");
        break;
      end
      if (command == "END") break;
      execute(command);
    end
    $fclose(case_fd);
  endtask

  task automatic execute(string command);
    longint unsigned a, b, c, d, e;
    logic [511:0] data;
    logic [1023:0] desc;
    string name;
    int code;
    case (command)
      "WATCHDOG": begin
        code = $fscanf(case_fd, "%d", a);
        watchdog_limit = cycle + a;
      end
      "LAT": begin
        code = $fscanf(case_fd, "%d %d %d %d", a, b, c, d);
        mem_cfg.read_lat_min = a;
        mem_cfg.read_lat_max = b;
        mem_cfg.write_lat_min = c;
        mem_cfg.write_lat_max = d;
      end
      "STALL": begin
        code = $fscanf(case_fd, "%d %d %d %d %d", a, b, c, d, e);
        mem_cfg.stall_ar = a;
        mem_cfg.stall_r = b;
        mem_cfg.stall_aw = c;
        mem_cfg.stall_w = d;
        mem_cfg.stall_b = e;
      end
      "REORDER": begin
        code = $fscanf(case_fd, "%d", a);
        mem_cfg.reorder = a != 0;
      end
      "INTERLEAVE": begin
        code = $fscanf(case_fd, "%d", a);
        mem_cfg.interleave = a != 0;
      end
      "HOLD": begin
        // client 4 stands for every client
        code = $fscanf(case_fd, "%d %d %d", a, b, c);
        mem_cfg.hold_on = 1;
        mem_cfg.hold_slot = int'(a);
        mem_cfg.hold_client = b < 4 ? int'(b) : -1;
        mem_cfg.hold_cycles = c;
        mem_cfg.hold_taken = 0;
      end
      "HOLDEND", "RELEASE": begin
        if (mem_cfg.hold_taken == 0)
          tb_error("HOLD_EMPTY", $sformatf(
                   "the read hold of slot %0d took no burst", mem_cfg.hold_slot));
        mem_cfg.hold_on = 0;
        if (command == "RELEASE") mem_cfg.hold_release = 1;
        tb_note($sformatf("HOLD %s %0d %0d", command, cycle, mem_cfg.hold_taken));
      end
      "ARHOLD": begin
        code = $fscanf(case_fd, "%d", a);
        mem_cfg.ar_hold = int'(a);
        mem_cfg.ar_hold_waits = 0;
        tb_note($sformatf("ARHOLD START %0d %0d", cycle, a));
      end
      "QUIET": begin
        // the slot rule of an aborted job must have seen some of its reads to mean anything
        job_t job;
        code = $fscanf(case_fd, "%d", a);
        job  = env.find_uid(int'(a));
        if (job == null || !(job.aborted || job.error_cycle != 0) || !job.done)
          tb_error("QUIET", $sformatf("job %0d was not aborted or failed, and completed", a));
        else if (job.quiet_slot < 0)
          tb_error("QUIET", $sformatf("job %0d held no slot at its completion entry", a));
        else if (job.reads_at_done == 0)
          tb_error("QUIET", $sformatf("no AR of job %0d was seen before its completion entry", a));
        if (job != null)
          tb_note($sformatf(
                  "QUIET %0d %0d %0d %0d %0d %0d",
                  a,
                  job.quiet_slot,
                  job.reads_at_done,
                  job.reads_after_abort,
                  job.quiet_requests,
                  cycle
                  ));
      end
      "SLOT": begin
        job_t job;
        code = $fscanf(case_fd, "%d %d", a, b);
        job  = env.find_uid(int'(a));
        if (job == null || b > 3 || env.slot_job[b] != job)
          tb_error("SLOT", $sformatf("job %0d does not run in slot %0d", a, b));
        tb_note($sformatf("SLOT %0d %0d %0d", a, b, cycle));
      end
      "ERR": begin
        code = $fscanf(case_fd, "%h %h %d %d", a, b, c, d);
        mem_cfg.err_lo.push_back(a);
        mem_cfg.err_hi.push_back(b);
        mem_cfg.err_resp.push_back(c[1:0]);
        mem_cfg.err_read.push_back(d[0]);
        mem_cfg.err_write.push_back(d[1]);
      end
      "ERRNTH": begin
        // range, write, client, burst number, response, read beat (-1 for every beat) and gate
        longint unsigned resp;
        longint unsigned gate;
        int beat;
        code = $fscanf(case_fd, "%h %h %d %d %d %d %d %d", a, b, c, d, e, resp, beat, gate);
        mem_cfg.nth_lo.push_back(a);
        mem_cfg.nth_hi.push_back(b);
        mem_cfg.nth_write.push_back(c[0]);
        mem_cfg.nth_client.push_back(int'(d));
        mem_cfg.nth_left.push_back(int'(e));
        mem_cfg.nth_resp.push_back(resp[1:0]);
        mem_cfg.nth_beat.push_back(beat);
        mem_cfg.nth_gate.push_back(gate != 0);
        mem_cfg.gate_ready.push_back(0);
        mem_cfg.gate_at.push_back(0);
        mem_cfg.gate_sent.push_back(0);
      end
      "ERRCLR": begin
        mem_cfg.nth_lo.delete();
        mem_cfg.nth_hi.delete();
        mem_cfg.nth_write.delete();
        mem_cfg.nth_client.delete();
        mem_cfg.nth_left.delete();
        mem_cfg.nth_resp.delete();
        mem_cfg.nth_beat.delete();
        mem_cfg.nth_gate.delete();
        mem_cfg.gate_ready.delete();
        mem_cfg.gate_at.delete();
        mem_cfg.gate_sent.delete();
        mem_cfg.err_lo.delete();
        mem_cfg.err_hi.delete();
        mem_cfg.err_resp.delete();
        mem_cfg.err_read.delete();
        mem_cfg.err_write.delete();
        mem_cfg.err_rate = 0;
      end
      "ERRRATE": begin
        code = $fscanf(case_fd, "%d %d", a, b);
        mem_cfg.err_rate = a;
        mem_cfg.err_rate_resp = b[1:0];
      end
      "CORRUPT": begin
        code = $fscanf(case_fd, "%h %h %h %d %h", a, b, c, d, data);
        mem_cfg.patch_lo.push_back(a);
        mem_cfg.patch_hi.push_back(b);
        mem_cfg.patch_addr.push_back(c);
        mem_cfg.patch_len.push_back(int'(d));
        mem_cfg.patch_data.push_back(data);
      end
      "ACTIVE": begin
        job_t job;
        code = $fscanf(case_fd, "%d %d", a, b);
        job  = env.find_uid(int'(a));
        if (job == null || job.active != (b != 0))
          tb_error("ACTIVE", $sformatf("job %0d in flight is not %0d", a, b));
      end
      "MEM": begin
        code = $fscanf(case_fd, "%h %d %h", a, b, data);
        for (int i = 0; i < b; i++) mem.write_byte(a + i, data[8*i+:8]);
      end
      "RING": begin
        code = $fscanf(case_fd, "%d %h %d", a, b, c);
        host.setup_ring(int'(a), b, c);
      end
      "CRING": begin
        code = $fscanf(case_fd, "%h %d", a, b);
        host.setup_cpl(a, b);
      end
      "RINGSIZE": begin
        code = $fscanf(case_fd, "%d %h %d", a, b, c);
        host.resize_ring(int'(a), 32'(b), int'(c));
      end
      "RINGLOG": begin
        env.ring_log = 1;
      end
      "WAITBEATS": begin
        // index-list beats of a job paired with their AW at the port
        job_t job;
        longint unsigned start = cycle;
        code = $fscanf(case_fd, "%d %d %d", a, b, c);
        job  = env.find_uid(int'(a));
        while (job.index_beats < b && job.active) begin
          if (cycle - start > c)
            tb_watchdog($sformatf("job %0d wrote %0d of %0d index beats", a, job.index_beats, b));
          @(tbif.cb);
        end
        tb_note($sformatf("WAITBEATS %0d %0d %0d", a, job.index_beats, cycle));
      end
      "RECORDS": begin
        // PERF_RECORDS beside the index-list bytes strobed at the port since the reset
        job_t job;
        logic [31:0] value;
        code = $fscanf(case_fd, "%d", a);
        job  = env.find_uid(int'(a));
        host.read(RegPerfRecords, value);
        tb_note(
            $sformatf(
            "RECORDS %0d %0d %0d %0d %0d", a, value, env.index_bytes_total, job.index_bytes, cycle
            ));
      end
      "CMOVE": begin
        code = $fscanf(case_fd, "%h %d %d", a, b, c);
        host.move_cpl(a, int'(b), int'(c));
      end
      "TRIES": begin
        code = $fscanf(case_fd, "%h", a);
        tb_note(
            $sformatf(
            "TRIES %08h %0d", a[31:0], env.cpl_tries.exists(a[31:0]) ? env.cpl_tries[a[31:0]] : 0));
      end
      "RACE": begin
        // doorbell and CTRL write placed a given number of cycles apart, in either order
        logic [31:0] head_before;
        logic [31:0] head_settled;
        logic [31:0] head_later;
        logic [31:0] value;
        longint unsigned tail_done;
        longint unsigned ctrl_done;
        longint unsigned start;
        int unsigned reads_before;
        int unsigned reads_settled;
        int unsigned reads_later;
        code = $fscanf(case_fd, "%d %d %h %d %d", a, b, c, d, e);
        host.read(host.ring_reg(int'(a), 'hC), head_before);
        reads_before = env.desc_reads[a];
        if (d != 0)
          host.write_pair(RegCtrl, 32'(c), host.ring_reg(int'(a), 'h10), host.ring_tail[a], int'(b),
                          ctrl_done, tail_done);
        else
          host.write_pair(host.ring_reg(int'(a), 'h10), host.ring_tail[a], RegCtrl, 32'(c), int'(b),
                          tail_done, ctrl_done);
        start = cycle;
        forever begin
          host.read(RegStatus, value);
          if ((value & 32'h600) == 0) break;
          if (cycle - start > e) tb_watchdog($sformatf("STATUS stays at %08h after a race", value));
          host.tick(4);
        end
        host.read(host.ring_reg(int'(a), 'hC), head_settled);
        reads_settled = env.desc_reads[a];
        host.tick(64);
        host.read(host.ring_reg(int'(a), 'hC), head_later);
        reads_later = env.desc_reads[a];
        tb_note($sformatf(
                "RACE %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                a,
                b,
                d,
                tail_done,
                ctrl_done,
                head_before,
                head_settled,
                head_later,
                reads_before,
                reads_settled,
                reads_later,
                reads_settled != reads_before ? env.desc_read_cycle[a] : 0
                ));
      end
      "JOB": begin
        job_t job;
        code = $fscanf(case_fd, "%d %h %d", a, b, c);
        job  = new_job(int'(a), b);
        for (int w = 0; w < c; w++) begin
          window_t win = new();
          code = $fscanf(case_fd, "%s %s %h %h %d %d", command, name, d, e, a, b);
          win.kind = kind_of(name);
          win.lo = d;
          win.hi = e;
          win.round_lo = round_down(d);
          win.round_hi = round_up(e);
          win.read = a != 0;
          win.write = b != 0;
          job.windows.push_back(win);
        end
      end
      "DESC": begin
        job_t job;
        code = $fscanf(case_fd, "%d %d %h", a, b, desc);
        job  = env.find_uid(int'(b));
        if (job != null) begin
          job.active = 1;
          job.submit_cycle = cycle;
        end
        host.post(int'(a), desc);
      end
      "DOORBELL": begin
        code = $fscanf(case_fd, "%d", a);
        host.doorbell(int'(a));
      end
      "W": begin
        code = $fscanf(case_fd, "%h %h", a, b);
        host.write(12'(a), 32'(b));
      end
      "R": begin
        logic [31:0] value;
        logic [ 1:0] resp;
        code = $fscanf(case_fd, "%h", a);
        host.reg_read(12'(a), value, resp);
        tb_note($sformatf("REG %03h %08h %0d", a[11:0], value, resp));
      end
      "IRQ": begin
        tb_note($sformatf("REG fff %08h 0", tbif.irq));
      end
      "WAITCPL": begin
        code = $fscanf(case_fd, "%d %d", a, b);
        host.wait_completions(int'(a), b);
      end
      "WAITHEAD": begin
        logic [31:0] value;
        longint unsigned start = cycle;
        code = $fscanf(case_fd, "%d %d", a, b);
        forever begin
          host.read(host.ring_reg(int'(a), 'hC), value);
          if (value % (1 << host.ring_log2[a]) == host.ring_tail[a]) break;
          if (cycle - start > b) tb_watchdog($sformatf("ring %0d HEAD stays at %0d", a, value));
          host.tick(16);
        end
      end
      "POLL": begin
        logic [31:0] value;
        longint unsigned start = cycle;
        code = $fscanf(case_fd, "%h %h %h %d", a, b, c, d);
        forever begin
          host.read(12'(a), value);
          if ((value & 32'(b)) == 32'(c)) break;
          if (cycle - start > d)
            tb_watchdog($sformatf("register %03h stays at %08h under mask %08h", a, value, b));
          host.tick(8);
        end
        tb_note($sformatf("POLL %03h %08h %0d", a[11:0], value, cycle));
      end
      "WAITCYC": begin
        code = $fscanf(case_fd, "%d", a);
        host.tick(int'(a));
      end
      "WAITWIN", "WAITWINOR": begin
        // WAITWINOR goes on at its limit, so a later step still runs when the events never come
        job_t job;
        string kind;
        string access;
        bit expired = 0;
        longint unsigned start = cycle;
        code = $fscanf(case_fd, "%d %s %s %d %d", a, name, access, b, c);
        kind = name;
        job  = env.find_uid(int'(a));
        forever begin
          longint unsigned seen = 0;
          foreach (job.windows[w]) begin
            window_t win = job.windows[w];
            if (win.kind != kind_of(kind)) continue;
            seen += access == "r" ? win.read_events : access == "w" ? win.write_events : win.events;
          end
          if (seen >= b || !job.active) break;
          if (cycle - start > c && command == "WAITWINOR") begin
            expired = 1;
            break;
          end
          if (cycle - start > c)
            tb_watchdog($sformatf("job %0d saw %0d of %0d events in %s", a, seen, b, name));
          @(tbif.cb);
        end
        if (expired) tb_note($sformatf("WAITWIN %0d %s %0d expired", a, name, cycle));
        else tb_note($sformatf("WAITWIN %0d %s %0d", a, name, cycle));
      end
      "EVENTS": begin
        // accesses a job has made so far, with an optional bound that places a step in its pass
        job_t job;
        string access;
        longint unsigned seen = 0;
        code = $fscanf(case_fd, "%d %s %s %d %d", a, name, access, b, c);
        job  = env.find_uid(int'(a));
        foreach (job.windows[w]) begin
          window_t win = job.windows[w];
          if (win.kind != kind_of(name)) continue;
          seen += access == "r" ? win.read_events : access == "w" ? win.write_events : win.events;
        end
        tb_note($sformatf("EVENTS %0d %s %s %0d %0d", a, name, access, seen, cycle));
        if (c != 0 && seen > b)
          tb_error(
              "EVENTS", $sformatf(
              "job %0d made %0d %s accesses to %s, at most %0d expected", a, seen, access, name, b
              ));
      end
      "ABORT": begin
        code = $fscanf(case_fd, "%h", a);
        write_abort(32'(a));
      end
      "ABORTERR": begin
        // the gated error response comes offset cycles after the ABORT is matched, before it
        // when negative
        longint lead;
        longint write_cycles;
        longint unsigned start;
        int offset;
        code = $fscanf(case_fd, "%h %d %d %d", a, b, offset, c);
        wait_gates(int'(b), int'(b), c);

        // The register port answers a write after a fixed number of cycles when it is idle, and
        // the ABORT is matched at the edge at which the host sees its response.
        start = cycle;
        host.write(12'hFF0, 32'h0);
        write_cycles = longint'(cycle - start);
        // the write starts at least three cycles after the last one, which the port spaces out
        lead = write_cycles + offset < 1 ? 4 - write_cycles - offset : 3;
        mem_cfg.gate_at[b] = longint'(cycle) + lead + write_cycles + longint'(offset);
        host.tick(int'(lead));
        start = cycle;
        write_abort(32'(a));
        tb_note(
            $sformatf(
            "ABORTERR %08h %0d %0d %0d %0d %0d", a, b, offset, write_cycles, cycle - start, cycle));
      end
      "GATEPAIR": begin
        // two gated errors whose responses arrive a given number of cycles apart
        code = $fscanf(case_fd, "%d %d %d %d", a, b, c, d);
        wait_gates(int'(a), int'(b), d);
        mem_cfg.gate_at[a] = cycle + 4;
        mem_cfg.gate_at[b] = cycle + 4 + c;
        host.tick(int'(c) + 6);
        tb_note($sformatf(
                "GATEPAIR %0d %0d %0d %0d %0d", a, b, c, mem_cfg.gate_sent[a], mem_cfg.gate_sent[b]
                ));
      end
      "DRAINED": begin
        // every burst issued at the port is answered and every write burst has its data
        string where;
        int unsigned left = u_monitor.unanswered(where);
        if (left != 0 || env.mem_outstanding != 0)
          tb_error("DRAINED", $sformatf(
                   "%0d bursts or beats unanswered at the port (%s), %0d in the memory",
                   left,
                   where,
                   env.mem_outstanding
                   ));
        tb_note($sformatf("DRAINED %0d", cycle));
      end
      "MIDOUT": begin
        // The ABORT must land while the job's index list is being written, with bytes still to
        // come, and with the runs of the next job written and its index list not begun. Run it
        // after the completions, because W beats that came before their AW are counted late.
        job_t job;
        job_t next;
        longint unsigned total = 0;
        longint unsigned bytes;
        longint unsigned gap;
        longint unsigned next_reads;
        code = $fscanf(case_fd, "%d %d %d %d %d %d", a, b, c, d, e, next_reads);
        job  = env.find_uid(int'(a));
        next = env.find_uid(int'(b));
        if (job == null || next == null || !job.aborted || !job.done) begin
          tb_error("MIDOUT", $sformatf("job %0d was not aborted and completed beside job %0d", a, b
                   ));
        end else begin
          foreach (job.windows[w])
          if (job.windows[w].kind == KindIndex) total = job.windows[w].hi - job.windows[w].lo;
          bytes = job.index_bytes_before_abort;
          gap   = job.abort_cycle - job.index_w_last_before_abort;
          tb_note($sformatf(
                  "MIDOUT %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  a,
                  job.abort_cycle,
                  job.index_w_first,
                  job.index_w_last_before_abort,
                  bytes,
                  total,
                  b,
                  next.rungen_bytes_at_abort,
                  e,
                  next.scratch_reads_at_abort
                  ));
          if (bytes == 0)
            tb_error("MIDOUT", $sformatf("no index beat of job %0d before its ABORT", a));
          else if (total - bytes < d)
            tb_error("MIDOUT", $sformatf(
                     "%0d of %0d index bytes of job %0d left at its ABORT, at least %0d expected",
                     total - bytes,
                     total,
                     a,
                     d
                     ));
          else if (gap > c)
            tb_error("MIDOUT", $sformatf(
                     "last index beat of job %0d came %0d cycles before its ABORT, at most %0d expected",
                     a,
                     gap,
                     c
                     ));
          if (next.rungen_bytes_at_abort != e)
            tb_error("MIDOUT", $sformatf(
                     "job %0d had written %0d of its %0d run bytes at the ABORT",
                     b,
                     next.rungen_bytes_at_abort,
                     e
                     ));
          if (next.index_bytes_at_abort != 0)
            tb_error("MIDOUT", $sformatf("job %0d had begun its index list at the ABORT", b));
          if (next.scratch_reads_at_abort < next_reads)
            tb_error("MIDOUT", $sformatf(
                     "job %0d had made %0d scratch reads at the ABORT, at least %0d expected",
                     b,
                     next.scratch_reads_at_abort,
                     next_reads
                     ));
        end
      end
      "HANDOVER": begin
        // index-list beats of the aborted job and of the next one around the ABORT
        job_t job;
        job_t next;
        code = $fscanf(case_fd, "%d %d", a, b);
        job  = env.find_uid(int'(a));
        next = env.find_uid(int'(b));
        if (job == null || next == null || !job.aborted || next.index_bytes == 0) begin
          tb_error("HANDOVER", $sformatf("job %0d aborted and job %0d written expected", a, b));
        end else begin
          tb_note($sformatf(
                  "HANDOVER %0d %0d %0d %0d %0d %0d %0d",
                  a,
                  job.abort_cycle,
                  job.index_w_last,
                  job.index_bytes - job.index_bytes_before_abort,
                  job.done_cycle,
                  b,
                  next.index_w_first
                  ));
          if (next.index_w_first <= job.abort_cycle)
            tb_error("HANDOVER", $sformatf(
                     "job %0d wrote its index list before the ABORT of job %0d", b, a));
        end
      end
      "RESET": begin
        code = $fscanf(case_fd, "%d", a);
        apply_reset(int'(a));
        tb_note($sformatf("RESET %0d", cycle));
      end
      "RESETBLOCK": begin
        code = $fscanf(case_fd, "%d", a);
        apply_reset(int'(a), 1);
        tb_note($sformatf("RESET %0d", cycle));
      end
      "RESETREAD": begin
        logic [31:0] value;
        logic [ 1:0] resp;
        code = $fscanf(case_fd, "%d %d %h", a, b, c);
        apply_reset(int'(a));
        repeat (b) @(tbif.cb);
        host.reg_read(12'(c), value, resp);
        tb_note($sformatf("REG %03h %08h %0d", c[11:0], value, resp));
      end
      "DUMP": begin
        code = $fscanf(case_fd, "%h %d", a, b);
        dump(a, b);
      end
      "MEASURE_RATE": begin
        job_t job;
        code = $fscanf(case_fd, "%s %d", name, a);
        job  = env.find_uid(int'(a));
        if (job == null || job.index_bytes == 0) begin
          tb_error("MEASURE", {name, " saw no index writes"});
        end else begin
          real records = real'(job.index_bytes) / 4.0;
          real cycles = real'(job.index_last - job.index_first + 1);
          tb_note($sformatf("MEASURE %s %0.4f", name, records / cycles));
          tb_note($sformatf("MEASURE %s_cycles %0d", name, job.index_last - job.index_first + 1));
        end
      end
      "MEASURE_IDLE": begin
        job_t first;
        job_t second;
        code   = $fscanf(case_fd, "%s %d %d", name, a, b);
        first  = env.find_uid(int'(a));
        second = env.find_uid(int'(b));
        if (first == null || second == null || first.index_bytes == 0 || second.index_bytes == 0) begin
          tb_error("MEASURE", {name, " saw no index writes"});
        end else begin
          // the job whose output came first opens the gap
          if (second.index_first < first.index_first) begin
            job_t swap = first;
            first  = second;
            second = swap;
          end
          if (second.index_first <= first.index_last) begin
            tb_error("MEASURE", {name, " outputs overlap"});
          end else begin
            longint unsigned gap = second.index_first - first.index_last - 1;
            longint unsigned busy = second.wbeats_before_first - first.wbeats_at_last;
            tb_note($sformatf("MEASURE %s %0d", name, gap > busy ? gap - busy : 0));
            tb_note($sformatf("MEASURE %s_gap %0d", name, gap));
            // positive when the second job's runs were all written before the first job's output ended
            if (second.rungen_beats != 0)
              tb_note($sformatf(
                      "MEASURE %s_runs_ready_lead %0d",
                      name,
                      longint'(first.index_last) - longint'(second.rungen_last)
                      ));
          end
        end
      end
      "MEASURE_ABORT": begin
        job_t job;
        code = $fscanf(case_fd, "%s %d", name, a);
        job  = env.find_uid(int'(a));
        if (job == null || !job.aborted || !job.done)
          tb_error("MEASURE", {name, " job was not aborted and completed"});
        else tb_note($sformatf("MEASURE %s %0d", name, job.done_cycle - job.abort_cycle));
      end
      "MEASURE_BUSERR": begin
        job_t job;
        code = $fscanf(case_fd, "%s %d", name, a);
        job  = env.find_uid(int'(a));
        if (job == null || !job.done || job.error_cycle == 0) begin
          tb_error("MEASURE", {name, " job saw no error response or did not complete"});
        end else begin
          tb_note($sformatf("MEASURE %s_cycles %0d", name, job.done_cycle - job.error_cycle));
          tb_note($sformatf("MEASURE %s_requests %0d", name, job.requests_after_error));
          tb_note($sformatf(
                  "MEASURE %s_last_request %0d",
                  name,
                  job.requests_after_error != 0 ? job.last_request_after_error - job.error_cycle : 0
                  ));
        end
      end
      default: tb_error("CASE_FILE", {"unknown command ", command});
    endcase
  endtask

  initial begin
    string case_path;
    string result_path;
    // a falling edge at the start applies the asynchronous reset before the first clock
    $assertoff;
    powered = 1'b0;
    tbif.rst_n = 1'b1;
    mem_rst_n = 1'b1;
    tbif.req = '0;
    #1 tbif.rst_n = 1'b0;
    mem_rst_n = 1'b0;
    fork
      begin
        @(posedge clk);
        #1 $asserton;
      end
    join_none
    if (!$value$plusargs("case=%s", case_path)) case_path = "case.txt";
    if (!$value$plusargs("results=%s", result_path)) result_path = "results.txt";
    log_fd = $fopen(result_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", result_path);
    env.beat_bytes = BeatBytes;
    host = new(tbif);
    tb_note($sformatf("CONFIG %0d %0d %0d", Cfg.fan_in, Cfg.lanes, Cfg.max_key));
    repeat (5) @(tbif.cb);
    #1 tbif.rst_n = 1'b1;
    mem_rst_n = 1'b1;
    repeat (3) @(tbif.cb);
    run_case(case_path);
    repeat (20) @(tbif.cb);
    foreach (mem_cfg.patch_addr[i])
    tb_error("CORRUPT", $sformatf("patch at %012h never applied", mem_cfg.patch_addr[i]));
    foreach (mem_cfg.nth_gate[i])
    if (mem_cfg.nth_gate[i] && mem_cfg.gate_sent[i] == 0)
      tb_error("ERRGATE", $sformatf("gated error %0d was never presented", i));
    foreach (mem_cfg.nth_left[i])
    if (mem_cfg.nth_left[i] != 0)
      tb_error("ERRNTH", $sformatf(
               "%0d more bursts of client %0d at %012h..%012h needed for the error",
               mem_cfg.nth_left[i],
               mem_cfg.nth_client[i],
               mem_cfg.nth_lo[i],
               mem_cfg.nth_hi[i]
               ));
    tb_note($sformatf("MON %0d %0d %0d %0d", env.ar_count, env.aw_count, env.wbeats, env.violations
            ));
    tb_note($sformatf("IRQPOLLS %0d", host.irq_polls));
    tb_note($sformatf("ERRORS %0d", error_count));
    tb_note($sformatf("CYCLES %0d", cycle));
    tb_note("END");
    $fclose(log_fd);
    $finish;
  end

endmodule
