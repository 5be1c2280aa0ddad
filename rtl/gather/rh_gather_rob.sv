module rh_gather_rob
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    localparam int unsigned BeatLog2 = rh_beat_log2(Cfg),
    localparam int unsigned BeatAddrW = RhAddrW - BeatLog2,
    localparam int unsigned TraceBeatsW = RhTraceLenW - BeatLog2 + 2,
    localparam int unsigned SlotW = $clog2(RhRdBursts)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic                   stop_i,
    input logic [RhTraceLenW-1:0] trace_len_i,

    input  logic                   trace_valid_i,
    output logic                   trace_ready_o,
    input  logic [  BeatAddrW-1:0] trace_beat_i,
    input  logic [TraceBeatsW-1:0] trace_beats_i,
    input  logic [   BeatLog2-1:0] trace_lo_i,
    input  logic [   BeatLog2-1:0] trace_rot_i,
    input  logic                   trace_last_i,

    output logic               req_valid_o,
    input  logic               req_ready_i,
    output logic [RhAddrW-1:0] req_addr_o,
    output logic [        7:0] req_len_o,
    output logic [  SlotW-1:0] req_slot_o,

    input logic                rsp_valid_i,
    input logic [   SlotW-1:0] rsp_slot_i,
    input logic                rsp_last_i,
    input logic [BeatBits-1:0] rsp_data_i,

    input  logic                space_i,
    output logic                beat_valid_o,
    output logic [BeatBits-1:0] beat_data_o,
    output logic [  BeatLog2:0] beat_bytes_o,
    output logic [BeatLog2-1:0] beat_rot_o,
    output logic                beat_last_o,

    output logic idle_o
);

  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned Slots = RhRdBursts;
  localparam int unsigned BlockBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned BlockLog2 = $clog2(BlockBeats);
  localparam int unsigned BurstW = BlockLog2 + 1;
  localparam int unsigned UsedW = SlotW + 1;
  localparam int unsigned RamDepth = Slots * BlockBeats;
  localparam int unsigned RamAddrW = SlotW + BlockLog2;
  localparam int unsigned InfoDepth = Slots;

  typedef struct packed {
    logic [BeatLog2:0]   first_bytes;
    logic [BeatLog2-1:0] rot;
    logic                last;
  } info_t;

  // issue
  logic                                           active_q;
  logic  [          BeatAddrW-1:0]                cur_beat_q;
  logic  [        TraceBeatsW-1:0]                left_q;
  logic  [             BurstW-1:0]                to_block;
  logic  [             BurstW-1:0]                burst_beats;
  logic                                           load;
  logic                                           req_fire;
  logic  [              SlotW-1:0]                tail_q;
  logic  [              UsedW-1:0]                used_q;

  // slots
  logic  [              Slots-1:0]                done_q;
  logic  [              Slots-1:0][BlockLog2-1:0] last_beat_q;
  logic  [              Slots-1:0][BlockLog2-1:0] fill_q;

  // response stage
  logic                                           rsp_valid_q;
  logic  [              SlotW-1:0]                rsp_slot_q;
  logic                                           rsp_last_q;
  logic  [           BeatBits-1:0]                rsp_data_q;

  // consumer
  logic                                           info_push_ready;
  logic                                           info_valid;
  logic                                           info_pop;
  info_t                                          info_in;
  info_t                                          info;
  logic  [$clog2(InfoDepth+1)-1:0]                info_count;
  logic  [              SlotW-1:0]                head_q;
  logic  [          BlockLog2-1:0]                head_beat_q;
  logic  [        RhTraceLenW-1:0]                remain_q;
  logic                                           first_q;
  logic  [             BeatLog2:0]                avail;
  logic  [             BeatLog2:0]                take;
  logic                                           trace_end;
  logic                                           slot_end;
  logic                                           arrived;
  logic                                           read_fire;
  logic  [           RamAddrW-1:0]                read_addr;

  // burst sizing
  assign to_block = BurstW'(BlockBeats) - BurstW'(cur_beat_q[BlockLog2-1:0]);

  always_comb begin
    if (left_q < TraceBeatsW'(to_block)) begin
      burst_beats = BurstW'(left_q);
    end else begin
      burst_beats = to_block;
    end
  end

  assign load = !active_q && trace_valid_i && info_push_ready && !stop_i;
  assign trace_ready_o = load;

  assign info_in = '{
          first_bytes: (BeatLog2 + 1)'(BeatBytes) - (BeatLog2 + 1)'(trace_lo_i),
          rot: trace_rot_i,
          last: trace_last_i
      };

  assign req_valid_o = active_q && !stop_i && used_q != UsedW'(Slots);
  assign req_addr_o = {cur_beat_q, BeatLog2'(0)};
  assign req_len_o = 8'(burst_beats - 1'b1);
  assign req_slot_o = tail_q;
  assign req_fire = req_valid_o && req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      cur_beat_q <= '0;
      left_q     <= '0;
      tail_q     <= '0;
    end else if (start_i || stop_i) begin
      active_q <= 1'b0;
      tail_q   <= start_i ? '0 : tail_q;
    end else if (load) begin
      active_q   <= 1'b1;
      cur_beat_q <= trace_beat_i;
      left_q     <= trace_beats_i;
    end else if (req_fire) begin
      active_q   <= left_q != TraceBeatsW'(burst_beats);
      cur_beat_q <= cur_beat_q + BeatAddrW'(burst_beats);
      left_q     <= left_q - TraceBeatsW'(burst_beats);
      tail_q     <= tail_q + 1'b1;
    end
  end

  rh_fifo #(
      .T    (info_t),
      .Depth(InfoDepth)
  ) u_info (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (load),
      .in_ready_o (info_push_ready),
      .in_data_i  (info_in),
      .out_valid_o(info_valid),
      .out_ready_i(info_pop),
      .out_data_o (info),
      .count_o    (info_count)
  );

  // response stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_slot_q <= rsp_slot_i;
      rsp_last_q <= rsp_last_i;
      rsp_data_q <= rsp_data_i;
    end
  end

  // slot bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= '0;
      fill_q      <= '0;
      last_beat_q <= '0;
    end else if (start_i) begin
      done_q <= '0;
      fill_q <= '0;
    end else begin
      if (req_fire) begin
        last_beat_q[tail_q] <= BlockLog2'(burst_beats - 1'b1);
      end
      if (rsp_valid_q) begin
        fill_q[rsp_slot_q] <= rsp_last_q ? '0 : fill_q[rsp_slot_q] + 1'b1;
        if (rsp_last_q) begin
          done_q[rsp_slot_q] <= 1'b1;
        end
      end
      if (read_fire && slot_end) begin
        done_q[head_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (start_i) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + UsedW'(req_fire) - UsedW'(read_fire && slot_end);
    end
  end

  rh_ram_1r1w #(
      .Width(BeatBits),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (rsp_valid_q),
      .waddr_i({rsp_slot_q, fill_q[rsp_slot_q]}),
      .wdata_i(rsp_data_q),
      .re_i   (read_fire),
      .raddr_i(read_addr),
      .rdata_o(beat_data_o)
  );

  // consumer, in issue order
  assign avail = first_q ? info.first_bytes : (BeatLog2 + 1)'(BeatBytes);
  assign trace_end = remain_q <= RhTraceLenW'(avail);
  assign take = trace_end ? (BeatLog2 + 1)'(remain_q) : avail;
  assign slot_end = head_beat_q == last_beat_q[head_q];
  // a beat can leave as soon as it is written, ahead of the rest of its burst
  assign arrived = done_q[head_q] || fill_q[head_q] > head_beat_q;
  assign read_fire = !stop_i && arrived && info_valid && space_i;
  assign read_addr = {head_q, head_beat_q};
  assign info_pop = info_valid && (stop_i || (read_fire && trace_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      head_beat_q <= '0;
      remain_q    <= '0;
      first_q     <= 1'b1;
    end else if (start_i) begin
      head_q      <= '0;
      head_beat_q <= '0;
      remain_q    <= trace_len_i;
      first_q     <= 1'b1;
    end else if (read_fire) begin
      first_q     <= trace_end;
      remain_q    <= trace_end ? trace_len_i : remain_q - RhTraceLenW'(take);
      head_beat_q <= slot_end ? '0 : head_beat_q + 1'b1;
      head_q      <= slot_end ? head_q + 1'b1 : head_q;
    end
  end

  // beat attributes, aligned with the ram output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_o <= 1'b0;
    end else begin
      beat_valid_o <= read_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      beat_bytes_o <= take;
      beat_rot_o   <= info.rot;
      beat_last_o  <= trace_end && info.last;
    end
  end

  assign idle_o = !active_q && info_count == '0 && !rsp_valid_q && !beat_valid_o;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_fire && trace_end |-> slot_end)
  else $error("rh_gather_rob: trace ends inside a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_q && rsp_last_q |-> fill_q[rsp_slot_q] == last_beat_q[rsp_slot_q])
  else $error("rh_gather_rob: burst length differs from its request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= UsedW'(Slots))
  else $error("rh_gather_rob: more slots used than exist");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_fire |-> !done_q[tail_q])
  else $error("rh_gather_rob: burst issued into an occupied slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_q && !rsp_last_q |-> fill_q[rsp_slot_q] != '1)
  else $error("rh_gather_rob: burst longer than its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_fire |-> 32'(req_addr_o[9:0]) + (32'(req_len_o) + 1) * BeatBytes <= 1024)
  else $error("rh_gather_rob: burst crosses 1 KiB");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> stop_i || (req_valid_o && $stable(
      req_addr_o
  ) && $stable(
      req_len_o
  ) && $stable(
      req_slot_o
  )))
  else $error("rh_gather_rob: request changed while waiting");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
