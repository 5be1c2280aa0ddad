module rh_extract_req
  import rh_pkg::*;
  import rh_extract_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            cmd_valid_i,
    output logic            cmd_ready_o,
    input  rh_extract_cmd_t cmd_i,

    input logic [RhSlots-1:0] stop_i,

    output logic               drop_valid_o,
    output logic [RhSlotW-1:0] drop_slot_o,
    output logic               release_valid_o,

    output logic            job_valid_o,
    input  logic            job_ready_i,
    output rh_extract_job_t job_o,

    output logic              burst_valid_o,
    input  logic              burst_ready_i,
    output rh_extract_burst_t burst_o,
    input  logic              burst_idle_i,
    input  logic              beat_pop_i,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output rh_mem_req_t rd_req_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned BeatLog = rh_beat_log2(Cfg);
  localparam int unsigned BeatAddrW = RhAddrW - BeatLog;
  localparam int unsigned KbBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned KbLog = $clog2(KbBeats);
  localparam int unsigned BufferBeats = RhxBufferBytes / BeatBytes;
  localparam int unsigned ReserveW = $clog2(BufferBeats + 1);
  localparam int unsigned WindowBeats = (RhHeaderSpan - 1 + BeatBytes - 1) / BeatBytes + 1;
  localparam int unsigned Bias = (WindowBeats - 1) * BeatBytes;
  localparam int unsigned StrideW = 17;
  localparam int unsigned SetupSteps = StrideW;
  localparam int unsigned LenW = 6;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StSum0,
    StSum1,
    StSum2,
    StSum3,
    StJob,
    StIssue,
    StMarker
  } state_e;

  state_e                                           state_q;
  logic                                             alive_q;
  rh_extract_cmd_t                                  cmd_q;
  logic              [            4:0]              step_q;
  logic              [            7:0]              lo_q;
  logic              [            8:0]              hi_q;
  logic              [            6:0]              key_pos_q;
  rh_extract_field_t [RhMaxFields-1:0]              fields_q;
  logic              [    RhAddrW-1:0]              mcand_q;
  logic              [    StrideW-1:0]              mplier_q;
  logic              [    RhAddrW-1:0]              product_q;
  logic              [   RhMaxLanes:0][RhxPosW-1:0] steps_q;
  logic              [   RhMaxLanes:0][RhxPosW-1:0] start_q;
  logic              [    RhxPosW-1:0]              limit_q;
  logic              [            8:0]              width_q;
  logic              [    RhAddrW-1:0]              span_q;
  logic              [    RhAddrW-1:0]              end_q;
  logic              [    RhAddrW-1:0]              last_q;
  logic                                             sparse_q;
  logic              [  BeatAddrW-1:0]              beat_q;
  logic              [    BeatAddrW:0]              remaining_q;
  logic              [   RhCountW-1:0]              headers_q;
  logic                                             first_q;
  logic                                             split_q;
  logic              [   ReserveW-1:0]              reserved_q;
  logic                                             marker_wait_q;
  logic                                             req_valid_q;
  rh_mem_req_t                                      req_q;

  logic                                             stopped;
  logic                                             accept;
  logic                                             out_free;
  logic                                             issue_ok;
  logic                                             issue;
  logic                                             marker_push;
  logic              [       LenW-1:0]              burst_len;
  logic              [  BeatAddrW-1:0]              burst_first;
  logic              [  BeatAddrW-1:0]              burst_last;
  logic                                             burst_end;
  logic                                             header_done;
  logic              [  BeatAddrW-1:0]              span_beat;
  logic              [  BeatAddrW-1:0]              end_beat;
  logic                                             crosses;
  logic              [    BeatAddrW:0]              dense_len;
  rh_extract_step_e                                 burst_step;

  assign stopped = stop_i[cmd_q.slot];
  assign accept = cmd_valid_i && cmd_ready_o;
  assign cmd_ready_o = alive_q && state_q == StIdle;
  assign out_free = !req_valid_q || rd_req_ready_i;

  // burst selection
  // A gap between spans shorter than a beat leaves no beat unread, so such jobs read their whole
  // range in bursts that stop at KiB boundaries. Sparser jobs read each header on its own.
  assign span_beat = span_q[RhAddrW-1:BeatLog];
  assign end_beat = end_q[RhAddrW-1:BeatLog];
  assign crosses = span_beat[BeatAddrW-1:KbLog] != end_beat[BeatAddrW-1:KbLog];
  assign dense_len = (BeatAddrW + 1)'(KbBeats - 32'(beat_q[KbLog-1:0]));

  always_comb begin
    burst_first = beat_q;
    burst_last  = beat_q;
    burst_len   = '0;
    burst_end   = 1'b0;
    header_done = 1'b0;
    if (!sparse_q) begin
      if (remaining_q <= dense_len) begin
        burst_len = LenW'(remaining_q);
        burst_end = 1'b1;
      end else begin
        burst_len = LenW'(dense_len);
      end
      burst_last = beat_q + BeatAddrW'(burst_len) - 1'b1;
    end else if (split_q) begin
      burst_first = {end_beat[BeatAddrW-1:KbLog], KbLog'(0)};
      burst_last  = end_beat;
      burst_len   = LenW'(end_beat[KbLog-1:0]) + 1'b1;
      header_done = 1'b1;
    end else if (crosses) begin
      burst_first = span_beat;
      burst_last  = {span_beat[BeatAddrW-1:KbLog], {KbLog{1'b1}}};
      burst_len   = LenW'(KbBeats - 32'(span_beat[KbLog-1:0]));
    end else begin
      burst_first = span_beat;
      burst_last  = end_beat;
      burst_len   = LenW'(end_beat[LenW-1:0] - span_beat[LenW-1:0]) + 1'b1;
      header_done = 1'b1;
    end
    if (sparse_q && header_done && headers_q == RhCountW'(1)) begin
      burst_end = 1'b1;
    end
  end

  always_comb begin
    if (first_q) begin
      burst_step = RhxStepFirst;
    end else if (!sparse_q || split_q) begin
      burst_step = RhxStepNext;
    end else begin
      burst_step = RhxStepJump;
    end
  end


  // issue and marker
  assign issue_ok = out_free && burst_ready_i && !marker_wait_q &&
      32'(reserved_q) + 32'(burst_len) <= BufferBeats;
  assign issue = state_q == StIssue && !stopped && issue_ok;
  assign marker_push = state_q == StMarker && burst_ready_i &&
      32'(reserved_q) + 32'd1 <= BufferBeats;

  assign burst_valid_o = issue || marker_push;
  always_comb begin
    burst_o = '0;
    burst_o.slot = cmd_q.slot;
    if (marker_push) begin
      burst_o.marker  = 1'b1;
      burst_o.job_end = 1'b1;
    end else begin
      burst_o.step    = burst_step;
      burst_o.job_end = burst_end;
    end
  end

  // job to the span assembler
  assign job_valid_o = state_q == StJob && !stopped;
  always_comb begin
    job_o        = '0;
    job_o.slot   = cmd_q.slot;
    job_o.count  = cmd_q.count;
    job_o.limit  = limit_q;
    job_o.start  = start_q;
    job_o.step   = steps_q;
    job_o.fields = fields_q;
  end

  assign drop_valid_o = state_q inside {StSetup, StSum0, StSum1, StSum2, StSum3, StJob} &&
      stopped && !(job_valid_o && job_ready_i);
  assign drop_slot_o = cmd_q.slot;

  // the command stops holding its slot once its last burst is issued or it turns to its marker
  assign release_valid_o = state_q == StIssue && (stopped || issue && burst_end);

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      alive_q       <= 1'b0;
      step_q        <= '0;
      req_valid_q   <= 1'b0;
      reserved_q    <= '0;
      marker_wait_q <= 1'b0;
      first_q       <= 1'b0;
      split_q       <= 1'b0;
    end else begin
      alive_q <= 1'b1;

      if (out_free) begin
        req_valid_q <= issue;
      end

      reserved_q <= reserved_q + (issue ? ReserveW'(burst_len) : '0) +
          ReserveW'(marker_push) - ReserveW'(beat_pop_i);

      // the next burst waits until the marker has left the burst queue, so that read data never
      // reaches the tagger while the marker is at its head
      if (marker_push) begin
        marker_wait_q <= 1'b1;
      end else if (burst_idle_i) begin
        marker_wait_q <= 1'b0;
      end

      unique case (state_q)
        StIdle: begin
          if (accept) begin
            state_q <= StSetup;
            step_q  <= '0;
          end
        end
        StSetup: begin
          step_q <= step_q + 1'b1;
          if (32'(step_q) == SetupSteps - 1) begin
            state_q <= StSum0;
          end
        end
        StSum0:  state_q <= StSum1;
        StSum1:  state_q <= StSum2;
        StSum2:  state_q <= StSum3;
        StSum3:  state_q <= StJob;
        StJob: begin
          if (job_valid_o && job_ready_i) begin
            state_q <= StIssue;
            first_q <= 1'b1;
            split_q <= 1'b0;
          end
        end
        StIssue: begin
          if (stopped) begin
            state_q <= StMarker;
          end else if (issue) begin
            first_q <= 1'b0;
            if (sparse_q) begin
              split_q <= !split_q && crosses;
            end
            if (burst_end) begin
              state_q <= StIdle;
            end
          end
        end
        StMarker: begin
          if (marker_push) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase

      if (drop_valid_o) begin
        state_q <= StIdle;
      end
    end
  end

  // request register
  // a request already presented when its job stops is held until taken, as the handshake requires
  always_ff @(posedge clk_i) begin
    if (out_free && issue) begin
      req_q.slot <= cmd_q.slot;
      req_q.addr <= {burst_first, BeatLog'(0)};
      req_q.len  <= 8'(burst_len - 1'b1);
      req_q.tag  <= '0;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // schema, product and span
  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q     <= cmd_i;
      lo_q      <= 8'hff;
      hi_q      <= '0;
      key_pos_q <= '0;
      fields_q  <= '0;
      mcand_q   <= RhAddrW'(cmd_i.count - 1'b1);
      mplier_q  <= cmd_i.hdr_stride[StrideW-1:0];
      product_q <= '0;
      steps_q   <= '0;
    end

    if (state_q == StSetup) begin
      // one field per step
      if (step_q < 5'(RhMaxFields) && 4'(step_q) < cmd_q.field_count) begin
        logic [7:0] offset;
        logic [3:0] size;
        logic [8:0] field_end;
        offset = cmd_q.fields[step_q[2:0]].offset;
        size = 4'(1) << cmd_q.fields[step_q[2:0]].size_log2;
        field_end = 9'(offset) + 9'(size);
        if (offset < lo_q) begin
          lo_q <= offset;
        end
        if (field_end > hi_q) begin
          hi_q <= field_end;
        end
        fields_q[step_q[2:0]].offset     <= offset;
        fields_q[step_q[2:0]].size_log2  <= cmd_q.fields[step_q[2:0]].size_log2;
        fields_q[step_q[2:0]].big_endian <= cmd_q.fields[step_q[2:0]].big_endian;
        fields_q[step_q[2:0]].signed_int <= cmd_q.fields[step_q[2:0]].ftype == FieldSigned;
        fields_q[step_q[2:0]].float_num  <= cmd_q.fields[step_q[2:0]].ftype == FieldFloat;
        fields_q[step_q[2:0]].descending <= cmd_q.fields[step_q[2:0]].descending;
        fields_q[step_q[2:0]].used       <= 1'b1;
        fields_q[step_q[2:0]].start      <= 6'(key_pos_q);
        key_pos_q                        <= key_pos_q + 7'(size);
      end

      // shift and add multiply of (count - 1) by the stride
      if (mplier_q[0]) begin
        product_q <= product_q + mcand_q;
      end
      mcand_q  <= mcand_q << 1;
      mplier_q <= mplier_q >> 1;

      // multiples of the stride for the lane positions
      for (int unsigned n = 1; n <= Lanes; n++) begin
        if (32'(step_q) == n - 1) begin
          steps_q[n] <= steps_q[n-1] + RhxPosW'(cmd_q.hdr_stride[StrideW-1:0]);
        end
      end
    end

    if (state_q == StSum0) begin
      width_q <= hi_q - 9'(lo_q);
      span_q  <= cmd_q.hdr_base + RhAddrW'(lo_q);
    end

    if (state_q == StSum1) begin
      last_q   <= span_q + product_q;
      end_q    <= span_q + RhAddrW'(width_q) - 1'b1;
      sparse_q <= 18'(cmd_q.hdr_stride[StrideW-1:0]) >= 18'(width_q) + 18'(BeatBytes);
      for (int unsigned f = 0; f < RhMaxFields; f++) begin
        fields_q[f].offset <= fields_q[f].offset - lo_q;
      end
    end

    if (state_q == StSum2) begin
      last_q  <= last_q + RhAddrW'(width_q) - 1'b1;
      limit_q <= RhxPosW'(Bias + BeatBytes + 1) - RhxPosW'(width_q);
      for (int unsigned n = 0; n <= Lanes; n++) begin
        start_q[n] <= RhxPosW'(Bias) + RhxPosW'(span_q[BeatLog-1:0]) + steps_q[n];
      end
      beat_q    <= span_beat;
      headers_q <= cmd_q.count;
    end

    if (state_q == StSum3) begin
      remaining_q <= (BeatAddrW + 1)'(last_q[RhAddrW-1:BeatLog]) - (BeatAddrW + 1)'(beat_q) + 1'b1;
    end

    // walk the headers or the beats
    if (issue) begin
      if (!sparse_q) begin
        beat_q      <= beat_q + BeatAddrW'(burst_len);
        remaining_q <= remaining_q - (BeatAddrW + 1)'(burst_len);
      end else if (header_done) begin
        span_q    <= span_q + RhAddrW'(cmd_q.hdr_stride[StrideW-1:0]);
        end_q     <= end_q + RhAddrW'(cmd_q.hdr_stride[StrideW-1:0]);
        headers_q <= headers_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("rh_extract_req: request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> 32'(rd_req_o.addr[11:0]) + (32'(rd_req_o.len) + 1) * BeatBytes <= 4096)
  else $error("rh_extract_req: burst crosses a 4 KiB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> (32'(rd_req_o.len) + 1) * BeatBytes <= RhMaxBurstBytes)
  else $error("rh_extract_req: burst longer than 1 KiB");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reserved_q) <= BufferBeats)
  else $error("rh_extract_req: reservation above the buffer size");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> burst_len != '0 && burst_last - burst_first == BeatAddrW'(burst_len) - 1'b1)
  else $error("rh_extract_req: burst bounds disagree with its length");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSum0 |-> key_pos_q == 7'(cmd_q.key_len))
  else $error("rh_extract_req: key length disagrees with the fields");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> burst_len != '0)
  else $error("rh_extract_req: empty burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_pop_i |-> reserved_q != '0 || issue || marker_push)
  else $error("rh_extract_req: read data without reservation");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
