module rh_gather_addr
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatLog2 = rh_beat_log2(Cfg),
    localparam int unsigned BeatAddrW = RhAddrW - BeatLog2,
    localparam int unsigned TraceBeatsW = RhTraceLenW - BeatLog2 + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic                   stop_i,
    input logic [    RhAddrW-1:0] trace_base_i,
    input logic [RhTraceLenW-1:0] trace_len_i,
    input logic [    RhAddrW-1:0] out_base_i,

    input  logic                idx_valid_i,
    output logic                idx_ready_o,
    input  logic [RhIndexW-1:0] idx_i,
    input  logic                idx_last_i,

    output logic                   trace_valid_o,
    input  logic                   trace_ready_i,
    output logic [  BeatAddrW-1:0] trace_beat_o,
    output logic [TraceBeatsW-1:0] trace_beats_o,
    output logic [   BeatLog2-1:0] trace_lo_o,
    output logic [   BeatLog2-1:0] trace_rot_o,
    output logic                   trace_last_o,

    output logic idle_o
);

  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned HalfW = RhIndexW / 2;
  localparam int unsigned PartW = HalfW + RhTraceLenW;
  localparam int unsigned Stages = 5;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned SpanW = RhTraceLenW + 1;

  typedef struct packed {
    logic [BeatAddrW-1:0]   beat;
    logic [TraceBeatsW-1:0] beats;
    logic [BeatLog2-1:0]    lo;
    logic [BeatLog2-1:0]    rot;
    logic                   last;
  } trace_t;

  logic   [             Stages-1:0] valid_q;
  logic   [             Stages-2:0] last_q;
  logic   [           RhIndexW-1:0] index_q;
  logic   [              PartW-1:0] part_low_q;
  logic   [              PartW-1:0] part_high_q;
  logic   [            RhAddrW-1:0] product_q;
  logic   [            RhAddrW-1:0] src_q;
  logic   [           BeatLog2-1:0] dst_lane_q;
  logic   [            RhAddrW-1:0] dst_next_q;
  logic   [              SpanW-1:0] span;
  trace_t                           trace_d;
  trace_t                           trace_q;
  trace_t                           trace_out;
  logic                             fifo_ready;
  logic                             fifo_valid;
  logic   [$clog2(FifoDepth+1)-1:0] fifo_count;

  // the pipeline never stalls, so input waits until the fifo can take every stage
  assign idx_ready_o = !stop_i && 32'(fifo_count) + Stages < FifoDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_q  <= '0;
    end else if (stop_i || start_i) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], idx_valid_i && idx_ready_o};
      last_q  <= {last_q[Stages-3:0], idx_last_i};
    end
  end

  // index times trace length, two partial products
  always_ff @(posedge clk_i) begin
    if (idx_valid_i && idx_ready_o) begin
      index_q <= idx_i;
    end
    if (valid_q[0]) begin
      part_low_q  <= index_q[HalfW-1:0] * trace_len_i;
      part_high_q <= index_q[RhIndexW-1:HalfW] * trace_len_i;
    end
    if (valid_q[1]) begin
      product_q <= RhAddrW'(part_low_q) + RhAddrW'({part_high_q, HalfW'(0)});
    end
    if (valid_q[2]) begin
      src_q      <= trace_base_i + product_q;
      dst_lane_q <= dst_next_q[BeatLog2-1:0];
    end
  end

  // output position advances by one trace
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_next_q <= '0;
    end else if (start_i) begin
      dst_next_q <= out_base_i;
    end else if (valid_q[2]) begin
      dst_next_q <= dst_next_q + RhAddrW'(trace_len_i);
    end
  end

  // beat span and lane rotation
  assign span = SpanW'(src_q[BeatLog2-1:0]) + SpanW'(trace_len_i) + SpanW'(BeatBytes - 1);

  always_comb begin
    trace_d.beat  = src_q[RhAddrW-1:BeatLog2];
    trace_d.beats = TraceBeatsW'(span >> BeatLog2);
    trace_d.lo    = src_q[BeatLog2-1:0];
    trace_d.rot   = dst_lane_q - src_q[BeatLog2-1:0];
    trace_d.last  = last_q[3];
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      trace_q <= trace_d;
    end
  end

  rh_fifo #(
      .T    (trace_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[4] && !stop_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (trace_q),
      .out_valid_o(fifo_valid),
      .out_ready_i(trace_ready_i || stop_i),
      .out_data_o (trace_out),
      .count_o    (fifo_count)
  );

  assign trace_valid_o = fifo_valid && !stop_i;
  assign trace_beat_o  = trace_out.beat;
  assign trace_beats_o = trace_out.beats;
  assign trace_lo_o    = trace_out.lo;
  assign trace_rot_o   = trace_out.rot;
  assign trace_last_o  = trace_out.last;

  assign idle_o        = valid_q == '0 && !fifo_valid;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[4] && !stop_i |-> fifo_ready)
  else $error("rh_gather_addr: trace fifo overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trace_valid_o && !trace_ready_i |=> stop_i || (trace_valid_o && $stable(
      trace_out
  )))
  else $error("rh_gather_addr: trace changed while waiting");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
