module tb_rh_extract;

  import rh_pkg::*;

  parameter int unsigned Lanes = 4;
  parameter int unsigned MaxKey = 40;

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: Lanes, max_key: MaxKey};
  localparam int unsigned BeatBytes = Lanes * 16;
  localparam int unsigned BeatBits = Lanes * 128;
  localparam int unsigned BufferBeats = 8192 / BeatBytes;
  localparam int unsigned Levels = $clog2(Lanes);
  localparam int unsigned WatchdogCycles = 50000;
  localparam logic [31:0] SeedExtractBase = 32'h7e57_0e47;

  typedef enum int unsigned {
    TypeUnsigned = 0,
    TypeSigned = 1,
    TypeFloat = 2
  } ftype_e;

  typedef struct {
    int unsigned offset;
    int unsigned size_log2;
    bit          big_endian;
    int unsigned ftype;
    bit          descending;
  } field_s;

  class Job;
    int unsigned id;
    int unsigned slot;
    longint unsigned base;
    int unsigned stride;
    int unsigned count;
    field_s fields[$];
    int unsigned key_len;
    int unsigned span_lo;
    int unsigned span_hi;
    int unsigned field_end;
    int kill_after = -1;
    int error_beat = -1;
    bit measure = 1'b0;

    longint unsigned accepted_at;
    longint unsigned reported_at;
    bit accepted = 1'b0;
    bit done = 1'b0;
    bit reported = 1'b0;
    bit kill_sent = 1'b0;
    longint unsigned kill_at;
    bit quiet_seen = 1'b0;
    longint unsigned quiet_at;
    bit error_arrived = 1'b0;
    longint unsigned error_arrived_at;
    int unsigned received = 0;
    int unsigned beats_returned = 0;
    int unsigned beats_arrived = 0;
    int unsigned arrived_at_kill = 0;
    int unsigned bound_slack = 0;
    longint unsigned last_beat;
    Job reuse = null;
    int unsigned reads_after_kill = 0;
    logic [31:0] received_sum = '0;
    bit beats_read[longint unsigned];
    longint unsigned first_key_at;
    longint unsigned last_key_at;
  endclass

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic cmd_valid_i;
  logic cmd_ready_o;
  rh_extract_cmd_t cmd_i;
  logic rd_req_valid_o;
  logic rd_req_ready_i;
  rh_mem_req_t rd_req_o;
  logic rd_rsp_valid_i;
  rh_rd_rsp_t rd_rsp_i;
  logic [BeatBits-1:0] rd_data_i;
  logic key_valid_o;
  logic key_ready_i;
  rh_key_rec_t [Lanes-1:0] key_recs_o;
  logic [Lanes-1:0] key_mask_o;
  logic [RhSlotW-1:0] key_slot_o;
  logic key_last_o;
  logic rpt_valid_o;
  rh_extract_report_t rpt_o;
  logic kill_valid_i;
  logic [RhSlotW-1:0] kill_slot_i;
  logic quiet_valid_o;
  logic [RhSlotW-1:0] quiet_slot_o;

  rh_extract #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .rd_data_i     (rd_data_i),
      .key_valid_o   (key_valid_o),
      .key_ready_i   (key_ready_i),
      .key_recs_o    (key_recs_o),
      .key_mask_o    (key_mask_o),
      .key_slot_o    (key_slot_o),
      .key_last_o    (key_last_o),
      .rpt_valid_o   (rpt_valid_o),
      .rpt_o         (rpt_o),
      .kill_valid_i  (kill_valid_i),
      .kill_slot_i   (kill_slot_i),
      .quiet_valid_o (quiet_valid_o),
      .quiet_slot_o  (quiet_slot_o)
  );

  always #1 clk_i = !clk_i;

  // test state
  longint unsigned now = 0;
  longint unsigned last_progress = 0;
  int unsigned errors = 0;
  Job pending[$];
  Job live[RhSlots];
  bit slot_busy[RhSlots];
  bit slot_kill_pending[RhSlots];
  int unsigned next_id = 0;
  longint unsigned records_checked = 0;
  longint unsigned beats_checked = 0;
  int unsigned kills_sent = 0;
  int unsigned quiets_seen = 0;
  int unsigned bus_errors_seen = 0;
  int unsigned reports_ok = 0;
  bit idle_kill = 1'b0;
  int unsigned idle_kill_slot = 0;

  // a second kill placed a fixed distance after the kill of one job
  Job extra_kill_job = null;
  int unsigned extra_kill_delta = 0;
  bit extra_kill_other = 1'b0;
  longint unsigned extra_kill_at = 0;
  int unsigned extra_kill_slot = 0;
  int unsigned merged_kills = 0;
  int unsigned scenario_kills = 0;
  longint unsigned last_beat_at[RhSlots];

  typedef struct {
    longint unsigned at;
    int unsigned slot;
  } quiet_s;
  quiet_s quiet_log[$];
  byte unsigned overrides[longint unsigned];
  longint unsigned mem_seed = 64'h1234_5678_9abc_def0;

  // knobs of the current phase
  int unsigned ready_percent = 100;
  int unsigned req_ready_percent = 100;
  int unsigned rsp_gap_percent = 0;
  int unsigned latency_min = 20;
  int unsigned latency_max = 20;

  task automatic fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // memory contents: a hash of the address, unless a test wrote the byte
  function automatic byte unsigned mem_byte(longint unsigned address);
    longint unsigned x;
    if (overrides.exists(address)) return overrides[address];
    x = (address ^ mem_seed) * 64'h9e37_79b9_7f4a_7c15;
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    return x[39:32];
  endfunction

  // reference key of header i, from the key rules of the interface document
  function automatic void model_key(Job job, int unsigned i, output logic [RhKeyW-1:0] key);
    longint unsigned header;
    int unsigned pos;
    header = job.base + longint'(i) * longint'(job.stride);
    key = '0;
    pos = 0;
    foreach (job.fields[f]) begin
      int unsigned  size;
      byte unsigned value[8];
      size = 1 << job.fields[f].size_log2;
      for (int unsigned b = 0; b < size; b++) begin
        longint unsigned a;
        a = header + job.fields[f].offset + (job.fields[f].big_endian ? b : size - 1 - b);
        value[b] = mem_byte(a);
      end
      if (job.fields[f].ftype == TypeSigned) begin
        value[0] = value[0] ^ 8'h80;
      end else if (job.fields[f].ftype == TypeFloat) begin
        if (value[0][7]) begin
          for (int unsigned b = 0; b < size; b++) value[b] = ~value[b];
        end else begin
          value[0] = value[0] ^ 8'h80;
        end
      end
      if (job.fields[f].descending) begin
        for (int unsigned b = 0; b < size; b++) value[b] = ~value[b];
      end
      for (int unsigned b = 0; b < size; b++) begin
        key[RhKeyW-1-8*(pos+b)-:8] = value[b];
      end
      pos += size;
    end
  endfunction

  function automatic logic [31:0] index_hash(logic [31:0] index);
    return index ^ (index << 11);
  endfunction

  function automatic longint unsigned beat_of(longint unsigned address);
    return address / BeatBytes;
  endfunction

  // schema bookkeeping
  function automatic void finish_schema(Job job);
    job.key_len = 0;
    job.span_lo = 256;
    job.span_hi = 0;
    foreach (job.fields[f]) begin
      int unsigned size;
      size = 1 << job.fields[f].size_log2;
      job.key_len += size;
      if (job.fields[f].offset < job.span_lo) job.span_lo = job.fields[f].offset;
      if (job.fields[f].offset + size > job.span_hi) job.span_hi = job.fields[f].offset + size;
    end
    job.field_end = job.span_hi;
    if (job.key_len > MaxKey || job.fields.size() > 8 || job.span_hi > 256 ||
        job.span_hi > job.stride) begin
      $fatal(1, "testbench built an illegal schema");
    end
  endfunction

  function automatic Job new_job(longint unsigned base, int unsigned stride, int unsigned count);
    Job job;
    job = new();
    job.id = next_id++;
    job.base = base;
    job.stride = stride;
    job.count = count;
    return job;
  endfunction

  function automatic void add_field(Job job, int unsigned offset, int unsigned size_log2,
                                    bit big_endian, int unsigned ftype, bit descending);
    field_s field;
    field.offset = offset;
    field.size_log2 = size_log2;
    field.big_endian = big_endian;
    field.ftype = ftype;
    field.descending = descending;
    job.fields.push_back(field);
  endfunction

  // a random legal schema inside the stride
  function automatic void random_schema(Job job);
    int unsigned room;
    int unsigned wanted;
    room   = job.stride < 256 ? job.stride : 256;
    wanted = 1 + $urandom_range(0, 7);
    job.fields.delete();
    for (int unsigned f = 0; f < wanted; f++) begin
      int unsigned size_log2;
      int unsigned size;
      int unsigned used;
      used = 0;
      foreach (job.fields[g]) used += 1 << job.fields[g].size_log2;
      size_log2 = $urandom_range(0, 3);
      while ((1 << size_log2) > room || used + (1 << size_log2) > MaxKey) begin
        if (size_log2 == 0) break;
        size_log2--;
      end
      size = 1 << size_log2;
      if (size > room || used + size > MaxKey) break;
      add_field(job, $urandom_range(0, room - size), size_log2, 1'($urandom_range(0, 1)),
                size >= 4 ? $urandom_range(0, 2) : $urandom_range(0, 1), 1'($urandom_range(0, 1)));
    end
    finish_schema(job);
  endfunction

  function automatic longint unsigned random_base();
    return (longint'($urandom_range(1, 4000)) << 24) + longint'($urandom_range(0, 'hffffff));
  endfunction

  // request checks
  function automatic bit beat_needed(Job job, longint unsigned beat);
    longint unsigned lo_addr;
    longint unsigned rel;
    longint unsigned first_header;
    lo_addr = job.base + job.span_lo;
    if (beat * BeatBytes + BeatBytes <= lo_addr) return 1'b0;
    // headers whose span can touch this beat
    rel = beat * BeatBytes + BeatBytes - 1 >= lo_addr ? beat * BeatBytes + BeatBytes - 1 - lo_addr : 0;
    first_header = rel / job.stride;
    for (
        longint unsigned i = first_header >= 300 ? first_header - 300 : 0;
        i <= first_header && i < job.count;
        i++
    ) begin
      longint unsigned s;
      longint unsigned e;
      s = job.base + i * job.stride + job.span_lo;
      e = job.base + i * job.stride + job.span_hi - 1;
      if (beat_of(s) <= beat && beat <= beat_of(e)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_request(rh_mem_req_t req);
    Job job;
    longint unsigned window_lo;
    longint unsigned window_hi;
    longint unsigned bytes;
    job = live[req.slot];
    if (job == null || job.done) begin
      fail($sformatf("read request for slot %0d without a live job", req.slot));
      return;
    end
    // a request already presented when the kill arrives stays until it is taken
    if (job.kill_sent && now > job.kill_at) begin
      job.reads_after_kill++;
      if (job.reads_after_kill > 1) begin
        fail($sformatf("job %0d issued a read %0d cycles after its kill", job.id, now - job.kill_at
             ));
      end
    end
    bytes = (longint'(req.len) + 1) * BeatBytes;
    if (req.addr % BeatBytes != 0)
      fail($sformatf("job %0d read at unaligned %h", job.id, req.addr));
    if (bytes > 1024) fail($sformatf("job %0d burst of %0d bytes", job.id, bytes));
    if (req.addr / 4096 != (req.addr + bytes - 1) / 4096) begin
      fail($sformatf("job %0d burst at %h crosses 4 KiB", job.id, req.addr));
    end
    if (req.tag != '0) fail("read tag is not 0");
    window_lo = job.base / BeatBytes * BeatBytes;
    window_hi = (job.base + longint'(job.count - 1) * job.stride + job.field_end + BeatBytes - 1) /
        BeatBytes * BeatBytes;
    if (req.addr < window_lo || req.addr + bytes > window_hi) begin
      fail($sformatf(
           "job %0d read %h+%0d outside the header window %h..%h",
           job.id,
           req.addr,
           bytes,
           window_lo,
           window_hi
           ));
    end
    for (longint unsigned b = 0; b <= longint'(req.len); b++) begin
      longint unsigned beat;
      beat = beat_of(req.addr) + b;
      if (job.beats_read.exists(beat)) begin
        fail($sformatf("job %0d read beat %h twice", job.id, beat * BeatBytes));
      end
      job.beats_read[beat] = 1'b1;
      beats_checked++;
      if (!beat_needed(job, beat)) begin
        fail($sformatf("job %0d read beat %h that covers no key span", job.id, beat * BeatBytes));
      end
    end
  endtask

  function automatic int unsigned covering_beats(Job job);
    int unsigned expected;
    longint unsigned last_beat;
    expected  = 0;
    last_beat = 0;
    for (longint unsigned i = 0; i < job.count; i++) begin
      longint unsigned first;
      longint unsigned last;
      first = beat_of(job.base + i * job.stride + job.span_lo);
      last  = beat_of(job.base + i * job.stride + job.span_hi - 1);
      if (i > 0 && first <= last_beat) first = last_beat + 1;
      if (last >= first) expected += int'(last - first + 1);
      if (last > last_beat || i == 0) last_beat = last;
    end
    return expected;
  endfunction

  // every covering beat was read
  task automatic check_all_beats(Job job);
    longint unsigned expected;
    longint unsigned last_beat;
    expected  = 0;
    last_beat = 0;
    for (longint unsigned i = 0; i < job.count; i++) begin
      longint unsigned first;
      longint unsigned last;
      first = beat_of(job.base + i * job.stride + job.span_lo);
      last  = beat_of(job.base + i * job.stride + job.span_hi - 1);
      if (i > 0 && first <= last_beat) first = last_beat + 1;
      for (longint unsigned b = first; b <= last; b++) begin
        expected++;
        if (!job.beats_read.exists(b)) begin
          fail($sformatf("job %0d never read beat %h", job.id, b * BeatBytes));
        end
      end
      if (last > last_beat || i == 0) last_beat = last;
    end
    if (longint'(job.beats_read.num()) != expected) begin
      fail($sformatf(
           "job %0d read %0d beats, %0d cover its spans", job.id, job.beats_read.num(), expected));
    end
  endtask

  // memory model
  typedef struct {
    longint unsigned address;
    int unsigned slot;
    logic [1:0] resp;
    bit last;
    longint unsigned due;
  } beat_s;

  beat_s beats_pending[$];
  longint unsigned last_due = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      beats_pending.delete();
      rd_req_ready_i <= 1'b0;
      rd_rsp_valid_i <= 1'b0;
      last_due = 0;
    end else begin
      if (rd_req_valid_o && rd_req_ready_i) begin
        Job job;
        longint unsigned due;
        last_progress = now;
        check_request(rd_req_o);
        job = live[rd_req_o.slot];
        due = now + longint'($urandom_range(latency_min, latency_max));
        for (int unsigned b = 0; b <= int'(rd_req_o.len); b++) begin
          beat_s beat;
          beat.address = rd_req_o.addr + longint'(b) * BeatBytes;
          beat.slot = rd_req_o.slot;
          beat.resp = AxiRespOkay;
          if (job != null && job.error_beat >= 0 && job.beats_returned == job.error_beat) begin
            beat.resp = AxiRespSlverr;
          end
          if (job != null) job.beats_returned++;
          beat.last = b == int'(rd_req_o.len);
          if (due <= last_due) due = last_due + 1;
          beat.due = due;
          last_due = due;
          beats_pending.push_back(beat);
        end
      end
      rd_req_ready_i <= $urandom_range(0, 99) < req_ready_percent;

      if (beats_pending.size() > 0 && beats_pending[0].due <= now && $urandom_range(
              0, 99
          ) >= rsp_gap_percent) begin
        beat_s beat;
        logic [BeatBits-1:0] data;
        beat = beats_pending.pop_front();
        for (int unsigned b = 0; b < BeatBytes; b++) data[8*b+:8] = mem_byte(beat.address + b);
        // the unit takes the beat at the next edge
        last_beat_at[beat.slot] = now + 1;
        if (live[beat.slot] != null) live[beat.slot].beats_arrived++;
        if (beat.resp != AxiRespOkay && live[beat.slot] != null &&
            !live[beat.slot].error_arrived) begin
          live[beat.slot].error_arrived    = 1'b1;
          live[beat.slot].error_arrived_at = now + 1;
        end
        rd_rsp_valid_i <= 1'b1;
        rd_rsp_i.tag <= '0;
        rd_rsp_i.resp <= beat.resp;
        rd_rsp_i.last <= beat.last;
        rd_data_i <= data;
        last_progress = now;
      end else begin
        rd_rsp_valid_i <= 1'b0;
        rd_rsp_i <= '0;
        rd_data_i <= '0;
      end
    end
  end

  // key stream
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      key_ready_i <= 1'b0;
    end else begin
      if (key_valid_o && key_ready_i) begin
        Job job;
        last_progress = now;
        job = live[key_slot_o];
        if (job == null || job.done) begin
          fail($sformatf("key beat for slot %0d without a live job", key_slot_o));
        end else begin
          if (job.kill_sent && now > job.kill_at) begin
            fail($sformatf("job %0d sent keys after its kill", job.id));
          end
          if (!key_mask_o[0]) fail("key beat with lane 0 empty");
          if (job.received == 0) job.first_key_at = now;
          job.last_key_at = now;
          for (int unsigned j = 0; j < Lanes; j++) begin
            if (j > 0 && key_mask_o[j] && !key_mask_o[j-1]) fail("key mask not contiguous");
            if (key_mask_o[j]) begin
              logic [RhKeyW-1:0] expected;
              if (job.received >= job.count) begin
                fail($sformatf("job %0d sent more than %0d records", job.id, job.count));
              end else begin
                model_key(job, job.received, expected);
                if (key_recs_o[j].index != job.received) begin
                  fail($sformatf(
                       "job %0d lane %0d index %0d, expected %0d",
                       job.id,
                       j,
                       key_recs_o[j].index,
                       job.received
                       ));
                end
                if (key_recs_o[j].key != expected) begin
                  fail($sformatf(
                       "job %0d record %0d key\n  got      %h\n  expected %h",
                       job.id,
                       job.received,
                       key_recs_o[j].key,
                       expected
                       ));
                end
              end
              job.received_sum += index_hash(key_recs_o[j].index);
              job.received++;
              records_checked++;
            end
          end
          if (key_last_o != (job.received == job.count)) begin
            fail($sformatf(
                 "job %0d last flag %0b after %0d of %0d records",
                 job.id,
                 key_last_o,
                 job.received,
                 job.count
                 ));
          end
        end
      end
      key_ready_i <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // The quiet comes in the latest of k + 1, k + 2 for the request generator, the second cycle after
  // the slot's last read beat and the cycle after a token popped by k leaves the report stages,
  // plus one cycle for each other slot reported first.
  task automatic check_quiet_bound(Job job, int unsigned slot);
    longint unsigned ready_at;
    int unsigned others;
    ready_at = job.kill_at + Levels + 2;
    if (last_beat_at[slot] + 2 > ready_at) ready_at = last_beat_at[slot] + 2;
    others = 0;
    foreach (quiet_log[q]) begin
      if (quiet_log[q].slot != slot && quiet_log[q].at > job.kill_at && quiet_log[q].at < now) begin
        others++;
      end
    end
    if (now > ready_at + others + job.bound_slack) begin
      fail($sformatf(
           "job %0d quiet %0d cycles after its kill, bound %0d (last beat %0d after, %0d others first)",
           job.id,
           now - job.kill_at,
           ready_at + others + job.bound_slack - job.kill_at,
           longint'(last_beat_at[slot]) - longint'(job.kill_at),
           others
           ));
    end
    if (now < last_beat_at[slot] + 2) begin
      fail($sformatf(
           "job %0d quiet %0d cycles after its last read beat", job.id, now - last_beat_at[slot]));
    end
  endtask

  // reports and quiet pulses
  always @(posedge clk_i) begin
    if (rst_ni && rpt_valid_o) begin
      Job job;
      last_progress = now;
      job = live[rpt_o.slot];
      if (job == null || job.done || job.reported) begin
        fail($sformatf("report for slot %0d without a live job", rpt_o.slot));
      end else begin
        logic [31:0] sum;
        job.reported = 1'b1;
        job.reported_at = now;
        if (job.kill_sent && now > job.kill_at) begin
          fail($sformatf("job %0d reported after its kill", job.id));
        end
        if (job.error_beat >= 0) begin
          if (rpt_o.status != StatusBusError || rpt_o.detail != 24'h000006) begin
            fail($sformatf(
                 "job %0d status %h detail %h, expected a bus error",
                 job.id,
                 rpt_o.status,
                 rpt_o.detail
                 ));
          end
          // reported three cycles after the error beat, up to one more for each report that takes
          // the port first, and without waiting for the job's other beats
          if (!job.error_arrived) begin
            fail($sformatf("job %0d reported a bus error before its error beat", job.id));
          end else if (now - job.error_arrived_at < 3 ||
                       now - job.error_arrived_at > 3 + RhSlots) begin
            fail($sformatf(
                 "job %0d bus error reported %0d cycles after the error beat, expected 3 to %0d",
                 job.id,
                 now - job.error_arrived_at,
                 3 + RhSlots
                 ));
          end
          if (rpt_o.count != 0 || rpt_o.checksum != 0) begin
            fail($sformatf(
                 "job %0d error report count %0d sum %h, expected zeros",
                 job.id,
                 rpt_o.count,
                 rpt_o.checksum
                 ));
          end
          bus_errors_seen++;
          // the slot is killed after a bus error, as the sequencer does
          job.kill_after = int'(now - job.accepted_at) + int'($urandom_range(1, 4));
        end else begin
          sum = '0;
          for (int unsigned i = 0; i < job.count; i++) sum += index_hash(i);
          if (rpt_o.status != StatusOk || rpt_o.detail != '0) begin
            fail($sformatf("job %0d status %h", job.id, rpt_o.status));
          end
          if (rpt_o.count != job.count || job.received != job.count) begin
            fail($sformatf(
                 "job %0d count %0d, received %0d, expected %0d",
                 job.id,
                 rpt_o.count,
                 job.received,
                 job.count
                 ));
          end
          reports_ok++;
          if (rpt_o.checksum != sum) begin
            fail($sformatf("job %0d checksum %h, expected %h", job.id, rpt_o.checksum, sum));
          end
          if (job.kill_after < 0) begin
            check_all_beats(job);
            job.done = 1'b1;
            slot_busy[job.slot] = 1'b0;
          end
        end
      end
    end

    if (rst_ni && quiet_valid_o) begin
      Job job;
      last_progress = now;
      if (kill_valid_i && kill_slot_i == quiet_slot_o) begin
        fail($sformatf("quiet for slot %0d in the cycle of its kill", quiet_slot_o));
      end
      if (!slot_kill_pending[quiet_slot_o]) begin
        fail($sformatf("quiet for slot %0d without a kill", quiet_slot_o));
      end
      slot_kill_pending[quiet_slot_o] = 1'b0;
      quiets_seen++;
      quiet_log.push_back('{at: now, slot: quiet_slot_o});
      if (quiet_log.size() > 16) void'(quiet_log.pop_front());
      foreach (beats_pending[b]) begin
        if (beats_pending[b].slot == quiet_slot_o) begin
          fail($sformatf("quiet for slot %0d with read data outstanding", quiet_slot_o));
          break;
        end
      end
      job = live[quiet_slot_o];
      if (job != null && !job.done) begin
        if (job.kill_sent) check_quiet_bound(job, quiet_slot_o);
        job.last_beat = last_beat_at[quiet_slot_o];
        job.quiet_seen = 1'b1;
        job.quiet_at = now;
        job.done = 1'b1;
        slot_busy[job.slot] = 1'b0;
      end
    end
  end

  // a kill that finds its slot still owing a quiet is answered by that quiet
  always @(posedge clk_i) begin
    if (rst_ni && kill_valid_i && extra_kill_at != 0 && now == extra_kill_at) begin
      if (slot_kill_pending[kill_slot_i]) begin
        merged_kills++;
        if (live[kill_slot_i] != null) live[kill_slot_i].bound_slack++;
      end
      slot_kill_pending[kill_slot_i] = 1'b1;
      extra_kill_at = 0;
    end
  end

  // commands and kills
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_i  <= 1'b0;
      kill_valid_i <= 1'b0;
    end else begin
      if (cmd_valid_i && cmd_ready_o) begin
        Job job;
        job = live[cmd_i.slot];
        job.accepted = 1'b1;
        job.accepted_at = now;
        last_progress = now;
        cmd_valid_i <= 1'b0;
      end

      if (!(cmd_valid_i && !cmd_ready_o) && pending.size() > 0) begin
        for (int unsigned s = 0; s < RhSlots; s++) begin
          // a job that reuses another job's slot waits for that slot
          if (!slot_busy[s] && !slot_kill_pending[s] &&
              (pending[0].reuse == null || pending[0].reuse.accepted && pending[0].reuse.slot == s)
              ) begin
            Job job;
            rh_extract_cmd_t cmd;
            job = pending.pop_front();
            job.slot = s;
            live[s] = job;
            slot_busy[s] = 1'b1;
            cmd = '0;
            cmd.slot = RhSlotW'(s);
            cmd.hdr_base = RhAddrW'(job.base);
            cmd.hdr_stride = job.stride;
            cmd.count = job.count;
            cmd.field_count = 4'(job.fields.size());
            foreach (job.fields[f]) begin
              cmd.fields[f].offset = 8'(job.fields[f].offset);
              cmd.fields[f].size_log2 = 2'(job.fields[f].size_log2);
              cmd.fields[f].big_endian = job.fields[f].big_endian;
              cmd.fields[f].ftype = 2'(job.fields[f].ftype);
              cmd.fields[f].descending = job.fields[f].descending;
            end
            cmd.key_len = 6'(job.key_len);
            cmd_i <= cmd;
            cmd_valid_i <= 1'b1;
            break;
          end
        end
      end

      kill_valid_i <= 1'b0;
      if (idle_kill) begin
        kill_valid_i <= 1'b1;
        kill_slot_i  <= RhSlotW'(idle_kill_slot);
        slot_kill_pending[idle_kill_slot] = 1'b1;
        idle_kill = 1'b0;
        kills_sent++;
      end else if (extra_kill_at != 0 && now + 1 == extra_kill_at) begin
        kill_valid_i <= 1'b1;
        kill_slot_i  <= RhSlotW'(extra_kill_slot);
        kills_sent++;
      end else
        for (int unsigned s = 0; s < RhSlots; s++) begin
          Job job;
          job = live[s];
          if (job != null && job.accepted && !job.done && !job.kill_sent && job.kill_after >= 0 &&
            now >= job.accepted_at + longint'(job.kill_after)) begin
            kill_valid_i <= 1'b1;
            kill_slot_i  <= RhSlotW'(s);
            job.kill_sent = 1'b1;
            job.kill_at = now + 1;
            job.arrived_at_kill = job.beats_arrived;
            kills_sent++;
            slot_kill_pending[s] = 1'b1;
            if (job == extra_kill_job) begin
              extra_kill_at   = job.kill_at + longint'(extra_kill_delta);
              extra_kill_slot = extra_kill_other ? (s + 1) % RhSlots : s;
            end
            break;
          end
        end
    end
  end

  // fill of the read data buffer, probed inside the unit
  int unsigned most_reserved = 0;
  always @(posedge clk_i) begin
    if (rst_ni && int'(dut.u_req.reserved_q) > most_reserved) most_reserved = dut.u_req.reserved_q;
  end

  // watchdog
  always @(posedge clk_i) begin
    now <= now + 1;
    if (rst_ni && now > last_progress + WatchdogCycles) begin
      $fatal(1, "watchdog: no progress for %0d cycles", WatchdogCycles);
    end
  end

  task automatic run_jobs(string name);
    longint unsigned started;
    bit all_done;
    started = now;
    last_progress = now;
    do begin
      @(posedge clk_i);
      all_done = pending.size() == 0;
      for (int unsigned s = 0; s < RhSlots; s++) begin
        if (slot_busy[s] || slot_kill_pending[s]) all_done = 1'b0;
      end
    end while (!all_done);
    repeat (20) @(posedge clk_i);
    if (beats_pending.size() != 0) fail($sformatf("%s: read data left over", name));
    if (key_valid_o || rpt_valid_o || rd_req_valid_o) fail($sformatf("%s: unit not idle", name));
    $display("phase %-14s done in %0d cycles, %0d errors so far", name, now - started, errors);
  endtask

  task automatic set_traffic(int unsigned ready, int unsigned req_ready, int unsigned gap,
                             int unsigned lat_min, int unsigned lat_max);
    ready_percent = ready;
    req_ready_percent = req_ready;
    rsp_gap_percent = gap;
    latency_min = lat_min;
    latency_max = lat_max;
  endtask

  // phases
  task automatic phase_strides();
    int unsigned strides[8] = '{1, 2, 7, 64, 240, 241, 4096, 65536};
    int unsigned counts [5] = '{1, 2, 3, 17, 300};
    foreach (strides[s]) begin
      foreach (counts[c]) begin
        Job job;
        job = new_job(random_base(), strides[s], counts[c]);
        random_schema(job);
        pending.push_back(job);
      end
    end
    run_jobs("strides");
  endtask

  task automatic phase_types();
    for (int unsigned ftype = 0; ftype < 3; ftype++) begin
      for (int unsigned size_log2 = 0; size_log2 < 4; size_log2++) begin
        if (ftype == TypeFloat && size_log2 < 2) continue;
        for (int unsigned order = 0; order < 2; order++) begin
          for (int unsigned descending = 0; descending < 2; descending++) begin
            Job job;
            int unsigned stride;
            stride = $urandom_range(8, 300);
            job = new_job(random_base(), stride, 17);
            add_field(job, $urandom_range(0, (stride < 256 ? stride : 256) - (1 << size_log2)),
                      size_log2, 1'(order), ftype, 1'(descending));
            finish_schema(job);
            pending.push_back(job);
          end
        end
      end
    end
    run_jobs("types");
  endtask

  function automatic void write_value(longint unsigned address, longint unsigned value,
                                      int unsigned size, bit big_endian);
    for (int unsigned b = 0; b < size; b++) begin
      overrides[address+(big_endian?size-1-b : b)] = 8'(value >> (8 * b));
    end
  endfunction

  task automatic phase_floats();
    longint unsigned singles[$] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h7f80_0000,
        32'hff80_0000,
        32'h7fc0_0000,
        32'hffc0_0000,
        32'h7f80_0001,
        32'hff80_0001,
        32'h0000_0001,
        32'h8000_0001,
        32'h7f7f_ffff,
        32'hff7f_ffff,
        32'h3f80_0000,
        32'hbf80_0000,
        32'h7fff_ffff,
        32'hffff_ffff
    };
    longint unsigned doubles[$] = '{
        64'h0000_0000_0000_0000,
        64'h8000_0000_0000_0000,
        64'h7ff0_0000_0000_0000,
        64'hfff0_0000_0000_0000,
        64'h7ff8_0000_0000_0000,
        64'hfff8_0000_0000_0000,
        64'h7ff0_0000_0000_0001,
        64'hfff0_0000_0000_0001,
        64'h0000_0000_0000_0001,
        64'h8000_0000_0000_0001,
        64'h7fef_ffff_ffff_ffff,
        64'hffef_ffff_ffff_ffff,
        64'h3ff0_0000_0000_0000,
        64'hbff0_0000_0000_0000,
        64'h7fff_ffff_ffff_ffff,
        64'hffff_ffff_ffff_ffff
    };
    for (int unsigned size_log2 = 2; size_log2 < 4; size_log2++) begin
      for (int unsigned order = 0; order < 2; order++) begin
        for (int unsigned descending = 0; descending < 2; descending++) begin
          Job job;
          int unsigned offset;
          job = new_job(random_base(), 48, 16);
          offset = $urandom_range(0, 40);
          add_field(job, offset, size_log2, 1'(order), TypeFloat, 1'(descending));
          finish_schema(job);
          for (int unsigned i = 0; i < 16; i++) begin
            write_value(job.base + i * 48 + offset, size_log2 == 2 ? singles[i] : doubles[i],
                        1 << size_log2, 1'(order));
          end
          pending.push_back(job);
        end
      end
    end
    run_jobs("floats");
  endtask

  task automatic phase_wide();
    Job job;
    // key of exactly the longest length
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned stride;
      stride = k == 0 ? 256 : $urandom_range(40, 700);
      job = new_job(random_base(), stride, 17 + k);
      for (int unsigned f = 0; f < MaxKey / 8; f++) begin
        add_field(job, $urandom_range(0, (stride < 256 ? stride : 256) - 8), 3, 1'($urandom_range(
                  0, 1)), $urandom_range(0, 2), 1'($urandom_range(0, 1)));
      end
      finish_schema(job);
      pending.push_back(job);
    end
    // fields at the end of a 256-byte header
    for (int unsigned k = 0; k < 4; k++) begin
      job = new_job(random_base(), 256 + 64 * k, 17);
      add_field(job, 248, 3, 1'(k[0]), TypeSigned, 1'(k[1]));
      if (MaxKey > 8) add_field(job, 0, 0, 1'b0, TypeUnsigned, 1'b0);
      finish_schema(job);
      pending.push_back(job);
    end
    // eight single-byte fields
    job = new_job(random_base(), 100, 33);
    for (int unsigned f = 0; f < 8; f++) add_field(job, 99 - 13 * f, 0, 1'b0, f % 2, f[1]);
    finish_schema(job);
    pending.push_back(job);
    // overlapping fields on one span
    job = new_job(random_base(), 32, 40);
    add_field(job, 0, 2, 1'b1, TypeUnsigned, 1'b0);
    add_field(job, 0, 2, 1'b0, TypeFloat, 1'b1);
    finish_schema(job);
    pending.push_back(job);
    run_jobs("wide");
  endtask

  task automatic phase_error();
    for (int unsigned k = 0; k < 4; k++) begin
      Job job;
      job = new_job(random_base(), k % 2 == 0 ? 16 : 240, 300);
      random_schema(job);
      job.error_beat = $urandom_range(0, 20);
      pending.push_back(job);
      job = new_job(random_base(), $urandom_range(1, 500), 40);
      random_schema(job);
      pending.push_back(job);
    end
    run_jobs("bus error");
  endtask

  task automatic phase_kill();
    int unsigned offsets[6] = '{0, 3, 12, 40, 150, 400};
    foreach (offsets[k]) begin
      Job job;
      job = new_job(random_base(), k % 2 == 0 ? 24 : 241, 300);
      random_schema(job);
      job.kill_after = offsets[k];
      pending.push_back(job);
      job = new_job(random_base(), $urandom_range(1, 300), 30);
      random_schema(job);
      pending.push_back(job);
    end
    // jobs far too long to finish, which exercise the wide counters before the kill
    begin
      Job job;
      job = new_job(random_base(), 16, 32'h8000_0000);
      random_schema(job);
      job.kill_after = 300;
      pending.push_back(job);
      job = new_job(random_base(), 4096, 32'h4000_0000);
      random_schema(job);
      job.kill_after = 300;
      pending.push_back(job);
    end
    run_jobs("kill");
  endtask

  // a kill in each cycle around the report of a short job; the traffic is fixed, so the report
  // cycle found by a first run without a kill holds for the runs that follow
  int unsigned report_kills = 0;

  function automatic Job report_job(longint unsigned base);
    Job job;
    job = new_job(base, 16, 8);
    add_field(job, 0, 3, 1'b0, TypeUnsigned, 1'b0);
    finish_schema(job);
    return job;
  endfunction

  task automatic phase_kill_report();
    Job probe;
    longint unsigned base;
    int report_after;
    int suppressed;
    int reported;
    base  = longint'($urandom_range(1, 4000)) << 24;
    probe = report_job(base);
    pending.push_back(probe);
    run_jobs("report timing");
    report_after = int'(probe.reported_at - probe.accepted_at);
    suppressed = 0;
    reported = 0;
    for (int d = -6; d <= 2; d++) begin
      Job job;
      job = report_job(base);
      job.kill_after = report_after - 2 + d;
      if (job.kill_after < 0) continue;
      pending.push_back(job);
      run_jobs("kill at report");
      report_kills++;
      if (job.reported) reported++;
      else suppressed++;
    end
    if (reported == 0 || suppressed == 0) begin
      fail($sformatf("kills around the report: %0d reported, %0d suppressed", reported, suppressed
           ));
    end
  endtask

  // a second kill lands in the cycle that would carry the quiet of the first one, or one cycle
  // either side, for the same slot and for another one; the probe measures that cycle
  int unsigned quiet_kills = 0;

  task automatic phase_kill_quiet();
    Job probe;
    longint unsigned base;
    int unsigned delay;
    base = longint'($urandom_range(1, 4000)) << 24;
    probe = report_job(base);
    probe.kill_after = 10;
    pending.push_back(probe);
    run_jobs("quiet timing");
    quiet_kills++;
    delay = int'(probe.quiet_at - probe.kill_at);
    if (!probe.quiet_seen || delay < 2) fail($sformatf("quiet %0d cycles after the kill", delay));
    for (int other = 0; other <= 1; other++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        Job job;
        int unsigned merged_before;
        merged_before = merged_kills;
        job = report_job(base);
        job.kill_after = 10;
        extra_kill_job = job;
        extra_kill_delta = delay + offset;
        extra_kill_other = other != 0;
        pending.push_back(job);
        run_jobs("kill at quiet");
        quiet_kills += 2;
        if (other == 0 && offset < 1) begin
          // the kill that meets the quiet holds it back one cycle
          if (merged_kills != merged_before + 1 ||
              job.quiet_at != job.kill_at + longint'(delay + (offset == 0 ? 1 : 0))) begin
            fail($sformatf(
                 "second kill at offset %0d: quiet %0d cycles after the first",
                 offset,
                 job.quiet_at - job.kill_at
                 ));
          end
        end else if (merged_kills != merged_before || job.quiet_at != job.kill_at + delay) begin
          fail($sformatf(
               "second kill of slot %0d at offset %0d: quiet %0d cycles after the first",
               extra_kill_slot,
               offset,
               job.quiet_at - job.kill_at
               ));
        end
      end
    end
    extra_kill_job = null;
  endtask

  task automatic phase_kill_idle();
    // a kill for a slot the unit does not hold
    idle_kill_slot = 2;
    idle_kill = 1'b1;
    @(posedge clk_i);
    run_jobs("kill idle");
  endtask

  // a slow key sink fills the read data buffer, so reads wait for room
  task automatic phase_slow();
    set_traffic(8, 100, 0, 2, 10);
    for (int unsigned k = 0; k < 3; k++) begin
      Job job;
      job = new_job(random_base(), k == 0 ? 4 : (k == 1 ? 40 : 300), 1500);
      random_schema(job);
      pending.push_back(job);
    end
    most_reserved = 0;
    run_jobs("slow sink");
    if (most_reserved + 1024 / BeatBytes <= 8192 / BeatBytes) begin
      fail($sformatf("slow sink filled only %0d beats of the read buffer", most_reserved));
    end
    set_traffic(70, 60, 20, 5, 80);
  endtask

  task automatic phase_reset();
    Job job;
    job = new_job(random_base(), 64, 300);
    random_schema(job);
    pending.push_back(job);
    repeat (150) @(posedge clk_i);
    rst_ni <= 1'b0;
    repeat (3) @(posedge clk_i);
    if (cmd_ready_o || rd_req_valid_o || key_valid_o || rpt_valid_o || quiet_valid_o) begin
      fail("valid or ready output high in reset");
    end
    for (int unsigned s = 0; s < RhSlots; s++) begin
      slot_busy[s] = 1'b0;
      slot_kill_pending[s] = 1'b0;
      if (live[s] != null) live[s].done = 1'b1;
    end
    pending.delete();
    job = new_job(random_base(), 40, 200);
    random_schema(job);
    pending.push_back(job);
    rst_ni <= 1'b1;
    run_jobs("reset");
  endtask

  // A long job ahead and a short job queued behind it, whose reads wait for room in the read data
  // buffer. The short job is killed once all its reads have been answered, or once some have, with
  // the job ahead still extracting, and a job in the killed slot follows at once.
  task automatic phase_kill_queued(int unsigned ready, bit all_answered, string name);
    Job ahead;
    Job queued;
    Job next;
    int unsigned left;
    int unsigned wanted;
    int unsigned covering;
    ahead = new_job(longint'($urandom_range(1, 4000)) << 24, 1, 16000);
    add_field(ahead, 0, 0, 1'b0, TypeUnsigned, 1'b0);
    finish_schema(ahead);
    queued = new_job(random_base(), 64, 40);
    add_field(queued, 8, 3, 1'b1, TypeSigned, 1'b0);
    finish_schema(queued);
    next = new_job(random_base(), 16, 40);
    random_schema(next);
    next.reuse = queued;
    pending.push_back(ahead);
    pending.push_back(queued);
    pending.push_back(next);
    covering = covering_beats(queued);
    wanted   = all_answered ? covering : 1;
    set_traffic(ready, 100, 0, 20, 70);
    fork
      run_jobs(name);
      begin
        while (!queued.accepted || queued.beats_arrived < wanted) @(posedge clk_i);
        if (all_answered) repeat (20) @(posedge clk_i);
        left = ahead.count - ahead.received;
        queued.kill_after = int'(now - queued.accepted_at);
        scenario_kills++;
      end
    join
    if (!queued.quiet_seen || queued.received != 0 || left < 1000) begin
      fail($sformatf(
           "%s: kill of the queued job not reached (%0d records ahead left, %0d sent)",
           name,
           left,
           queued.received
           ));
    end
    if (all_answered) begin
      if (queued.arrived_at_kill != covering) begin
        fail($sformatf(
             "%s: %0d of %0d beats answered at the kill", name, queued.arrived_at_kill, covering));
      end
      if (queued.quiet_at != queued.kill_at + 1) begin
        fail($sformatf(
             "%s: quiet %0d cycles after the kill, expected 1",
             name,
             queued.quiet_at - queued.kill_at
             ));
      end
    end else if (queued.arrived_at_kill >= covering) begin
      fail($sformatf("%s: every beat answered before the kill", name));
    end
    $display("%s: quiet %0d cycles after the kill, %0d records of the job ahead left", name,
             queued.quiet_at - queued.kill_at, left);
  endtask

  // The queued job is activated in the cycle in which the job ahead emits its last group, which is
  // taken two cycles later by a sink that is always ready, and it emits its first group in the next
  // cycle. Kills of the queued job from three cycles before its activation to three after, each
  // with all its reads answered, must give the quiet in the next cycle and no key after the kill.
  function automatic Job activation_ahead(longint unsigned base);
    Job job;
    job = new_job(base, 4, 2048);
    add_field(job, 0, 2, 1'b0, TypeUnsigned, 1'b0);
    finish_schema(job);
    return job;
  endfunction

  function automatic Job activation_queued(longint unsigned base);
    Job job;
    job = new_job(base, 16, 40);
    add_field(job, 0, 3, 1'b1, TypeUnsigned, 1'b1);
    finish_schema(job);
    return job;
  endfunction

  task automatic phase_kill_at_activation();
    Job probe_ahead;
    Job probe_queued;
    longint unsigned base_ahead;
    longint unsigned base_queued;
    int end_after;
    int queued_after;
    base_ahead  = longint'($urandom_range(1, 4000)) << 24;
    base_queued = longint'($urandom_range(1, 4000)) << 24;
    set_traffic(100, 100, 0, 30, 30);
    probe_ahead  = activation_ahead(base_ahead);
    probe_queued = activation_queued(base_queued);
    pending.push_back(probe_ahead);
    pending.push_back(probe_queued);
    run_jobs("activation timing");
    end_after = int'(probe_ahead.last_key_at - 2 - probe_queued.accepted_at);
    queued_after = int'(probe_queued.accepted_at - probe_ahead.accepted_at);
    for (int d = -3; d <= 3; d++) begin
      Job ahead;
      Job queued;
      Job next;
      ahead = activation_ahead(base_ahead);
      queued = activation_queued(base_queued);
      next = activation_queued(random_base());
      next.reuse = queued;
      queued.kill_after = end_after + d - 1;
      pending.push_back(ahead);
      pending.push_back(queued);
      pending.push_back(next);
      run_jobs("kill_at_activation");
      scenario_kills++;
      if (int'(queued.accepted_at - ahead.accepted_at) != queued_after ||
          queued.kill_at != queued.accepted_at + longint'(end_after + d)) begin
        fail($sformatf("kill_at_activation %0d: timing differs from the probe", d));
      end
      if (queued.arrived_at_kill != covering_beats(queued)) begin
        fail($sformatf(
             "kill_at_activation %0d: %0d beats answered at the kill", d, queued.arrived_at_kill));
      end
      if (!queued.quiet_seen || queued.quiet_at != queued.kill_at + 1) begin
        fail($sformatf(
             "kill_at_activation %0d: quiet %0d cycles after the kill, expected 1",
             d,
             queued.quiet_at - queued.kill_at
             ));
      end
    end
  endtask

  // A short job whose last beat ends four groups. With the sink always ready, kills from four
  // cycles before its last emit to two after leave its last groups in the group register and the
  // output queue at the quiet, and the next job in the slot follows at once.
  int unsigned stale_quiets = 0;
  always @(posedge clk_i) begin
    if (rst_ni && quiet_valid_o && dut.queued_d[quiet_slot_o] != '0) stale_quiets++;
  end

  function automatic Job last_groups_job(longint unsigned base);
    Job job;
    job = new_job(base, 4, 16 * Lanes);
    add_field(job, 0, 2, 1'b1, TypeFloat, 1'b0);
    finish_schema(job);
    return job;
  endfunction

  task automatic phase_kill_last_groups();
    Job probe;
    longint unsigned base;
    int emit_after;
    base = longint'($urandom_range(1, 4000)) << 24;
    set_traffic(100, 100, 0, 30, 30);
    probe = last_groups_job(base);
    pending.push_back(probe);
    run_jobs("last group timing");
    emit_after   = int'(probe.last_key_at - 2 - probe.accepted_at);
    stale_quiets = 0;
    for (int d = -4; d <= 2; d++) begin
      Job job;
      Job next;
      job  = last_groups_job(base);
      next = new_job(random_base(), 16, 24);
      random_schema(next);
      next.reuse = job;
      job.kill_after = emit_after + d - 1;
      pending.push_back(job);
      pending.push_back(next);
      run_jobs("kill_last_groups");
      scenario_kills++;
      if (job.kill_at != job.accepted_at + longint'(emit_after + d) || !job.quiet_seen) begin
        fail($sformatf("kill_last_groups %0d: kill or quiet not reached", d));
      end
    end
    if (stale_quiets == 0)
      fail("kill_last_groups: no quiet with entries of its slot in the output queue");
  endtask

  // One-beat reads of a sparse job fill the burst queue, all held by the memory for 400 cycles,
  // and the job is killed with every one of them in flight. The last one gets SLVERR.
  task automatic phase_kill_full_bursts();
    Job job;
    Job next;
    job = new_job(longint'($urandom_range(1, 4000)) << 24, 240, 1000);
    add_field(job, 0, 2, 1'b1, TypeUnsigned, 1'b0);
    finish_schema(job);
    job.error_beat = BufferBeats - 1;
    next = new_job(random_base(), 240, 17);
    random_schema(next);
    next.reuse = job;
    pending.push_back(job);
    pending.push_back(next);
    set_traffic(100, 100, 0, 400, 400);
    fork
      run_jobs("kill_full_bursts");
      begin
        while (!job.accepted || job.beats_read.num() < BufferBeats) @(posedge clk_i);
        repeat (10) @(posedge clk_i);
        job.kill_after = int'(now - job.accepted_at);
        scenario_kills++;
      end
    join
    if (job.arrived_at_kill != 0 || job.beats_read.num() != BufferBeats ||
        job.beats_arrived != BufferBeats || !job.error_arrived) begin
      fail($sformatf(
           "kill_full_bursts: %0d beats answered at the kill, %0d read, %0d answered",
           job.arrived_at_kill,
           job.beats_read.num(),
           job.beats_arrived
           ));
    end
    if (!job.quiet_seen || job.quiet_at != job.last_beat + 2 || job.reported) begin
      fail($sformatf(
           "kill_full_bursts: quiet %0d cycles after the last beat, reported %0b",
           job.quiet_at - job.last_beat,
           job.reported
           ));
    end
  endtask

  // rates on a 4 KiB aligned header array: one 8-byte field when dense, and the midpoint and
  // offset words of a 240-byte trace header otherwise
  task automatic measure(int unsigned stride, int unsigned count, string name);
    Job  job;
    real rate;
    job = new_job(longint'($urandom_range(1, 4000)) << 24, stride, count);
    if (stride >= 40) begin
      add_field(job, 20, 2, 1'b1, TypeSigned, 1'b0);
      add_field(job, 36, 2, 1'b1, TypeSigned, 1'b0);
    end else begin
      add_field(job, 0, 3, 1'b0, TypeUnsigned, 1'b0);
    end
    finish_schema(job);
    pending.push_back(job);
    run_jobs(name);
    rate = real'(count) / real'(job.last_key_at - job.first_key_at + 1);
    $display("rate Lanes %0d MaxKey %0d stride %0d latency %0d: %0.2f records per cycle", Lanes,
             MaxKey, stride, latency_min, rate);
    if (latency_max <= 30 && stride * Lanes <= BeatBytes && rate < 0.95 * Lanes) begin
      fail($sformatf("dense rate %0.2f below %0d records per cycle", rate, Lanes));
    end
  endtask

  initial begin
    void'($urandom(SeedExtractBase + Lanes * 64 + MaxKey));
    cmd_valid_i = 1'b0;
    kill_valid_i = 1'b0;
    kill_slot_i = '0;
    cmd_i = '0;
    rd_req_ready_i = 1'b0;
    rd_rsp_valid_i = 1'b0;
    rd_rsp_i = '0;
    rd_data_i = '0;
    key_ready_i = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    set_traffic(70, 60, 20, 5, 80);
    phase_strides();
    phase_types();
    phase_floats();
    phase_wide();
    phase_error();
    phase_kill();
    phase_kill_idle();
    phase_slow();
    phase_reset();

    set_traffic(100, 100, 0, 30, 30);
    measure(16, 4096, "rate 16");
    measure(32, 4096, "rate 32");
    measure(240, 1024, "rate 240");
    set_traffic(100, 100, 0, 200, 200);
    measure(16, 4096, "rate 16 slow");
    measure(240, 1024, "rate 240 slow");
    set_traffic(100, 100, 0, 30, 30);
    phase_kill_report();
    phase_kill_quiet();
    phase_kill_at_activation();
    phase_kill_last_groups();
    phase_kill_full_bursts();
    phase_kill_queued(100, 1'b1, "kill_queued");
    phase_kill_queued(100 / Lanes, 1'b1, "kill_queued_slow");
    phase_kill_queued(100 / Lanes, 1'b0, "kill_queued_reading");

    $display(
        "checked %0d records, %0d read beats, %0d OK reports, %0d bus errors, %0d kills, %0d quiet",
        records_checked, beats_checked, reports_ok, bus_errors_seen, kills_sent, quiets_seen);
    if (bus_errors_seen != 4) fail("expected 4 bus error reports");
    if (kills_sent != 13 + report_kills + quiet_kills + scenario_kills ||
        quiets_seen != kills_sent - merged_kills)
      fail("kills and quiet pulses disagree");
    if (errors != 0)
      $fatal(1, "tb_rh_extract Lanes %0d MaxKey %0d: %0d errors", Lanes, MaxKey, errors);
    $display("PASS tb_rh_extract Lanes %0d MaxKey %0d", Lanes, MaxKey);
    $finish;
  end

endmodule
