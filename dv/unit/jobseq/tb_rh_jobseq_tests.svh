// address allocation for legal jobs
longint unsigned next_address;
int next_tag;

function automatic longint unsigned place(longint unsigned bytes, longint unsigned align,
                                          bit unaligned);
  longint unsigned base;
  base = (next_address + align - 1) / align * align;
  if (unaligned) base = base + random_below(int'(align));
  next_address = base + bytes + 2 * Lanes * 16 + random_below(4) * 64;
  return base;
endfunction

function automatic int fewest_fields(int bytes);
  return bytes / 8 + $countones(bytes % 8);
endfunction

// fields adding up to a key length, random sizes and layout when asked
function automatic rh_desc_t with_schema(rh_desc_t d, int key_len, bit random_layout);
  int budget;
  budget = key_len;
  d.field_count = 0;
  d.fields = '0;
  while (budget > 0 && d.field_count < 8) begin
    int size_log2;
    int size;
    begin
      int choices[$];
      for (int option = 3; option >= 0; option--) begin
        if ((1 << option) <= budget && fewest_fields(
                budget - (1 << option)
            ) <= 7 - int'(d.field_count)) begin
          choices.push_back(option);
        end
      end
      size_log2 = random_layout ? choices[random_below(choices.size())] : choices[0];
    end
    size = 1 << size_log2;
    d.fields[d.field_count].size_log2 = 2'(size_log2);
    if (random_layout) begin
      d.fields[d.field_count].offset = 8'(random_below(64 - size + 1));
      d.fields[d.field_count].big_endian = 1'(random_below(2));
      d.fields[d.field_count].descending = 1'(random_below(2));
      d.fields[d.field_count].ftype = size >= 4 ? 2'(random_below(3)) : 2'(random_below(2));
    end else begin
      d.fields[d.field_count].offset = 8'(8 * d.field_count);
    end
    d.field_count++;
    budget -= size;
  end
  return d;
endfunction

// windows far apart, with unaligned bases where the format allows
function automatic rh_desc_t placed(rh_desc_t d);
  longint unsigned count;
  longint unsigned region;
  count = d.count;
  region = (count * 48 + 4095) / 4096 * 4096;
  d.hdr_base = RhAddrW'(place(count * d.hdr_stride + 256, 4096, 1'b1));
  d.trace_base = RhAddrW'(place(count * d.trace_len, 4096, 1'b1));
  d.scratch_base = RhAddrW'(place(2 * region + 4096, 4096, 1'b0));
  d.scratch_size = RhAddrW'(2 * region + random_below(2) * 4096);
  d.index_base = RhAddrW'(place(4 * count, 4096, 1'b0) + 4 * random_below(64));
  next_address += 256;
  d.trace_out_base = RhAddrW'(place(count * d.trace_len, 4096, 1'b1));
  if (next_address > 64'h0000_7000_0000_0000) next_address = 64'h1000_0000;
  return d;
endfunction

function automatic job_c legal_job(longint unsigned count, bit gather, int run_log2 = 0,
                                   int key_len = 0);
  job_c job;
  rh_desc_t d;
  job = new;
  d   = '0;
  next_tag++;
  d.tag = {8'h5a, 24'(next_tag)};
  d.flags[DescFlagGather] = gather;
  d.count = RhCountW'(count);
  d.hdr_stride = 32'(64 + random_below(400));
  d.trace_len = 32'(240 + random_below(65536 - 240 + 1));
  d.run_log2 = 8'(run_log2);

  d = with_schema(d, key_len != 0 ? key_len : 1 + random_below(MaxKey), 1'b1);
  d = placed(d);
  job.desc = d;
  return job;
endfunction

task automatic submit(job_c job);
  job.id  = next_id;
  job.seq = next_id;
  next_id++;
  jobs.push_back(job);
  submit_q.push_back(job);
endtask

task automatic tick(int unsigned cycles);
  repeat (cycles) @(negedge clk);
endtask

task automatic wait_all(string name, longint unsigned limit = 400_000);
  longint unsigned start;
  bit open;
  start = cycle;
  do begin
    @(negedge clk);
    open = submit_q.size() != 0;
    foreach (jobs[i]) if (!jobs[i].committed) open = 1'b1;
    if (cycle - start > limit) begin
      fail($sformatf("%s: jobs still open after %0d cycles", name, limit));
      foreach (jobs[i]) begin
        if (!jobs[i].committed) begin
          $display("  job %0d tag %h slot %0d accepted %0d killed %0d cause %0d quiets %0d",
                   jobs[i].id, jobs[i].desc.tag, jobs[i].slot, jobs[i].accepted, jobs[i].killed,
                   jobs[i].cause_set, jobs[i].quiets);
        end
      end
      $fatal(1, "watchdog");
    end
  end while (open);
endtask

task automatic wait_until_accepted(job_c job);
  while (!job.accepted || pending_accept == job) @(negedge clk);
  @(negedge clk);
endtask

task automatic abort_at_next(logic [31:0] tag);
  abort_request = 1'b1;
  abort_request_tag = tag;
  @(negedge clk);
endtask

task automatic defaults();
  for (int u = 0; u < Units; u++) begin
    ready_percent[u] = 70;
    delay_max[u] = 12;
    hold[u] = 1'b0;
  end
  quiet_delay_max = 6;
  cpl_ready_percent = 80;
  cpl_ready_forced = 1'b0;
  global_toggle = 1'b0;
endtask

task automatic expect_status(job_c job, logic [7:0] status, string name);
  if (!job.committed) fail($sformatf("%s: job %0d never completed", name, job.id));
  else if (job.got.status != status) begin
    fail($sformatf("%s: job %0d status %h, intended %h", name, job.id, job.got.status, status));
  end
endtask

// directed descriptor cases
job_c directed[$];
logic [7:0] directed_status[$];
string directed_name[$];

task automatic add_case(job_c job, logic [7:0] status, string name);
  directed.push_back(job);
  directed_status.push_back(status);
  directed_name.push_back(name);
  submit(job);
endtask

task automatic test_validation();
  job_c job;
  longint unsigned region;
  int bad_run_log2[4] = '{1, 3, 32, 40};
  $display("test_validation");
  defaults();
  global_settings = '{check_enable: 1'b1, run_cap_log2: 5'd0};
  directed.delete();
  directed_status.delete();
  directed_name.delete();

  job = legal_job(100, 1'b1);
  job.desc.field_count = 0;
  add_case(job, StatusBadFieldCount, "field count 0");
  job = legal_job(100, 1'b1);
  job.desc.field_count = 9;
  add_case(job, StatusBadFieldCount, "field count 9");
  job = legal_job(100, 1'b1);
  job.desc.field_count = 255;
  job.desc.trace_len = 5;
  add_case(job, StatusBadFieldCount, "field count 255 before trace length");

  job = legal_job(100, 1'b0, 0, 8);
  job.desc.fields[0].ftype = 2'd3;
  add_case(job, StatusBadField, "reserved type");
  job = legal_job(100, 1'b0, 0, 2);
  job.desc.field_count = 1;
  job.desc.fields[0] = '{size_log2: 2'd1, ftype: 2'd2, offset: 8'd0, default: '0};
  add_case(job, StatusBadField, "two-byte float");
  job = legal_job(100, 1'b0, 0, 1);
  job.desc.field_count = 1;
  job.desc.fields[0] = '{size_log2: 2'd0, ftype: 2'd2, offset: 8'd0, default: '0};
  job.desc.run_log2 = 2;
  add_case(job, StatusBadField, "one-byte float before run length");
  job = legal_job(100, 1'b0, 0, 4);
  job.desc.field_count = 1;
  job.desc.fields[0] = '{size_log2: 2'd2, ftype: 2'd2, offset: 8'd0, default: '0};
  job.desc.fields[5] = '{ftype: 2'd3, default: '0};
  add_case(job, StatusOk, "reserved type in an unused field");

  job = legal_job(100, 1'b0, 0, 4);
  job.desc.hdr_stride = 16;
  job.desc.field_count = 1;
  job.desc.fields[0] = '{size_log2: 2'd2, offset: 8'd13, default: '0};
  add_case(job, StatusFieldOutside, "field past the stride");
  job = legal_job(100, 1'b0, 0, 4);
  job.desc.hdr_stride = 16;
  job.desc.field_count = 1;
  job.desc.fields[0] = '{size_log2: 2'd2, offset: 8'd12, default: '0};
  add_case(job, StatusOk, "field ends at the stride");
  job = legal_job(100, 1'b0, 0, 8);
  job.desc.hdr_stride = 4096;
  job.desc.hdr_base = RhAddrW'(place(100 * 4096 + 256, 4096, 1'b1));
  job.desc.field_count = 1;
  job.desc.fields[0] = '{size_log2: 2'd3, offset: 8'd249, default: '0};
  add_case(job, StatusFieldOutside, "field past 256 bytes");
  job = legal_job(100, 1'b0, 0, 8);
  job.desc.hdr_stride = 4096;
  job.desc.hdr_base = RhAddrW'(place(100 * 4096 + 256, 4096, 1'b1));
  job.desc.field_count = 1;
  job.desc.fields[0] = '{size_log2: 2'd3, offset: 8'd248, default: '0};
  add_case(job, StatusOk, "field ends at 256 bytes");
  job = legal_job(100, 1'b0, 0, 4);
  job.desc.hdr_stride = 0;
  add_case(job, StatusFieldOutside, "stride 0 fails the field bound first");

  job = legal_job(100, 1'b0);
  job.desc = with_schema(job.desc, MaxKey, 1'b0);
  add_case(job, StatusOk, "key at the longest length");
  job = legal_job(100, 1'b0);
  job.desc = with_schema(job.desc, MaxKey + 1, 1'b0);
  add_case(job, StatusKeyTooLong, "key one byte too long");
  job = legal_job(100, 1'b0, 0, 8);
  job.desc.field_count = 8;
  for (int i = 0; i < 8; i++)
    job.desc.fields[i] = '{size_log2: 2'd3, offset: 8'(8 * i), default: '0};
  job.desc.trace_len = 10;
  add_case(job, StatusKeyTooLong, "64-byte key before trace length");

  job = legal_job(100, 1'b0);
  job.desc.hdr_stride = 65537;
  add_case(job, StatusBadTraceLen, "stride 65537");
  job = legal_job(10, 1'b0);
  job.desc.hdr_stride = 65536;
  job.desc.hdr_base = RhAddrW'(place(10 * 65536 + 256, 4096, 1'b1));
  add_case(job, StatusOk, "stride 65536");
  job = legal_job(100, 1'b0);
  job.desc.trace_len = 239;
  add_case(job, StatusBadTraceLen, "trace length 239");
  job = legal_job(100, 1'b0);
  job.desc.trace_len = 65537;
  job.desc.run_log2 = 1;
  add_case(job, StatusBadTraceLen, "trace length 65537 before run length");
  job = legal_job(100, 1'b1);
  job.desc.trace_len = 240;
  add_case(job, StatusOk, "trace length 240");
  job = legal_job(100, 1'b1);
  job.desc.trace_len = 65536;
  job.desc = placed(job.desc);
  add_case(job, StatusOk, "trace length 65536");

  foreach (bad_run_log2[i]) begin
    job = legal_job(100, 1'b0);
    job.desc.run_log2 = 8'(bad_run_log2[i]);
    job.desc.scratch_base[11:0] = 12'h800;
    add_case(job, StatusBadRunLen, $sformatf("run_log2 %0d before alignment", bad_run_log2[i]));
  end
  job = legal_job(100, 1'b0, 4);
  add_case(job, StatusOk, "run_log2 4");
  job = legal_job(100, 1'b0, 31);
  add_case(job, StatusOk, "run_log2 31");

  job = legal_job(100, 1'b0);
  job.desc.scratch_base[11:0] = 12'h040;
  job.desc.scratch_size = 0;
  add_case(job, StatusBadAlign, "scratch base unaligned before scratch size");
  job = legal_job(100, 1'b0);
  job.desc.index_base[1:0] = 2'd2;
  add_case(job, StatusBadAlign, "index base unaligned");

  // scratch bounds for one and two passes
  job = legal_job(100, 1'b0, 4, 8);
  job.desc.scratch_size = 4095;
  add_case(job, StatusScratchSmall, "one region less a byte");
  job = legal_job(100, 1'b0, 4, 8);
  job.desc.scratch_size = 4096;
  add_case(job, StatusOk, "one region");
  job = legal_job(16 * FanIn + 1, 1'b0, 4, 8);
  region = ((16 * FanIn + 1) * 16 + 4095) / 4096 * 4096;
  job.desc.scratch_size = RhAddrW'(2 * region - 1);
  add_case(job, StatusScratchSmall, "two passes, two regions less a byte");
  job = legal_job(16 * FanIn + 1, 1'b0, 4, 8);
  job.desc.scratch_size = RhAddrW'(2 * region);
  add_case(job, StatusOk, "two passes, two regions");
  job = legal_job(16 * FanIn, 1'b0, 4, 8);
  job.desc.scratch_size = RhAddrW'((16 * FanIn * 16 + 4095) / 4096 * 4096);
  add_case(job, StatusOk, "one pass at the fan-in");
  if (MaxKey >= 25) begin
    job = legal_job(100, 1'b0, 4, 30);
    job.desc.scratch_size = 4096;
    add_case(job, StatusScratchSmall, "48-byte records need two pages");
  end

  // address wrap
  job = legal_job(100, 1'b0);
  job.desc.index_base = RhAddrW'(AddressSpace - 400 + 4);
  add_case(job, StatusAddressWrap, "index list past the address space");
  job = legal_job(100, 1'b1);
  job.desc.trace_out_base = RhAddrW'(AddressSpace - 100 * longint'(job.desc.trace_len) + 1);
  add_case(job, StatusAddressWrap, "trace output past the address space");
  job = legal_job(100, 1'b0);
  job.desc.scratch_base = RhAddrW'(AddressSpace - 4096);
  job.desc.scratch_size = 8192;
  add_case(job, StatusAddressWrap, "scratch past the address space");
  job = legal_job(100, 1'b1);
  job.desc.hdr_base = RhAddrW'(AddressSpace - 99 * longint'(job.desc.hdr_stride));
  add_case(job, StatusAddressWrap, "header past the address space");
  job = legal_job(100, 1'b0);
  job.desc.trace_base = RhAddrW'(AddressSpace - 10);
  add_case(job, StatusOk, "trace window ignored without gather");

  // overlap on rounded extents
  job = legal_job(5, 1'b1);
  job.desc.index_base = RhAddrW'(64'hF000_0000_0000);
  job.desc.hdr_base = RhAddrW'(64'hF000_0000_0000 + 20 + 4);
  add_case(job, StatusWindowOverlap, "index and header share a beat");
  job = legal_job(5, 1'b1);
  job.desc.index_base = RhAddrW'(64'hF000_0100_0000);
  job.desc.hdr_base = RhAddrW'(64'hF000_0100_0000 + Lanes * 16);
  add_case(job, StatusOk, "index and header in adjacent beats");
  for (int within_beat = 0; within_beat < 2; within_beat++) begin
    longint unsigned header_end;
    job = legal_job(5, 1'b1);
    job.desc.hdr_base = RhAddrW'(64'hF000_0180_0000 + 3);
    header_end = job.desc.hdr_base + 4 * longint'(job.desc.hdr_stride) + 64;
    header_end = (header_end + Lanes * 16 - 1) / (Lanes * 16) * (Lanes * 16);
    job.desc.field_count = 1;
    job.desc.fields[0] = '{size_log2: 2'd3, offset: 8'd56, default: '0};
    job.desc.index_base = RhAddrW'(within_beat == 1 ? header_end - 4 : header_end);
    add_case(
        job, within_beat == 1 ? StatusWindowOverlap : StatusOk,
        within_beat == 1 ? "index inside the last header beat" : "index right after the header");
  end
  job = legal_job(7, 1'b1);
  begin
    longint unsigned trace_end;
    trace_end = job.desc.trace_base + 7 * longint'(job.desc.trace_len);
    while (trace_end % (Lanes * 16) == 0 || trace_end % (Lanes * 16) + 3 >= Lanes * 16) begin
      job.desc.trace_base++;
      trace_end++;
    end
    job.desc.trace_out_base = RhAddrW'(trace_end + 3);
  end
  add_case(job, StatusWindowOverlap, "trace output three bytes after trace");
  job = legal_job(7, 1'b0);
  job.desc.trace_out_base = job.desc.hdr_base;
  add_case(job, StatusOk, "trace output ignored without gather");
  job = legal_job(7, 1'b1);
  job.desc.trace_base = job.desc.hdr_base;
  add_case(job, StatusOk, "two read windows may overlap");
  job = legal_job(7, 1'b0);
  job.desc.index_base = RhAddrW'(job.desc.scratch_base + job.desc.scratch_size - 4);
  add_case(job, StatusWindowOverlap, "index inside scratch");
  job = legal_job(7, 1'b1);
  job.desc.index_base = RhAddrW'(64'hF000_0200_0000);
  job.desc.trace_out_base = RhAddrW'(64'hF000_0200_0000 + 28);
  add_case(job, StatusWindowOverlap, "trace output after the index list in its beat");

  // zero records
  job = legal_job(0, 1'b1);
  add_case(job, StatusOk, "zero records");
  job = legal_job(0, 1'b0);
  job.desc.scratch_size = 0;
  job.desc.hdr_base = job.desc.index_base;
  add_case(job, StatusOk, "zero records, no scratch");

  wait_all("validation");
  foreach (directed[i]) begin
    if (directed[i].model.status != directed_status[i]) begin
      fail($sformatf(
           "case '%s' is not what the model predicts (%h)",
           directed_name[i],
           directed[i].model.status
           ));
    end
    expect_status(directed[i], directed_status[i], directed_name[i]);
  end
endtask

// the largest window end is exactly the top of the address space
task automatic test_window_top();
  job_c job;
  $display("test_window_top");
  defaults();
  job = legal_job(100, 1'b0);
  job.desc.index_base = RhAddrW'(AddressSpace - 400);
  submit(job);
  wait_all("window top");
  expect_status(job, StatusOk, "index list ending at the top of the address space");
endtask

task automatic test_windows();
  $display("test_windows");
  defaults();
  for (int count = 1; count <= 17; count++) begin
    for (int variant = 0; variant < 4; variant++) begin
      job_c job;
      job = legal_job(count, variant[0], 0, variant[1] ? (MaxKey < 12 ? MaxKey : 12) : 0);
      submit(job);
    end
  end
  wait_all("windows");
  foreach (jobs[i]) begin
    if (jobs[i].runs && jobs[i].committed && jobs[i].got.status == StatusOk && !jobs[i].windows_checked) begin
      fail($sformatf("job %0d windows never compared", jobs[i].id));
    end
  end
endtask

task automatic test_plan();
  longint unsigned counts[$];
  $display("test_plan");
  defaults();
  counts = '{
      1,
      15,
      16,
      17,
      16 * FanIn - 1,
      16 * FanIn,
      16 * FanIn + 1,
      16 * FanIn * FanIn,
      16 * FanIn * FanIn + 1,
      2 * 16 * FanIn * FanIn + 5,
      100_000
  };
  foreach (counts[i]) begin
    submit(legal_job(counts[i], 1'b0, 4, 8));
    submit(legal_job(counts[i], 1'b1, 4, MaxKey < 20 ? MaxKey : 20));
  end
  submit(legal_job(4096 * FanIn + 1, 1'b0, 0, 8));
  submit(legal_job(2048 * FanIn + 3, 1'b1, 0, MaxKey < 16 ? MaxKey : 16));
  submit(legal_job(1024 * FanIn * 2 + 7, 1'b0, 0, 40 < MaxKey ? 40 : MaxKey));
  submit(legal_job(12345, 1'b0, 0, 0));
  submit(legal_job(77777, 1'b1, 5, 0));
  wait_all("plan", 2_000_000);
endtask

task automatic test_four_in_flight();
  job_c batch[$];
  bit   full;
  $display("test_four_in_flight");
  defaults();
  hold[UnitRungen] = 1'b1;
  for (int i = 0; i < 5; i++) begin
    batch.push_back(legal_job(300 + i, i[0], 4, 0));
    submit(batch[i]);
  end
  full = 1'b0;
  for (int c = 0; c < 2000 && !full; c++) begin
    @(negedge clk);
    full = slots_busy == '1;
  end
  if (!full) fail("four jobs never in flight together");
  tick(400);
  if (slot_free || desc_ready) fail("slot free with four jobs in flight");
  if (batch[4].accepted) fail("fifth job accepted with four in flight");
  foreach (batch[i])
    if (i < 4 && !batch[i].rungen_seen) fail($sformatf("job %0d not started", batch[i].id));
  hold[UnitRungen] = 1'b0;
  wait_all("four in flight");
endtask

// the next job's final pass goes out while rh_check has not yet taken the previous check command
task automatic test_check_held();
  job_c first;
  job_c second;
  bit   sent;
  $display("test_check_held");
  defaults();
  ready_percent[UnitCheck] = 0;
  first = legal_job(200, 1'b0, 4, 8);
  second = legal_job(300, 1'b1, 4, MaxKey < 20 ? MaxKey : 20);
  submit(first);
  submit(second);
  sent = 1'b0;
  for (int c = 0; c < 20000 && !sent; c++) begin
    @(negedge clk);
    if (first.model != null)
      sent = first.fetch_index == first.model.groups.size()
          && first.write_index == first.model.groups.size();
  end
  if (!sent) fail("final pass held back by a check command not taken");
  if (first.check_seen) fail("check command taken while rh_check was not ready");
  ready_percent[UnitCheck] = 70;
  wait_all("check held");
  expect_status(first, StatusOk, "check held");
  expect_status(second, StatusOk, "check held");
endtask

task automatic test_globals();
  $display("test_globals");
  defaults();
  global_toggle = 1'b1;
  global_held_cycles = 0;
  for (int i = 0; i < 24; i++) begin
    submit(legal_job(1 + random_below(3000), i[0], 0, 0));
    tick(random_below(40));
  end
  wait_all("globals");
  if (global_held_cycles == 0) fail("globals: GLOBAL never changed while a descriptor waited");
  global_toggle   = 1'b0;
  global_settings = '{check_enable: 1'b1, run_cap_log2: 5'd0};
endtask

// aborts in the cycles around an acceptance, which finds the job from the cycle after it,
// and gives ABORTED to a refused descriptor too
task automatic test_abort_accept();
  job_c job;
  longint unsigned start;
  int hits;
  int missed;
  $display("test_abort_accept");
  hits   = 0;
  missed = 0;
  for (int offset = 0; offset <= 13; offset++) begin
    defaults();
    job = legal_job(40, 1'b0, 4, 0);
    if (offset > 6) job.desc.field_count = 0;
    start = cycle;
    submit(job);
    while (cycle < start + offset % 7) @(negedge clk);
    abort_request = 1'b1;
    abort_request_tag = job.desc.tag;
    @(negedge clk);
    wait_all($sformatf("abort at acceptance offset %0d", offset));
    tick(3);
    if (!job.accepted) begin
      fail($sformatf("abort at acceptance offset %0d: job never accepted", offset));
    end else if (abort_cycle > job.accept_cycle) begin
      expect_status(job, StatusAborted, $sformatf("abort after acceptance offset %0d", offset));
      hits++;
    end else begin
      expect_status(job, offset > 6 ? StatusBadFieldCount : StatusOk, $sformatf(
                    "abort before acceptance offset %0d", offset));
      missed++;
    end
  end
  if (hits == 0 || missed == 0) begin
    fail($sformatf("abort at acceptance: %0d aborts after and %0d before, both needed", hits, missed
         ));
  end
endtask

// aborts in each phase with two other jobs running
task automatic test_abort_phases();
  job_c target;
  job_c other;
  job_c older;
  int   misses_before;
  $display("test_abort_phases");
  defaults();

  for (int phase = 0; phase < 8; phase++) begin
    job_c background;
    submit(legal_job(20000, 1'b1, 4, 0));
    background = legal_job(9000, 1'b0, 4, 0);
    submit(background);
    while (!background.extract_seen) @(negedge clk);
    target = legal_job(16 * FanIn * 3 + 9, 1'b1, 4, 0);
    unique case (phase)
      1: ready_percent[UnitExtract] = 0;
      2: hold[UnitRungen] = 1'b1;
      4: hold[UnitCheck] = 1'b1;
      5: hold[UnitGather] = 1'b1;
      6: begin
        cpl_ready_forced = 1'b1;
        cpl_ready_force_value = 1'b0;
      end
      default: ;
    endcase
    submit(target);
    wait_until_accepted(target);
    unique case (phase)
      0: ;
      1: while (!(extract_cmd_valid && slot_job[extract_cmd.slot] == target)) @(negedge clk);
      2: while (!target.rungen_seen) @(negedge clk);
      3: while (target.write_index == 0) @(negedge clk);
      4:
      while (target.write_index != target.model.groups.size()
                  || target.writes_done[target.model.pass_groups.size()-1]
                     != target.model.pass_groups[target.model.pass_groups.size()-1])
      @(negedge clk);
      5: while (!target.gather_seen) @(negedge clk);
      6: begin
        while (!target.gather_done) @(negedge clk);
        tick(10);
      end
      default: while (target.write_index <= target.model.pass_groups[0]) @(negedge clk);
    endcase
    tick(random_below(3));
    abort_at_next(target.desc.tag);
    tick(20);
    if (phase == 1) begin
      ready_percent[UnitExtract] = 70;
      if (target.extract_seen) fail("aborted job's extract command was taken");
    end
    if (phase == 6) cpl_ready_forced = 1'b0;
    for (int u = 0; u < Units; u++) hold[u] = 1'b0;
    wait_all($sformatf("abort phase %0d", phase));
    expect_status(target, StatusAborted, $sformatf("abort phase %0d", phase));
  end

  // a tag not in flight, and one already completed
  misses_before = misses;
  abort_at_next(32'hdead_0001);
  abort_at_next(target.desc.tag);
  tick(4);
  if (misses != misses_before + 2) fail("aborts of tags not in flight were not misses");

  // two jobs with one tag: the older one goes
  hold[UnitRungen] = 1'b1;
  older = legal_job(500, 1'b0, 4, 0);
  other = legal_job(500, 1'b0, 4, 0);
  other.desc.tag = older.desc.tag;
  submit(older);
  submit(other);
  wait_until_accepted(other);
  tick(100);
  abort_at_next(older.desc.tag);
  tick(10);
  hold[UnitRungen] = 1'b0;
  wait_all("duplicate tag");
  expect_status(older, StatusAborted, "older of two with one tag");
  expect_status(other, StatusOk, "younger of two with one tag");
endtask

// abort at every offset around a completion commit
task automatic test_abort_sweep();
  job_c job;
  longint unsigned commit_at;
  longint abort_at;
  longint unsigned latency;
  job_c reference;
  int misses_before;
  $display("test_abort_sweep");

  // commit time set by cpl_ready
  for (int offset = -5; offset <= 5; offset++) begin
    defaults();
    cpl_ready_forced = 1'b1;
    cpl_ready_force_value = 1'b0;
    job = legal_job(40, offset[0], 4, 0);
    submit(job);
    while (!(cpl_valid && cpl.tag == job.desc.tag)) @(negedge clk);
    tick(3);
    commit_at = cycle + 8;
    misses_before = misses;
    abort_at = longint'(commit_at) + longint'(offset);
    while (cycle + 1 < commit_at + 6) begin
      if (cycle + 1 == commit_at) cpl_ready_force_value = 1'b1;
      if (longint'(cycle) + 1 == abort_at) begin
        abort_request = 1'b1;
        abort_request_tag = job.desc.tag;
      end
      @(negedge clk);
    end
    cpl_ready_forced = 1'b0;
    wait_all($sformatf("sweep held offset %0d", offset));
    tick(3);
    if (offset < 0) begin
      expect_status(job, StatusAborted, $sformatf("held sweep offset %0d", offset));
      if (misses != misses_before) fail($sformatf("held sweep offset %0d flagged a miss", offset));
    end else begin
      expect_status(job, StatusOk, $sformatf("held sweep offset %0d", offset));
      if (misses != misses_before + 1) fail($sformatf("held sweep offset %0d not a miss", offset));
      if (job.commit_cycle != commit_at)
        fail($sformatf("held sweep offset %0d commit moved", offset));
    end
  end

  // commit time set by the job itself, with fixed delays
  defaults();
  for (int u = 0; u < Units; u++) begin
    ready_percent[u] = 100;
    delay_max[u] = 0;
  end
  cpl_ready_percent = 100;
  reference = legal_job(40, 1'b1, 4, 0);
  submit(reference);
  wait_all("sweep reference");
  latency = reference.commit_cycle - reference.accept_cycle;
  for (int offset = -5; offset <= 5; offset++) begin
    job = legal_job(40, 1'b1, 4, 0);
    job.desc.hdr_base = reference.desc.hdr_base;
    job.desc.trace_base = reference.desc.trace_base;
    job.desc.scratch_base = reference.desc.scratch_base;
    job.desc.index_base = reference.desc.index_base;
    job.desc.trace_out_base = reference.desc.trace_out_base;
    job.desc.hdr_stride = reference.desc.hdr_stride;
    job.desc.trace_len = reference.desc.trace_len;
    job.desc.scratch_size = reference.desc.scratch_size;
    job.desc.field_count = reference.desc.field_count;
    job.desc.fields = reference.desc.fields;
    misses_before = misses;
    submit(job);
    while (!job.accepted) @(negedge clk);
    abort_at = longint'(job.accept_cycle + latency) + longint'(offset);
    while (longint'(cycle) + 1 < abort_at) @(negedge clk);
    abort_at_next(job.desc.tag);
    wait_all($sformatf("sweep free offset %0d", offset));
    tick(3);
    if (offset < 0) begin
      expect_status(job, StatusAborted, $sformatf("free sweep offset %0d", offset));
    end else begin
      expect_status(job, StatusOk, $sformatf("free sweep offset %0d", offset));
      if (misses != misses_before + 1) fail($sformatf("free sweep offset %0d not a miss", offset));
      if (job.commit_cycle != job.accept_cycle + latency) begin
        fail($sformatf("free sweep offset %0d completion latency changed", offset));
      end
    end
  end
endtask

task automatic test_errors();
  job_c job;
  int error_units[5] = '{UnitExtract, UnitRungen, UnitFetch, UnitWrite, UnitGather};
  int numbers[5] = '{1, 2, 3, 4, 5};
  $display("test_errors");
  defaults();

  // bus error from each reporting unit, with other jobs running
  foreach (error_units[i]) begin
    submit(legal_job(5000, 1'b1, 4, 0));
    job = legal_job(16 * FanIn * 2 + 1, 1'b1, 4, 0);
    job.inject_unit = error_units[i];
    job.inject_group = error_units[i] == UnitFetch ? 1 : error_units[i] == UnitWrite ? 2 : -1;
    job.inject_status = StatusBusError;
    job.inject_detail = {18'd0, 4'(numbers[i]), 2'b10};
    submit(job);
    submit(legal_job(3000, 1'b0, 4, 0));
    wait_all($sformatf("bus error unit %0d", error_units[i]));
    expect_status(job, StatusBusError, $sformatf("bus error unit %0d", error_units[i]));
  end

  // check error completes without a kill
  job = legal_job(700, 1'b1, 4, 0);
  job.inject_unit = UnitCheck;
  job.inject_status = StatusCheckError;
  job.inject_detail = 24'b101;
  submit(job);
  wait_all("check error");
  expect_status(job, StatusCheckError, "check error");
  if (job.killed) fail("check error killed the job");

  // window faults from each multiplexer, alone and after a bus error
  for (int variant = 0; variant < 3; variant++) begin
    job = legal_job(16 * FanIn * 2 + 1, 1'b0, 4, 0);
    if (variant == 2) begin
      job.inject_unit = UnitFetch;
      job.inject_group = 0;
      job.inject_status = StatusBusError;
      job.inject_detail = {18'd0, 4'd3, 2'b11};
      delay_max[UnitFetch] = 0;
    end
    submit(job);
    submit(legal_job(2000, 1'b0, 4, 0));
    wait_until_accepted(job);
    while (job.fetch_index == 0) @(negedge clk);
    if (variant == 2) begin
      while (!job.cause_set) @(negedge clk);
      tick(1);
    end
    fault_request[variant==1?1 : 0] = 1'b1;
    fault_request_slot[variant==1?1 : 0] = job.slot;
    fault_request_unit[variant==1?1 : 0] = variant == 1 ? 4'd4 : 4'd3;
    @(negedge clk);
    wait_all($sformatf("window fault %0d", variant));
    expect_status(job, StatusWindowFault, $sformatf("window fault %0d", variant));
    delay_max[UnitFetch] = 12;
  end
endtask

task automatic test_random();
  $display("test_random");
  defaults();
  global_toggle = 1'b1;
  for (int i = 0; i < int'(RandomJobs); i++) begin
    job_c job;
    int   shape;
    shape = random_below(20);
    job = legal_job(
        shape == 0 ? 0 : shape < 4 ? 1 + random_below(
            40
        ) : 1 + random_below(
            6000
        ),
        1'(random_below(
            2
        )),
        random_below(
            3
        ) == 0 ? 0 : 4 + random_below(
            9
        ),
        0
    );
    unique case (random_below(
        24
    ))
      0: job.desc.field_count = 8'(9 + random_below(10));
      1: job.desc.trace_len = 32'(random_below(240));
      2: job.desc.scratch_size = job.desc.scratch_size / 4;
      3: job.desc.index_base = job.desc.hdr_base;
      4: begin
        job.inject_unit   = random_below(2) == 0 ? UnitFetch : UnitWrite;
        job.inject_group  = 0;
        job.inject_status = StatusBusError;
        job.inject_detail = {18'd0, 4'd3, 2'b10};
      end
      5: begin
        job.inject_unit   = UnitCheck;
        job.inject_status = StatusCheckError;
        job.inject_detail = 24'b010;
      end
      default: ;
    endcase
    for (int u = 0; u < Units; u++) begin
      ready_percent[u] = 30 + random_below(71);
      delay_max[u] = random_below(40);
    end
    cpl_ready_percent = 20 + random_below(81);
    submit(job);
    tick(random_below(30));
    if (random_below(8) == 0) begin
      job_c victim;
      victim = jobs[jobs.size()-1-random_below(jobs.size()<6?jobs.size() : 6)];
      abort_at_next(victim.desc.tag);
    end
  end
  wait_all("random", 3_000_000);
  global_toggle = 1'b0;
endtask

// a single test can be picked with +only=<name>
string only;

function automatic bit selected(string name);
  return only == "" || only == name;
endfunction

initial begin
  if (!$value$plusargs("only=%s", only)) only = "";
  errors = 0;
  known_issues = 0;
  cycle = 0;
  next_id = 0;
  next_tag = 0;
  next_address = 64'h1000_0000;
  rng = SeedBase ^ FanIn;
  last_front_seq = -1;
  last_rungen_seq = -1;
  abort_request = 1'b0;
  abort_request_tag = '0;
  fault_request = '{default: 0};
  fault_request_slot = '{default: 0};
  fault_request_unit = '{default: 0};
  global_settings = '{check_enable: 1'b1, run_cap_log2: 5'd0};
  defaults();
  rst_n = 1'b0;
  repeat (5) @(negedge clk);
  rst_n = 1'b1;
  tick(3);

  if (selected("validation")) test_validation();
  if (selected("windows")) test_windows();
  if (selected("plan")) test_plan();
  if (selected("four_in_flight")) test_four_in_flight();
  if (selected("globals")) test_globals();
  if (selected("check_held")) test_check_held();
  if (selected("abort_phases")) test_abort_phases();
  if (selected("abort_sweep")) test_abort_sweep();
  if (selected("abort_accept")) test_abort_accept();
  if (selected("errors")) test_errors();
  if (selected("random")) test_random();
  if (selected("window_top")) test_window_top();

  // every outcome reached at least once in a full run
  if (only == "") begin
    logic [7:0] required[] = '{
        StatusOk,
        StatusBadFieldCount,
        StatusBadField,
        StatusFieldOutside,
        StatusKeyTooLong,
        StatusBadTraceLen,
        StatusBadRunLen,
        StatusScratchSmall,
        StatusAddressWrap,
        StatusWindowOverlap,
        StatusBadAlign,
        StatusBusError,
        StatusWindowFault,
        StatusCheckError,
        StatusAborted
    };
    foreach (required[i]) begin
      if (status_seen[required[i]] == 0) fail($sformatf("status %h never produced", required[i]));
    end
  end
  if (only == "" && max_busy != RhSlots) fail("never four jobs in flight");

  $display(
      "jobs %0d completions %0d kills %0d (%0d with read requests pending past the quiets) misses %0d known issues %0d cycles %0d",
      jobs.size(), completions, kills, pending_gated, misses, known_issues, cycle);
  if (errors != 0) begin
    $fatal(1, "FAIL tb_rh_jobseq fan_in %0d lanes %0d max_key %0d: %0d errors", FanIn, Lanes,
           MaxKey, errors);
  end
  $display("PASS tb_rh_jobseq fan_in %0d lanes %0d max_key %0d", FanIn, Lanes, MaxKey);
  $finish;
end
