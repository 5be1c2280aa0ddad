module rh_gather_write
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    localparam int unsigned BeatBytes = rh_beat_bytes(Cfg),
    localparam int unsigned BeatLog2 = rh_beat_log2(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        start_i,
    input logic                        stop_i,
    input logic [         RhSlotW-1:0] slot_i,
    input logic [RhAddrW-BeatLog2-1:0] out_beat_i,

    output logic                 space_o,
    input  logic                 beat_valid_i,
    input  logic [ BeatBits-1:0] beat_data_i,
    input  logic [BeatBytes-1:0] beat_strb_i,
    input  logic                 beat_last_i,

    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output rh_mem_req_t wr_req_o,

    output logic                 wr_data_valid_o,
    input  logic                 wr_data_ready_i,
    output logic [ BeatBits-1:0] wr_data_o,
    output logic [BeatBytes-1:0] wr_strb_o,
    output logic                 wr_data_last_o,

    input logic wr_rsp_valid_i,

    output logic done_o,
    output logic idle_o
);

  localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
  localparam int unsigned BlockBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned BlockLog2 = $clog2(BlockBeats);
  localparam int unsigned DataDepth = 4 * BlockBeats;
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);
  localparam int unsigned BurstDepth = 8;
  localparam int unsigned PendingW = $clog2(BurstDepth + 1);
  localparam int unsigned MaxOutstanding = RhRdBursts;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);

  // the margin covers the beats still in the realigner when space drops, plus the final flush
  // and the registered count
  localparam int unsigned Margin = 8;

  typedef struct packed {
    logic [BeatBits-1:0]  data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } data_t;

  typedef struct packed {
    logic [BeatAddrW-1:0] beat;
    logic [7:0]           len;
    logic                 last;
  } burst_t;

  logic   [           BeatAddrW-1:0] dst_beat_q;
  logic   [           BeatAddrW-1:0] burst_beat_q;
  logic   [                     7:0] burst_len_q;
  logic                              burst_open_q;
  logic   [           BeatAddrW-1:0] burst_beat;
  logic   [                     7:0] burst_len;
  logic                              close;
  logic                              push;

  data_t                             data_in;
  data_t                             data_out;
  logic                              data_ready;
  logic                              data_valid;
  logic                              data_pop;
  logic   [          DataCountW-1:0] data_count;

  burst_t                            burst_in;
  burst_t                            burst_out;
  logic                              burst_ready;
  logic                              burst_valid;
  logic                              burst_pop;
  // the burst fifo is bounded by the data fifo, so its count is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic   [$clog2(BurstDepth+1)-1:0] burst_count;
  // verilator lint_on UNUSEDSIGNAL

  logic                              aw_fire;
  logic                              aw_waiting_q;
  logic                              w_fire;
  logic   [            PendingW-1:0] pending_q;
  logic   [        OutstandingW-1:0] outstanding_q;
  logic                              last_sent_q;

  assign space_o = 32'(data_count) + Margin <= DataDepth;

  // bursts close at a 1 KiB boundary or at the end of the output
  assign push = beat_valid_i && !stop_i;
  assign close = beat_last_i || dst_beat_q[BlockLog2-1:0] == '1;
  assign burst_beat = burst_open_q ? burst_beat_q : dst_beat_q;
  assign burst_len = burst_open_q ? burst_len_q + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_beat_q   <= '0;
      burst_beat_q <= '0;
      burst_len_q  <= '0;
      burst_open_q <= 1'b0;
    end else if (start_i) begin
      dst_beat_q   <= out_beat_i;
      burst_open_q <= 1'b0;
    end else if (push) begin
      dst_beat_q   <= dst_beat_q + 1'b1;
      burst_beat_q <= burst_beat;
      burst_len_q  <= burst_len;
      burst_open_q <= !close;
    end
  end

  assign data_in  = '{data: beat_data_i, strb: beat_strb_i, last: close};
  assign burst_in = '{beat: burst_beat, len: burst_len, last: beat_last_i};

  rh_fifo_ram #(
      .T    (data_t),
      .Depth(DataDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (data_ready),
      .in_data_i  (data_in),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_out),
      .count_o    (data_count)
  );

  rh_fifo #(
      .T    (burst_t),
      .Depth(BurstDepth)
  ) u_burst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push && close),
      .in_ready_o (burst_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_out),
      .count_o    (burst_count)
  );

  // address, issued once the whole burst is held. An address presented before a stop stays up
  // until it is taken, and its data are sent.
  assign wr_req_valid_o = burst_valid &&
                          (aw_waiting_q || !stop_i && outstanding_q != OutstandingW'(MaxOutstanding));
  assign wr_req_o = '{
          slot: slot_i,
          addr: {burst_out.beat, BeatLog2'(0)},
          len: burst_out.len,
          tag: '0
      };
  assign aw_fire = wr_req_valid_o && wr_req_ready_i;
  assign burst_pop = aw_fire || (burst_valid && stop_i && !aw_waiting_q);

  // data of granted bursts, the rest is dropped after a stop
  assign wr_data_valid_o = data_valid && pending_q != '0;
  assign wr_data_o = data_out.data;
  assign wr_strb_o = data_out.strb;
  assign wr_data_last_o = data_out.last;
  assign w_fire = wr_data_valid_o && wr_data_ready_i;
  assign data_pop = w_fire || (data_valid && stop_i && pending_q == '0 && !aw_waiting_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      outstanding_q <= '0;
      last_sent_q   <= 1'b0;
      aw_waiting_q  <= 1'b0;
    end else begin
      aw_waiting_q <= wr_req_valid_o && !wr_req_ready_i;
      pending_q <= pending_q + PendingW'(aw_fire) - PendingW'(w_fire && data_out.last);
      outstanding_q <= outstanding_q + OutstandingW'(aw_fire) - OutstandingW'(wr_rsp_valid_i);
      if (start_i) begin
        last_sent_q <= 1'b0;
      end else if (aw_fire && burst_out.last) begin
        last_sent_q <= 1'b1;
      end
    end
  end

  assign done_o = last_sent_q && pending_q == '0 && outstanding_q == '0;
  assign idle_o = !data_valid && data_count == '0 && !burst_valid && pending_q == '0 &&
                  outstanding_q == '0;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> data_ready)
  else $error("rh_gather_write: data fifo overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push && close |-> burst_ready)
  else $error("rh_gather_write: burst fifo overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> outstanding_q != '0)
  else $error("rh_gather_write: response without a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o |-> 32'(data_count) >= 32'(burst_out.len) + 1)
  else $error("rh_gather_write: burst requested before its data is held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("rh_gather_write: request withdrawn or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_valid_o && !aw_waiting_q |-> !stop_i)
  else $error("rh_gather_write: request first presented after a stop");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ) && $stable(
      wr_strb_o
  ) && $stable(
      wr_data_last_o
  ))
  else $error("rh_gather_write: data changed while waiting");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
