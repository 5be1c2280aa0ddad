module rh_extract_span
  import rh_pkg::*;
  import rh_extract_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            job_valid_i,
    output logic            job_ready_o,
    input  rh_extract_job_t job_i,
    input  logic            job_dead_i,

    input  logic                                     beat_valid_i,
    output logic                                     beat_ready_o,
    input  rh_extract_beat_t                         beat_i,
    input  logic             [rh_beat_bits(Cfg)-1:0] beat_data_i,

    input logic [RhSlots-1:0] killing_i,
    input logic               space_i,

    output logic                                                           group_valid_o,
    output logic              [    RhSlotW-1:0]                            group_slot_o,
    output logic              [  Cfg.lanes-1:0]                            group_mask_o,
    output logic                                                           group_last_o,
    output logic                                                           group_dead_o,
    output logic                                                           group_error_o,
    output logic              [            1:0]                            group_resp_o,
    output logic              [  Cfg.lanes-1:0][           31:0]           group_index_o,
    output logic              [  Cfg.lanes-1:0][RhMaxFields-1:0][7:0][7:0] group_bytes_o,
    output rh_extract_field_t [RhMaxFields-1:0]                            group_fields_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned BeatLog = rh_beat_log2(Cfg);
  localparam int unsigned WindowBeats = (RhHeaderSpan - 1 + BeatBytes - 1) / BeatBytes + 1;
  localparam int unsigned Bias = (WindowBeats - 1) * BeatBytes;
  localparam int unsigned PairShiftW = BeatLog + 1;
  localparam int unsigned PairBase = (WindowBeats - 2) * BeatBytes;
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);
  localparam int unsigned PairBytes = 2 * BeatBytes;

  logic                                                   active_q;
  logic              [    RhSlotW-1:0]                    slot_q;
  logic              [    RhxPosW-1:0]                    limit_q;
  logic              [        Lanes:0][ RhxPosW-1:0]      step_q;
  rh_extract_field_t [RhMaxFields-1:0]                    fields_q;
  logic              [   RhCountW-1:0]                    remaining_q;
  logic              [           31:0]                    index_q;
  logic              [        Lanes:0][ RhxPosW-1:0]      pos_q;
  logic              [        Lanes:0][ RhxPosW-1:0]      pos_d;
  logic                                                   failed_q;
  logic                                                   dead_q;
  logic              [            1:0]                    fail_resp_q;
  logic              [            1:0][BeatBits-1:0]      buffer_q;
  logic                                                   wide_q;
  logic              [RhMaxFields-1:0]                    held_q;
  logic              [RhMaxFields-1:0]                    held_d;
  logic              [RhMaxFields-1:0][ RhxPosW-1:0]      field_limit_q;
  logic              [RhMaxFields-1:0][         7:0][7:0] held_bytes_q;
  logic              [RhMaxFields-1:0]                    field_hit;
  logic              [RhMaxFields-1:0][         7:0][7:0] field_bytes;
  logic                                                   cur_valid_q;
  logic                                                   cur_end_q;

  logic                                                   discard;
  logic              [        Lanes:0]                    ends_here;
  logic              [      Lanes-1:0]                    lane_mask;
  logic              [ LaneCountW-1:0]                    taken;
  logic                                                   finishes;
  logic                                                   go;
  logic                                                   emit;
  logic                                                   consume;
  logic                                                   normal_end;
  logic                                                   discard_end;
  logic                                                   marker_pop;
  logic                                                   beat_load;
  logic                                                   job_end;
  logic                                                   activate;
  logic                                                   token;
  logic              [    RhxPosW-1:0]                    advance;
  logic              [    RhxPosW-1:0]                    delta_bytes;
  logic              [    RhxPosW-1:0]                    jump_stay;
  logic              [    RhxPosW-1:0]                    jump_next;
  logic              [  PairBytes-1:0][         7:0]      pair;

  // after a bus error or a kill the job sends no more keys and only drains its read data
  assign discard = failed_q || dead_q;

  // headers that end in the current beat

  always_comb begin
    for (int unsigned j = 0; j <= Lanes; j++) begin
      ends_here[j] = pos_q[j] < limit_q;
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      lane_mask[j] = ends_here[j] && remaining_q > RhCountW'(j);
    end
    taken = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      taken = taken + LaneCountW'(lane_mask[j]);
    end
  end

  assign finishes = remaining_q == RhCountW'(taken);
  assign go = active_q && cur_valid_q && space_i;
  assign emit = go && !discard && taken != '0;
  assign consume = go && (discard || 32'(taken) < Lanes || !ends_here[Lanes] || finishes);
  assign normal_end = go && !discard && finishes;
  assign discard_end = go && discard && cur_end_q;

  // read data and markers
  assign marker_pop = active_q && space_i && beat_valid_i && !beat_i.has_beat &&
      (!cur_valid_q || (consume && !cur_end_q));
  assign beat_load = active_q && (!cur_valid_q || consume) && beat_valid_i && beat_i.has_beat;
  assign beat_ready_o = beat_load || marker_pop;

  assign job_end = normal_end || discard_end || marker_pop;
  assign activate = job_valid_i && (!active_q || job_end);
  assign job_ready_o = activate;
  assign token = discard_end || marker_pop;

  // positions
  assign advance = emit ? step_q[taken] : '0;
  // A jump skips to the beat that holds the next header's start. A job that jumps ends at most
  // one header per beat, so after an emit that header is the one in lane 1.
  assign jump_stay = (pos_q[0] & ~RhxPosW'(BeatBytes - 1)) - RhxPosW'(Bias);
  assign jump_next = (pos_q[1] & ~RhxPosW'(BeatBytes - 1)) - RhxPosW'(Bias);

  always_comb begin
    delta_bytes = '0;
    if (beat_load) begin
      unique case (beat_i.step)
        RhxStepNext: delta_bytes = RhxPosW'(BeatBytes);
        RhxStepJump: delta_bytes = emit ? jump_next : jump_stay;
        default:     delta_bytes = '0;
      endcase
    end
  end

  always_comb begin
    for (int unsigned j = 0; j <= Lanes; j++) begin
      pos_d[j] = activate ? job_i.start[j] : pos_q[j] + advance - delta_bytes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      cur_valid_q <= 1'b0;
      cur_end_q   <= 1'b0;
      failed_q    <= 1'b0;
      dead_q      <= 1'b0;
      fail_resp_q <= '0;
      remaining_q <= '0;
      index_q     <= '0;
      pos_q       <= '0;
      slot_q      <= '0;
      limit_q     <= '0;
      step_q      <= '0;
    end else begin
      pos_q <= pos_d;

      // A job is marked dead by its slot's kill, whether it is queued or active then, and stays
      // dead after the quiet, so that it never emits for the slot's next job.
      if (activate) begin
        dead_q <= job_dead_i || killing_i[job_i.slot];
      end else if (killing_i[slot_q]) begin
        dead_q <= 1'b1;
      end

      if (activate) begin
        active_q    <= 1'b1;
        slot_q      <= job_i.slot;
        limit_q     <= job_i.limit;
        step_q      <= job_i.step[Lanes:0];
        remaining_q <= job_i.count;
        index_q     <= '0;
      end else begin
        if (job_end) begin
          active_q <= 1'b0;
        end
        if (emit) begin
          remaining_q <= remaining_q - RhCountW'(taken);
          index_q     <= index_q + 32'(taken);
        end
      end

      if (beat_load) begin
        cur_valid_q <= 1'b1;
        cur_end_q   <= beat_i.job_end;
      end else if (consume) begin
        cur_valid_q <= 1'b0;
      end

      if (beat_load && beat_i.error && (job_end || !failed_q)) begin
        failed_q    <= 1'b1;
        fail_resp_q <= beat_i.resp;
      end else if (job_end) begin
        failed_q <= 1'b0;
      end
    end
  end

  // schema of the active job
  // A field ends in the newest beat or before once its header's position is below its limit.
  // A header wider than a beat can start before the two newest beats, so its fields are taken
  // one by one as their last bytes arrive.
  always_ff @(posedge clk_i) begin
    if (activate) begin
      fields_q <= job_i.fields;
      wide_q   <= job_i.limit <= RhxPosW'(Bias);
      for (int unsigned f = 0; f < RhMaxFields; f++) begin
        field_limit_q[f] <= RhxPosW'(Bias + BeatBytes + 1) - RhxPosW'(job_i.fields[f].offset) -
            (RhxPosW'(1) << job_i.fields[f].size_log2);
      end
    end
  end

  // the two newest beats
  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      buffer_q[0] <= buffer_q[1];
      buffer_q[1] <= beat_data_i;
    end
  end

  assign pair = buffer_q;

  // group register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_o <= 1'b0;
    end else begin
      group_valid_o <= emit || token;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit || token) begin
      group_slot_o  <= slot_q;
      group_mask_o  <= emit ? lane_mask : '0;
      group_last_o  <= normal_end || token;
      group_dead_o  <= dead_q;
      group_error_o <= failed_q;
      group_resp_o  <= fail_resp_q;
    end
  end

  // read only in the cycle after an emit, so they load without an enable
  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      group_index_o[j] <= index_q + 32'(j);
    end
    group_fields_o <= fields_q;
  end

  // lane 0 fields
  // Every field of lane 0 is cut from the two newest beats at its own position. A narrow header
  // lies whole in those beats when it ends, so its fields are cut then. A wide one is alone in
  // its beat, and each field is cut in the beat that brings its last byte and held until the
  // header ends. A field of the next header can arrive in the beat that ends the current one,
  // so once a field is held the next header's position is watched instead.
  for (genvar f = 0; f < RhMaxFields; f++) begin : gen_lane0_field
    logic [RhxPosW-1:0] watched;
    logic [PairShiftW-1:0] addr;

    assign watched = held_q[f] ? pos_q[1] : pos_q[0];
    assign field_hit[f] = go && wide_q && watched < field_limit_q[f];
    assign addr = PairShiftW'(watched + RhxPosW'(fields_q[f].offset) - RhxPosW'(PairBase));

    // The top address bit goes first, so every stage keeps only the bytes still in reach. The top
    // bytes of a stage keep their value instead of taking zeros, because no used byte comes from
    // past the source, and that saves their select.
    always_comb begin
      logic [PairBytes-1:0][7:0] shifted;
      shifted = pair;
      for (int b = PairShiftW - 1; b >= 0; b--) begin
        if (addr[b]) begin
          shifted = shifted >> (8 << b) | shifted & ~({(8 * PairBytes) {1'b1}} >> (8 << b));
        end
      end
      field_bytes[f] = shifted[7:0];
    end

    always_ff @(posedge clk_i) begin
      if (field_hit[f]) begin
        held_bytes_q[f] <= field_bytes[f];
      end
      group_bytes_o[0][f] <= held_q[f] ? held_bytes_q[f] : field_bytes[f];
    end
  end

  // a wide job ends at most one header per beat
  always_comb begin
    for (int unsigned f = 0; f < RhMaxFields; f++) begin
      held_d[f] = emit ? held_q[f] && field_hit[f] : held_q[f] || field_hit[f];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (activate) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  // lanes above 0
  // Lane j only holds headers with a stride of at most (beat - 1) / j, which lie within the two
  // newest beats. Lane 1 cuts its window from those beats, and every lane above it
  // finds its header (j - 1) strides into that window, so it cuts its own window from there.
  localparam int unsigned FirstBytes = rh_extract_narrow_bytes(BeatBytes, 1);
  localparam int unsigned FirstShiftW = $clog2(FirstBytes);

  logic [PairShiftW-1:0] pair_start;
  logic [FirstBytes-1:0][7:0] first_window;

  assign pair_start = PairShiftW'(pos_q[1] - RhxPosW'(PairBase));

  always_comb begin
    logic [PairBytes-1:0][7:0] shifted;
    shifted = pair;
    for (int b = PairShiftW - 1; b >= 0; b--) begin
      if (pair_start[b]) begin
        shifted = shifted >> (8 << b) | shifted & ~({(8 * PairBytes) {1'b1}} >> (8 << b));
      end
    end
    first_window = shifted[FirstBytes-1:0];
  end

  for (genvar j = 1; j < Lanes; j++) begin : gen_lane
    localparam int unsigned SourceBytes = rh_extract_narrow_bytes(BeatBytes, j);
    localparam int unsigned AddrW = $clog2(SourceBytes);

    logic [SourceBytes-1:0][7:0] window;

    if (j == 1) begin : gen_first
      assign window = first_window;
    end else begin : gen_later
      logic [FirstShiftW-1:0] lane_start;

      assign lane_start = FirstShiftW'(step_q[j-1]);

      always_comb begin
        logic [FirstBytes-1:0][7:0] shifted;
        shifted = first_window;
        for (int b = FirstShiftW - 1; b >= 0; b--) begin
          if (lane_start[b]) begin
            shifted = shifted >> (8 << b) | shifted & ~({(8 * FirstBytes) {1'b1}} >> (8 << b));
          end
        end
        window = shifted[SourceBytes-1:0];
      end
    end

    for (genvar f = 0; f < RhMaxFields; f++) begin : gen_field
      logic [AddrW-1:0] addr;
      logic [SourceBytes-1:0][7:0] shifted;

      assign addr = AddrW'(fields_q[f].offset);

      always_comb begin
        shifted = window;
        for (int b = AddrW - 1; b >= 0; b--) begin
          if (addr[b]) begin
            shifted = shifted >> (8 << b) | shifted & ~({(8 * SourceBytes) {1'b1}} >> (8 << b));
          end
        end
      end

      // read only in the cycle after an emit, so it loads without an enable
      always_ff @(posedge clk_i) begin
        group_bytes_o[j][f] <= shifted[7:0];
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && !discard && remaining_q != '0 |-> pos_q[0] >= RhxPosW'(Bias) - RhxPosW'(RhHeaderSpan - 1))
  else $error("rh_extract_span: header starts before the beat buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && !discard && cur_end_q && consume |-> finishes)
  else $error("rh_extract_span: last beat of the job without its last header");

  assert property (@(posedge clk_i) disable iff (!rst_ni) normal_end |-> consume && cur_end_q)
  else $error("rh_extract_span: last header outside the last beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_pop |-> discard)
  else $error("rh_extract_span: marker in a live job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> lane_mask[0])
  else $error("rh_extract_span: group without lane 0");

  for (genvar f = 0; f < RhMaxFields; f++) begin : gen_field_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && wide_q && fields_q[f].used |-> held_q[f] || field_hit[f])
    else $error("rh_extract_span: wide field missed before its header ends");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_load && beat_i.step == RhxStepJump && !discard |-> !emit || lane_mask == Lanes'(1))
  else $error("rh_extract_span: jump after more than one header in a beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_load && beat_i.step == RhxStepJump && !discard && remaining_q > RhCountW'(taken) |->
      pos_d[0] >= RhxPosW'(Bias) && pos_d[0] < RhxPosW'(Bias + BeatBytes))
  else $error("rh_extract_span: jump misses the next header");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && wide_q |-> lane_mask == Lanes'(1))
  else $error("rh_extract_span: wide job ends two headers in one beat");

  for (genvar j = 1; j < Lanes; j++) begin : gen_lane_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) emit && lane_mask[j] |-> lane_mask[j-1])
    else $error("rh_extract_span: lane mask not contiguous");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    activate && killing_i[job_i.slot] |=> dead_q)
  else $error("rh_extract_span: job activated in its slot's kill is not dead");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && !activate && killing_i[slot_q] |=> dead_q)
  else $error("rh_extract_span: active job of a killed slot is not dead");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> !dead_q)
  else $error("rh_extract_span: dead job emits a group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_o && group_dead_o |-> group_mask_o == '0 && group_last_o)
  else $error("rh_extract_span: dead entry other than an end token");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
