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

  logic                        range_valid_q;
  logic        [RhClientW-1:0] range_client_q;
  rh_mem_req_t                 range_req_q;
  logic        [     EndW-1:0] range_end_q;
  logic        [     EndW-1:0] range_end_d;
  logic        [RhWindows-1:0] window_hit;
  logic                        allow;

  // exclusive end of the burst, one bit wider so that a wrap is refused
  assign range_end_d = {1'b0, in_req_i.addr} + (EndW'({1'b0, in_req_i.len} + 9'd1) << BeatLog2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_valid_q <= 1'b0;
      out_valid_o   <= 1'b0;
    end else begin
      range_valid_q <= in_valid_i;
      out_valid_o   <= range_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      range_client_q <= in_client_i;
      range_req_q    <= in_req_i;
      range_end_q    <= range_end_d;
    end
  end

  // window compare
  always_comb begin
    for (int w = 0; w < RhWindows; w++) begin
      rh_window_t window;
      logic       permitted;
      window = windows_i[range_req_q.slot][w];
      permitted = Write ? window.write : window.read;
      window_hit[w] = permitted && range_req_q.addr >= window.base && range_end_q <= window.limit;
    end
  end

  assign allow = range_client_q == '0 || |window_hit;

  always_ff @(posedge clk_i) begin
    if (range_valid_q) begin
      out_client_o <= range_client_q;
      out_req_o    <= range_req_q;
      out_allow_o  <= allow;
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_allow_o))
  else $error("rh_axi_guard: unknown verdict");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_client_o != '0 && out_allow_o |-> out_req_o.addr[BeatLog2-1:0] == '0)
  else $error("rh_axi_guard: allowed a request that is not beat aligned");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
