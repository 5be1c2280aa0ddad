module tb_rh_gather
  import rh_pkg::*;
#(
    parameter int unsigned TbLanes = 4
);

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: TbLanes, max_key: 40};
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned MaxBurstBeats = RhMaxBurstBytes / BeatBytes;
  localparam longint unsigned Watchdog = 2_000_000;

  // address areas of a command, far apart so that they never overlap
  localparam longint unsigned IndexArea = 64'h0000_2000_0000;
  localparam longint unsigned TraceArea = 64'h0000_4000_0000;
  localparam longint unsigned OutArea = 64'h0000_8000_0000;

  logic                           clk_i;
  logic                           rst_ni;

  logic                           cmd_valid_i;
  logic                           cmd_ready_o;
  rh_gather_cmd_t                 cmd_i;
  logic                           rd_req_valid_o;
  logic                           rd_req_ready_i;
  rh_mem_req_t                    rd_req_o;
  logic                           rd_rsp_valid_i;
  rh_rd_rsp_t                     rd_rsp_i;
  logic           [ BeatBits-1:0] rd_data_i;
  logic                           wr_req_valid_o;
  logic                           wr_req_ready_i;
  rh_mem_req_t                    wr_req_o;
  logic                           wr_data_valid_o;
  logic                           wr_data_ready_i;
  logic           [ BeatBits-1:0] wr_data_o;
  logic           [BeatBytes-1:0] wr_strb_o;
  logic                           wr_data_last_o;
  logic                           wr_rsp_valid_i;
  rh_wr_rsp_t                     wr_rsp_i;
  logic                           rpt_valid_o;
  rh_report_t                     rpt_o;
  logic                           kill_valid_i;
  logic           [  RhSlotW-1:0] kill_slot_i;
  logic                           quiet_valid_o;
  logic           [  RhSlotW-1:0] quiet_slot_o;

  rh_gather #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_rsp_valid_i (rd_rsp_valid_i),
      .rd_rsp_i       (rd_rsp_i),
      .rd_data_i      (rd_data_i),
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
      .rpt_valid_o    (rpt_valid_o),
      .rpt_o          (rpt_o),
      .kill_valid_i   (kill_valid_i),
      .kill_slot_i    (kill_slot_i),
      .quiet_valid_o  (quiet_valid_o),
      .quiet_slot_o   (quiet_slot_o)
  );

  initial clk_i = 1'b0;
  always #2 clk_i = ~clk_i;

  // memory model settings
  typedef struct {
    int unsigned min_latency;
    int unsigned max_latency;
    int unsigned ar_ready_pct;
    int unsigned r_valid_pct;
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned b_min_latency;
    int unsigned b_max_latency;
    bit          reorder;
  } mem_cfg_t;

  typedef struct {
    logic [RhTagW-1:0] tag;
    longint unsigned   addr;
    int unsigned       beats;
    int unsigned       sent;
    longint unsigned   due;
    logic [1:0]        resp;
  } read_burst_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned accepted;
    logic [1:0]      resp;
  } write_burst_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
  } write_rsp_t;

  mem_cfg_t        mem;
  longint unsigned cycle;
  int unsigned     errors;

  // memory contents: index lists are stored, trace bytes are a function of the address
  byte unsigned    index_mem           [longint unsigned];
  byte unsigned    written             [longint unsigned];
  int unsigned     data_seed;

  read_burst_t     reads               [      $];
  write_burst_t    writes              [      $];
  write_rsp_t      write_rsps          [      $];
  int unsigned     reads_in_flight;
  int unsigned     max_reads_in_flight;
  int unsigned     writes_in_flight;

  // command under test
  rh_gather_cmd_t  cur;
  longint unsigned out_lo;
  longint unsigned out_hi;
  bit              active;
  bit              kill_taken;
  longint unsigned kill_cycle;
  longint unsigned last_rsp_cycle;
  longint unsigned take_cycle;

  // requests presented and not yet taken, with the cycle each was first presented
  bit              rd_waiting;
  rh_mem_req_t     rd_waiting_req;
  longint unsigned rd_first_cycle;
  bit              wr_waiting;
  rh_mem_req_t     wr_waiting_req;
  longint unsigned wr_first_cycle;
  int unsigned     late_reads;
  int unsigned     late_writes;
  int unsigned     trace_bursts;
  int              fail_trace_burst;
  bit              fail_index;
  int              fail_write_burst;
  int unsigned     write_bursts_seen;
  int unsigned     reports;
  rh_report_t      last_report;
  int unsigned     quiets              [RhSlots];
  longint unsigned quiet_log           [RhSlots]          [$];
  longint unsigned first_w_cycle;
  longint unsigned last_w_cycle;
  longint unsigned w_beats;

  function automatic byte unsigned trace_byte(longint unsigned addr);
    logic [31:0] h;
    h = 32'(addr) ^ 32'(addr >> 32) ^ data_seed;
    h = h * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    return h[7:0];
  endfunction

  function automatic byte unsigned mem_byte(longint unsigned addr);
    if (index_mem.exists(addr)) return index_mem[addr];
    return trace_byte(addr);
  endfunction

  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR (lanes %0d, cycle %0d): %s", TbLanes, cycle, msg);
  endfunction

  // bus rules shared by both channels
  function automatic void check_burst(string kind, rh_mem_req_t req);
    longint unsigned addr = 64'(req.addr);
    longint unsigned bytes = (64'(req.len) + 1) * BeatBytes;
    if (addr % 64'(BeatBytes) != 0) fail($sformatf("%s burst at %h not beat aligned", kind, addr));
    if (bytes > 64'(RhMaxBurstBytes)) fail($sformatf("%s burst of %0d bytes", kind, bytes));
    if (addr / 4096 != (addr + bytes - 1) / 4096) begin
      fail($sformatf("%s burst at %h of %0d bytes crosses 4 KiB", kind, addr, bytes));
    end
    if (req.slot != cur.slot) fail($sformatf("%s burst for slot %0d", kind, req.slot));
  endfunction

  // memory model
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_ready_i  <= 1'b0;
      rd_rsp_valid_i  <= 1'b0;
      wr_req_ready_i  <= 1'b0;
      wr_data_ready_i <= 1'b0;
      wr_rsp_valid_i  <= 1'b0;

      // the memory system is reset with the block and abandons its bursts
      reads.delete();
      writes.delete();
      write_rsps.delete();
      reads_in_flight  = 0;
      writes_in_flight = 0;
      rd_waiting       = 1'b0;
      wr_waiting       = 1'b0;
    end else begin
      cycle <= cycle + 1;

      // a request stays up and unchanged until it is taken, and none is first presented after
      // the kill's cycle
      if (rd_waiting && (!rd_req_valid_o || rd_req_o != rd_waiting_req)) begin
        fail("read request withdrawn or changed before it was taken");
      end
      if (rd_req_valid_o && !rd_waiting) rd_first_cycle = cycle;
      rd_waiting     = rd_req_valid_o && !rd_req_ready_i;
      rd_waiting_req = rd_req_o;
      if (wr_waiting && (!wr_req_valid_o || wr_req_o != wr_waiting_req)) begin
        fail("write request withdrawn or changed before it was taken");
      end
      if (wr_req_valid_o && !wr_waiting) wr_first_cycle = cycle;
      wr_waiting     = wr_req_valid_o && !wr_req_ready_i;
      wr_waiting_req = wr_req_o;

      // read address
      if (rd_req_valid_o && rd_req_ready_i) begin
        automatic read_burst_t burst;
        if (!active || kill_taken && rd_first_cycle > kill_cycle) begin
          fail("read request while idle or first presented after the kill's cycle");
        end
        if (kill_taken) late_reads++;
        check_burst("read", rd_req_o);
        burst.tag   = rd_req_o.tag;
        burst.addr  = 64'(rd_req_o.addr);
        burst.beats = int'(rd_req_o.len) + 1;
        burst.sent  = 0;
        burst.due   = cycle + 64'(pick(mem.min_latency, mem.max_latency));
        burst.resp  = AxiRespOkay;
        if (rd_req_o.tag == RhTagW'(RhRdBursts)) begin
          if (fail_index) begin
            burst.resp = AxiRespDecerr;
            fail_index = 1'b0;
          end
        end else begin
          if (fail_trace_burst == int'(trace_bursts)) burst.resp = AxiRespSlverr;
          trace_bursts++;
        end
        reads.push_back(burst);
        reads_in_flight++;
        if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
        if (reads_in_flight > RhRdBursts) fail("more than 32 read bursts in flight");
      end
      rd_req_ready_i <= chance(mem.ar_ready_pct);

      // read data, one beat per cycle, oldest burst first within an id
      rd_rsp_valid_i <= 1'b0;
      if (chance(mem.r_valid_pct)) begin
        automatic int candidates[$];
        for (int i = 0; i < reads.size(); i++) begin
          automatic bit older_same_id = 1'b0;
          for (int j = 0; j < i; j++) begin
            if (reads[j].tag == reads[i].tag) older_same_id = 1'b1;
          end
          if (!older_same_id && reads[i].due <= cycle) candidates.push_back(i);
          if (!mem.reorder && candidates.size() != 0) break;
        end
        if (candidates.size() != 0) begin
          automatic
          int unsigned
          chosen = mem.reorder ? candidates[$urandom%candidates.size()] : candidates[0];
          automatic
          longint unsigned
          base = reads[chosen].addr + 64'(reads[chosen].sent) * BeatBytes;
          for (int lane = 0; lane < BeatBytes; lane++) begin
            rd_data_i[lane*8+:8] <= mem_byte(base + 64'(lane));
          end
          rd_rsp_valid_i <= 1'b1;
          rd_rsp_i.tag   <= reads[chosen].tag;
          rd_rsp_i.resp  <= reads[chosen].resp;
          rd_rsp_i.last  <= reads[chosen].sent + 1 == reads[chosen].beats;
          if (reads[chosen].sent + 1 == reads[chosen].beats) last_rsp_cycle <= cycle + 1;
          reads[chosen].sent++;
          if (reads[chosen].sent == reads[chosen].beats) begin
            reads.delete(chosen);
            reads_in_flight--;
          end
        end
      end

      // write address
      if (wr_req_valid_o && wr_req_ready_i) begin
        automatic write_burst_t burst;
        if (!active || kill_taken && wr_first_cycle > kill_cycle) begin
          fail("write request while idle or first presented after the kill's cycle");
        end
        if (kill_taken) late_writes++;
        check_burst("write", wr_req_o);
        burst.addr     = 64'(wr_req_o.addr);
        burst.beats    = int'(wr_req_o.len) + 1;
        burst.sent     = 0;
        burst.accepted = cycle;
        burst.resp     = fail_write_burst == int'(write_bursts_seen) ? AxiRespSlverr : AxiRespOkay;
        write_bursts_seen++;
        writes.push_back(burst);
        writes_in_flight++;
      end
      wr_req_ready_i <= chance(mem.aw_ready_pct);

      // write data, strobed bytes only, never outside the output extent
      if (wr_data_valid_o && wr_data_ready_i) begin
        if (writes.size() == 0 || writes[0].accepted >= cycle) begin
          fail("write data before its address was accepted");
        end else begin
          automatic longint unsigned base = writes[0].addr + 64'(writes[0].sent) * BeatBytes;
          for (int lane = 0; lane < BeatBytes; lane++) begin
            if (wr_strb_o[lane]) begin
              automatic longint unsigned addr = base + 64'(lane);
              if (addr < out_lo || addr >= out_hi) begin
                fail($sformatf("strobe outside the output at %h", addr));
              end else if (written.exists(addr)) begin
                fail($sformatf("byte %h written twice", addr));
              end
              written[addr] = wr_data_o[lane*8+:8];
            end
          end
          writes[0].sent++;
          if (wr_data_last_o != (writes[0].sent == writes[0].beats)) fail("write last misplaced");
          if (first_w_cycle == 0) first_w_cycle = cycle;
          last_w_cycle = cycle;
          w_beats++;
          if (writes[0].sent == writes[0].beats) begin
            automatic write_rsp_t rsp;
            rsp.due  = cycle + 64'(pick(mem.b_min_latency, mem.b_max_latency));
            rsp.resp = writes[0].resp;
            write_rsps.push_back(rsp);
            void'(writes.pop_front());
          end
        end
      end
      wr_data_ready_i <= chance(mem.w_ready_pct);

      // write response, in order
      wr_rsp_valid_i  <= 1'b0;
      if (write_rsps.size() != 0 && write_rsps[0].due <= cycle) begin
        wr_rsp_valid_i <= 1'b1;
        last_rsp_cycle <= cycle + 1;
        wr_rsp_i.tag   <= '0;
        wr_rsp_i.resp  <= write_rsps[0].resp;
        void'(write_rsps.pop_front());
        writes_in_flight--;
      end

      // reports and quiet pulses
      if (rpt_valid_o) begin
        reports++;
        last_report = rpt_o;
        if (!active || kill_taken) fail("report while idle or after the kill's cycle");
        if (reads_in_flight != 0 || writes_in_flight != 0) fail("report with bursts in flight");
      end
      if (quiet_valid_o) begin
        quiets[quiet_slot_o]++;
        quiet_log[quiet_slot_o].push_back(cycle);
        if (active && quiet_slot_o == cur.slot &&
            (reads_in_flight != 0 || writes_in_flight != 0 || writes.size() != 0)) begin
          fail("quiet with bursts in flight");
        end
      end

      if (cmd_valid_i && cmd_ready_o) take_cycle = cycle;

      // the unit acts on a kill from the next cycle
      if (kill_valid_i && active && kill_slot_i == cur.slot && !kill_taken) begin
        kill_taken = 1'b1;
        kill_cycle = cycle;
      end
    end
  end

  // a quiet in cycle q answers every kill of its slot up to cycle q - 2, and a later kill is owed
  // a quiet of its own
  bit              quiet_owed [RhSlots];
  bit              kill_last  [RhSlots];
  longint unsigned quiet_cycle[RhSlots];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < RhSlots; s++) begin
        quiet_owed[s] = 1'b0;
        kill_last[s]  = 1'b0;
      end
    end else begin
      if (quiet_valid_o) begin
        if (!quiet_owed[quiet_slot_o])
          fail($sformatf("quiet of slot %0d without a kill two cycles before", quiet_slot_o));
        quiet_owed[quiet_slot_o]  = 1'b0;
        quiet_cycle[quiet_slot_o] = cycle;
      end
      for (int s = 0; s < RhSlots; s++) begin
        if (kill_last[s]) quiet_owed[s] = 1'b1;
        kill_last[s] = kill_valid_i && kill_slot_i == RhSlotW'(s);
      end
    end
  end

  // nothing is offered or accepted while the unit is in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (cmd_ready_o || rd_req_valid_o || wr_req_valid_o || wr_data_valid_o ||
                    rpt_valid_o || quiet_valid_o)) begin
      fail("valid or ready output during reset");
    end
  end

  // stimulus
  task automatic set_random_memory();
    mem = '{
        min_latency: 1,
        max_latency: 120,
        ar_ready_pct: 60,
        r_valid_pct: 70,
        aw_ready_pct: 60,
        w_ready_pct: 70,
        b_min_latency: 1,
        b_max_latency: 60,
        reorder: 1'b1
    };
  endtask

  task automatic set_fixed_memory(int unsigned latency);
    mem = '{
        min_latency: latency,
        max_latency: latency,
        ar_ready_pct: 100,
        r_valid_pct: 100,
        aw_ready_pct: 100,
        w_ready_pct: 100,
        b_min_latency: latency,
        b_max_latency: latency,
        reorder: 1'b0
    };
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  // distinct random indexes in random order, written little-endian as the list
  task automatic build_command(int unsigned slot, int unsigned trace_len, int unsigned count,
                               ref int unsigned indexes[$]);
    int unsigned pool[$];
    longint unsigned index_base;
    for (int unsigned i = 0; i < 2 * count + 3; i++) pool.push_back(i);
    pool.shuffle();
    indexes.delete();
    for (int unsigned k = 0; k < count; k++) indexes.push_back(pool[k]);

    index_mem.delete();
    written.delete();
    index_base = IndexArea + 64'(pick(0, 1023) * 4);
    for (int unsigned k = 0; k < count; k++) begin
      for (int b = 0; b < 4; b++) begin
        index_mem[index_base+64'(4*k+b)] = 8'(indexes[k] >> (8 * b));
      end
    end

    cur.slot       = RhSlotW'(slot);
    cur.index_base = RhAddrW'(index_base);
    cur.count      = RhCountW'(count);
    cur.trace_base = RhAddrW'(TraceArea + 64'(pick(0, 4095)));
    cur.trace_len  = RhTraceLenW'(trace_len);
    cur.out_base   = RhAddrW'(OutArea + 64'(pick(0, 4095)));
    out_lo         = 64'(cur.out_base);
    out_hi         = out_lo + 64'(count) * 64'(trace_len);
    data_seed      = $urandom;
  endtask

  task automatic start_command();
    trace_bursts      = 0;
    write_bursts_seen = 0;
    reports           = 0;
    kill_taken        = 1'b0;
    late_reads        = 0;
    late_writes       = 0;
    active            = 1'b1;
    first_w_cycle     = 0;
    last_w_cycle      = 0;
    w_beats           = 0;
    cmd_i       <= cur;
    cmd_valid_i <= 1'b1;
    do @(posedge clk_i); while (!cmd_ready_o);
    cmd_valid_i <= 1'b0;
  endtask

  task automatic wait_report(output bit ok);
    longint unsigned start = cycle;
    ok = 1'b0;
    while (reports == 0) begin
      @(posedge clk_i);
      if (cycle - start > Watchdog) begin
        fail("watchdog: no report");
        return;
      end
    end
    ok = 1'b1;
    active = 1'b0;
  endtask

  // every output byte against the trace it was copied from
  task automatic check_output(const ref int unsigned indexes[$]);
    longint unsigned len = 64'(cur.trace_len);
    int unsigned bad = 0;
    if (64'(written.num()) != 64'(cur.count) * len) begin
      fail($sformatf("%0d bytes written, expected %0d", written.num(), 64'(cur.count) * len));
    end
    for (int unsigned k = 0; k < cur.count; k++) begin
      longint unsigned src = 64'(cur.trace_base) + 64'(indexes[k]) * len;
      longint unsigned dst = out_lo + 64'(k) * len;
      for (longint unsigned j = 0; j < len; j++) begin
        byte unsigned expected = trace_byte(src + j);
        if (!written.exists(dst + j) || written[dst+j] != expected) begin
          if (bad < 4) begin
            fail($sformatf(
                 "trace %0d byte %0d at %h: got %h, expected %h",
                 k,
                 j,
                 dst + j,
                 written.exists(
                     dst + j
                 ) ? written[dst+j] : 8'hxx,
                 expected
                 ));
          end
          bad++;
        end
      end
    end
    if (bad != 0) fail($sformatf("%0d output bytes wrong", bad));
  endtask

  task automatic run_copy(int unsigned slot, int unsigned trace_len, int unsigned count,
                          int trace_offset = -1, int out_offset = -1);
    int unsigned indexes[$];
    bit ok;
    build_command(slot, trace_len, count, indexes);
    if (trace_offset >= 0) cur.trace_base = RhAddrW'(TraceArea + 64'(trace_offset));
    if (out_offset >= 0) begin
      cur.out_base = RhAddrW'(OutArea + 64'(out_offset));
      out_lo = 64'(cur.out_base);
      out_hi = out_lo + 64'(count) * 64'(trace_len);
    end
    start_command();
    wait_report(ok);
    if (!ok) return;
    if (last_report.status != StatusOk || last_report.slot != cur.slot) begin
      fail($sformatf(
           "len %0d count %0d: report status %h slot %0d",
           trace_len,
           count,
           last_report.status,
           last_report.slot
           ));
    end
    check_output(indexes);
  endtask

  task automatic run_error(string name, int trace_burst, bit index_burst, int write_burst,
                           logic [1:0] resp);
    int unsigned indexes[$];
    bit ok;
    logic [23:0] detail;
    build_command(1, 1023, 17, indexes);
    fail_trace_burst = trace_burst;
    fail_index       = index_burst;
    fail_write_burst = write_burst;
    start_command();
    wait_report(ok);
    fail_trace_burst = -1;
    fail_index       = 1'b0;
    fail_write_burst = -1;
    if (!ok) return;
    detail = 24'({4'd5, resp});
    if (last_report.status != StatusBusError || last_report.detail != detail) begin
      fail($sformatf("%s: report status %h detail %h", name, last_report.status, last_report.detail
           ));
    end
    wait_cycles(20);
    if (reports != 1) fail($sformatf("%s: %0d reports", name, reports));
    $display("lanes %0d: %s reported bus error %h", TbLanes, name, last_report.detail);
  endtask

  // latest of the fifth cycle after the accept, the third after the last response, and the
  // write data queue's depth plus three after the later of the kill and the last W beat
  function automatic longint unsigned quiet_bound();
    longint unsigned bound = take_cycle + 5;
    longint unsigned drop_from = kill_cycle > last_w_cycle ? kill_cycle : last_w_cycle;
    if (last_rsp_cycle + 3 > bound) bound = last_rsp_cycle + 3;
    if (drop_from + 4 * MaxBurstBeats + 3 > bound) bound = drop_from + 4 * MaxBurstBeats + 3;
    return bound;
  endfunction

  task automatic run_kill(int unsigned delay);
    int unsigned indexes[$];
    int unsigned quiet_count;
    longint unsigned start;
    longint unsigned bound;
    build_command(2, 65536, 17, indexes);
    quiet_count = quiets[2];
    start_command();
    wait_cycles(delay);
    if (reports != 0) fail("kill test finished before the kill");
    kill_valid_i <= 1'b1;
    kill_slot_i  <= 2'd2;
    @(posedge clk_i);
    kill_valid_i <= 1'b0;
    start = cycle;
    while (quiets[2] == quiet_count) begin
      @(posedge clk_i);
      if (cycle - start > Watchdog) begin
        fail("watchdog: no quiet after kill");
        return;
      end
    end
    wait_cycles(50);
    if (quiets[2] != quiet_count + 1) fail("more than one quiet for one kill");
    if (reports != 0) fail("report after a kill");
    if (delay > 1000 && written.num() == 0) fail("kill came before any output was written");
    bound = quiet_bound();
    if (quiet_cycle[2] > bound) begin
      fail($sformatf(
           "quiet %0d cycles after the kill and %0d after the last response",
           quiet_cycle[2] - kill_cycle,
           quiet_cycle[2] - last_rsp_cycle
           ));
    end
    $display(
        "lanes %0d: kill after %0d cycles, quiet after %0d, %0d after the last response, %0d read bursts, %0d bytes written",
        TbLanes, delay, quiet_cycle[2] - kill_cycle, quiet_cycle[2] - last_rsp_cycle, trace_bursts,
        written.num());
    active = 1'b0;
  endtask

  // a kill while a read and a write request wait with their ready low over the kill's cycle and
  // the next; both stay up, are taken later and are answered before the quiet
  task automatic run_kill_stalled();
    int unsigned indexes[$];
    int unsigned quiet_count;
    longint unsigned start;
    longint unsigned bound;
    build_command(2, 65536, 17, indexes);
    quiet_count = quiets[2];
    start_command();
    wait_cycles(500);
    mem.ar_ready_pct = 0;
    mem.aw_ready_pct = 0;
    wait_cycles(2);
    start = cycle;
    while (!(rd_req_valid_o && wr_req_valid_o)) begin
      @(posedge clk_i);
      if (cycle - start > 20_000) begin
        fail("stalled kill: no read and write request presented together");
        set_random_memory();
        return;
      end
    end
    kill_valid_i <= 1'b1;
    kill_slot_i  <= 2'd2;
    @(posedge clk_i);
    kill_valid_i <= 1'b0;
    wait_cycles(10);
    set_random_memory();
    start = cycle;
    while (quiets[2] == quiet_count) begin
      @(posedge clk_i);
      if (cycle - start > Watchdog) begin
        fail("watchdog: no quiet after a stalled kill");
        return;
      end
    end
    wait_cycles(50);
    if (quiets[2] != quiet_count + 1) fail("more than one quiet for one stalled kill");
    if (reports != 0) fail("report after a stalled kill");
    if (late_reads != 1 || late_writes != 1) begin
      fail($sformatf(
           "stalled kill: %0d reads and %0d writes taken after the kill, expected 1 each",
           late_reads,
           late_writes
           ));
    end
    bound = quiet_bound();
    if (quiet_cycle[2] > bound) begin
      fail($sformatf(
           "stalled kill: quiet %0d cycles after the kill and %0d after the last response",
           quiet_cycle[2] - kill_cycle,
           quiet_cycle[2] - last_rsp_cycle
           ));
    end
    $display("lanes %0d: stalled kill, quiet after %0d, %0d after the last response", TbLanes,
             quiet_cycle[2] - kill_cycle, quiet_cycle[2] - last_rsp_cycle);
    active = 1'b0;
  endtask

  // a kill of another slot is answered at once and leaves the command alone
  task automatic run_foreign_kill();
    int unsigned indexes[$];
    int unsigned quiet_count;
    longint unsigned killed_at;
    bit ok;
    build_command(0, 1023, 17, indexes);
    quiet_count = quiets[1];
    start_command();
    wait_cycles(300);
    kill_valid_i <= 1'b1;
    kill_slot_i  <= 2'd1;
    @(posedge clk_i);
    killed_at = cycle;
    kill_valid_i <= 1'b0;
    wait_cycles(10);
    if (quiets[1] != quiet_count + 1) fail("kill of another slot not answered by one quiet");
    if (quiet_cycle[1] != killed_at + 2) begin
      fail($sformatf("kill of another slot answered after %0d cycles", quiet_cycle[1] - killed_at));
    end
    wait_report(ok);
    if (!ok) return;
    if (last_report.status != StatusOk) fail("command disturbed by a kill of another slot");
    check_output(indexes);
  endtask

  // a kill in the cycle the command is accepted
  task automatic run_kill_at_accept();
    int unsigned indexes[$];
    int unsigned quiet_count;
    longint unsigned taken_at;
    build_command(3, 4097, 17, indexes);
    quiet_count  = quiets[3];
    trace_bursts = 0;
    reports      = 0;
    kill_taken   = 1'b0;
    active       = 1'b1;
    cmd_i        <= cur;
    cmd_valid_i  <= 1'b1;
    kill_valid_i <= 1'b1;
    kill_slot_i  <= 2'd3;
    do @(posedge clk_i); while (!cmd_ready_o);
    taken_at = cycle;
    cmd_valid_i  <= 1'b0;
    kill_valid_i <= 1'b0;
    wait_cycles(100);
    if (quiets[3] != quiet_count + 1) fail("kill at accept not answered by one quiet");
    if (quiet_cycle[3] != taken_at + 5) begin
      fail($sformatf(
           "kill at accept answered %0d cycles after the accept", quiet_cycle[3] - taken_at));
    end
    if (reports != 0) fail("report after a kill at accept");
    if (trace_bursts != 0) fail("reads after a kill at accept");
    active = 1'b0;
  endtask

  // a second kill lands two cycles before the quiet of a killed command, one cycle before, in its
  // cycle or one cycle after, for the same slot and for an idle one; the first run measures the
  // quiet cycle
  task automatic run_kill_at_quiet();
    int unsigned indexes[$];
    int unsigned delay;
    delay = 0;
    set_fixed_memory(20);
    build_command(2, 1023, 4, indexes);
    for (int run = 0; run < 9; run++) begin
      int              offset;
      int unsigned     other_slot;
      int unsigned     quiets_before[RhSlots];
      longint unsigned first_kill;
      longint unsigned quiet_at;
      longint unsigned second_kill;
      longint unsigned start;
      offset        = (run + 3) % 4 - 2;
      other_slot    = run >= 5 ? 3 : 2;
      quiets_before = quiets;
      written.delete();
      start_command();
      wait_cycles(30);
      kill_valid_i <= 1'b1;
      kill_slot_i  <= 2'd2;
      @(posedge clk_i);
      first_kill = cycle;
      kill_valid_i <= 1'b0;
      quiet_at    = first_kill + longint'(delay);
      second_kill = quiet_at + longint'(offset);
      if (run > 0) begin
        repeat (int'(delay) + offset - 1) @(posedge clk_i);
        kill_valid_i <= 1'b1;
        kill_slot_i  <= RhSlotW'(other_slot);
        @(posedge clk_i);
        kill_valid_i <= 1'b0;
      end
      wait_cycles(2);
      start = cycle;
      while (quiet_owed[2] || quiet_owed[other_slot] || kill_last[2] || kill_last[other_slot]) begin
        @(posedge clk_i);
        if (cycle - start > Watchdog) begin
          fail("watchdog: kill around the quiet never answered");
          return;
        end
      end
      wait_cycles(20);
      if (reports != 0) fail("report after a kill");
      if (run == 0) begin
        delay = int'(quiet_cycle[2] - first_kill);
        if (delay < 2) fail($sformatf("quiet %0d cycles after the kill", delay));
      end else if (other_slot == 2) begin
        // a kill two cycles before the quiet shares it, a later one gets its own two cycles later
        automatic int unsigned gained = quiets[2] - quiets_before[2];
        automatic int unsigned want = offset < -1 ? 1 : 2;
        if (gained != want || quiet_log[2][quiets_before[2]] != quiet_at ||
            (want == 2 && quiet_log[2][quiets_before[2]+1] != second_kill + 2)) begin
          fail($sformatf(
               "second kill at offset %0d: %0d quiet pulses, the last %0d cycles after the first kill",
               offset,
               gained,
               quiet_cycle[2] - first_kill
               ));
        end
      end else begin
        // the idle slot is quiet two cycles after its kill, or one later behind the lower slot
        automatic longint unsigned other_at = second_kill + 2;
        if (other_at == quiet_at) other_at++;
        if (quiets[2] != quiets_before[2] + 1 || quiet_cycle[2] != quiet_at ||
            quiets[other_slot] != quiets_before[other_slot] + 1 ||
            quiet_cycle[other_slot] != other_at) begin
          fail($sformatf(
               "kill of slot %0d at offset %0d: quiet of slot 2 at %0d and of slot %0d at %0d cycles after the first kill",
               other_slot,
               offset,
               quiet_cycle[2] - first_kill,
               other_slot,
               quiet_cycle[other_slot] - first_kill
               ));
        end
      end
      active = 1'b0;
    end
    set_random_memory();
  endtask

  task automatic run_idle_kill();
    int unsigned quiet_count = quiets[3];
    longint unsigned killed_at;
    kill_valid_i <= 1'b1;
    kill_slot_i  <= 2'd3;
    @(posedge clk_i);
    killed_at = cycle;
    kill_valid_i <= 1'b0;
    wait_cycles(10);
    if (quiets[3] != quiet_count + 1) fail("kill of an idle slot not answered by one quiet");
    if (quiet_cycle[3] != killed_at + 2) begin
      fail($sformatf("kill of an idle slot answered after %0d cycles", quiet_cycle[3] - killed_at));
    end
  endtask

  // reset in mid-command, with the next command offered from the first cycle after it
  task automatic run_reset();
    int unsigned indexes[$];
    longint unsigned start;
    bit ok;
    build_command(1, 65536, 2, indexes);
    start_command();
    wait_cycles(1200);
    if (reports != 0) fail("reset test finished before the reset");
    $display("lanes %0d: reset after 1200 cycles, %0d bytes written", TbLanes, written.num());
    @(negedge clk_i);
    rst_ni = 1'b0;
    active = 1'b0;
    wait_cycles(4);
    build_command(0, 4097, 17, indexes);
    trace_bursts      = 0;
    write_bursts_seen = 0;
    reports           = 0;
    kill_taken        = 1'b0;
    cmd_i       <= cur;
    cmd_valid_i <= 1'b1;
    @(negedge clk_i);
    rst_ni = 1'b1;
    active = 1'b1;
    start  = cycle;
    do @(posedge clk_i); while (!cmd_ready_o);
    cmd_valid_i <= 1'b0;
    if (cycle - start > 2) fail($sformatf("command after reset waited %0d cycles", cycle - start));
    wait_report(ok);
    if (!ok) return;
    if (last_report.status != StatusOk) fail("command after reset failed");
    check_output(indexes);
  endtask

  task automatic run_rate();
    int unsigned indexes[$];
    longint unsigned start;
    longint unsigned total;
    longint unsigned bytes;
    real overall;
    real steady;
    bit ok;
    set_fixed_memory(200);
    build_command(0, 4097, 64, indexes);
    start = cycle;
    start_command();
    wait_report(ok);
    if (!ok) return;
    total   = cycle - start;
    bytes   = 64'(cur.count) * 64'(cur.trace_len);
    overall = real'(bytes) / real'(total);
    steady  = real'(w_beats * BeatBytes) / real'(last_w_cycle - first_w_cycle + 1);
    check_output(indexes);
    $display("lanes %0d: gather rate, trace_len 4097, 64 traces, read latency 200", TbLanes);
    $display("lanes %0d:   command %0d cycles, %0.2f bytes/cycle of %0d (%0.1f%%)", TbLanes, total,
             overall, BeatBytes, 100.0 * overall / BeatBytes);
    $display("lanes %0d:   write phase %0.2f bytes/cycle of %0d (%0.1f%%) incl. strobed-off lanes",
             TbLanes, steady, BeatBytes, 100.0 * steady / BeatBytes);
  endtask

  initial begin
    automatic int unsigned lens  [7] = '{240, 241, 255, 256, 1023, 4097, 65536};
    automatic int unsigned counts[3] = '{1, 2, 17};
    errors              = 0;
    cycle               = 0;
    active              = 1'b0;
    kill_taken          = 1'b0;
    fail_trace_burst    = -1;
    fail_index          = 1'b0;
    fail_write_burst    = -1;
    reads_in_flight     = 0;
    max_reads_in_flight = 0;
    writes_in_flight    = 0;
    for (int s = 0; s < RhSlots; s++) quiets[s] = 0;
    cmd_valid_i  = 1'b0;
    cmd_i        = '0;
    kill_valid_i = 1'b0;
    kill_slot_i  = '0;
    rd_data_i    = '0;
    rd_rsp_i     = '0;
    wr_rsp_i     = '0;
    set_random_memory();
    // a real falling edge before the first clock edge starts the asynchronous reset
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    wait_cycles(5);
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_cycles(3);

    // copies
    foreach (lens[l]) begin
      foreach (counts[c]) begin
        run_copy(l % RhSlots, lens[l], counts[c]);
      end
    end
    $display("lanes %0d: %0d copies done, at most %0d read bursts in flight", TbLanes, $size(lens)
             * $size(counts), max_reads_in_flight);

    // aligned ends, and equal offsets that need no rotation
    run_copy(1, 256, 17, 0, 0);
    run_copy(2, 1024, 2, 0, BeatBytes);
    run_copy(3, 241, 17, 5, BeatBytes + 5);

    // index list refills while every read burst is in flight
    mem.min_latency = 100;
    mem.max_latency = 400;
    max_reads_in_flight = 0;
    run_copy(3, 240, 700);
    if (max_reads_in_flight != RhRdBursts) begin
      fail($sformatf("long list reached %0d read bursts in flight", max_reads_in_flight));
    end
    set_random_memory();

    // errors
    run_error("trace read error", 5, 1'b0, -1, AxiRespSlverr);
    run_error("index read error", -1, 1'b1, -1, AxiRespDecerr);
    run_error("write error", -1, 1'b0, 3, AxiRespSlverr);
    run_copy(0, 241, 17);

    // kill in mid-command, then new commands
    run_idle_kill();
    run_kill(3000);
    run_copy(1, 4097, 17);
    run_kill(40);
    run_copy(2, 255, 17);
    run_kill_stalled();
    run_copy(1, 1023, 17);
    run_foreign_kill();
    run_kill_at_accept();
    run_copy(3, 256, 2);
    run_kill_at_quiet();
    run_copy(0, 240, 2);

    // reset under traffic
    run_reset();

    // rate
    run_rate();

    if (errors == 0) begin
      $display("PASS tb_rh_gather lanes %0d, %0d cycles", TbLanes, cycle);
    end else begin
      $display("FAIL tb_rh_gather lanes %0d: %0d errors", TbLanes, errors);
    end
    $finish;
  end

  // cycle watchdog for the whole run
  initial begin
    wait_cycles(20_000_000);
    $display("FAIL tb_rh_gather lanes %0d: global watchdog", TbLanes);
    $finish;
  end

endmodule
