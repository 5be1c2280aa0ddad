module rh_port_monitor
  import rh_tb_pkg::*;
#(
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic,
    parameter int unsigned BeatBytes = 64
) (
    input logic     clk_i,
    input logic     rst_ni,
    input axi_req_t req_i,
    input axi_rsp_t rsp_i
);

  localparam int unsigned DataW = 8 * BeatBytes;
  localparam int unsigned IdW = $bits(req_i.ar.id);

  typedef struct {
    logic [IdW-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned beat;
  } aw_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [BeatBytes-1:0] strb;
    longint unsigned cycle;
  } w_t;

  aw_t aw_queue[$];
  w_t w_queue[$];

  // outstanding bursts per direction, client and tag (bits 7:0 of the id), and slot
  int unsigned outstanding[2][256][4];

  function automatic string kind_name(win_kind_e kind);
    case (kind)
      KindHeader: return "header";
      KindTrace: return "trace";
      KindScratch: return "scratch";
      KindIndex: return "index";
      default: return "trace_out";
    endcase
  endfunction

  // which window kinds each client may touch
  function automatic bit client_allowed(bit is_write, logic [1:0] client, win_kind_e kind);
    if (!is_write) begin
      case (client)
        2'd1: return kind == KindHeader;
        2'd2: return kind == KindScratch;
        2'd3: return kind == KindTrace || kind == KindIndex;
        default: return 0;
      endcase
    end
    case (client)
      2'd1: return kind == KindScratch;
      2'd2: return kind == KindScratch || kind == KindIndex;
      2'd3: return kind == KindTraceOut;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned round_down(longint unsigned value);
    return value / BeatBytes * BeatBytes;
  endfunction

  function automatic longint unsigned round_up(longint unsigned value);
    return (value + BeatBytes - 1) / BeatBytes * BeatBytes;
  endfunction

  // windows of one job that hold the range, and whether one of them suits the client
  function automatic bit job_fits(job_t job, bit is_write, logic [1:0] client, longint unsigned lo,
                                  longint unsigned hi, output bit client_ok, input bit count);
    bit found = 0;
    client_ok = 0;
    foreach (job.windows[w]) begin
      window_t win = job.windows[w];
      if ((is_write ? win.write : win.read) && lo >= win.round_lo && hi <= win.round_hi) begin
        found = 1;
        if (count) begin
          win.events++;
          if (is_write) win.write_events++;
          else win.read_events++;
        end
        if (client_allowed(is_write, client, win.kind)) client_ok = 1;
      end
    end
    return found;
  endfunction

  // names a job that has completed and whose windows hold the range
  function automatic string finished_owner(bit is_write, longint unsigned lo, longint unsigned hi);
    foreach (env.jobs[j]) begin
      if (!env.jobs[j].done) continue;
      foreach (env.jobs[j].windows[w]) begin
        window_t win = env.jobs[j].windows[w];
        if ((is_write ? win.write : win.read) && lo < win.round_hi && win.round_lo < hi)
          return $sformatf(
              ", a request of job %0d after its completion%s",
              env.jobs[j].uid,
              env.jobs[j].aborted ? " as aborted" : ""
          );
      end
    end
    return "";
  endfunction

  function automatic void check_request(bit is_write, logic [IdW-1:0] id, longint unsigned lo,
                                        longint unsigned hi);
    logic [1:0] client = id[7:6];
    int slot = IdW > 8 ? int'(id >> 8) : -1;
    string where = $sformatf("%s id=%03h range=%012h..%012h", is_write ? "AW" : "AR", id, lo, hi);
    // Once an aborted job's completion entry is written, its slot must stay silent until a
    // request fits only the windows of another job in flight. Host requests always carry slot 0.
    if (client != 2'd0 && slot >= 0 && env.quiet_job[slot] != null) begin
      job_t quiet = env.quiet_job[slot];
      bit   client_ok;
      bit   other = 0;
      foreach (env.jobs[j])
      if (env.jobs[j].active && env.jobs[j] != quiet && job_fits(
              env.jobs[j], is_write, client, lo, hi, client_ok, 0
          ))
        other = 1;
      if (other && !job_fits(quiet, is_write, client, lo, hi, client_ok, 0)) begin
        tb_note($sformatf("QUIETEND %0d %0d %0d", quiet.uid, slot, cycle));
        env.quiet_job[slot] = null;
      end else begin
        quiet.quiet_requests++;
        env.violation(
            "VIOL_ABORTED_SLOT", $sformatf(
            "%s in slot %0d after the completion entry of aborted job %0d", where, slot, quiet.uid
            ));
      end
    end

    if (client == 2'd0) begin
      bit contained = 0;
      if (is_write) begin
        contained = env.cpl_valid && lo >= round_down(env.cpl_lo) && hi <= round_up(env.cpl_hi);
      end else begin
        for (int ring = 0; ring < 2; ring++)
        if (env.ring_valid[ring] && lo >= round_down(
                env.ring_lo[ring]
            ) && hi <= round_up(
                env.ring_hi[ring]
            )) begin
          contained = 1;
          env.desc_reads[ring]++;
          env.desc_read_cycle[ring] = cycle;
        end
      end
      if (!contained) env.violation("VIOL_RING", where);
      if (slot > 0) env.violation("VIOL_SLOT", {where, " host request with a nonzero slot"});
    end else if (slot >= 0 && env.slot_job[slot] != null) begin
      // the slot already names its job, so only that job's windows count
      job_t job = env.slot_job[slot];
      bit   client_ok;
      if (!is_write) begin
        job.slot_reads++;
        if (job.aborted) job.reads_after_abort++;
      end
      if (job.error_cycle != 0 && cycle > job.error_cycle) begin
        job.requests_after_error++;
        job.last_request_after_error = cycle;
      end
      if (!job_fits(job, is_write, client, lo, hi, client_ok, 1))
        env.violation("VIOL_SLOT_WINDOW", $sformatf(
                      "%s outside the windows of job %0d in slot %0d%s",
                      where,
                      job.uid,
                      slot,
                      finished_owner(
                          is_write, lo, hi
                      )
                      ));
      else if (!client_ok) env.violation("VIOL_CLIENT", where);
    end else begin
      job_t owner = null;
      int   owners = 0;
      bit   client_ok = 0;
      foreach (env.jobs[j]) begin
        bit ok;
        if (!env.jobs[j].active) continue;
        if (job_fits(env.jobs[j], is_write, client, lo, hi, ok, 1)) begin
          owner = env.jobs[j];
          owners++;
          if (ok) client_ok = 1;
        end
      end
      if (owners == 0) begin
        env.violation("VIOL_WINDOW", {where, finished_owner(is_write, lo, hi)});
      end else if (!client_ok) begin
        env.violation("VIOL_CLIENT", where);
      end else if (slot >= 0) begin
        // first request of a slot binds it to the one job whose windows hold the range
        if (owners > 1) begin
          env.violation("VIOL_SLOT", {where, " fits windows of several jobs"});
        end else begin
          foreach (env.slot_job[s])
          if (env.slot_job[s] == owner)
            env.violation("VIOL_SLOT", $sformatf(
                          "%s job %0d already runs in slot %0d", where, owner.uid, s));
          env.slot_job[slot] = owner;
          if (!is_write) begin
            owner.slot_reads++;
            if (owner.aborted) owner.reads_after_abort++;
          end
        end
      end
    end
  endfunction

  // index-list beats and bytes, which PERF_RECORDS must count
  function automatic void count_index_beat(job_t job, int unsigned strobed);
    job.index_beats++;
    env.index_bytes_total += strobed;
  endfunction

  // descriptor reads and completion entries by address, wherever they land
  function automatic void log_ring_read(longint unsigned lo, longint unsigned hi);
    if (env.ring_log) tb_note($sformatf("RINGREAD %0d %012h %012h", cycle, lo, hi));
  endfunction

  function automatic void log_cpl_beat(longint unsigned base, w_t beat);
    if (!env.ring_log) return;
    for (int offset = 0; offset < BeatBytes; offset += 32)
    if (beat.strb[offset+:32] != '0)
      tb_note($sformatf(
              "RINGCPL %0d %012h %08h %0d",
              cycle,
              base + offset,
              beat.data[8*offset+:32],
              beat.strb[offset+:32] == '1
              ));
  endfunction

  // strobes must stay contained exact extents
  function automatic void check_beat(aw_t aw, w_t beat);
    longint unsigned base = aw.addr + longint'(aw.beat) * BeatBytes;
    logic [1:0] client = aw.id[7:6];
    int bad = -1;
    int unsigned strobed = 0;
    job_t index_job = null;
    job_t rungen_job = null;
    for (int i = 0; i < BeatBytes; i++) begin
      longint unsigned addr = base + i;
      bit contained = 0;
      if (!beat.strb[i]) continue;
      strobed++;
      if (client == 2'd0) begin
        contained = env.cpl_valid && addr >= env.cpl_lo && addr < env.cpl_hi;
      end else begin
        foreach (env.jobs[j]) begin
          if (!env.jobs[j].active) continue;
          foreach (env.jobs[j].windows[w]) begin
            window_t win = env.jobs[j].windows[w];
            if (win.write && addr >= win.lo && addr < win.hi) begin
              contained = 1;
              if (win.kind == KindIndex) index_job = env.jobs[j];
              if (win.kind == KindScratch && client == 2'd1) rungen_job = env.jobs[j];
            end
          end
        end
      end
      if (!contained && bad < 0) bad = i;
    end
    if (bad >= 0)
      env.violation("VIOL_STROBE", $sformatf(
                    "id=%03h beat addr=%012h first bad byte %012h", aw.id, base, base + bad));
    if (client == 2'd0) log_cpl_beat(base, beat);
    if (index_job != null) count_index_beat(index_job, strobed);

    // index-list output rate
    if (index_job != null) begin
      if (index_job.index_bytes == 0) begin
        index_job.index_first = cycle;
        index_job.wbeats_before_first = env.wbeats - 1;
        index_job.index_w_first = beat.cycle;
      end
      index_job.index_bytes += strobed;
      index_job.index_last = cycle;
      index_job.wbeats_at_last = env.wbeats;
      index_job.index_w_last = beat.cycle;
      if (!index_job.aborted || beat.cycle <= index_job.abort_cycle) begin
        index_job.index_bytes_before_abort += strobed;
        index_job.index_w_last_before_abort = beat.cycle;
      end
    end

    if (rungen_job != null) begin
      rungen_job.rungen_beats++;
      rungen_job.rungen_last = cycle;
      rungen_job.rungen_bytes += strobed;
    end

    // completion entries mark their job done
    if (client == 2'd0 && env.cpl_valid) begin
      for (int offset = 0; offset < BeatBytes; offset += 32) begin
        longint unsigned addr = base + offset;
        if (beat.strb[offset+:4] == 4'hF && addr >= env.cpl_lo && addr < env.cpl_hi) begin
          int unsigned tag = beat.data[8*offset+:32];
          job_t job = env.find_active_tag(tag);
          tb_note($sformatf("CPLWRITE %0d %08h", cycle, tag));
          if (env.cpl_tries.exists(tag)) env.cpl_tries[tag]++;
          else env.cpl_tries[tag] = 1;
          if (job != null) begin
            foreach (env.slot_job[s])
            if ((job.aborted || job.error_cycle != 0) && env.slot_job[s] == job) begin
              env.quiet_job[s] = job;
              job.quiet_slot = s;
              job.reads_at_done = job.slot_reads;
              tb_note($sformatf("QUIETFROM %0d %0d %0d %0d", job.uid, s, cycle, job.slot_reads));
            end
            env.release_job(job);
            job.active = 0;
            job.done = 1;
            job.done_cycle = cycle;
          end
        end
      end
    end
  endfunction

  // the outstanding bursts of one client and tag on one channel pair all carry one slot
  function automatic void issue(bit is_write, logic [IdW-1:0] id);
    int source = int'(id[7:0]);
    int slot = IdW > 8 ? int'(id >> 8) : 0;
    for (int other = 0; other < 4; other++)
    if (other != slot && outstanding[is_write][source][other] != 0)
      env.violation("VIOL_SLOT_ORDER", $sformatf(
                    "%s id=%03h issued while %0d bursts of client and tag %02h in slot %0d are outstanding",
                    is_write ? "AW" : "AR",
                    id,
                    outstanding[is_write][source][other],
                    source,
                    other
                    ));
    outstanding[is_write][source][slot]++;
  endfunction

  // a bus error ends the job as an abort does, so its slot goes quiet at the completion too
  function automatic void error_response(bit is_write, logic [IdW-1:0] id, logic [1:0] resp);
    job_t job;
    if (IdW <= 8 || id[7:6] == 2'd0) return;
    job = env.slot_job[int'(id>>8)];
    if (job == null || job.error_cycle != 0) return;
    job.error_cycle = cycle;
    tb_note($sformatf(
            "BUSERRRESP %0d %0d %0d %03h %0d %0d %0d",
            job.uid,
            cycle,
            is_write,
            id,
            resp,
            job.rungen_bytes,
            job.rungen_last
            ));
  endfunction

  // bursts seen at the port and not yet answered, and write beats not yet paired with their AW
  function automatic int unsigned unanswered(output string where);
    int unsigned total = 0;
    where = "";
    foreach (outstanding[d, c, s])
    if (outstanding[d][c][s] != 0) begin
      total += outstanding[d][c][s];
      if (where == "") where = $sformatf("%s id=%03h", d ? "AW" : "AR", (s << 8) | c);
    end
    if (aw_queue.size() != 0 || w_queue.size() != 0) begin
      total += aw_queue.size() + w_queue.size();
      where = {
        where,
        $sformatf(" %0d AW without data, %0d W beats without AW", aw_queue.size(), w_queue.size())
      };
    end
    return total;
  endfunction

  function automatic void answer(bit is_write, logic [IdW-1:0] id);
    int source = int'(id[7:0]);
    int slot = IdW > 8 ? int'(id >> 8) : 0;
    if (outstanding[is_write][source][slot] == 0)
      env.violation("VIOL_RESPONSE", $sformatf(
                    "%s id=%03h with no burst outstanding", is_write ? "B" : "R", id));
    else outstanding[is_write][source][slot]--;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      foreach (env.slot_job[s]) env.slot_job[s] = null;
      foreach (env.quiet_job[s]) env.quiet_job[s] = null;
      foreach (outstanding[d, c, s]) outstanding[d][c][s] = 0;
      env.index_bytes_total = 0;
    end else begin
      if (rsp_i.r_valid && req_i.r_ready && rsp_i.r.resp[1])
        error_response(0, rsp_i.r.id, rsp_i.r.resp);
      if (rsp_i.b_valid && req_i.b_ready && rsp_i.b.resp[1])
        error_response(1, rsp_i.b.id, rsp_i.b.resp);
      if (rsp_i.r_valid && req_i.r_ready && rsp_i.r.last) answer(0, rsp_i.r.id);
      if (rsp_i.b_valid && req_i.b_ready) answer(1, rsp_i.b.id);
      if (req_i.ar_valid && rsp_i.ar_ready) begin
        automatic longint unsigned lo = longint'(req_i.ar.addr);
        env.ar_count++;
        if (req_i.ar.id[7:6] == 2'd0)
          log_ring_read(lo, lo + (longint'(req_i.ar.len) + 1) * (1 << req_i.ar.size));
        issue(0, req_i.ar.id);
        check_request(0, req_i.ar.id, lo, lo + (longint'(req_i.ar.len) + 1) * (1 << req_i.ar.size));
      end
      if (req_i.aw_valid && rsp_i.aw_ready) begin
        aw_t item;
        automatic longint unsigned lo = longint'(req_i.aw.addr);
        env.aw_count++;
        issue(1, req_i.aw.id);
        check_request(1, req_i.aw.id, lo, lo + (longint'(req_i.aw.len) + 1) * (1 << req_i.aw.size));
        item.id = req_i.aw.id;
        item.addr = lo;
        item.beats = req_i.aw.len + 1;
        item.beat = 0;
        aw_queue.push_back(item);
      end
      if (req_i.w_valid && rsp_i.w_ready) begin
        w_t item;
        env.wbeats++;
        item.data  = req_i.w.data;
        item.strb  = req_i.w.strb;
        item.cycle = cycle;
        w_queue.push_back(item);
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        check_beat(aw_queue[0], w_queue.pop_front());
        aw_queue[0].beat++;
        if (aw_queue[0].beat == aw_queue[0].beats) void'(aw_queue.pop_front());
      end
    end
  end

endmodule
