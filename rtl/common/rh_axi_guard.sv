module rh_axi_guard
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter bit Write = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        in_valid_i,
    input logic        [RhClientW-1:0] in_client_i,
    input rh_mem_req_t                 in_req_i,

    input rh_slot_windows_t [RhSlots-1:0] windows_i,

    output logic                        out_valid_o,
    output logic        [RhClientW-1:0] out_client_o,
    output rh_mem_req_t                 out_req_o,
    output logic                        out_allow_o
);

  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned EndW = RhAddrW + 1;
  localparam int unsigned LowW = RhAddrW / 2;

  typedef struct packed {
    logic [RhAddrW-1:0] base;
    logic [EndW-1:0]    limit;
    logic               permitted;
  } bounds_t;

  // halves of the two compares of one window
  typedef struct packed {
    logic base_above;
    logic base_equal;
    logic base_low_ok;
    logic end_below;
    logic end_equal;
    logic end_low_ok;
    logic permitted;
  } split_t;

  logic                        range_valid_q;
  logic        [RhClientW-1:0] range_client_q;
  rh_mem_req_t                 range_req_q;
  logic        [     EndW-1:0] range_end_q;
  bounds_t     [RhWindows-1:0] bounds_q;
  logic        [     EndW-1:0] range_end_d;
  bounds_t     [RhWindows-1:0] bounds_d;

  logic                        compare_valid_q;
  logic        [RhClientW-1:0] compare_client_q;
  rh_mem_req_t                 compare_req_q;
  split_t      [RhWindows-1:0] split_q;
  split_t      [RhWindows-1:0] split_d;

  logic        [RhWindows-1:0] window_hit;
  logic                        allow;

  // range stage: burst end and the slot's windows, registered ahead of the compares
  // exclusive end of the burst, one bit wider so that a wrap is refused
  assign range_end_d = {1'b0, in_req_i.addr} + (EndW'({1'b0, in_req_i.len} + 9'd1) << BeatLog2);

  always_comb begin
    for (int w = 0; w < RhWindows; w++) begin
      rh_window_t window;
      window = windows_i[in_req_i.slot][w];
      bounds_d[w] = '{
          base: window.base,
          limit: window.limit,
          permitted: Write ? window.write : window.read
      };
    end
  end

  // compare stage: each 48-bit compare split into halves, joined in the verdict stage
  always_comb begin
    for (int w = 0; w < RhWindows; w++) begin
      split_d[w].base_above  = range_req_q.addr[RhAddrW-1:LowW] > bounds_q[w].base[RhAddrW-1:LowW];
      split_d[w].base_equal  = range_req_q.addr[RhAddrW-1:LowW] == bounds_q[w].base[RhAddrW-1:LowW];
      split_d[w].base_low_ok = range_req_q.addr[LowW-1:0] >= bounds_q[w].base[LowW-1:0];
      split_d[w].end_below   = range_end_q[EndW-1:LowW] < bounds_q[w].limit[EndW-1:LowW];
      split_d[w].end_equal   = range_end_q[EndW-1:LowW] == bounds_q[w].limit[EndW-1:LowW];
      split_d[w].end_low_ok  = range_end_q[LowW-1:0] <= bounds_q[w].limit[LowW-1:0];
      split_d[w].permitted   = bounds_q[w].permitted;
    end
  end

  // verdict stage
  always_comb begin
    for (int w = 0; w < RhWindows; w++) begin
      window_hit[w] = split_q[w].permitted
          && (split_q[w].base_above || split_q[w].base_equal && split_q[w].base_low_ok)
          && (split_q[w].end_below || split_q[w].end_equal && split_q[w].end_low_ok);
    end
  end

  assign allow = compare_client_q == '0 || |window_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_valid_q   <= 1'b0;
      compare_valid_q <= 1'b0;
      out_valid_o     <= 1'b0;
    end else begin
      range_valid_q   <= in_valid_i;
      compare_valid_q <= range_valid_q;
      out_valid_o     <= compare_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      range_client_q <= in_client_i;
      range_req_q    <= in_req_i;
      range_end_q    <= range_end_d;
      bounds_q       <= bounds_d;
    end
    if (range_valid_q) begin
      compare_client_q <= range_client_q;
      compare_req_q    <= range_req_q;
      split_q          <= split_d;
    end
    if (compare_valid_q) begin
      out_client_o <= compare_client_q;
      out_req_o    <= compare_req_q;
      out_allow_o  <= allow;
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  logic [RhWindows-1:0] whole_hit;
  logic                 whole_allow_q;
  logic                 whole_out_q;

  // the same verdict from whole-width compares, two stages behind the range stage
  always_comb begin
    for (int w = 0; w < RhWindows; w++) begin
      whole_hit[w] = bounds_q[w].permitted && range_req_q.addr >= bounds_q[w].base &&
          range_end_q <= bounds_q[w].limit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (range_valid_q) begin
      whole_allow_q <= range_client_q == '0 || |whole_hit;
    end
    if (compare_valid_q) begin
      whole_out_q <= whole_allow_q;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_allow_o))
  else $error("rh_axi_guard: unknown verdict");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_allow_o == whole_out_q)
  else $error("rh_axi_guard: split compare disagrees with the whole compare");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_client_o != '0 && out_allow_o |-> out_req_o.addr[BeatLog2-1:0] == '0)
  else $error("rh_axi_guard: allowed a request that is not beat aligned");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
