module rh_jobseq_check
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   start_i,
    input  logic     [RhSlotW-1:0] slot_i,
    input  rh_desc_t               desc_i,
    input  logic     [        4:0] run_cap_log2_i,
    output logic                   idle_o,

    output logic                              done_o,
    output logic             [   RhSlotW-1:0] done_slot_o,
    output logic             [           7:0] status_o,
    output logic             [           5:0] key_len_o,
    output logic             [           1:0] rec_code_o,
    output logic             [RhRunLog2W-1:0] run_log2_o,
    output logic             [  RhCountW-1:0] runs_o,
    output logic             [   RhAddrW-1:0] region_bytes_o,
    output logic                              gather_o,
    output rh_slot_windows_t                  windows_o,
    output rh_extract_cmd_t                   extract_cmd_o,
    output rh_rungen_cmd_t                    rungen_cmd_o,
    output rh_gather_cmd_t                    gather_cmd_o
);

  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned FanIn = Cfg.fan_in;
  localparam int unsigned MaxKey = Cfg.max_key;
  localparam int unsigned EndW = RhAddrW + 1;
  localparam int unsigned SpanW = 9;
  localparam int unsigned KeySumW = 7;
  localparam int unsigned StrideW = 17;
  localparam int unsigned ProductW = RhCountW + StrideW;
  localparam int unsigned TotalW = RhCountW + 6;
  localparam int unsigned Pairs = 9;
  localparam int unsigned PairW = 4;
  localparam int unsigned PageLog2 = 12;
  localparam logic [TotalW-1:0] PageMask = TotalW'((1 << PageLog2) - 1);
  localparam logic [RhAddrW-1:0] BeatMask = RhAddrW'(BeatBytes - 1);
  localparam logic [EndW-1:0] EndBeatMask = EndW'(BeatBytes - 1);
  localparam logic [EndW-1:0] AddrLimit = EndW'(1) << RhAddrW;

  // each write window against every other window
  localparam int unsigned PairFirst[Pairs] = '{2, 2, 2, 2, 3, 3, 3, 4, 4};
  localparam int unsigned PairSecond[Pairs] = '{0, 1, 3, 4, 0, 1, 4, 0, 1};

  typedef enum logic [3:0] {
    StIdle,
    StFields,
    StLimits,
    StRunLen,
    StRegion,
    StScratch,
    StNeed,
    StMulHeader,
    StMulTrace,
    StEnds,
    StHeaderEnd,
    StRound,
    StOverlap,
    StResult
  } state_e;

  state_e state_q;

  // job copy
  // the tag stays with the slot and is not checked here
  // verilator lint_off UNUSEDSIGNAL
  rh_desc_t desc_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [4:0] run_cap_q;
  logic [RhSlotW-1:0] slot_q;

  // field decode
  logic [RhMaxFields-1:0] used_q;
  logic [RhMaxFields-1:0] bad_type_q;
  logic [RhMaxFields-1:0][SpanW-1:0] field_end_q;
  logic [RhMaxFields-1:0][3:0] field_size_q;

  logic [KeySumW-1:0] key_sum_d;
  logic [SpanW-1:0] span_d;
  logic [RhMaxFields-1:0] outside_d;
  logic [KeySumW-1:0] key_sum_q;
  logic [SpanW-1:0] span_q;

  // check flags in status order
  logic flag_count_q;
  logic flag_field_q;
  logic flag_outside_q;
  logic flag_key_q;
  logic flag_trace_q;
  logic flag_run_q;
  logic flag_align_q;
  logic flag_scratch_q;
  logic flag_wrap_q;
  logic flag_overlap_q;

  // plan
  logic [1:0] rec_code_q;
  logic [RhRunLog2W-1:0] run_log2_q;
  logic [RhCountW:0] runs_q;
  logic [TotalW-1:0] record_bytes_q;
  logic [TotalW-1:0] region_q;
  logic one_pass_q;

  // multiplier
  logic mul_start;
  logic [RhCountW-1:0] mul_multiplicand;
  logic [StrideW-1:0] mul_multiplier;
  logic mul_done;
  logic [ProductW-1:0] mul_product;
  logic [ProductW-1:0] header_product_q;
  logic [ProductW-1:0] trace_product_q;

  // windows
  logic [RhWindows-1:0] present_q;
  logic [RhWindows-1:0][RhAddrW-1:0] base_q;
  logic [RhWindows-1:0][EndW-1:0] end_q;
  logic [RhWindows-1:0][RhAddrW-1:0] round_base_q;
  logic [RhWindows-1:0][EndW-1:0] round_end_q;

  // overlap pipeline
  logic [PairW-1:0] pair_q;
  logic select_valid_q;
  logic [RhAddrW-1:0] first_base_q;
  logic [EndW-1:0] first_end_q;
  logic [RhAddrW-1:0] second_base_q;
  logic [EndW-1:0] second_end_q;
  logic overlap_hit_q;

  logic [1:0] rec_code_d;
  logic [RhRunLog2W-1:0] run_log2_d;
  logic [RhCountW:0] padded_d;
  logic [RhAddrW-1:0] need_d;
  logic [7:0] status_d;
  logic done_q;
  logic [7:0] status_q;

  logic gather_on;
  logic count_zero;

  assign gather_on  = desc_q.flags[DescFlagGather];
  assign count_zero = desc_q.count == '0;

  // key length, header span and field bounds
  always_comb begin
    key_sum_d = '0;
    span_d    = '0;
    outside_d = '0;
    for (int unsigned i = 0; i < RhMaxFields; i++) begin
      if (used_q[i]) begin
        key_sum_d = key_sum_d + KeySumW'(field_size_q[i]);
        if (field_end_q[i] > span_d) begin
          span_d = field_end_q[i];
        end
        outside_d[i] = field_end_q[i] > SpanW'(RhHeaderSpan)
                    || 32'(field_end_q[i]) > desc_q.hdr_stride;
      end
    end
  end

  // record size and run length
  always_comb begin
    logic [RhRunLog2W-1:0] run_cap;
    if (key_sum_q <= KeySumW'(8)) begin
      rec_code_d = Rec16;
      run_cap = RhRunLog2W'(12);
    end else if (key_sum_q <= KeySumW'(24)) begin
      rec_code_d = Rec32;
      run_cap = RhRunLog2W'(11);
    end else begin
      rec_code_d = Rec48;
      run_cap = RhRunLog2W'(10);
    end
    run_log2_d = run_cap;
    if (desc_q.run_log2 != '0 && desc_q.run_log2 < 8'(run_cap)) begin
      run_log2_d = RhRunLog2W'(desc_q.run_log2);
    end
    // a cap below the shortest run of 16 records acts as 16
    if (run_cap_q != '0 && RhRunLog2W'(run_cap_q < 5'd4 ? 5'd4 : run_cap_q) < run_log2_d) begin
      run_log2_d = RhRunLog2W'(run_cap_q < 5'd4 ? 5'd4 : run_cap_q);
    end
  end

  assign padded_d = {1'b0, desc_q.count} + ((RhCountW + 1)'(1) << run_log2_q) - 1'b1;
  assign need_d   = one_pass_q ? RhAddrW'(region_q) : RhAddrW'(region_q) << 1;

  // multiplier operands
  always_comb begin
    mul_start        = 1'b0;
    mul_multiplicand = desc_q.count;
    mul_multiplier   = desc_q.trace_len[StrideW-1:0];
    if (state_q == StNeed) begin
      mul_start        = 1'b1;
      mul_multiplicand = desc_q.count - 1'b1;
      mul_multiplier   = desc_q.hdr_stride[StrideW-1:0];
    end else if (state_q == StMulHeader && mul_done) begin
      mul_start = 1'b1;
    end
  end

  rh_jobseq_mul #(
      .MultiplicandW(RhCountW),
      .MultiplierW  (StrideW)
  ) u_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .multiplicand_i(mul_multiplicand),
      .multiplier_i  (mul_multiplier),
      .done_o        (mul_done),
      .product_o     (mul_product)
  );

  // first failing check
  always_comb begin
    status_d = StatusOk;
    if (flag_count_q) status_d = StatusBadFieldCount;
    else if (flag_field_q) status_d = StatusBadField;
    else if (flag_outside_q) status_d = StatusFieldOutside;
    else if (flag_key_q) status_d = StatusKeyTooLong;
    else if (flag_trace_q) status_d = StatusBadTraceLen;
    else if (flag_run_q) status_d = StatusBadRunLen;
    else if (flag_align_q) status_d = StatusBadAlign;
    else if (flag_scratch_q) status_d = StatusScratchSmall;
    else if (flag_wrap_q) status_d = StatusAddressWrap;
    else if (flag_overlap_q) status_d = StatusWindowOverlap;
  end

  // sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      desc_q           <= '0;
      run_cap_q        <= '0;
      slot_q           <= '0;
      used_q           <= '0;
      bad_type_q       <= '0;
      field_end_q      <= '0;
      field_size_q     <= '0;
      key_sum_q        <= '0;
      span_q           <= '0;
      flag_count_q     <= 1'b0;
      flag_field_q     <= 1'b0;
      flag_outside_q   <= 1'b0;
      flag_key_q       <= 1'b0;
      flag_trace_q     <= 1'b0;
      flag_run_q       <= 1'b0;
      flag_align_q     <= 1'b0;
      flag_scratch_q   <= 1'b0;
      flag_wrap_q      <= 1'b0;
      flag_overlap_q   <= 1'b0;
      rec_code_q       <= '0;
      run_log2_q       <= '0;
      runs_q           <= '0;
      record_bytes_q   <= '0;
      region_q         <= '0;
      one_pass_q       <= 1'b0;
      header_product_q <= '0;
      trace_product_q  <= '0;
      present_q        <= '0;
      base_q           <= '0;
      end_q            <= '0;
      round_base_q     <= '0;
      round_end_q      <= '0;
      pair_q           <= '0;
      select_valid_q   <= 1'b0;
      first_base_q     <= '0;
      first_end_q      <= '0;
      second_base_q    <= '0;
      second_end_q     <= '0;
      overlap_hit_q    <= 1'b0;
      done_q           <= 1'b0;
      status_q         <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            desc_q         <= desc_i;
            run_cap_q      <= run_cap_log2_i;
            slot_q         <= slot_i;
            flag_wrap_q    <= 1'b0;
            flag_overlap_q <= 1'b0;
            state_q        <= StFields;
          end
        end

        StFields: begin
          for (int unsigned i = 0; i < RhMaxFields; i++) begin
            used_q[i] <= 8'(i) < desc_q.field_count;
            bad_type_q[i] <= desc_q.fields[i].ftype == FieldReserved
                          || (desc_q.fields[i].ftype == FieldFloat
                              && desc_q.fields[i].size_log2 < 2'd2);
            field_size_q[i] <= 4'd1 << desc_q.fields[i].size_log2;
            field_end_q[i] <= SpanW'(desc_q.fields[i].offset)
                            + (SpanW'(1) << desc_q.fields[i].size_log2);
          end
          state_q <= StLimits;
        end

        StLimits: begin
          key_sum_q <= key_sum_d;
          span_q <= span_d;
          flag_count_q <= desc_q.field_count == '0 || desc_q.field_count > 8'(RhMaxFields);
          flag_field_q <= |(used_q & bad_type_q);
          flag_outside_q <= |outside_d;
          flag_trace_q <= desc_q.hdr_stride == '0 || desc_q.hdr_stride > 32'(RhMaxTraceLen)
                       || desc_q.trace_len < 32'(RhMinTraceLen)
                       || desc_q.trace_len > 32'(RhMaxTraceLen);
          flag_run_q <= desc_q.run_log2 != '0
                     && (desc_q.run_log2 < 8'd4 || desc_q.run_log2 > 8'd31);
          flag_align_q <= desc_q.scratch_base[PageLog2-1:0] != '0 || desc_q.index_base[1:0] != '0;
          state_q <= StRunLen;
        end

        StRunLen: begin
          flag_key_q <= key_sum_q > KeySumW'(MaxKey);
          rec_code_q <= rec_code_d;
          run_log2_q <= run_log2_d;
          state_q <= StRegion;
        end

        StRegion: begin
          runs_q <= padded_d >> run_log2_q;
          unique case (rec_code_q)
            Rec16:   record_bytes_q <= TotalW'(desc_q.count) << 4;
            Rec32:   record_bytes_q <= TotalW'(desc_q.count) << 5;
            default: record_bytes_q <= (TotalW'(desc_q.count) << 5) + (TotalW'(desc_q.count) << 4);
          endcase
          state_q <= StScratch;
        end

        StScratch: begin
          region_q <= (record_bytes_q + PageMask) & ~PageMask;
          one_pass_q <= (runs_q <= (RhCountW + 1)'(FanIn));
          state_q <= StNeed;
        end

        StNeed: begin
          flag_scratch_q <= desc_q.scratch_size < need_d;
          state_q <= StMulHeader;
        end

        StMulHeader: begin
          if (mul_done) begin
            header_product_q <= mul_product;
            state_q <= StMulTrace;
          end
        end

        StMulTrace: begin
          if (mul_done) begin
            trace_product_q <= mul_product;
            state_q <= StEnds;
          end
        end

        StEnds: begin
          base_q[WinHeader] <= desc_q.hdr_base;
          base_q[WinTrace] <= desc_q.trace_base;
          base_q[WinScratch] <= desc_q.scratch_base;
          base_q[WinIndex] <= desc_q.index_base;
          base_q[WinTraceOut] <= desc_q.trace_out_base;
          end_q[WinHeader] <= EndW'(desc_q.hdr_base) + EndW'(header_product_q);
          end_q[WinTrace] <= EndW'(desc_q.trace_base) + EndW'(trace_product_q);
          end_q[WinScratch] <= EndW'(desc_q.scratch_base) + EndW'(desc_q.scratch_size);
          end_q[WinIndex] <= EndW'(desc_q.index_base) + (EndW'(desc_q.count) << 2);
          end_q[WinTraceOut] <= EndW'(desc_q.trace_out_base) + EndW'(trace_product_q);
          present_q[WinHeader] <= !count_zero;
          present_q[WinTrace] <= !count_zero && gather_on;
          present_q[WinScratch] <= desc_q.scratch_size != '0;
          present_q[WinIndex] <= !count_zero;
          present_q[WinTraceOut] <= !count_zero && gather_on;
          state_q <= StHeaderEnd;
        end

        StHeaderEnd: begin
          end_q[WinHeader] <= end_q[WinHeader] + EndW'(span_q);
          state_q <= StRound;
        end

        StRound: begin
          for (int unsigned w = 0; w < RhWindows; w++) begin
            round_base_q[w] <= base_q[w] & ~BeatMask;
            round_end_q[w]  <= (end_q[w] + EndBeatMask) & ~EndBeatMask;
          end
          flag_wrap_q <= 1'b0;
          for (int unsigned w = 0; w < RhWindows; w++) begin
            if (present_q[w] && end_q[w] > AddrLimit) begin
              flag_wrap_q <= 1'b1;
            end
          end
          pair_q  <= '0;
          state_q <= StOverlap;
        end

        // select, compare, accumulate
        StOverlap: begin
          select_valid_q <= 1'b0;
          if (pair_q < PairW'(Pairs)) begin
            select_valid_q <= present_q[PairFirst[pair_q]] && present_q[PairSecond[pair_q]];
            first_base_q <= round_base_q[PairFirst[pair_q]];
            first_end_q <= round_end_q[PairFirst[pair_q]];
            second_base_q <= round_base_q[PairSecond[pair_q]];
            second_end_q <= round_end_q[PairSecond[pair_q]];
            pair_q <= pair_q + 1'b1;
          end
          overlap_hit_q <= select_valid_q
                          && EndW'(first_base_q) < second_end_q
                          && EndW'(second_base_q) < first_end_q;
          if (overlap_hit_q) begin
            flag_overlap_q <= 1'b1;
          end
          if (pair_q == PairW'(Pairs) && !select_valid_q && !overlap_hit_q) begin
            state_q <= StResult;
          end
        end

        StResult: begin
          status_q <= status_d;
          done_q   <= 1'b1;
          state_q  <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // results
  assign idle_o = state_q == StIdle && !done_q;
  assign done_o = done_q;
  assign done_slot_o = slot_q;
  assign status_o = status_q;
  assign key_len_o = key_sum_q[5:0];
  assign rec_code_o = rec_code_q;
  assign run_log2_o = run_log2_q;
  assign runs_o = runs_q[RhCountW-1:0];
  assign region_bytes_o = RhAddrW'(region_q);
  assign gather_o = gather_on;

  // windows, limit exclusive
  always_comb begin
    windows_o = '0;
    for (int unsigned w = 0; w < RhWindows; w++) begin
      if (present_q[w]) begin
        windows_o[w].base  = round_base_q[w];
        windows_o[w].limit = round_end_q[w][RhAddrW:0];
      end
    end
    windows_o[WinHeader].read = present_q[WinHeader];
    windows_o[WinTrace].read = present_q[WinTrace];
    windows_o[WinScratch].read = present_q[WinScratch];
    windows_o[WinScratch].write = present_q[WinScratch];
    windows_o[WinIndex].write = present_q[WinIndex];
    windows_o[WinIndex].read = present_q[WinIndex] && gather_on;
    windows_o[WinTraceOut].write = present_q[WinTraceOut];
  end

  // unit commands
  always_comb begin
    extract_cmd_o             = '0;
    extract_cmd_o.slot        = slot_q;
    extract_cmd_o.hdr_base    = desc_q.hdr_base;
    extract_cmd_o.hdr_stride  = desc_q.hdr_stride;
    extract_cmd_o.count       = desc_q.count;
    extract_cmd_o.field_count = desc_q.field_count[3:0];
    extract_cmd_o.fields      = desc_q.fields;
    extract_cmd_o.key_len     = key_sum_q[5:0];

    rungen_cmd_o              = '0;
    rungen_cmd_o.slot         = slot_q;
    rungen_cmd_o.count        = desc_q.count;
    rungen_cmd_o.rec_code     = rec_code_q;
    rungen_cmd_o.run_log2     = run_log2_q;
    rungen_cmd_o.dst_base     = desc_q.scratch_base;

    gather_cmd_o              = '0;
    gather_cmd_o.slot         = slot_q;
    gather_cmd_o.index_base   = desc_q.index_base;
    gather_cmd_o.count        = desc_q.count;
    gather_cmd_o.trace_base   = desc_q.trace_base;
    gather_cmd_o.trace_len    = desc_q.trace_len[RhTraceLenW-1:0];
    gather_cmd_o.out_base     = desc_q.trace_out_base;
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o)
  else $error("rh_jobseq_check: start while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q && status_q == StatusOk |-> key_sum_q <= KeySumW'(MaxKey) && key_sum_q != '0)
  else $error("rh_jobseq_check: accepted key length out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q && status_q == StatusOk |-> run_log2_q != '0 && run_log2_q <= RhRunLog2W'(12))
  else $error("rh_jobseq_check: run length out of range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
