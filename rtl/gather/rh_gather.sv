module rh_gather
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  rh_gather_cmd_t cmd_i,

    output logic                                rd_req_valid_o,
    input  logic                                rd_req_ready_i,
    output rh_mem_req_t                         rd_req_o,
    input  logic                                rd_rsp_valid_i,
    input  rh_rd_rsp_t                          rd_rsp_i,
    input  logic        [rh_beat_bits(Cfg)-1:0] rd_data_i,

    output logic                                 wr_req_valid_o,
    input  logic                                 wr_req_ready_i,
    output rh_mem_req_t                          wr_req_o,
    output logic                                 wr_data_valid_o,
    input  logic                                 wr_data_ready_i,
    output logic        [ rh_beat_bits(Cfg)-1:0] wr_data_o,
    output logic        [rh_beat_bytes(Cfg)-1:0] wr_strb_o,
    output logic                                 wr_data_last_o,
    input  logic                                 wr_rsp_valid_i,
    // write responses are only counted, so their tag is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  rh_wr_rsp_t                           wr_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic       rpt_valid_o,
    output rh_report_t rpt_o,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
  localparam int unsigned TraceBeatsW = RhTraceLenW - BeatLog2 + 2;
  localparam int unsigned SlotW = $clog2(RhRdBursts);
  localparam int unsigned ReadsW = $clog2(RhRdBursts + 1);
  localparam logic [RhTagW-1:0] IndexTag = RhTagW'(RhRdBursts);
  localparam logic [3:0] UnitGather = 4'd5;

  // command and drain state
  logic                             busy_q;
  logic                             busy_d;
  logic                             ready_q;
  logic                             start_q;
  rh_gather_cmd_t                   cmd_q;
  logic                             cmd_fire;
  logic                             killed;
  logic                             error_q;
  logic           [            1:0] error_resp_q;
  logic                             stop;
  logic                             kill_valid_q;
  logic           [    RhSlotW-1:0] kill_slot_q;
  logic                             kill_now;
  logic                             finish;
  logic                             all_idle;
  logic           [     ReadsW-1:0] reads_q;
  logic                             read_allow;
  logic                             read_load;
  logic                             kill_arriving;
  logic                             rd_req_valid_q;
  rh_mem_req_t                      rd_req_q;
  logic                             rpt_valid_q;
  rh_report_t                       rpt_q;
  logic                             rpt_killed;

  // kill and quiet
  logic           [    RhSlots-1:0] slot_kill;
  logic           [    RhSlots-1:0] slot_held_next;
  logic           [    RhSlots-1:0] slot_killed_q;
  logic           [    RhSlots-1:0] slot_pending;
  logic           [    RhSlots-1:0] quiet_ready;
  logic           [    RhSlotW-1:0] quiet_pick;
  logic                             quiet_valid_q;
  logic           [    RhSlotW-1:0] quiet_slot_q;

  // index reader
  logic                             index_req_valid;
  logic                             index_req_ready;
  logic           [    RhAddrW-1:0] index_req_addr;
  logic           [            7:0] index_req_len;
  logic                             index_rsp_valid;
  logic                             index_valid;
  logic                             index_ready;
  logic           [   RhIndexW-1:0] index;
  logic                             index_last;
  logic                             index_idle;

  // address generator
  logic                             trace_valid;
  logic                             trace_ready;
  logic           [  BeatAddrW-1:0] trace_beat;
  logic           [TraceBeatsW-1:0] trace_beats;
  logic           [   BeatLog2-1:0] trace_lo;
  logic           [   BeatLog2-1:0] trace_rot;
  logic                             trace_last;
  logic                             addr_idle;

  // reorder buffer
  logic                             burst_req_valid;
  logic                             burst_req_ready;
  logic           [    RhAddrW-1:0] burst_req_addr;
  logic           [            7:0] burst_req_len;
  logic           [      SlotW-1:0] burst_req_slot;
  logic                             burst_rsp_valid;
  logic                             space;
  logic                             beat_valid;
  logic           [   BeatBits-1:0] beat_data;
  logic           [     BeatLog2:0] beat_bytes;
  logic           [   BeatLog2-1:0] beat_rot;
  logic                             beat_last;
  logic                             rob_idle;

  // realigner and writer
  logic                             out_valid;
  logic           [   BeatBits-1:0] out_data;
  logic           [  BeatBytes-1:0] out_strb;
  logic                             out_last;
  logic                             align_idle;
  logic                             write_done;
  logic                             write_idle;

  // ready is a flop so that it stays low in reset
  assign cmd_ready_o = ready_q;
  assign cmd_fire    = cmd_valid_i && ready_q;
  assign busy_d      = cmd_fire || (busy_q && !finish);
  assign stop        = killed || kill_now || error_q;

  // the kill port is registered, so a request or report of the slot can still leave in the kill's
  // own cycle and the quiet waits for it
  assign kill_now    = kill_valid_q && busy_q && kill_slot_q == cmd_q.slot;
  assign killed      = busy_q && slot_killed_q[cmd_q.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      ready_q      <= 1'b0;
      start_q      <= 1'b0;
      error_q      <= 1'b0;
      error_resp_q <= '0;
    end else begin
      start_q <= cmd_fire;
      busy_q  <= busy_d;
      ready_q <= !busy_d;
      if (cmd_fire) begin
        error_q      <= 1'b0;
        error_resp_q <= '0;
      end else if (busy_q && !finish) begin
        if (!error_q && rd_rsp_valid_i && rd_rsp_i.resp != AxiRespOkay) begin
          error_q      <= 1'b1;
          error_resp_q <= rd_rsp_i.resp;
        end else if (!error_q && wr_rsp_valid_i && wr_rsp_i.resp != AxiRespOkay) begin
          error_q      <= 1'b1;
          error_resp_q <= wr_rsp_i.resp;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      cmd_q <= cmd_i;
    end
  end

  // read bursts loaded into the request register or in flight, index and trace together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + ReadsW'(read_load) - ReadsW'(rd_rsp_valid_i && rd_rsp_i.last);
    end
  end

  // read request register, index list first. The raw kill port only blocks the load, so a request
  // of the slot is never first presented after the kill's cycle, and one already presented stays
  // up until it is taken.
  assign kill_arriving   = kill_valid_i && busy_q && kill_slot_i == cmd_q.slot;
  assign read_allow      = reads_q != ReadsW'(RhRdBursts) && (!rd_req_valid_q || rd_req_ready_i);
  assign read_load       = (index_req_valid || burst_req_valid) && read_allow && !kill_arriving;
  assign index_req_ready = read_load && index_req_valid;
  assign burst_req_ready = read_load && !index_req_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
    end else if (read_load) begin
      rd_req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      rd_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_load) begin
      rd_req_q.slot <= cmd_q.slot;
      if (index_req_valid) begin
        rd_req_q.addr <= index_req_addr;
        rd_req_q.len  <= index_req_len;
        rd_req_q.tag  <= IndexTag;
      end else begin
        rd_req_q.addr <= burst_req_addr;
        rd_req_q.len  <= burst_req_len;
        rd_req_q.tag  <= RhTagW'(burst_req_slot);
      end
    end
  end

  assign rd_req_valid_o  = rd_req_valid_q;
  assign rd_req_o        = rd_req_q;

  assign index_rsp_valid = rd_rsp_valid_i && rd_rsp_i.tag == IndexTag;
  assign burst_rsp_valid = rd_rsp_valid_i && rd_rsp_i.tag != IndexTag;

  rh_gather_index #(
      .Cfg(Cfg)
  ) u_index (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_q),
      .stop_i      (stop),
      .index_base_i(cmd_q.index_base),
      .count_i     (cmd_q.count),
      .req_valid_o (index_req_valid),
      .req_ready_i (index_req_ready),
      .req_addr_o  (index_req_addr),
      .req_len_o   (index_req_len),
      .rsp_valid_i (index_rsp_valid),
      .rsp_data_i  (rd_data_i),
      .idx_valid_o (index_valid),
      .idx_ready_i (index_ready),
      .idx_o       (index),
      .idx_last_o  (index_last),
      .idle_o      (index_idle)
  );

  rh_gather_addr #(
      .Cfg(Cfg)
  ) u_addr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_q),
      .stop_i       (stop),
      .trace_base_i (cmd_q.trace_base),
      .trace_len_i  (cmd_q.trace_len),
      .out_base_i   (cmd_q.out_base),
      .idx_valid_i  (index_valid),
      .idx_ready_o  (index_ready),
      .idx_i        (index),
      .idx_last_i   (index_last),
      .trace_valid_o(trace_valid),
      .trace_ready_i(trace_ready),
      .trace_beat_o (trace_beat),
      .trace_beats_o(trace_beats),
      .trace_lo_o   (trace_lo),
      .trace_rot_o  (trace_rot),
      .trace_last_o (trace_last),
      .idle_o       (addr_idle)
  );

  rh_gather_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_q),
      .stop_i       (stop),
      .trace_len_i  (cmd_q.trace_len),
      .trace_valid_i(trace_valid),
      .trace_ready_o(trace_ready),
      .trace_beat_i (trace_beat),
      .trace_beats_i(trace_beats),
      .trace_lo_i   (trace_lo),
      .trace_rot_i  (trace_rot),
      .trace_last_i (trace_last),
      .req_valid_o  (burst_req_valid),
      .req_ready_i  (burst_req_ready),
      .req_addr_o   (burst_req_addr),
      .req_len_o    (burst_req_len),
      .req_slot_o   (burst_req_slot),
      .rsp_valid_i  (burst_rsp_valid),
      .rsp_slot_i   (rd_rsp_i.tag[SlotW-1:0]),
      .rsp_last_i   (rd_rsp_i.last),
      .rsp_data_i   (rd_data_i),
      .space_i      (space),
      .beat_valid_o (beat_valid),
      .beat_data_o  (beat_data),
      .beat_bytes_o (beat_bytes),
      .beat_rot_o   (beat_rot),
      .beat_last_o  (beat_last),
      .idle_o       (rob_idle)
  );

  rh_gather_align #(
      .Cfg(Cfg)
  ) u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_q),
      .stop_i      (stop),
      .start_lane_i(cmd_q.out_base[BeatLog2-1:0]),
      .beat_valid_i(beat_valid),
      .beat_data_i (beat_data),
      .beat_bytes_i(beat_bytes),
      .beat_rot_i  (beat_rot),
      .beat_last_i (beat_last),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_strb_o  (out_strb),
      .out_last_o  (out_last),
      .idle_o      (align_idle)
  );

  rh_gather_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_q),
      .stop_i         (stop),
      .slot_i         (cmd_q.slot),
      .out_beat_i     (cmd_q.out_base[RhAddrW-1:BeatLog2]),
      .space_o        (space),
      .beat_valid_i   (out_valid),
      .beat_data_i    (out_data),
      .beat_strb_i    (out_strb),
      .beat_last_i    (out_last),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_strb_o      (wr_strb_o),
      .wr_data_last_o (wr_data_last_o),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .done_o         (write_done),
      .idle_o         (write_idle)
  );

  // completion once every response is back
  assign all_idle = index_idle && addr_idle && rob_idle && align_idle && write_idle;
  assign finish   = busy_q && !start_q && (write_done || stop) && all_idle && reads_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= 1'b0;
      rpt_q       <= '0;
    end else begin
      rpt_valid_q <= finish && !killed && !kill_now;
      if (finish) begin
        rpt_q.slot   <= cmd_q.slot;
        rpt_q.status <= error_q ? StatusBusError : StatusOk;
        rpt_q.detail <= error_q ? 24'({UnitGather, error_resp_q}) : '0;
      end
    end
  end

  // a registered kill that meets the report wins
  assign rpt_killed  = rpt_valid_q && slot_pending[rpt_q.slot];
  assign rpt_valid_o = rpt_valid_q && !rpt_killed;
  assign rpt_o       = rpt_q;

  // kill register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_valid_q <= 1'b0;
      kill_slot_q  <= '0;
    end else begin
      kill_valid_q <= kill_valid_i;
      kill_slot_q  <= kill_slot_i;
    end
  end

  // the quiet is chosen from what the unit holds in the next cycle, so a command taken now
  // already holds its slot
  always_comb begin
    for (int slot = 0; slot < RhSlots; slot++) begin
      slot_kill[slot] = kill_valid_q && kill_slot_q == RhSlotW'(slot);
      slot_held_next[slot] = busy_q && !finish && cmd_q.slot == RhSlotW'(slot) ||
                             cmd_fire && cmd_i.slot == RhSlotW'(slot);
    end
  end

  assign slot_pending = slot_killed_q | slot_kill;
  assign quiet_ready  = slot_pending & ~slot_held_next;

  always_comb begin
    quiet_pick = '0;
    for (int slot = RhSlots - 1; slot >= 0; slot--) begin
      if (quiet_ready[slot]) begin
        quiet_pick = RhSlotW'(slot);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_killed_q <= '0;
      quiet_valid_q <= 1'b0;
      quiet_slot_q  <= '0;
    end else begin
      slot_killed_q <= slot_pending & ~(|quiet_ready ? RhSlots'(1) << quiet_pick : '0);
      quiet_valid_q <= |quiet_ready;
      quiet_slot_q  <= quiet_pick;
    end
  end

  assign quiet_valid_o = quiet_valid_q;
  assign quiet_slot_o  = quiet_slot_q;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= ReadsW'(RhRdBursts))
  else $error("rh_gather: more read bursts in flight than allowed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i && rd_rsp_i.last |-> reads_q != '0)
  else $error("rh_gather: read response without a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_load |-> busy_q && !stop)
  else $error("rh_gather: read request loaded while idle or stopped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |-> busy_q)
  else $error("rh_gather: read request while idle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("rh_gather: read request withdrawn or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet_valid_q |-> !(busy_q && cmd_q.slot == quiet_slot_q))
  else $error("rh_gather: quiet while the slot is still held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet_valid_q |-> !slot_killed_q[quiet_slot_q])
  else $error("rh_gather: killed flag kept after its quiet");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpt_valid_o |-> !(quiet_valid_q && quiet_slot_q == rpt_o.slot))
  else $error("rh_gather: report in the cycle of its quiet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> !busy_q)
  else $error("rh_gather: ready while a command is held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_fire |-> cmd_i.count != '0)
  else $error("rh_gather: command with no traces");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_fire |-> cmd_i.trace_len >= RhTraceLenW'(RhMinTraceLen) &&
      cmd_i.trace_len <= RhTraceLenW'(RhMaxTraceLen) && cmd_i.index_base[1:0] == '0)
  else $error("rh_gather: command outside the legal range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |-> rd_req_o.len <= 8'(
      RhMaxBurstBytes / BeatBytes - 1))
  else $error("rh_gather: read burst above 1 KiB");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
