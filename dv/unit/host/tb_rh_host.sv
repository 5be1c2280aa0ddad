`include "rh_axi_typedef.svh"

module tb_rh_host
  import rh_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    parameter int unsigned Seed  = 1
);

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: Lanes, max_key: 40};
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned Watchdog = 20_000;

  // register offsets as the interface specification lists them
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrConfig = 12'h008;
  localparam logic [11:0] AddrCtrl = 12'h010;
  localparam logic [11:0] AddrStatus = 12'h014;
  localparam logic [11:0] AddrIrqStatus = 12'h018;
  localparam logic [11:0] AddrIrqEnable = 12'h01C;
  localparam logic [11:0] AddrAbort = 12'h020;
  localparam logic [11:0] AddrGlobal = 12'h024;
  localparam logic [11:0] AddrHring = 12'h040;
  localparam logic [11:0] AddrNring = 12'h060;
  localparam logic [11:0] AddrCring = 12'h080;
  localparam logic [11:0] AddrPerfCycles = 12'h0C0;
  localparam logic [11:0] AddrPerfJobs = 12'h0C4;
  localparam logic [11:0] AddrPerfRecords = 12'h0C8;
  localparam logic [11:0] AddrPerfWrIdle = 12'h0CC;
  localparam logic [11:0] OffBaseLo = 12'h0;
  localparam logic [11:0] OffBaseHi = 12'h4;
  localparam logic [11:0] OffSize = 12'h8;
  localparam logic [11:0] OffHead = 12'hC;
  localparam logic [11:0] OffTail = 12'h10;

  `RH_AXIL_TYPEDEF(axil, 12)

  typedef logic [BeatBits-1:0] beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always #1 clk = !clk;

  axil_req_t                   reg_req;
  axil_rsp_t                   reg_rsp;
  logic                        irq;
  logic                        rd_req_valid;
  logic                        rd_req_ready;
  rh_mem_req_t                 rd_req;
  logic                        rd_rsp_valid;
  rh_rd_rsp_t                  rd_rsp;
  beat_t                       rd_data;
  logic                        wr_req_valid;
  logic                        wr_req_ready;
  rh_mem_req_t                 wr_req;
  logic                        wr_data_valid;
  logic                        wr_data_ready;
  beat_t                       wr_data;
  logic        [BeatBytes-1:0] wr_strb;
  logic                        wr_last;
  logic                        wr_rsp_valid;
  rh_wr_rsp_t                  wr_rsp;
  logic                        desc_valid;
  logic                        desc_ready;
  rh_desc_t                    desc;
  logic                        slot_free;
  logic                        cpl_valid;
  logic                        cpl_ready;
  rh_cpl_t                     cpl;
  logic                        abort_valid;
  logic        [         31:0] abort_tag;
  logic                        abort_miss;
  rh_global_t                  global_settings;
  logic        [  RhSlots-1:0] slots_busy;
  logic                        mem_idle;
  logic        [          7:0] perf_records;
  logic                        perf_wr_idle;

  rh_host #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) i_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .irq_o          (irq),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_i       (rd_rsp),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .wr_strb_o      (wr_strb),
      .wr_data_last_o (wr_last),
      .wr_rsp_valid_i (wr_rsp_valid),
      .wr_rsp_i       (wr_rsp),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .slot_free_i    (slot_free),
      .cpl_valid_i    (cpl_valid),
      .cpl_ready_o    (cpl_ready),
      .cpl_i          (cpl),
      .abort_valid_o  (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_miss_i   (abort_miss),
      .global_o       (global_settings),
      .slots_busy_i   (slots_busy),
      .mem_idle_i     (mem_idle),
      .perf_records_i (perf_records),
      .perf_wr_idle_i (perf_wr_idle)
  );

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  task automatic expect_eq(string what, longint got, longint expected);
    checks++;
    if (got != expected) fail($sformatf("%s is %h, expected %h", what, got, expected));
  endtask

  // memory seen by the two clients
  logic   [7:0] mem            [longint];
  int           rd_error_at    [longint];
  int           wr_error_at    [longint];
  longint       rd_addrs       [$];
  int           wr_errors_sent;

  function automatic logic [7:0] pattern(longint addr);
    logic [63:0] a;
    a = addr * 64'h9E37_79B9_7F4A_7C15;
    return a[55:48];
  endfunction

  function automatic logic [7:0] mem_byte(longint addr);
    return mem.exists(addr) ? mem[addr] : pattern(addr);
  endfunction

  function automatic longint mem_le(longint addr, int bytes);
    longint v;
    v = 0;
    for (int i = bytes - 1; i >= 0; i--) v = (v << 8) | longint'(mem_byte(addr + i));
    return v;
  endfunction

  // descriptor fields at the offsets of the interface specification
  function automatic rh_desc_t model_desc(longint addr);
    rh_desc_t d;
    d                = '0;
    d.tag            = 32'(mem_le(addr + 'h00, 4));
    d.flags          = 32'(mem_le(addr + 'h04, 4));
    d.count          = 32'(mem_le(addr + 'h08, 4));
    d.field_count    = 8'(mem_le(addr + 'h0C, 1));
    d.run_log2       = 8'(mem_le(addr + 'h0D, 1));
    d.hdr_base       = 48'(mem_le(addr + 'h10, 8));
    d.hdr_stride     = 32'(mem_le(addr + 'h18, 4));
    d.trace_len      = 32'(mem_le(addr + 'h1C, 4));
    d.trace_base     = 48'(mem_le(addr + 'h20, 8));
    d.scratch_base   = 48'(mem_le(addr + 'h28, 8));
    d.scratch_size   = 48'(mem_le(addr + 'h30, 8));
    d.index_base     = 48'(mem_le(addr + 'h38, 8));
    d.trace_out_base = 48'(mem_le(addr + 'h40, 8));
    for (int f = 0; f < 8; f++) d.fields[f] = 32'(mem_le(addr + 'h48 + 4 * f, 4));
    return d;
  endfunction

  task automatic fill_desc(longint addr, logic [31:0] tag);
    for (int i = 0; i < 128; i++) mem[addr+i] = 8'($urandom);
    for (int i = 0; i < 4; i++) mem[addr+i] = tag[i*8+:8];
  endtask

  // GLOBAL as the interface specification defines it: the register changes at the edge that
  // raises BVALID, and a job takes the value standing in the cycle its descriptor is accepted
  rh_global_t        global_model;
  bit                global_write_open;
  rh_global_t        global_write_value;
  logic              b_valid_prev;
  rh_global_t        global_expected     [$];
  rh_global_t        global_got          [$];
  longint            global_change_cycle;
  longint            accept_cycle;
  int                global_same_cycle;
  int                global_edge_after;
  int                global_edge_before;

  // register port, driven at the falling edge and observed at the rising edge
  logic              aw_hs;
  logic              w_hs;
  logic              b_hs;
  logic              ar_hs;
  logic              r_hs;
  logic       [31:0] r_seen;
  logic       [ 1:0] b_seen;
  longint            ar_cycle;
  longint            r_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    aw_hs <= reg_req.aw_valid && reg_rsp.aw_ready;
    w_hs  <= reg_req.w_valid && reg_rsp.w_ready;
    b_hs  <= reg_req.b_ready && reg_rsp.b_valid;
    ar_hs <= reg_req.ar_valid && reg_rsp.ar_ready;
    r_hs  <= reg_req.r_ready && reg_rsp.r_valid;
    if (reg_req.r_ready && reg_rsp.r_valid) begin
      r_seen <= reg_rsp.r_data;
      if (reg_rsp.r_resp != 2'b00) fail("register read response not OKAY");
    end
    if (reg_req.b_ready && reg_rsp.b_valid) b_seen <= reg_rsp.b_resp;
    if (reg_req.ar_valid && reg_rsp.ar_ready) ar_cycle <= cycle;
    if (reg_req.r_ready && reg_rsp.r_valid) r_cycle <= cycle;
  end

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    bit aw_done;
    bit w_done;
    int wait_count;
    aw_done = 1'b0;
    w_done = 1'b0;
    wait_count = 0;
    reg_req.aw_valid = 1'b1;
    reg_req.aw.addr = addr;
    reg_req.w_valid = 1'b1;
    reg_req.w.data = data;
    if (addr == AddrGlobal) begin
      global_write_open  = 1'b1;
      global_write_value = '{check_enable: data[0], run_cap_log2: data[12:8]};
    end
    reg_req.w.strb  = 4'($urandom);
    reg_req.b_ready = 1'b1;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      if (aw_hs) begin
        aw_done = 1'b1;
        reg_req.aw_valid = 1'b0;
      end
      if (w_hs) begin
        w_done = 1'b1;
        reg_req.w_valid = 1'b0;
      end
      if (++wait_count > 100) begin
        fail($sformatf("register write %h not accepted", addr));
        return;
      end
    end
    while (!b_hs) begin
      @(negedge clk);
      if (++wait_count > 200) begin
        fail($sformatf("register write %h got no response", addr));
        return;
      end
    end
    if (b_seen != 2'b00) fail("register write response not OKAY");
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    int wait_count;
    wait_count = 0;
    reg_req.ar_valid = 1'b1;
    reg_req.ar.addr = addr;
    reg_req.r_ready = 1'b1;
    do begin
      @(negedge clk);
      if (++wait_count > 100) begin
        fail($sformatf("register read %h not accepted", addr));
        data = 'x;
        return;
      end
    end while (!ar_hs);
    reg_req.ar_valid = 1'b0;
    while (!r_hs) begin
      @(negedge clk);
      if (++wait_count > 200) begin
        fail($sformatf("register read %h got no data", addr));
        data = 'x;
        return;
      end
    end
    data = r_seen;
  endtask

  task automatic reg_check(string name, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] value;
    reg_read(addr, value);
    expect_eq(name, longint'(value), longint'(expected));
  endtask

  // descriptor read client: random latency and gaps, SLVERR where injected
  rh_mem_req_t rd_open;
  bit          rd_busy;
  int          rd_beat;
  int          rd_wait;
  bit          rd_fail_burst;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_busy = 1'b0;
    end else begin
      rd_rsp_valid <= 1'b0;
      if (rd_req_valid && rd_req_ready) begin
        if (rd_busy) fail("second descriptor read while one is open");
        rd_open = rd_req;
        rd_busy = 1'b1;
        rd_beat = 0;
        rd_wait = $urandom_range(1, 30);
        rd_addrs.push_back(longint'(rd_req.addr));
        rd_fail_burst = rd_error_at.exists(longint'(rd_req.addr));
        expect_eq("descriptor read slot", longint'(rd_req.slot), 0);
        expect_eq("descriptor read length", longint'(rd_req.len), 128 / BeatBytes - 1);
        if (rd_req.addr[6:0] != '0) fail("descriptor read not 128-byte aligned");
      end
      rd_req_ready <= !rd_busy && $urandom_range(0, 2) != 0;
      if (rd_busy) begin
        if (rd_wait != 0) begin
          rd_wait--;
        end else if ($urandom_range(0, 3) != 0) begin
          beat_t data;
          logic [1:0] resp;
          logic last;
          for (int k = 0; k < BeatBytes; k++)
          data[k*8+:8] = mem_byte(longint'(rd_open.addr) + longint'(rd_beat * BeatBytes + k));
          last = rd_beat == int'(rd_open.len);
          resp = rd_fail_burst && last ? AxiRespSlverr : AxiRespOkay;
          rd_rsp_valid <= 1'b1;
          rd_rsp <= '{tag: rd_open.tag, resp: resp, last: last};
          rd_data <= data;
          if (last) rd_busy = 1'b0;
          rd_beat++;
        end
      end
    end
  end

  // completion write client: whole-burst requests, exact strobes applied, injected SLVERR
  rh_mem_req_t       wr_open;
  bit                wr_have_req;
  bit                wr_have_data;
  int                wr_wait;
  logic        [1:0] wr_resp_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_rsp_valid  <= 1'b0;
      wr_have_req  = 1'b0;
      wr_have_data = 1'b0;
    end else begin
      wr_rsp_valid <= 1'b0;
      if (wr_req_valid && wr_req_ready) begin
        wr_open = wr_req;
        wr_have_req = 1'b1;
        expect_eq("completion write slot", longint'(wr_req.slot), 0);
        expect_eq("completion write length", longint'(wr_req.len), 0);
        if (wr_req.addr % BeatBytes != 0) fail("completion write not beat aligned");
      end
      if (wr_data_valid && wr_data_ready) begin
        if (!wr_have_req) fail("completion data before its request");
        if (!wr_last) fail("completion data beat without last");
        wr_have_data = 1'b1;
        wr_wait = $urandom_range(1, 20);
        if (wr_error_at.exists(
                longint'(wr_open.addr)
            ) && wr_error_at[longint'(wr_open.addr)] > 0) begin
          wr_error_at[longint'(wr_open.addr)]--;
          wr_resp_pending = AxiRespSlverr;
          wr_errors_sent++;
        end else begin
          wr_resp_pending = AxiRespOkay;
          for (int k = 0; k < BeatBytes; k++)
          if (wr_strb[k]) mem[longint'(wr_open.addr)+k] = wr_data[k*8+:8];
        end
      end
      wr_req_ready  <= !wr_have_req && $urandom_range(0, 2) != 0;
      wr_data_ready <= wr_have_req && !wr_have_data && $urandom_range(0, 2) != 0;
      if (wr_have_data) begin
        if (wr_wait != 0) begin
          wr_wait--;
        end else begin
          wr_rsp_valid <= 1'b1;
          wr_rsp <= '{tag: wr_open.tag, resp: wr_resp_pending};
          wr_have_req  = 1'b0;
          wr_have_data = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      global_model = '{check_enable: 1'b1, run_cap_log2: 5'd0};
      global_write_open = 1'b0;
      b_valid_prev <= 1'b0;
      global_expected.delete();
    end else begin
      b_valid_prev <= reg_rsp.b_valid;
      if (reg_rsp.b_valid && !b_valid_prev && global_write_open) begin
        global_model = global_write_value;
        global_write_open = 1'b0;
        global_change_cycle = cycle;
        if (cycle == accept_cycle + 1) global_edge_after++;
      end
      if (global_settings !== global_model) begin
        fail($sformatf("GLOBAL output %h, the register holds %h", global_settings, global_model));
      end
      if (desc_valid && desc_ready) begin
        global_expected.push_back(global_model);
        accept_cycle = cycle;
        if (global_change_cycle == cycle) global_same_cycle++;
        if (global_change_cycle == cycle - 1) global_edge_before++;
      end
    end
  end

  // job sequencer side
  rh_desc_t        desc_got     [$];
  bit              desc_hold;
  rh_cpl_t         cpl_todo     [$];
  rh_cpl_t         cpl_taken    [$];
  int              abort_pulses;
  logic     [31:0] abort_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_ready <= 1'b0;
      cpl_valid  <= 1'b0;
      global_got.delete();
    end else begin
      if (desc_valid && desc_ready) begin
        desc_got.push_back(desc);
        global_got.push_back(global_settings);
      end
      desc_ready <= !desc_hold && $urandom_range(0, 2) != 0;
      if (cpl_valid && cpl_ready) cpl_taken.push_back(cpl_todo.pop_front());
      cpl_valid <= cpl_todo.size() != 0;
      cpl       <= cpl_todo.size() != 0 ? cpl_todo[0] : '0;
      if (abort_valid) begin
        abort_pulses++;
        abort_last = abort_tag;
      end
    end
  end

  // nothing handshakes while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reg_rsp.aw_ready || reg_rsp.w_ready || reg_rsp.b_valid || reg_rsp.ar_ready ||
          reg_rsp.r_valid || rd_req_valid || wr_req_valid || wr_data_valid || desc_valid ||
          cpl_ready || abort_valid || irq)
        fail("host output high in reset");
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_desc(int n);
    int count;
    count = 0;
    while (desc_got.size() < n) begin
      @(negedge clk);
      if (++count > Watchdog) begin
        fail($sformatf("watchdog: %0d of %0d descriptors arrived", desc_got.size(), n));
        return;
      end
    end
  endtask

  task automatic check_desc(string name, longint addr);
    rh_desc_t expected;
    rh_desc_t got;
    expected = model_desc(addr);
    if (desc_got.size() == 0) begin
      fail($sformatf("%s: descriptor missing", name));
      return;
    end
    got = desc_got.pop_front();
    checks++;
    if (got !== expected)
      fail($sformatf("%s: descriptor %h differs from memory at %h", name, got.tag, addr));
    if (global_expected.size() == 0 || global_got.size() == 0) begin
      fail($sformatf("%s: no GLOBAL value for descriptor %h", name, got.tag));
      return;
    end
    checks++;
    if (global_got[0] !== global_expected[0]) begin
      fail($sformatf(
           "%s: descriptor %h took GLOBAL %h, expected %h",
           name,
           got.tag,
           global_got[0],
           global_expected[0]
           ));
    end
    void'(global_got.pop_front());
    void'(global_expected.pop_front());
  endtask

  function automatic logic [255:0] model_entry(rh_cpl_t c);
    logic [255:0] e;
    e         = '0;
    e[31:0]   = c.tag;
    e[39:32]  = c.status;
    e[63:40]  = c.detail;
    e[95:64]  = c.count;
    e[127:96] = c.checksum;
    return e;
  endfunction

  task automatic ring_setup(logic [11:0] ring, longint base, int size_log2, int head, int tail);
    reg_write(ring + OffBaseLo, 32'(base));
    reg_write(ring + OffBaseHi, 32'(base >> 32));
    reg_write(ring + OffSize, 32'(size_log2));
    reg_write(ring + OffHead, 32'(head));
    reg_write(ring + OffTail, 32'(tail));
  endtask

  task automatic wait_quiet(string name);
    int count;
    logic [31:0] status;
    count = 0;
    do begin
      reg_read(AddrStatus, status);
      if (++count > 200) begin
        fail($sformatf("%s: host never went idle", name));
        return;
      end
    end while (!status[0]);
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] value2;
    longint hbase;
    longint nbase;
    longint cbase;
    longint records_sum;
    longint idle_sum;
    int sent;
    longint head_reads[$][3];
    logic [31:0] size_values[4];
    int seen;
    int guard;

    void'($urandom(Seed));
    reg_req             = '0;
    slot_free           = 1'b0;
    abort_miss          = 1'b0;
    slots_busy          = '0;
    mem_idle            = 1'b1;
    perf_records        = '0;
    perf_wr_idle        = 1'b0;
    abort_pulses        = 0;
    desc_hold           = 1'b0;
    global_change_cycle = -10;
    accept_cycle        = -10;
    global_same_cycle   = 0;
    global_edge_after   = 0;
    global_edge_before  = 0;
    wr_errors_sent      = 0;

    wait_cycles(4);
    // a read that starts in the first cycle after reset
    reg_req.ar_valid = 1'b1;
    reg_req.ar.addr = AddrId;
    rst_n = 1'b1;
    reg_check("ID in the first cycle after reset", AddrId, 32'h5248_4D53);

    // reset values
    reg_check("VERSION", AddrVersion, 32'h0001_0000);
    reg_check("CONFIG", AddrConfig,
              32'(Cfg.fan_in) | (32'(Cfg.lanes) << 8) | (32'(Cfg.max_key) << 16));
    reg_check("CTRL", AddrCtrl, 0);
    reg_check("STATUS", AddrStatus, 1);
    reg_check("IRQ_STATUS", AddrIrqStatus, 0);
    reg_check("IRQ_ENABLE", AddrIrqEnable, 0);
    reg_check("GLOBAL", AddrGlobal, 1);
    for (int r = 0; r < 3; r++) begin
      logic [11:0] ring;
      ring = r == 0 ? AddrHring : r == 1 ? AddrNring : AddrCring;
      for (int o = 0; o < 5; o++)
      reg_check($sformatf("ring %0d register %0d", r, o), ring + 12'(4 * o), 0);
    end
    reg_check("PERF_JOBS", AddrPerfJobs, 0);
    reg_check("PERF_RECORDS", AddrPerfRecords, 0);
    reg_check("PERF_WR_IDLE", AddrPerfWrIdle, 0);
    reg_check("undefined 0x00C", 12'h00C, 0);
    reg_check("undefined 0x100", 12'h100, 0);
    reg_check("undefined 0xFFC", 12'hFFC, 0);
    reg_write(12'h100, 32'hFFFF_FFFF);
    reg_check("undefined 0x100 after a write", 12'h100, 0);

    // free-running cycle counter, exact over a known interval
    reg_read(AddrPerfCycles, value);
    hbase = ar_cycle;
    wait_cycles($urandom_range(3, 40));
    reg_read(AddrPerfCycles, value2);
    expect_eq("PERF_CYCLES interval", longint'(value2 - value), ar_cycle - hbase);

    // global settings
    reg_write(AddrGlobal, 32'hFFFF_FF00);
    reg_check("GLOBAL reserved bits", AddrGlobal, 32'h0000_1F00);
    reg_write(AddrGlobal, 32'h0000_0A01);
    reg_check("GLOBAL", AddrGlobal, 32'h0000_0A01);

    // rw1c interrupt status and the level interrupt
    @(negedge clk) abort_miss = 1'b1;
    @(negedge clk) abort_miss = 1'b0;
    reg_check("IRQ_STATUS after a missed abort", AddrIrqStatus, 4);
    expect_eq("irq while disabled", longint'(irq), 0);
    reg_write(AddrIrqEnable, 32'hFFFF_FFFF);
    reg_check("IRQ_ENABLE reserved bits", AddrIrqEnable, 15);
    wait_cycles(1);
    expect_eq("irq while enabled", longint'(irq), 1);
    reg_write(AddrIrqStatus, 3);
    reg_check("IRQ_STATUS after clearing other bits", AddrIrqStatus, 4);
    reg_write(AddrIrqStatus, 4);
    reg_check("IRQ_STATUS after clearing", AddrIrqStatus, 0);
    wait_cycles(1);
    expect_eq("irq after clearing", longint'(irq), 0);

    // abort pulse
    reg_write(AddrAbort, 32'h1234_5678);
    wait_cycles(2);
    expect_eq("abort pulses", abort_pulses, 1);
    expect_eq("abort tag", longint'(abort_last), 32'h1234_5678);
    reg_write(AddrAbort, 32'h0000_0007);
    wait_cycles(2);
    expect_eq("abort pulses", abort_pulses, 2);
    expect_eq("abort tag", longint'(abort_last), 7);

    // ring registers take writes only while their ring is disabled
    hbase = 64'h0000_1234_0001_0000;
    nbase = 64'h0000_0000_0002_0000;
    cbase = 64'h0000_0000_0003_0000 + 32;
    reg_write(AddrHring + OffBaseLo, 32'hFFFF_FFFF);
    reg_check("HRING_BASE_LO alignment", AddrHring + OffBaseLo, 32'hFFFF_FF80);
    reg_write(AddrCring + OffBaseLo, 32'hFFFF_FFFF);
    reg_check("CRING_BASE_LO alignment", AddrCring + OffBaseLo, 32'hFFFF_FFE0);
    ring_setup(AddrHring, hbase, 2, 2, 2);
    ring_setup(AddrNring, nbase, 3, 6, 6);
    ring_setup(AddrCring, cbase, 2, 0, 0);
    reg_check("HRING_BASE_HI", AddrHring + OffBaseHi, 32'h1234);
    reg_write(AddrCtrl, 7);
    reg_check("CTRL", AddrCtrl, 7);
    for (int r = 0; r < 3; r++) begin
      logic [11:0] ring;
      ring = r == 0 ? AddrHring : r == 1 ? AddrNring : AddrCring;
      reg_write(ring + OffBaseLo, 32'h0BAD_0000);
      reg_write(ring + OffSize, 5);
    end
    reg_write(AddrHring + OffHead, 3);
    reg_write(AddrNring + OffHead, 3);
    reg_write(AddrCring + OffTail, 3);
    reg_check("HRING_BASE_LO while enabled", AddrHring + OffBaseLo, 32'(hbase));
    reg_check("NRING_BASE_LO while enabled", AddrNring + OffBaseLo, 32'(nbase));
    reg_check("CRING_BASE_LO while enabled", AddrCring + OffBaseLo, 32'(cbase));
    reg_check("HRING_SIZE while enabled", AddrHring + OffSize, 2);
    reg_check("CRING_SIZE while enabled", AddrCring + OffSize, 2);
    reg_check("HRING_HEAD while enabled", AddrHring + OffHead, 2);
    reg_check("NRING_HEAD while enabled", AddrNring + OffHead, 6);
    reg_check("CRING_TAIL while enabled", AddrCring + OffTail, 0);
    reg_write(AddrCring + OffHead, 1);
    reg_check("CRING_HEAD doorbell while enabled", AddrCring + OffHead, 1);
    reg_write(AddrCring + OffHead, 0);

    // descriptor fetch in ring order with wrap, high ring first
    for (int i = 0; i < 4; i++) fill_desc(hbase + 128 * i, 32'h1000_0000 + i);
    for (int i = 0; i < 8; i++) fill_desc(nbase + 128 * i, 32'h2000_0000 + i);
    reg_write(AddrNring + OffTail, 1);
    reg_write(AddrHring + OffTail, 1);
    wait_cycles(50);
    expect_eq("descriptors without a free slot", desc_got.size(), 0);
    expect_eq("descriptor reads without a free slot", rd_addrs.size(), 0);
    reg_check("STATUS with work waiting", AddrStatus, 1);
    slot_free = 1'b1;
    wait_desc(6);
    slot_free = 1'b0;
    check_desc("high 2", hbase + 128 * 2);
    check_desc("high 3", hbase + 128 * 3);
    check_desc("high 0 after wrap", hbase);
    check_desc("normal 6", nbase + 128 * 6);
    check_desc("normal 7", nbase + 128 * 7);
    check_desc("normal 0 after wrap", nbase);
    reg_check("HRING_HEAD after fetch", AddrHring + OffHead, 1);
    reg_check("NRING_HEAD after fetch", AddrNring + OffHead, 1);

    // both rings waiting, the high ring goes first
    reg_write(AddrNring + OffTail, 4);
    reg_write(AddrHring + OffTail, 2);
    slot_free = 1'b1;
    wait_desc(4);
    slot_free = 1'b0;
    check_desc("high 1 before the normal ring", hbase + 128);
    check_desc("normal 1", nbase + 128);
    check_desc("normal 2", nbase + 128 * 2);
    check_desc("normal 3", nbase + 128 * 3);

    // a read error stops the ring and keeps HEAD
    rd_error_at[hbase+128*2] = 1;
    reg_write(AddrHring + OffTail, 3);
    rd_addrs.delete();
    slot_free = 1'b1;
    wait_cycles(300);
    expect_eq("reads of the failing entry", rd_addrs.size(), 1);
    expect_eq("descriptors from a failed read", desc_got.size(), 0);
    reg_check("CTRL after the ring error", AddrCtrl, 6);
    reg_check("STATUS after the ring error", AddrStatus, 3);
    reg_check("IRQ_STATUS after the ring error", AddrIrqStatus, 2);
    reg_check("HRING_HEAD after the ring error", AddrHring + OffHead, 2);
    wait_cycles(1);
    expect_eq("irq after the ring error", longint'(irq), 1);
    reg_write(AddrIrqStatus, 2);
    rd_error_at.delete();
    reg_write(AddrCtrl, 7);
    wait_desc(1);
    check_desc("high 2 after the restart", hbase + 128 * 2);
    reg_check("STATUS after the restart", AddrStatus, 1);
    reg_check("HRING_HEAD after the restart", AddrHring + OffHead, 3);
    slot_free = 1'b0;

    // GLOBAL written every few cycles while descriptors are read and held back
    reg_write(AddrCtrl, 5);
    ring_setup(AddrNring, nbase, 4, 0, 0);
    reg_write(AddrCtrl, 7);
    for (int i = 0; i < 16; i++) fill_desc(nbase + 128 * i, 32'h4000_0000 + i);
    slot_free = 1'b1;
    sent = 0;
    seen = 0;
    guard = 0;
    while (seen < 160) begin
      if (sent - seen < 15 && sent < 160 && $urandom_range(0, 3) == 0) begin
        sent = sent + $urandom_range(1, 15 - (sent - seen));
        if (sent > 160) sent = 160;
        reg_write(AddrNring + OffTail, 32'(sent % 16));
      end
      if ($urandom_range(0, 15) == 0) desc_hold = !desc_hold;
      reg_write(AddrGlobal, $urandom);
      while (desc_got.size() != 0) begin
        check_desc($sformatf("normal %0d under GLOBAL writes", seen % 16),
                   nbase + 128 * (seen % 16));
        seen++;
      end
      if (++guard > 5000) begin
        fail($sformatf("only %0d of %0d descriptors under GLOBAL writes arrived", seen, sent));
        break;
      end
    end
    desc_hold = 1'b0;
    $display(
        "GLOBAL changes in the cycle of an acceptance %0d, one cycle before %0d, one after %0d",
        global_same_cycle, global_edge_before, global_edge_after);
    if (global_same_cycle == 0) fail("no GLOBAL change in the cycle of an acceptance");
    if (global_edge_before == 0) fail("no GLOBAL change one cycle before an acceptance");
    if (global_edge_after == 0) fail("no GLOBAL change at the edge HEAD moved");

    // HEAD stays on a descriptor that has been read until it is accepted
    desc_hold = 1'b1;
    reg_write(AddrGlobal, 32'h0000_0501);
    rd_addrs.delete();
    reg_write(AddrNring + OffTail, 32'((sent + 1) % 16));
    wait_cycles(100);
    expect_eq("reads of the held descriptor", rd_addrs.size(), 1);
    reg_check("HEAD on a descriptor read but not accepted", AddrNring + OffHead, 32'(sent % 16));
    reg_check("STATUS with a descriptor waiting for acceptance", AddrStatus, 32'h400);
    reg_write(AddrGlobal, 32'h0000_0C00);
    wait_cycles($urandom_range(0, 3));
    desc_hold = 1'b0;

    // a read answered up to the acceptance sees the old HEAD, one started after it the new one
    guard = 0;
    head_reads.delete();
    do begin
      reg_read(AddrNring + OffHead, value);
      head_reads.push_back('{ar_cycle, r_cycle, longint'(value)});
      if (++guard > 200) begin
        fail("HEAD never moved past the held descriptor");
        break;
      end
    end while (value != 32'((sent + 1) % 16));
    reg_write(AddrGlobal, 32'h0000_0701);
    wait_desc(1);
    foreach (head_reads[i]) begin
      if (head_reads[i][1] <= accept_cycle) begin
        expect_eq("HEAD answered before the acceptance", head_reads[i][2], sent % 16);
      end
      if (head_reads[i][0] > accept_cycle) begin
        expect_eq("HEAD read after the acceptance", head_reads[i][2], (sent + 1) % 16);
      end
    end
    if (global_got.size() != 0) begin
      expect_eq("held job check enable", longint'(global_got[0].check_enable), 0);
      expect_eq("held job run cap", longint'(global_got[0].run_cap_log2), 12);
    end
    check_desc("held descriptor", nbase + 128 * (sent % 16));
    reg_write(AddrNring + OffTail, 32'((sent + 2) % 16));
    wait_desc(1);
    if (global_got.size() != 0) begin
      expect_eq("next job check enable", longint'(global_got[0].check_enable), 1);
      expect_eq("next job run cap", longint'(global_got[0].run_cap_log2), 7);
    end
    check_desc("descriptor after the GLOBAL write", nbase + 128 * ((sent + 1) % 16));

    // while a descriptor waits no other read starts, and HEAD, SIZE and BASE keep their values
    desc_hold = 1'b1;
    rd_addrs.delete();
    reg_write(AddrNring + OffTail, 32'((sent + 5) % 16));
    wait_cycles(100);
    expect_eq("reads while a descriptor waits", rd_addrs.size(), 1);
    reg_check("STATUS while the normal ring waits", AddrStatus, 32'h400);
    reg_write(AddrCtrl, 5);
    reg_write(AddrNring + OffHead, 32'((sent + 4) % 16));
    reg_write(AddrNring + OffSize, 2);
    reg_write(AddrNring + OffBaseLo, 32'h0BAD_0000);
    reg_check("NRING_HEAD written while a descriptor waits", AddrNring + OffHead,
              32'((sent + 2) % 16));
    reg_check("NRING_SIZE written while a descriptor waits", AddrNring + OffSize, 4);
    reg_check("NRING_BASE_LO written while a descriptor waits", AddrNring + OffBaseLo, 32'(nbase));
    desc_hold = 1'b0;
    wait_desc(1);
    check_desc("descriptor accepted after the ring was disabled", nbase + 128 * ((sent + 2) % 16));
    reg_check("NRING_HEAD after that acceptance", AddrNring + OffHead, 32'((sent + 3) % 16));
    wait_cycles(50);
    expect_eq("reads of a disabled ring", rd_addrs.size(), 1);
    reg_check("STATUS once the disabled ring is quiet", AddrStatus, 1);
    reg_write(AddrNring + OffHead, 32'((sent + 5) % 16));
    reg_check("NRING_HEAD written once the ring is quiet", AddrNring + OffHead,
              32'((sent + 5) % 16));
    reg_write(AddrCtrl, 7);
    slot_free  = 1'b0;

    // held descriptor keeps the host busy
    slots_busy = 4'b1010;
    reg_check("STATUS with busy slots", AddrStatus, 32'hA0);
    slots_busy = '0;
    mem_idle   = 1'b0;
    reg_check("STATUS with memory traffic", AddrStatus, 0);
    mem_idle = 1'b1;

    // completions until the ring is full, then wait for software
    for (int i = 0; i < 4 * RhCplBytes; i++) mem[cbase+i] = pattern(cbase + i);
    for (int i = -32; i < 0; i++) mem[cbase+i] = pattern(cbase + i);
    for (int i = 0; i < 5; i++) begin
      rh_cpl_t c;
      c = '{
          tag: $urandom,
          status: 8'($urandom),
          detail: 24'($urandom),
          count: $urandom,
          checksum: $urandom
      };
      cpl_todo.push_back(c);
    end
    wait_cycles(400);
    expect_eq("completions taken into a ring of 4", cpl_taken.size(), 3);
    reg_check("CRING_TAIL when full", AddrCring + OffTail, 3);
    reg_check("STATUS with the completion ring full", AddrStatus, 9);
    reg_check("PERF_JOBS when full", AddrPerfJobs, 3);
    reg_check("IRQ_STATUS after completions", AddrIrqStatus, 1);
    for (int e = 0; e < 3; e++) begin
      logic [255:0] entry;
      entry = model_entry(cpl_taken[e]);
      for (int k = 0; k < RhCplBytes; k++)
      expect_eq($sformatf("completion %0d byte %0d", e, k), longint'(mem_byte(cbase + e * 32 + k)),
                longint'(entry[k*8+:8]));
    end
    expect_eq("entry 3 untouched", longint'(mem_byte(cbase + 96)), longint'(pattern(cbase + 96)));
    expect_eq("byte before the ring untouched", longint'(mem_byte(cbase - 1)), longint'(pattern(
              cbase - 1)));

    // a write error is retried and TAIL moves once
    wr_error_at[(cbase+96)/BeatBytes*BeatBytes] = 2;
    reg_write(AddrCring + OffHead, 2);
    wait_cycles(400);
    expect_eq("completions after the head moved", cpl_taken.size(), 5);
    expect_eq("write errors sent", wr_errors_sent, 2);
    reg_check("CRING_TAIL after wrap", AddrCring + OffTail, 1);
    reg_check("PERF_JOBS", AddrPerfJobs, 5);
    for (int e = 3; e < 5; e++) begin
      logic [255:0] entry;
      entry = model_entry(cpl_taken[e]);
      for (int k = 0; k < RhCplBytes; k++)
      expect_eq($sformatf("completion %0d byte %0d", e, k), longint'(mem_byte(
                cbase + (e % 4) * 32 + k)), longint'(entry[k*8+:8]));
    end
    expect_eq("byte before the ring untouched", longint'(mem_byte(cbase - 1)), longint'(pattern(
              cbase - 1)));
    expect_eq("byte after the ring untouched", longint'(mem_byte(cbase + 128)), longint'(pattern(
              cbase + 128)));

    // a disabled completion ring holds the job
    reg_write(AddrCtrl, 3);
    reg_write(AddrCring + OffHead, 1);
    cpl_todo.push_back('{tag: 32'hC0DE, status: 8'h13, detail: 24'h0, count: 0, checksum: 0});
    wait_cycles(200);
    expect_eq("completions while disabled", cpl_taken.size(), 5);
    reg_write(AddrCtrl, 7);
    wait_cycles(200);
    expect_eq("completion after enabling", cpl_taken.size(), 6);
    reg_check("CRING_TAIL", AddrCring + OffTail, 2);
    expect_eq("completion tag in memory", mem_le(cbase + 32, 4), 32'hC0DE);

    // fifteen failed writes of one entry are sent again, the sixteenth stops the completion ring
    reg_write(AddrCring + OffHead, 2);
    reg_write(AddrIrqStatus, 15);
    wr_error_at.delete();
    wr_errors_sent = 0;
    wr_error_at[(cbase+64)/BeatBytes*BeatBytes] = 15;
    cpl_todo.push_back('{tag: 32'hE15, status: 8'h00, detail: 24'h0, count: 7, checksum: 3});
    guard = 0;
    while (wr_errors_sent < 3 && guard++ < 2000) @(negedge clk);
    reg_write(AddrCtrl, 3);
    reg_read(AddrStatus, value);
    expect_eq("STATUS bit 11 while a completion write is sent again", longint'(value[11]), 1);
    reg_write(AddrCring + OffTail, 0);
    reg_write(AddrCring + OffBaseLo, 32'h0BAD_0000);
    guard = 0;
    do begin
      reg_read(AddrCring + OffTail, value);
      if (++guard > 400) begin
        fail("completion after fifteen write errors never written");
        break;
      end
    end while (value != 3);
    expect_eq("write errors before the completion", wr_errors_sent, 15);
    reg_check("CRING_BASE_LO written during the retries", AddrCring + OffBaseLo, 32'(cbase));
    reg_write(AddrCtrl, 7);
    reg_check("STATUS after fifteen write errors", AddrStatus, 1);
    reg_check("IRQ_STATUS after fifteen write errors", AddrIrqStatus, 1);
    expect_eq("completion after fifteen errors in memory", mem_le(cbase + 64, 4), 32'hE15);

    reg_write(AddrIrqStatus, 15);
    wr_error_at[(cbase+96)/BeatBytes*BeatBytes] = 19;
    wr_errors_sent = 0;
    cpl_todo.push_back('{tag: 32'hE16, status: 8'h13, detail: 24'h0, count: 0, checksum: 0});
    guard = 0;
    while (wr_errors_sent < 16) begin
      @(negedge clk);
      if (++guard > 4000) begin
        fail("sixteen completion write errors never sent");
        break;
      end
    end
    wait_cycles(200);
    expect_eq("write errors until the stop", wr_errors_sent, 16);
    expect_eq("completions taken before the stop", cpl_taken.size(), 8);
    reg_check("CTRL after the completion ring stop", AddrCtrl, 3);
    reg_check("STATUS with a held completion", AddrStatus, 32'h100);
    reg_check("IRQ_STATUS after the completion ring stop", AddrIrqStatus, 8);
    reg_check("CRING_TAIL with a held completion", AddrCring + OffTail, 3);
    wait_cycles(1);
    expect_eq("irq after the completion ring stop", longint'(irq), 1);
    reg_write(AddrIrqStatus, 8);

    // the stopped ring takes a new place, and enabling it sends the held entry there
    reg_write(AddrCring + OffBaseLo, 32'(cbase + 'h1000));
    reg_write(AddrCring + OffTail, 1);
    reg_write(AddrCring + OffHead, 1);
    reg_check("CRING_BASE_LO moved while an entry is held", AddrCring + OffBaseLo,
              32'(cbase + 'h1000));
    reg_write(AddrCtrl, 7);
    reg_read(AddrStatus, value);
    expect_eq("STATUS bit 8 after enabling the completion ring", longint'(value[8]), 0);
    guard = 0;
    do begin
      reg_read(AddrCring + OffTail, value);
      if (++guard > 400) begin
        fail("held completion never written");
        break;
      end
    end while (value != 2);
    expect_eq("write errors in all", wr_errors_sent, 16);
    expect_eq("held completion at the new place", mem_le(cbase + 'h1000 + 32, 4), 32'hE16);
    expect_eq("held completion status at the new place", mem_le(cbase + 'h1000 + 36, 1), 8'h13);
    if (mem_le(cbase + 96, 4) == 32'hE16) fail("held completion written at the old place");
    reg_check("STATUS after the held completion", AddrStatus, 1);
    reg_check("IRQ_STATUS after the held completion", AddrIrqStatus, 1);

    // performance inputs
    records_sum = 0;
    idle_sum = 0;
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      perf_records = 8'($urandom);
      perf_wr_idle = 1'($urandom);
      records_sum += perf_records;
      idle_sum += perf_wr_idle;
    end
    @(negedge clk);
    perf_records = '0;
    perf_wr_idle = 1'b0;
    reg_check("PERF_RECORDS", AddrPerfRecords, 32'(records_sum));
    reg_check("PERF_WR_IDLE", AddrPerfWrIdle, 32'(idle_sum));

    // SIZE registers read back the whole word and decide 1 to 16 on all of it, so each of these
    // values gives a two-entry ring; descriptors published at entries 0, 1 and 0 are read there
    size_values = '{32'd36, 32'd1000, 32'h0001_0004, 32'hFFFF_FFFF};
    for (int r = 0; r < 2; r++) begin
      logic [11:0] ring;
      ring = r == 0 ? AddrHring : AddrNring;
      foreach (size_values[v]) begin
        longint base;
        string  name;
        base = 64'h0000_0000_0050_0000 + 64'h1_0000 * r + 64'h1000 * v;
        name = $sformatf("%s ring with SIZE %h", r == 0 ? "high" : "normal", size_values[v]);
        reg_write(AddrCtrl, 4);
        ring_setup(ring, base, int'(size_values[v]), 0, 0);
        reg_check({name, ": SIZE"}, ring + OffSize, size_values[v]);
        for (int e = 0; e < 3; e++) fill_desc(base + 128 * e, 32'h5000_0000 + 32'h100 * v + e);
        reg_write(AddrCtrl, 4 | (1 << r));
        rd_addrs.delete();
        for (int k = 0; k < 3; k++) begin
          reg_write(ring + OffTail, 32'((k + 1) % 2));
          slot_free = 1'b1;
          wait_desc(1);
          slot_free = 1'b0;
          check_desc($sformatf("%s: descriptor %0d", name, k), base + 128 * (k % 2));
          wait_cycles(40);
          expect_eq({name, ": descriptors beyond the published one"}, desc_got.size(), 0);
        end
        expect_eq({name, ": descriptor reads"}, rd_addrs.size(), 3);
        for (int k = 0; k < rd_addrs.size() && k < 3; k++) begin
          expect_eq($sformatf("%s: address of read %0d", name, k), rd_addrs[k],
                    base + 128 * (k % 2));
        end
        reg_check({name, ": HEAD"}, ring + OffHead, 1);
        reg_check({name, ": SIZE after use"}, ring + OffSize, size_values[v]);
      end
    end
    reg_write(AddrCtrl, 4);
    ring_setup(AddrHring, hbase, 2, 3, 3);

    // the same values on the completion ring: one entry fills it, and entries go to 0, 1 and 0
    foreach (size_values[v]) begin
      longint  base;
      string   name;
      int      taken;
      rh_cpl_t sent_cpl[3];
      base  = 64'h0000_0000_0060_0000 + 64'h1000 * v;
      name  = $sformatf("completion ring with SIZE %h", size_values[v]);
      taken = cpl_taken.size();
      reg_write(AddrCtrl, 0);
      ring_setup(AddrCring, base, int'(size_values[v]), 0, 0);
      reg_check({name, ": SIZE"}, AddrCring + OffSize, size_values[v]);
      for (int i = 0; i < 4 * RhCplBytes; i++) mem[base+i] = pattern(base + i);
      for (int e = 0; e < 3; e++) begin
        sent_cpl[e] = '{
            tag: 32'h6000_0000 + 32'h100 * v + e,
            status: 8'($urandom),
            detail: 24'($urandom),
            count: $urandom,
            checksum: $urandom
        };
      end
      reg_write(AddrCtrl, 4);
      cpl_todo.push_back(sent_cpl[0]);
      cpl_todo.push_back(sent_cpl[1]);
      wait_cycles(300);
      expect_eq({name, ": completions taken into an empty ring"}, cpl_taken.size() - taken, 1);
      reg_check({name, ": TAIL after one entry"}, AddrCring + OffTail, 1);
      reg_read(AddrStatus, value);
      expect_eq({name, ": STATUS full after one entry"}, longint'(value[3]), 1);
      for (int k = 0; k < RhCplBytes; k++) begin
        logic [255:0] entry;
        entry = model_entry(sent_cpl[0]);
        expect_eq($sformatf("%s: completion 0 byte %0d", name, k), longint'(mem_byte(base + k)),
                  longint'(entry[k*8+:8]));
      end
      reg_write(AddrCring + OffHead, 1);
      wait_cycles(300);
      expect_eq({name, ": completions after HEAD 1"}, cpl_taken.size() - taken, 2);
      reg_check({name, ": TAIL after two entries"}, AddrCring + OffTail, 0);
      cpl_todo.push_back(sent_cpl[2]);
      reg_write(AddrCring + OffHead, 0);
      wait_cycles(300);
      expect_eq({name, ": completions after HEAD 0"}, cpl_taken.size() - taken, 3);
      reg_check({name, ": TAIL after three entries"}, AddrCring + OffTail, 1);
      for (int e = 1; e < 3; e++) begin
        logic [255:0] entry;
        entry = model_entry(sent_cpl[e]);
        for (int k = 0; k < RhCplBytes; k++) begin
          expect_eq($sformatf("%s: completion %0d byte %0d", name, e, k), longint'(mem_byte(
                    base + (e % 2) * 32 + k)), longint'(entry[k*8+:8]));
        end
      end
      for (int k = 0; k < RhCplBytes; k++) begin
        expect_eq($sformatf("%s: entry 2 byte %0d untouched", name, k), longint'(mem_byte(
                  base + 64 + k)), longint'(pattern(base + 64 + k)));
      end
      reg_check({name, ": SIZE after use"}, AddrCring + OffSize, size_values[v]);
    end
    reg_write(AddrCtrl, 3);
    ring_setup(AddrCring, cbase + 'h1000, 2, 1, 2);
    reg_write(AddrCtrl, 7);

    // reset in mid traffic, then a write in the first cycle after it
    for (int i = 0; i < 4; i++) fill_desc(hbase + 128 * i, 32'h3000_0000 + i);
    cpl_todo.push_back('{tag: 32'hAB, status: 0, detail: 0, count: 5, checksum: 9});
    slot_free = 1'b1;
    reg_write(AddrHring + OffTail, 1);
    wait_cycles($urandom_range(2, 12));
    rst_n   = 1'b0;
    reg_req = '0;
    cpl_todo.delete();
    wait_cycles(3);
    expect_eq("descriptor valid in reset", longint'(desc_valid), 0);
    slot_free = 1'b0;
    reg_req.aw_valid = 1'b1;
    reg_req.aw.addr = AddrIrqEnable;
    reg_req.w_valid = 1'b1;
    reg_req.w.data = 5;
    reg_req.b_ready = 1'b1;
    rst_n = 1'b1;
    reg_write(AddrIrqEnable, 5);
    reg_check("IRQ_ENABLE written in the first cycle after reset", AddrIrqEnable, 5);
    reg_check("CTRL after reset", AddrCtrl, 0);
    reg_check("HRING_TAIL after reset", AddrHring + OffTail, 0);
    reg_check("CRING_TAIL after reset", AddrCring + OffTail, 0);
    reg_check("GLOBAL after reset", AddrGlobal, 1);
    reg_check("STATUS after reset", AddrStatus, 1);
    reg_check("PERF_JOBS after reset", AddrPerfJobs, 0);

    if (errors == 0 && checks > 100) begin
      $display("PASS tb_rh_host lanes %0d: %0d checks", Lanes, checks);
    end else begin
      $display("FAIL tb_rh_host lanes %0d: %0d errors, %0d checks", Lanes, errors, checks);
    end
    $finish;
  end

  initial begin
    #(Watchdog * 40);
    $display("FAIL tb_rh_host lanes %0d: cycle watchdog", Lanes);
    $finish;
  end

endmodule
