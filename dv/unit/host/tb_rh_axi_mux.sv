`include "rh_axi_typedef.svh"

module tb_rh_axi_mux
  import rh_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    parameter int unsigned Seed  = 1
);

  localparam rh_cfg_t Cfg = '{fan_in: 32, lanes: Lanes, max_key: 40};
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned MaxBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned Clients = 4;
  localparam int unsigned Watchdog = 400_000;
  localparam longint WindowSize = 64'h4_0000;
  localparam longint HalfSize = WindowSize / 2;
  localparam longint EdgeArea = 64'h1000;
  localparam logic [31:0] Marker = 32'hDEAD_BEEF;
  // as shipped, fetch and the writer change slot without waiting
  localparam logic [3:0] RdHold = ~(4'b0001 << RdClientFetch);
  localparam logic [3:0] WrHold = ~(4'b0001 << WrClientWrite);

  `RH_AXI_TYPEDEF(axi, RhAddrW, RhAxiIdW, BeatBits)

  typedef logic [BeatBits-1:0] beat_t;
  typedef logic [BeatBytes-1:0] strb_t;

  class burst_c;
    int     client;
    int     slot;
    longint addr;
    int     len;
    int     tag;
    bit     allow;
    bit     bad;
    beat_t  data   [$];
    strb_t  strb   [$];
  endclass

  class mem_burst_c;
    int           id;
    longint       addr;
    int           len;
    int           beat;
    longint       due;
    logic   [1:0] resp;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always #1 clk = !clk;

  // read mux
  logic             [        3:0] rd_req_valid;
  logic             [        3:0] rd_req_ready;
  rh_mem_req_t      [        3:0] rd_req;
  logic             [        3:0] rd_rsp_valid;
  rh_rd_rsp_t                     rd_rsp;
  beat_t                          rd_rsp_data;
  rh_slot_windows_t [RhSlots-1:0] windows;
  logic                           rd_fault_valid;
  logic             [RhSlotW-1:0] rd_fault_slot;
  logic             [        3:0] rd_fault_unit;
  axi_req_t                       rd_axi_req;
  axi_rsp_t                       rd_axi_rsp;
  logic                           rd_idle;

  // write mux
  logic             [        3:0] wr_req_valid;
  logic             [        3:0] wr_req_ready;
  rh_mem_req_t      [        3:0] wr_req;
  logic             [        3:0] wr_data_valid;
  logic             [        3:0] wr_data_ready;
  beat_t            [        3:0] wr_data;
  strb_t            [        3:0] wr_strb;
  logic             [        3:0] wr_last;
  logic             [        3:0] wr_rsp_valid;
  rh_wr_rsp_t                     wr_rsp;
  logic                           wr_fault_valid;
  logic             [RhSlotW-1:0] wr_fault_slot;
  logic             [        3:0] wr_fault_unit;
  axi_req_t                       wr_axi_req;
  axi_rsp_t                       wr_axi_rsp;
  logic                           wr_idle;
  logic             [RhSlots-1:0] rd_slot_pending;

  // read requests per slot taken and not yet on AR or answered locally, counted at the ports
  int                             slot_model           [RhSlots];
  bit                             slot_zero_q          [RhSlots];
  int unsigned                    slot_pending_set = 0;

  rh_axi_rd_mux #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .SlotHold (RdHold)
  ) i_rd_mux (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_i   (rd_req_valid),
      .req_ready_o   (rd_req_ready),
      .req_i         (rd_req),
      .rsp_valid_o   (rd_rsp_valid),
      .rsp_o         (rd_rsp),
      .rsp_data_o    (rd_rsp_data),
      .windows_i     (windows),
      .fault_valid_o (rd_fault_valid),
      .fault_slot_o  (rd_fault_slot),
      .fault_unit_o  (rd_fault_unit),
      .axi_req_o     (rd_axi_req),
      .axi_rsp_i     (rd_axi_rsp),
      .idle_o        (rd_idle),
      .slot_pending_o(rd_slot_pending)
  );

  rh_axi_wr_mux #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .SlotHold (WrHold)
  ) i_wr_mux (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (wr_req_valid),
      .req_ready_o  (wr_req_ready),
      .req_i        (wr_req),
      .data_valid_i (wr_data_valid),
      .data_ready_o (wr_data_ready),
      .data_i       (wr_data),
      .strb_i       (wr_strb),
      .last_i       (wr_last),
      .rsp_valid_o  (wr_rsp_valid),
      .rsp_o        (wr_rsp),
      .windows_i    (windows),
      .fault_valid_o(wr_fault_valid),
      .fault_slot_o (wr_fault_slot),
      .fault_unit_o (wr_fault_unit),
      .axi_req_o    (wr_axi_req),
      .axi_rsp_i    (wr_axi_rsp),
      .idle_o       (wr_idle)
  );

  // reference state
  logic       [7:0] ref_mem       [longint];
  logic       [7:0] mem           [longint];
  burst_c           rd_pending    [Clients] [        $];
  burst_c           wr_pending    [Clients] [        $];
  burst_c           rd_expect     [Clients] [       64] [      $];
  burst_c           wr_expect     [Clients] [       64] [      $];
  burst_c           rd_port       [Clients] [        $];
  burst_c           wr_port       [Clients] [        $];
  burst_c           wr_data_q     [Clients] [        $];
  int               wr_beat       [Clients];
  int               rd_beat       [Clients] [       64];
  int               fault_expect  [      2] [  RhSlots] [      6];
  int               fault_seen    [      2] [  RhSlots] [      6];
  longint           bump          [RhSlots] [RhWindows];
  longint           phase_base;
  int               rd_budget     [Clients];
  int               wr_budget     [Clients];
  bit               marker_seen;
  int               rd_done_count;
  int               wr_done_count;
  int               slot_now      [      2] [  Clients];
  int               port_open     [      2] [  Clients];
  int               port_slot     [      2] [  Clients];
  int               slot_changes;
  int               slot_overlaps;
  int               tag_open      [      2] [  Clients] [     64];
  int               tag_slot      [      2] [  Clients] [     64];
  // bursts at the memory per client and slot, reads from AR to the last beat and writes from their
  // last W beat to B, against which every local answer is checked
  int               slot_open     [      2] [  Clients] [RhSlots];
  int               local_passed  [      2];

  // memory model state
  mem_burst_c       mem_rd        [      $];
  mem_burst_c       mem_wr        [      $];
  mem_burst_c       mem_aw        [      $];
  beat_t            mem_w_data    [      $] [        $];
  strb_t            mem_w_strb    [      $] [        $];
  beat_t            w_cur_data    [      $];
  strb_t            w_cur_strb    [      $];
  int               ar_ready_pct;
  int               aw_ready_pct;
  int               w_ready_pct;
  int               r_valid_pct;
  int               max_latency;

  // streaming clients, and the port cycles of their requests
  bit               steady;
  longint           rd_take_cycle [      $];
  longint           ar_cycle      [      $];
  longint           wr_take_cycle [      $];
  longint           aw_cycle      [      $];
  longint           w_cycle       [      $];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [7:0] pattern(longint addr);
    logic [63:0] a;
    a = addr * 64'h9E37_79B9_7F4A_7C15;
    return a[47:40] ^ addr[7:0];
  endfunction

  function automatic bit bad_page(longint addr);
    return ((addr >> 12) % 37) == 5;
  endfunction

  function automatic int unit_of(bit write, int client);
    int rd_units[4] = '{0, 1, 3, 5};
    int wr_units[4] = '{0, 2, 4, 5};
    return write ? wr_units[client] : rd_units[client];
  endfunction

  // the guard rule written from the interface specification
  function automatic bit model_allow(bit write, int client, int slot, longint addr, int len);
    longint last;
    if (client == 0) return 1'b1;
    last = addr + longint'(len + 1) * BeatBytes - 1;
    for (int w = 0; w < RhWindows; w++) begin
      rh_window_t win;
      longint base;
      longint limit;
      win   = windows[slot][w];
      base  = longint'(win.base);
      limit = longint'(win.limit);
      if ((write ? win.write : win.read) && addr >= base && last <= limit - 1 && last < 64'h1_0000_0000_0000)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit held(bit write, int client);
    return write ? WrHold[client] : RdHold[client];
  endfunction

  // a client stays on one slot for a while, as a unit does for one job
  function automatic int pick_slot(bit write, int client);
    if (client == 0) return 0;
    if ($urandom_range(0, held(write, client) ? 7 : 2) == 0)
      slot_now[write][client] = $urandom_range(0, RhSlots - 1);
    return slot_now[write][client];
  endfunction

  // a client that is not held keeps each tag to one slot, as fetch and the writer do
  function automatic int pick_tag(bit write, int client, int slot);
    if (held(write, client)) return $urandom_range(0, 3);
    return slot * 4 + $urandom_range(0, 3);
  endfunction

  // AXI ID fields as the interface specification lays them out
  function automatic int id_client(int id);
    return (id >> RhTagW) & ((1 << RhClientW) - 1);
  endfunction

  function automatic int id_slot(int id);
    return id >> (RhTagW + RhClientW);
  endfunction

  // the bursts of one client and tag open at the port carry one slot, and so do all bursts
  // of a held client
  function automatic void port_issue(bit write, int id);
    int c;
    int t;
    c = id_client(id);
    t = id & 63;
    if (tag_open[write][c][t] != 0 && tag_slot[write][c][t] != id_slot(id))
      fail($sformatf(
           "%s client %0d tag %0d sent slot %0d while slot %0d bursts are open",
           write ? "AW" : "AR",
           c,
           t,
           id_slot(
               id
           ),
           tag_slot[write][c][t]
           ));
    tag_open[write][c][t]++;
    tag_slot[write][c][t] = id_slot(id);
    if (!held(write, c) && port_open[write][c] != 0 && port_slot[write][c] != id_slot(id))
      slot_overlaps++;
    if (held(write, c) && port_open[write][c] != 0 && port_slot[write][c] != id_slot(id))
      fail($sformatf(
           "%s client %0d sent slot %0d while slot %0d bursts are open",
           write ? "AW" : "AR",
           c,
           id_slot(
               id
           ),
           port_slot[write][c]
           ));
    if (held(write, c) && port_open[write][c] == 0 && port_slot[write][c] != id_slot(id))
      slot_changes++;
    port_open[write][c]++;
    port_slot[write][c] = id_slot(id);
  endfunction

  function automatic beat_t random_beat();
    beat_t b;
    for (int i = 0; i < BeatBits / 32; i++) b[i*32+:32] = $urandom;
    return b;
  endfunction

  function automatic beat_t marker_beat();
    beat_t b;
    for (int i = 0; i < BeatBits / 32; i++) b[i*32+:32] = Marker;
    return b;
  endfunction

  // windows of one phase, each phase at fresh addresses; with straddle set every window
  // crosses a 16 MiB boundary, so the upper address halves of a hit can differ
  task automatic set_windows(longint base_addr, bit straddle = 1'b0);
    phase_base = base_addr;
    for (int s = 0; s < RhSlots; s++) begin
      for (int w = 0; w < RhWindows; w++) begin
        longint b;
        if (straddle)
          b = base_addr + longint'(s * RhWindows + w + 1) * 64'h100_0000 - HalfSize
              + longint'($urandom_range(
              0, 15
          )) * BeatBytes;
        else
          b = base_addr + longint'(s) * 64'h100_0000 + longint'(w) * 64'h10_0000
              + longint'($urandom_range(
              0, 15
          )) * BeatBytes;
        windows[s][w].base = RhAddrW'(b);
        windows[s][w].limit = RhAddrW'(b + WindowSize + longint'($urandom_range(0, 7)) * BeatBytes);
        windows[s][w].read = w <= 3;
        windows[s][w].write = w >= 2;
        bump[s][w] = b + HalfSize;
      end
    end
    // two windows that touch, and one window with no access
    windows[2][3].base = windows[2][2].limit;
    windows[2][3].limit = RhAddrW'(longint'(windows[2][2].limit) + WindowSize);
    bump[2][3] = longint'(windows[2][3].base) + HalfSize;
    windows[3][1].read = 1'b0;
    windows[3][1].write = 1'b0;
  endtask

  // request builders
  function automatic burst_c make_read(int client);
    burst_c b;
    int w;
    int mode;
    longint base;
    longint limit;
    b        = new();
    b.client = client;
    b.slot   = pick_slot(1'b0, client);
    b.tag    = pick_tag(1'b0, client, b.slot);
    b.len    = $urandom_range(0, MaxBeats - 1);
    w        = $urandom_range(0, RhWindows - 1);
    base     = longint'(windows[b.slot][w].base);
    limit    = longint'(windows[b.slot][w].limit);
    mode     = $urandom_range(0, 19);
    case (mode)
      0: b.addr = limit - longint'(b.len + 1) * BeatBytes;
      1: b.addr = limit - longint'(b.len) * BeatBytes;
      2: b.addr = base - BeatBytes;
      3: b.addr = base;
      4: b.addr = 64'h7000_0000 + longint'($urandom_range(0, 4095)) * BeatBytes;
      default:
      b.addr = base +
          longint'($urandom_range(0, (HalfSize - RhMaxBurstBytes) / BeatBytes)) * BeatBytes;
    endcase
    b.allow = model_allow(1'b0, client, b.slot, b.addr, b.len);
    b.bad   = bad_page(b.addr);
    return b;
  endfunction

  function automatic burst_c make_write(int client, bit edge_case);
    burst_c b;
    int w;
    longint base;
    longint limit;
    b        = new();
    b.client = client;
    b.slot   = pick_slot(1'b1, client);
    b.tag    = pick_tag(1'b1, client, b.slot);
    b.len    = $urandom_range(0, MaxBeats - 1);
    w        = $urandom_range(0, RhWindows - 1);
    base     = longint'(windows[b.slot][w].base);
    limit    = longint'(windows[b.slot][w].limit);
    if (edge_case) begin
      case ($urandom_range(
          0, 2
      ))
        0: b.addr = limit - longint'(b.len + 1) * BeatBytes;
        1: b.addr = limit - longint'(b.len) * BeatBytes;
        default: b.addr = base - BeatBytes;
      endcase
    end else if (bump[b.slot][w] + longint'(b.len + 1) * BeatBytes > limit - EdgeArea) begin
      b.addr = 64'h6000_0000 + longint'($urandom_range(0, 4095)) * BeatBytes;
    end else begin
      b.addr = bump[b.slot][w];
      bump[b.slot][w] += longint'(b.len + 1) * BeatBytes;
    end
    b.allow = model_allow(1'b1, client, b.slot, b.addr, b.len);
    // host writes must still land somewhere that no other client uses
    if (client == 0 && !edge_case) begin
      b.addr = 64'h5000_0000 + longint'(wr_budget[0]) * RhMaxBurstBytes;
    end
    b.bad = bad_page(b.addr);
    for (int i = 0; i <= b.len; i++) begin
      b.data.push_back(random_beat());
      b.strb.push_back($urandom_range(0, 3
                       ) == 0 ? strb_t'({$urandom, $urandom, $urandom, $urandom}) : '1);
    end
    return b;
  endfunction

  // reference memory takes every allowed write that memory will not refuse
  function automatic void apply_ref(burst_c b);
    if (!b.allow || b.bad) return;
    for (int i = 0; i <= b.len; i++) begin
      for (int k = 0; k < BeatBytes; k++) begin
        if (b.strb[i][k]) ref_mem[b.addr+longint'(i*BeatBytes+k)] = b.data[i][k*8+:8];
      end
    end
  endfunction

  function automatic logic [7:0] mem_byte(longint addr);
    return mem.exists(addr) ? mem[addr] : pattern(addr);
  endfunction

  function automatic logic [7:0] ref_byte(longint addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : pattern(addr);
  endfunction

  // every bench state goes, as after a reset of the memory system
  task automatic clear_state();
    for (int c = 0; c < Clients; c++) begin
      rd_pending[c].delete();
      wr_pending[c].delete();
      rd_port[c].delete();
      wr_port[c].delete();
      wr_data_q[c].delete();
      wr_beat[c] = 0;
      for (int t = 0; t < 64; t++) begin
        rd_expect[c][t].delete();
        wr_expect[c][t].delete();
        rd_beat[c][t] = 0;
      end
    end
    for (int d = 0; d < 2; d++)
      for (int s = 0; s < RhSlots; s++)
        for (int u = 0; u < 6; u++) begin
          fault_expect[d][s][u] = 0;
          fault_seen[d][s][u]   = 0;
        end
    mem_rd.delete();
    mem_wr.delete();
    mem_aw.delete();
    mem_w_data.delete();
    mem_w_strb.delete();
    w_cur_data.delete();
    w_cur_strb.delete();
    mem.delete();
    ref_mem.delete();
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < Clients; c++) begin
        port_open[d][c] = 0;
        port_slot[d][c] = 0;
        for (int s = 0; s < RhSlots; s++) slot_open[d][c][s] = 0;
        for (int t = 0; t < 64; t++) begin
          tag_open[d][c][t] = 0;
          tag_slot[d][c][t] = 0;
        end
      end
  endtask

  // clients drive requests and data, at the clock edge with nonblocking updates
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      rd_req_valid  <= '0;
      wr_req_valid  <= '0;
      wr_data_valid <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        // read requests
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          burst_c b;
          b = rd_pending[c].pop_front();
          rd_expect[c][b.tag].push_back(b);
          slot_model[b.slot]++;
          if (b.allow) rd_port[c].push_back(b);
          else fault_expect[0][b.slot][unit_of(1'b0, c)]++;
        end
        if (rd_pending[c].size() != 0) begin
          rd_req_valid[c] <= steady || $urandom_range(
              0, 3
          ) != 0 || (rd_req_valid[c] && !rd_req_ready[c]);
          rd_req[c] <= '{
              slot: RhSlotW'(rd_pending[c][0].slot),
              addr: RhAddrW'(rd_pending[c][0].addr),
              len: 8'(rd_pending[c][0].len),
              tag: RhTagW'(rd_pending[c][0].tag)
          };
        end else begin
          rd_req_valid[c] <= 1'b0;
        end

        // write requests
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          burst_c b;
          b = wr_pending[c].pop_front();
          wr_expect[c][b.tag].push_back(b);
          wr_data_q[c].push_back(b);
          apply_ref(b);
          if (b.allow) wr_port[c].push_back(b);
          else fault_expect[1][b.slot][unit_of(1'b1, c)]++;
        end
        if (wr_pending[c].size() != 0) begin
          wr_req_valid[c] <= steady || $urandom_range(
              0, 3
          ) != 0 || (wr_req_valid[c] && !wr_req_ready[c]);
          wr_req[c] <= '{
              slot: RhSlotW'(wr_pending[c][0].slot),
              addr: RhAddrW'(wr_pending[c][0].addr),
              len: 8'(wr_pending[c][0].len),
              tag: RhTagW'(wr_pending[c][0].tag)
          };
        end else begin
          wr_req_valid[c] <= 1'b0;
        end

        // write data of accepted bursts in order
        if (wr_data_valid[c] && wr_data_ready[c]) begin
          if (wr_beat[c] == wr_data_q[c][0].len) begin
            void'(wr_data_q[c].pop_front());
            wr_beat[c] = 0;
          end else begin
            wr_beat[c]++;
          end
        end
        if (wr_data_q[c].size() != 0) begin
          wr_data_valid[c] <= steady || $urandom_range(
              0, 4
          ) != 0 || (wr_data_valid[c] && !wr_data_ready[c]);
          wr_data[c] <= wr_data_q[c][0].data[wr_beat[c]];
          wr_strb[c] <= wr_data_q[c][0].strb[wr_beat[c]];
          wr_last[c] <= wr_beat[c] == wr_data_q[c][0].len;
        end else begin
          wr_data_valid[c] <= 1'b0;
        end
      end
    end
  end

  // client side checks of responses and faults
  always @(posedge clk) begin
    if (rst_n) begin
      if (!$onehot0(rd_rsp_valid)) fail("read response to two clients");
      if (!$onehot0(wr_rsp_valid)) fail("write response to two clients");
      for (int c = 0; c < Clients; c++) begin
        if (rd_rsp_valid[c]) begin
          int t;
          burst_c b;
          t = int'(rd_rsp.tag);
          if (rd_expect[c][t].size() == 0) begin
            fail($sformatf("read beat for client %0d tag %0d with nothing open", c, t));
          end else begin
            logic [1:0] resp;
            b = rd_expect[c][t][0];
            resp = !b.allow || b.bad ? AxiRespSlverr : AxiRespOkay;
            checks++;
            if (!b.allow && rd_beat[c][t] == 0) check_local(1'b0, c, b.slot);
            if (rd_rsp.resp != resp)
              fail($sformatf(
                   "client %0d tag %0d beat %0d resp %0d, expected %0d (addr %h)",
                   c,
                   t,
                   rd_beat[c][t],
                   rd_rsp.resp,
                   resp,
                   b.addr
                   ));
            if (rd_rsp.last != (rd_beat[c][t] == b.len))
              fail($sformatf(
                   "client %0d tag %0d beat %0d of %0d, wrong last", c, t, rd_beat[c][t], b.len + 1
                   ));
            if (b.allow && !b.bad) begin
              for (int k = 0; k < BeatBytes; k++) begin
                logic [7:0] expected;
                expected = ref_byte(b.addr + longint'(rd_beat[c][t] * BeatBytes + k));
                if (rd_rsp_data[k*8+:8] !== expected) begin
                  fail($sformatf(
                       "client %0d read %h beat %0d byte %0d is %h, expected %h",
                       c,
                       b.addr,
                       rd_beat[c][t],
                       k,
                       rd_rsp_data[k*8+:8],
                       expected
                       ));
                  break;
                end
              end
            end
            if (rd_rsp.last) begin
              // a local answer reaches the client one cycle after it leaves the queue
              if (!b.allow) slot_model[b.slot]--;
              void'(rd_expect[c][t].pop_front());
              rd_beat[c][t] = 0;
              rd_done_count++;
            end else begin
              rd_beat[c][t]++;
            end
          end
        end
        if (wr_rsp_valid[c]) begin
          int t;
          burst_c b;
          t = int'(wr_rsp.tag);
          if (wr_expect[c][t].size() == 0) begin
            fail($sformatf("write response for client %0d tag %0d with nothing open", c, t));
          end else begin
            logic [1:0] resp;
            b = wr_expect[c][t].pop_front();
            resp = !b.allow || b.bad ? AxiRespSlverr : AxiRespOkay;
            checks++;
            if (!b.allow) check_local(1'b1, c, b.slot);
            if (wr_rsp.resp != resp)
              fail($sformatf(
                   "client %0d write %h resp %0d, expected %0d", c, b.addr, wr_rsp.resp, resp));
            wr_done_count++;
          end
        end
      end
      if (rd_fault_valid) begin
        fault_seen[0][rd_fault_slot][rd_fault_unit]++;
        if (fault_seen[0][rd_fault_slot][rd_fault_unit] > fault_expect[0][rd_fault_slot][rd_fault_unit])
          fail($sformatf("unexpected read fault slot %0d unit %0d", rd_fault_slot, rd_fault_unit));
      end
      if (wr_fault_valid) begin
        fault_seen[1][wr_fault_slot][wr_fault_unit]++;
        if (fault_seen[1][wr_fault_slot][wr_fault_unit] > fault_expect[1][wr_fault_slot][wr_fault_unit])
          fail($sformatf("unexpected write fault slot %0d unit %0d", wr_fault_slot, wr_fault_unit));
      end
    end
  end

  // The pending flag of a slot is set whenever a request of it is counted, and clear once none has
  // been counted for two cycles (the flag is held one cycle after the count falls to zero).
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < RhSlots; s++) begin
        if (slot_model[s] < 0) fail($sformatf("slot %0d: more requests sent than taken", s));
        if (slot_model[s] > 0 && !rd_slot_pending[s])
          fail($sformatf("slot %0d: %0d requests taken and not sent, flag clear", s, slot_model[s]
               ));
        if (slot_model[s] == 0 && slot_zero_q[s] && rd_slot_pending[s])
          fail($sformatf("slot %0d: flag set with no request taken and not sent", s));
        if (rd_slot_pending[s]) slot_pending_set++;
        slot_zero_q[s] = slot_model[s] == 0;
      end
    end else begin
      for (int s = 0; s < RhSlots; s++) begin
        slot_model[s]  = 0;
        slot_zero_q[s] = 1'b0;
      end
    end
  end

  // A taken request keeps its multiplexer busy until its last beat or its response has been
  // delivered, wherever it waits inside.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        for (int t = 0; t < 64; t++) begin
          if (rd_idle && rd_expect[c][t].size() != 0)
            fail($sformatf("read mux idle with a request of client %0d tag %0d not answered", c, t
                 ));
          if (wr_idle && wr_expect[c][t].size() != 0)
            fail($sformatf("write mux idle with a request of client %0d tag %0d not answered", c, t
                 ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && steady) begin
      for (int c = 0; c < Clients; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) rd_take_cycle.push_back(cycle);
        if (wr_req_valid[c] && wr_req_ready[c]) wr_take_cycle.push_back(cycle);
      end
      if (rd_axi_req.ar_valid && rd_axi_rsp.ar_ready) ar_cycle.push_back(cycle);
      if (wr_axi_req.aw_valid && wr_axi_rsp.aw_ready) aw_cycle.push_back(cycle);
      if (wr_axi_req.w_valid && wr_axi_rsp.w_ready) w_cycle.push_back(cycle);
    end
  end

  // memory model: random latency, reordering across IDs, backpressure, SLVERR on bad pages
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_axi_rsp <= '0;
      wr_axi_rsp <= '0;
    end else begin
      if (rd_idle && (mem_rd.size() != 0 || rd_axi_rsp.r_valid))
        fail("read mux idle with bursts outstanding");
      if (wr_idle && (mem_aw.size() != 0 || mem_wr.size() != 0 || wr_axi_rsp.b_valid))
        fail("write mux idle with bursts outstanding");

      // read address
      if (rd_axi_req.ar_valid && rd_axi_rsp.ar_ready) begin
        mem_burst_c m;
        int c;
        m = new();
        m.id = int'(rd_axi_req.ar.id);
        m.addr = longint'(rd_axi_req.ar.addr);
        m.len = int'(rd_axi_req.ar.len);
        m.beat = 0;
        m.due = cycle + longint'($urandom_range(1, max_latency));
        m.resp = bad_page(m.addr) ? AxiRespSlverr : AxiRespOkay;
        mem_rd.push_back(m);
        c = id_client(m.id);
        slot_model[id_slot(m.id)]--;
        slot_open[0][c][id_slot(m.id)]++;
        port_issue(1'b0, m.id);
        if (rd_axi_req.ar.size != 3'($clog2(BeatBytes)) || rd_axi_req.ar.burst != 2'b01)
          fail("AR size or burst wrong");
        if (rd_port[c].size() == 0) begin
          fail($sformatf("AR %h from client %0d that no allowed request explains", m.addr, c));
        end else begin
          burst_c b;
          b = rd_port[c].pop_front();
          if (b.addr != m.addr || b.len != m.len || b.tag != (m.id & 63) || b.slot != id_slot(m.id))
            fail($sformatf(
                 "AR %h len %0d id %h, expected %h len %0d slot %0d tag %0d",
                 m.addr,
                 m.len,
                 m.id,
                 b.addr,
                 b.len,
                 b.slot,
                 b.tag
                 ));
        end
      end
      rd_axi_rsp.ar_ready <= $urandom_range(0, 99) < ar_ready_pct;

      // read data, one beat of a random eligible burst
      if (rd_axi_rsp.r_valid && !rd_axi_req.r_ready) fail("RREADY low while R is valid");
      begin
        automatic int pick[$];
        bit seen[1 << RhAxiIdW];
        for (int i = 0; i < (1 << RhAxiIdW); i++) seen[i] = 1'b0;
        for (int i = 0; i < mem_rd.size(); i++) begin
          if (!seen[mem_rd[i].id] && mem_rd[i].due <= cycle) pick.push_back(i);
          seen[mem_rd[i].id] = 1'b1;
        end
        rd_axi_rsp.r_valid <= 1'b0;
        if (pick.size() != 0 && $urandom_range(0, 99) < r_valid_pct) begin
          int i;
          mem_burst_c m;
          beat_t data;
          logic [RhAxiIdW-1:0] id;
          logic [1:0] resp;
          logic last;
          i = pick[$urandom_range(0, pick.size()-1)];
          m = mem_rd[i];
          for (int k = 0; k < BeatBytes; k++)
          data[k*8+:8] = mem_byte(m.addr + longint'(m.beat * BeatBytes + k));
          id   = RhAxiIdW'(m.id);
          resp = m.resp;
          last = m.beat == m.len;
          if (resp != AxiRespOkay) data = random_beat();
          if (last) begin
            mem_rd.delete(i);
            port_open[0][id_client(m.id)]--;
            slot_open[0][id_client(m.id)][id_slot(m.id)]--;
            tag_open[0][id_client(m.id)][m.id&63]--;
          end else begin
            m.beat++;
          end
          rd_axi_rsp.r_valid <= 1'b1;
          rd_axi_rsp.r.id    <= id;
          rd_axi_rsp.r.data  <= data;
          rd_axi_rsp.r.resp  <= resp;
          rd_axi_rsp.r.last  <= last;
        end
      end

      // write address
      if (wr_axi_req.aw_valid && wr_axi_rsp.aw_ready) begin
        mem_burst_c m;
        m = new();
        m.id = int'(wr_axi_req.aw.id);
        m.addr = longint'(wr_axi_req.aw.addr);
        m.len = int'(wr_axi_req.aw.len);
        if (wr_axi_req.aw.size != 3'($clog2(BeatBytes)) || wr_axi_req.aw.burst != 2'b01)
          fail("AW size or burst wrong");
        port_issue(1'b1, m.id);
        mem_aw.push_back(m);
      end
      wr_axi_rsp.aw_ready <= $urandom_range(0, 99) < aw_ready_pct;

      // write data, paired with addresses in order
      if (wr_axi_req.w_valid && wr_axi_rsp.w_ready) begin
        if (wr_axi_req.w.data[31:0] == Marker) marker_seen = 1'b1;
        w_cur_data.push_back(wr_axi_req.w.data);
        w_cur_strb.push_back(wr_axi_req.w.strb);
        if (wr_axi_req.w.last) begin
          mem_w_data.push_back(w_cur_data);
          mem_w_strb.push_back(w_cur_strb);
          w_cur_data.delete();
          w_cur_strb.delete();
        end
      end
      wr_axi_rsp.w_ready <= $urandom_range(0, 99) < w_ready_pct;

      while (mem_aw.size() != 0 && mem_w_data.size() != 0) begin
        mem_burst_c m;
        beat_t data[$];
        strb_t strb[$];
        int c;
        m    = mem_aw.pop_front();
        data = mem_w_data.pop_front();
        strb = mem_w_strb.pop_front();
        c    = id_client(m.id);
        if (data.size() != m.len + 1)
          fail($sformatf("W burst of %0d beats for AW %h len %0d", data.size(), m.addr, m.len));
        if (wr_port[c].size() == 0) begin
          fail($sformatf("AW %h from client %0d that no allowed request explains", m.addr, c));
        end else begin
          burst_c b;
          b = wr_port[c].pop_front();
          if (b.addr != m.addr || b.len != m.len || b.tag != (m.id & 63) || b.slot != id_slot(m.id))
            fail($sformatf(
                 "AW %h len %0d id %h, expected %h len %0d slot %0d tag %0d",
                 m.addr,
                 m.len,
                 m.id,
                 b.addr,
                 b.len,
                 b.slot,
                 b.tag
                 ));
          for (int i = 0; i < data.size() && i <= b.len; i++) begin
            if (data[i] !== b.data[i] || strb[i] !== b.strb[i]) begin
              fail($sformatf("W beat %0d of AW %h differs from the client data", i, m.addr));
              break;
            end
          end
        end
        m.resp = bad_page(m.addr) ? AxiRespSlverr : AxiRespOkay;
        if (m.resp == AxiRespOkay) begin
          for (int i = 0; i < data.size(); i++)
          for (int k = 0; k < BeatBytes; k++)
          if (strb[i][k]) mem[m.addr+longint'(i*BeatBytes+k)] = data[i][k*8+:8];
        end
        m.due = cycle + longint'($urandom_range(1, max_latency));
        slot_open[1][c][id_slot(m.id)]++;
        mem_wr.push_back(m);
      end

      // write response
      if (wr_axi_rsp.b_valid && !wr_axi_req.b_ready) fail("BREADY low while B is valid");
      begin
        automatic int pick[$];
        bit seen[1 << RhAxiIdW];
        for (int i = 0; i < (1 << RhAxiIdW); i++) seen[i] = 1'b0;
        for (int i = 0; i < mem_wr.size(); i++) begin
          if (!seen[mem_wr[i].id] && mem_wr[i].due <= cycle) pick.push_back(i);
          seen[mem_wr[i].id] = 1'b1;
        end
        wr_axi_rsp.b_valid <= 1'b0;
        if (pick.size() != 0 && $urandom_range(0, 99) < r_valid_pct) begin
          int i;
          logic [RhAxiIdW-1:0] id;
          logic [1:0] resp;
          i    = pick[$urandom_range(0, pick.size() - 1)];
          id   = RhAxiIdW'(mem_wr[i].id);
          resp = mem_wr[i].resp;
          port_open[1][id_client(mem_wr[i].id)]--;
          slot_open[1][id_client(mem_wr[i].id)][id_slot(mem_wr[i].id)]--;
          tag_open[1][id_client(mem_wr[i].id)][mem_wr[i].id&63]--;
          mem_wr.delete(i);
          wr_axi_rsp.b_valid <= 1'b1;
          wr_axi_rsp.b.id    <= id;
          wr_axi_rsp.b.resp  <= resp;
        end
      end
    end
  end

  // nothing handshakes while in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (rd_req_ready != '0 || rd_rsp_valid != '0 || rd_axi_req.ar_valid || rd_axi_req.r_ready ||
          rd_fault_valid)
        fail("read mux output high in reset");
      if (wr_req_ready != '0 || wr_data_ready != '0 || wr_rsp_valid != '0 ||
          wr_axi_req.aw_valid || wr_axi_req.w_valid || wr_axi_req.b_ready || wr_fault_valid)
        fail("write mux output high in reset");
    end
  end

  // A local answer follows every earlier burst of its client and slot. Bursts of the client under
  // other slots may still be at the memory, which is counted.
  function automatic void check_local(bit write, int c, int slot);
    if (slot_open[write][c][slot] != 0)
      fail($sformatf(
           "local %s answer of client %0d slot %0d with %0d of its bursts at the memory",
           write ? "write" : "read",
           c,
           slot,
           slot_open[write][c][slot]
           ));
    for (int s = 0; s < RhSlots; s++) begin
      if (s != slot && slot_open[write][c][s] != 0) begin
        local_passed[write]++;
        break;
      end
    end
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit bench_empty();
    for (int c = 0; c < Clients; c++) begin
      if (rd_pending[c].size() != 0 || wr_pending[c].size() != 0 || wr_data_q[c].size() != 0)
        return 1'b0;
      for (int t = 0; t < 64; t++)
      if (rd_expect[c][t].size() != 0 || wr_expect[c][t].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string name);
    longint start;
    start = cycle;
    while (!(bench_empty() && rd_idle && wr_idle)) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        fail($sformatf("%s: watchdog, traffic did not drain", name));
        return;
      end
    end
    wait_cycles(4);
    if (!rd_idle || !wr_idle) fail($sformatf("%s: idle dropped with nothing queued", name));
  endtask

  task automatic check_phase(string name);
    int mismatches;
    int faults;
    mismatches = 0;
    faults     = 0;
    for (int d = 0; d < 2; d++)
      for (int s = 0; s < RhSlots; s++)
        for (int u = 0; u < 6; u++) begin
          faults += fault_seen[d][s][u];
          if (fault_seen[d][s][u] != fault_expect[d][s][u])
            fail($sformatf(
                 "%s: %s faults slot %0d unit %0d: %0d, expected %0d",
                 name,
                 d ? "write" : "read",
                 s,
                 u,
                 fault_seen[d][s][u],
                 fault_expect[d][s][u]
                 ));
        end
    foreach (mem[a]) begin
      if (!ref_mem.exists(a) || ref_mem[a] !== mem[a]) mismatches++;
    end
    foreach (ref_mem[a]) begin
      if (!mem.exists(a)) mismatches++;
    end
    checks++;
    if (mismatches != 0)
      fail($sformatf("%s: %0d memory bytes differ from the model", name, mismatches));
    for (int c = 0; c < Clients; c++)
      if (rd_port[c].size() != 0 || wr_port[c].size() != 0)
        fail($sformatf("%s: allowed bursts of client %0d never reached the port", name, c));
    $display("%s: %0d read bursts, %0d write bursts, %0d window faults, %0d memory bytes compared",
             name, rd_done_count, wr_done_count, faults, ref_mem.size());
  endtask

  task automatic random_traffic(int reads, int writes);
    for (int c = 0; c < Clients; c++) begin
      for (int i = 0; i < reads; i++) rd_pending[c].push_back(make_read(c));
      for (int i = 0; i < writes; i++) begin
        wr_budget[c] = i;
        wr_pending[c].push_back(make_write(c, 1'b0));
      end
    end
  endtask

  // allowed bursts at fresh addresses of one window, so that nothing waits for a local answer
  function automatic burst_c stream_burst(bit write, int client, int slot, int index, int len);
    burst_c b;
    int w;
    w        = write ? 2 : 0;
    b        = new();
    b.client = client;
    b.slot   = slot;
    b.tag    = write ? pick_tag(1'b1, client, slot) : pick_tag(1'b0, client, slot);
    b.len    = len;
    b.addr   = longint'(windows[slot][w].base) + longint'(client * 64 + index) * RhMaxBurstBytes;
    b.allow  = model_allow(write, client, slot, b.addr, b.len);
    b.bad    = bad_page(b.addr);
    for (int i = 0; write && i <= len; i++) begin
      b.data.push_back(random_beat());
      b.strb.push_back('1);
    end
    if (!b.allow) fail("streaming burst set up outside its window");
    return b;
  endfunction

  // At full rate the events of a list span one cycle fewer than their number. Client ports in
  // parallel can do better, so for them the span is only an upper bound.
  function automatic void check_rate(string name, longint events[$], int expected,
                                     bit parallel = 1'b0);
    longint span;
    checks++;
    if (events.size() != expected) begin
      fail($sformatf("%s: %0d events, expected %0d", name, events.size(), expected));
      return;
    end
    span = events[$] - events[0];
    $display("%s: %0d in %0d cycles", name, events.size(), span + 1);
    if (parallel ? span > longint'(expected - 1) : span != longint'(expected - 1))
      fail($sformatf("%s: %0d events took %0d cycles, not one per cycle", name, expected, span + 1
           ));
  endfunction

  // every client streams with no backpressure at the port
  task automatic rate_phase(int clients, int count);
    int first;
    first = clients == 1 ? 2 : 0;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_valid_pct = 100;
    max_latency = 40;
    rd_take_cycle.delete();
    ar_cycle.delete();
    wr_take_cycle.delete();
    aw_cycle.delete();
    w_cycle.delete();
    for (int c = first; c < first + clients; c++) begin
      for (int i = 0; i < count; i++) begin
        rd_pending[c].push_back(stream_burst(1'b0, c, c == 0 ? 0 : 1, i, $urandom_range(0, 15)));
        wr_budget[c] = i;
        wr_pending[c].push_back(stream_burst(1'b1, c, c == 0 ? 0 : 1, i, 0));
      end
    end
    @(negedge clk);
    steady = 1'b1;
    drain("rate");
    steady = 1'b0;
    check_rate($sformatf("%0d client read requests taken", clients), rd_take_cycle, clients * count,
               clients > 1);
    check_rate($sformatf("%0d client AR", clients), ar_cycle, clients * count);
    check_rate($sformatf("%0d client write requests taken", clients), wr_take_cycle,
               clients * count, clients > 1);
    check_rate($sformatf("%0d client AW", clients), aw_cycle, clients * count);
    check_rate($sformatf("%0d client W", clients), w_cycle, clients * count);
    if (clients == 1) begin
      checks++;
      $display("read request to AR: %0d cycles", ar_cycle[0] - rd_take_cycle[0]);
      if (ar_cycle[0] - rd_take_cycle[0] != 5)
        fail($sformatf(
             "first AR %0d cycles after its request was taken, expected 5",
             ar_cycle[0] - rd_take_cycle[0]
             ));
    end
  endtask

  initial begin
    void'($urandom(Seed));
    rd_req_valid  = '0;
    wr_req_valid  = '0;
    wr_data_valid = '0;
    rd_req        = '0;
    wr_req        = '0;
    wr_data       = '0;
    wr_strb       = '0;
    wr_last       = '0;
    windows       = '0;
    marker_seen   = 1'b0;
    steady        = 1'b0;
    ar_ready_pct  = 70;
    aw_ready_pct  = 70;
    w_ready_pct   = 75;
    r_valid_pct   = 80;
    max_latency   = 40;
    rd_done_count = 0;
    wr_done_count = 0;
    slot_changes  = 0;
    slot_overlaps = 0;
    for (int d = 0; d < 2; d++) for (int c = 0; c < Clients; c++) slot_now[d][c] = 0;
    clear_state();
    set_windows(64'h1_0000_0000);

    wait_cycles(5);
    rst_n = 1'b1;

    // random traffic from all clients
    random_traffic(60, 40);
    drain("random");
    check_phase("random");

    // window edges: exact fit and one beat over, one at a time
    for (int i = 0; i < 40; i++) begin
      int c;
      c = $urandom_range(1, 3);
      wr_pending[c].push_back(make_write(c, 1'b1));
      drain("edges");
      rd_pending[c].push_back(make_read(c));
      drain("edges");
    end
    check_phase("edges");

    // rejected burst followed at once by another client's burst
    begin
      burst_c bad;
      burst_c good;
      longint good_addr;
      bad        = new();
      bad.client = 1;
      bad.slot   = 0;
      bad.addr   = longint'(windows[0][0].base);
      bad.len    = MaxBeats - 1;
      bad.tag    = 5;
      bad.allow  = model_allow(1'b1, 1, 0, bad.addr, bad.len);
      bad.bad    = 1'b0;
      for (int i = 0; i < MaxBeats; i++) begin
        bad.data.push_back(marker_beat());
        bad.strb.push_back('1);
      end
      good       = make_write(2, 1'b0);
      good.slot  = 1;
      good.addr  = longint'(windows[1][2].base) + HalfSize - RhMaxBurstBytes;
      good.len   = MaxBeats - 1;
      good.tag   = 6;
      good.allow = model_allow(1'b1, 2, 1, good.addr, good.len);
      good.bad   = bad_page(good.addr);
      good.data.delete();
      good.strb.delete();
      for (int i = 0; i < MaxBeats; i++) begin
        good.data.push_back(random_beat());
        good.strb.push_back('1);
      end
      good_addr = good.addr;
      if (bad.allow || !good.allow || good.bad) fail("order test set up wrongly");
      wr_pending[1].push_back(bad);
      wait_cycles(1);
      wr_pending[2].push_back(good);
      drain("rejected then allowed");
      if (marker_seen) fail("a rejected burst reached the W channel");
      for (int i = 0; i < RhMaxBurstBytes; i++) begin
        if (!mem.exists(
                good_addr + i
            ) || mem[good_addr+i] !== good.data[i/BeatBytes][(i%BeatBytes)*8+:8]) begin
          fail("allowed burst after a rejected one did not land intact");
          break;
        end
      end
      for (int i = 0; i < RhMaxBurstBytes; i++) begin
        if (mem.exists(bad.addr + i)) begin
          fail("rejected burst changed memory");
          break;
        end
      end
      checks++;
      check_phase("rejected then allowed");
    end

    // reset in mid traffic, memory model reset with the block
    random_traffic(30, 20);
    wait_cycles(300);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(1);
    clear_state();
    set_windows(64'h2_0000_0000);
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    // a request that is valid in the first cycle after reset
    begin
      burst_c first_read;
      burst_c first_write;
      first_read        = make_read(1);
      first_read.slot   = 0;
      first_read.addr   = longint'(windows[0][0].base);
      first_read.allow  = model_allow(1'b0, 1, 0, first_read.addr, first_read.len);
      first_read.bad    = bad_page(first_read.addr);
      first_write       = make_write(2, 1'b0);
      first_write.slot  = 0;
      first_write.tag   = pick_tag(1'b1, 2, 0);
      first_write.addr  = longint'(windows[0][2].base) + HalfSize - RhMaxBurstBytes;
      first_write.allow = model_allow(1'b1, 2, 0, first_write.addr, first_write.len);
      first_write.bad   = bad_page(first_write.addr);
      if (!first_read.allow || !first_write.allow) fail("first access set up wrongly");
      rd_pending[1].push_back(first_read);
      wr_pending[2].push_back(first_write);
    end
    drain("first access after reset");
    check_phase("first access after reset");

    // random traffic with a slower memory after reset
    ar_ready_pct = 40;
    w_ready_pct  = 50;
    r_valid_pct  = 60;
    max_latency  = 120;
    random_traffic(40, 30);
    drain("after reset");
    check_phase("after reset");

    // windows across 16 MiB boundaries, random traffic and then edges one at a time
    set_windows(64'h3_0000_0000, 1'b1);
    random_traffic(30, 20);
    drain("straddling windows");
    for (int i = 0; i < 30; i++) begin
      int c;
      c = $urandom_range(1, 3);
      wr_pending[c].push_back(make_write(c, 1'b1));
      drain("straddling edges");
      rd_pending[c].push_back(make_read(c));
      drain("straddling edges");
    end
    check_phase("straddling windows");

    // one client and then all four at full rate
    rate_phase(1, 32);
    check_phase("one client at full rate");
    rate_phase(4, 16);
    check_phase("four clients at full rate");

    if (!rd_idle || !wr_idle) fail("muxes not idle at the end");
    if (slot_pending_set == 0) fail("no read request was ever pending");
    $display(
        "local answers with bursts of another slot of the client at the memory: %0d read, %0d write",
        local_passed[0], local_passed[1]);
    if (local_passed[0] == 0 || local_passed[1] == 0)
      fail("no local answer given while another slot of its client had a burst at the memory");
    if (slot_changes < 20) fail($sformatf("only %0d slot changes at the port", slot_changes));
    if (slot_overlaps < 10)
      fail($sformatf("only %0d slot changes of unheld clients with bursts open", slot_overlaps));
    if (errors == 0 && checks > 100) begin
      $display(
          "PASS tb_rh_axi_mux lanes %0d: %0d checks, %0d held and %0d open slot changes at the port, %0d slot-cycles with read requests pending",
          Lanes, checks, slot_changes, slot_overlaps, slot_pending_set);
    end else begin
      $display("FAIL tb_rh_axi_mux lanes %0d: %0d errors, %0d checks", Lanes, errors, checks);
    end
    $finish;
  end

  initial begin
    #(Watchdog * 20);
    $display("FAIL tb_rh_axi_mux lanes %0d: cycle watchdog", Lanes);
    $finish;
  end

endmodule
