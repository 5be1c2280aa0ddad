package tb_rh_jobseq_model;
  import rh_pkg::*;

  localparam longint unsigned AddressSpace = 64'h1_0000_0000_0000;
  localparam longint unsigned PageBytes = 4096;

  class model_c;
    logic [7:0] status;
    int key_len;
    int rec_code;
    int run_log2;
    longint unsigned runs;
    longint unsigned region;
    int passes;
    logic [RhWindows-1:0] present;
    longint unsigned low[RhWindows];
    longint unsigned high[RhWindows];
    rh_slot_windows_t windows;
    rh_group_cmd_t groups[$];
    int group_pass[$];
    int pass_groups[$];
    logic [31:0] checksum;
  endclass

  class job_c;
    int id;
    int seq;
    rh_desc_t desc;
    rh_global_t settings;
    model_c model;
    bit runs;
    logic [RhSlotW-1:0] slot;
    bit accepted;
    bit committed;
    longint unsigned accept_cycle;
    longint unsigned commit_cycle;
    bit extract_seen;
    bit rungen_seen;
    bit check_seen;
    bit gather_seen;
    bit windows_checked;
    int fetch_index;
    int write_index;
    bit extract_done;
    bit rungen_done;
    bit check_done;
    bit gather_done;
    int fetches_done;
    int writes_done[];
    logic [31:0] in_count;
    logic [31:0] in_checksum;
    logic [7:0] check_status;
    logic [23:0] check_detail;
    logic [31:0] check_count;
    logic [31:0] check_checksum;
    bit cause_set;
    bit cause_abort;
    longint unsigned cause_cycle;
    logic [7:0] cause_status;
    logic [23:0] cause_detail;
    bit abort_hit;
    bit killed;
    int quiets;
    int inject_unit;
    int inject_group;
    logic [7:0] inject_status;
    logic [23:0] inject_detail;
    rh_cpl_t got;

    function new();
      inject_unit   = -1;
      inject_group  = -1;
      inject_status = StatusOk;
      inject_detail = '0;
    endfunction
  endclass

  function automatic logic [31:0] checksum_of(longint unsigned count);
    logic [31:0] sum;
    logic [31:0] index;
    sum = '0;
    for (longint unsigned i = 0; i < count; i++) begin
      index = 32'(i);
      sum   = sum + (index ^ (index << 11));
    end
    return sum;
  endfunction

  // outcome of a descriptor as the interface specification states it
  function automatic void model_job(job_c job, rh_cfg_t cfg);
    model_c m;
    rh_desc_t d;
    longint unsigned beat;
    longint unsigned count;
    longint unsigned span;
    longint unsigned record_bytes;
    longint unsigned run_length;
    longint unsigned need;
    longint unsigned runs;
    int field_count;
    int cap;
    bit bad_field;
    bit outside;
    bit wrap;
    bit overlap;
    bit gather;

    m = new;
    d = job.desc;
    beat = cfg.lanes * 16;
    count = d.count;
    gather = d.flags[DescFlagGather];
    field_count = int'(d.field_count);
    m.key_len = 0;
    span = 0;
    bad_field = 1'b0;
    outside = 1'b0;
    for (int i = 0; i < field_count && i < RhMaxFields; i++) begin
      int size;
      longint unsigned field_end;
      size = 1 << d.fields[i].size_log2;
      field_end = longint'(d.fields[i].offset) + size;
      if (d.fields[i].ftype == 2'd3 || (d.fields[i].ftype == 2'd2 && size < 4)) bad_field = 1'b1;
      if (field_end > longint'(d.hdr_stride) || field_end > 256) outside = 1'b1;
      m.key_len += size;
      if (field_end > span) span = field_end;
    end

    // record and run length
    m.rec_code = m.key_len <= 8 ? 0 : m.key_len <= 24 ? 1 : 2;
    record_bytes = 16 * (m.rec_code + 1);
    cap = 12 - m.rec_code;
    m.run_log2 = d.run_log2 == 0 ? cap : int'(d.run_log2);
    if (m.run_log2 > cap) m.run_log2 = cap;
    if (job.settings.run_cap_log2 != 0 && (int'(job.settings.run_cap_log2) < 4 ? 4 :
        int'(job.settings.run_cap_log2)) < m.run_log2) begin
      m.run_log2 = int'(job.settings.run_cap_log2) < 4 ? 4 : int'(job.settings.run_cap_log2);
    end
    run_length = longint'(1) << m.run_log2;
    m.runs = (count + run_length - 1) / run_length;
    m.passes = 0;
    runs = m.runs;
    do begin
      runs = (runs + cfg.fan_in - 1) / cfg.fan_in;
      m.passes++;
    end while (runs > 1);
    m.region = (count * record_bytes + PageBytes - 1) / PageBytes * PageBytes;
    need = m.passes == 1 ? m.region : 2 * m.region;

    // windows, exact and then rounded to beats
    m.present[WinHeader] = count != 0;
    m.low[WinHeader] = d.hdr_base;
    m.high[WinHeader] = d.hdr_base + (count - 1) * longint'(d.hdr_stride) + span;
    m.present[WinTrace] = count != 0 && gather;
    m.low[WinTrace] = d.trace_base;
    m.high[WinTrace] = d.trace_base + count * longint'(d.trace_len);
    m.present[WinScratch] = d.scratch_size != 0;
    m.low[WinScratch] = d.scratch_base;
    m.high[WinScratch] = d.scratch_base + d.scratch_size;
    m.present[WinIndex] = count != 0;
    m.low[WinIndex] = d.index_base;
    m.high[WinIndex] = d.index_base + 4 * count;
    m.present[WinTraceOut] = count != 0 && gather;
    m.low[WinTraceOut] = d.trace_out_base;
    m.high[WinTraceOut] = d.trace_out_base + count * longint'(d.trace_len);
    wrap = 1'b0;
    for (int w = 0; w < RhWindows; w++) begin
      if (m.present[w] && m.high[w] > AddressSpace) wrap = 1'b1;
      m.low[w]  = m.low[w] / beat * beat;
      m.high[w] = (m.high[w] + beat - 1) / beat * beat;
    end
    overlap = 1'b0;
    for (int w = WinScratch; w <= WinTraceOut; w++) begin
      for (int o = 0; o < RhWindows; o++) begin
        if (o != w && m.present[w] && m.present[o] && m.low[w] < m.high[o] && m.low[o] < m.high[w]) begin
          overlap = 1'b1;
        end
      end
    end
    m.windows = '0;
    for (int w = 0; w < RhWindows; w++) begin
      if (m.present[w]) begin
        m.windows[w].base  = m.low[w][RhAddrW-1:0];
        m.windows[w].limit = m.high[w][RhAddrW:0];
      end
    end
    m.windows[WinHeader].read = m.present[WinHeader];
    m.windows[WinTrace].read = m.present[WinTrace];
    m.windows[WinScratch].read = m.present[WinScratch];
    m.windows[WinScratch].write = m.present[WinScratch];
    m.windows[WinIndex].write = m.present[WinIndex];
    m.windows[WinIndex].read = m.present[WinIndex] && gather;
    m.windows[WinTraceOut].write = m.present[WinTraceOut];

    // checks in specification order
    if (field_count < 1 || field_count > 8) m.status = StatusBadFieldCount;
    else if (bad_field) m.status = StatusBadField;
    else if (outside) m.status = StatusFieldOutside;
    else if (m.key_len > int'(cfg.max_key)) m.status = StatusKeyTooLong;
    else if (d.hdr_stride < 1 || d.hdr_stride > 65536 || d.trace_len < 240 || d.trace_len > 65536) begin
      m.status = StatusBadTraceLen;
    end else if (d.run_log2 != 0 && (d.run_log2 < 4 || d.run_log2 > 31)) m.status = StatusBadRunLen;
    else if (d.scratch_base % PageBytes != 0 || d.index_base % 4 != 0) m.status = StatusBadAlign;
    else if (longint'(d.scratch_size) < need) m.status = StatusScratchSmall;
    else if (wrap) m.status = StatusAddressWrap;
    else if (overlap) m.status = StatusWindowOverlap;
    else m.status = StatusOk;

    job.model = m;
    job.runs  = m.status == StatusOk && count != 0;
    if (!job.runs) return;

    // merge passes
    begin
      longint unsigned in_length;
      longint unsigned pass_runs;
      longint unsigned group_records;
      int in_log2;
      int region_in;
      int pass;
      bit final_pass;
      int groups;
      in_log2 = m.run_log2;
      pass_runs = m.runs;
      region_in = 0;
      pass = 0;
      forever begin
        final_pass = pass_runs <= cfg.fan_in;
        groups = int'((pass_runs + cfg.fan_in - 1) / cfg.fan_in);
        in_length = longint'(1) << in_log2;
        group_records = cfg.fan_in * in_length;
        for (int g = 0; g < groups; g++) begin
          rh_group_cmd_t   command;
          longint unsigned first;
          longint unsigned total;
          longint unsigned group_runs;
          first = g * group_records;
          total = count - first < group_records ? count - first : group_records;
          group_runs = (total + in_length - 1) / in_length;
          command = '0;
          command.src_base = RhAddrW'(d.scratch_base + region_in * m.region + first * record_bytes);
          command.run_log2 = RhRunLog2W'(in_log2);
          command.runs = (RhRunW + 1)'(group_runs);
          command.last_count = RhCountW'(total - (group_runs - 1) * in_length);
          command.total = RhCountW'(total);
          command.rec_code = 2'(m.rec_code);
          command.key_len = 6'(m.key_len);
          command.final_pass = final_pass;
          command.dst_base = final_pass ? d.index_base
              : RhAddrW'(d.scratch_base + (1 - region_in) * m.region + first * record_bytes);
          m.groups.push_back(command);
          m.group_pass.push_back(pass);
        end
        m.pass_groups.push_back(groups);
        if (final_pass) break;
        pass_runs = groups;
        in_log2 += $clog2(cfg.fan_in);
        region_in = 1 - region_in;
        pass++;
      end
    end
    job.writes_done = new[m.pass_groups.size()];
    m.checksum = checksum_of(count);
  endfunction

endpackage
