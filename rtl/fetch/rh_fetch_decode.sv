module rh_fetch_decode
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type rx_state_t = logic,
    parameter type rx_update_t = logic
) (
    input  logic       [Cfg.lanes*128-1:0] beat_i,
    input  logic                           beat_last_i,
    input  rx_state_t                      state_i,
    output rx_update_t                     update_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneLog2 = $clog2(Lanes);
  localparam int unsigned CountW = $clog2(Lanes + 1);

  // record starts in a beat for each record size and phase
  function automatic logic [Lanes-1:0] start_mask(int unsigned granules, int unsigned phase);
    logic [Lanes-1:0] mask;
    for (int unsigned g = 0; g < Lanes; g++) begin
      mask[g] = (phase + g) % granules == 0;
    end
    return mask;
  endfunction

  function automatic logic [RhPrefixW-1:0] prefix_at(logic [Cfg.lanes*128-1:0] beat,
                                                     int unsigned g);
    logic [RhPrefixW-1:0] prefix;
    for (int unsigned b = 0; b < 8; b++) begin
      prefix[RhPrefixW-1-8*b-:8] = beat[8*(16*g+b)+:8];
    end
    return prefix;
  endfunction

  logic [         1:0] granules;
  logic [   Lanes-1:0] starts;
  logic [   Lanes-1:0] taken;
  logic [  CountW-1:0] order            [Lanes];
  logic [  CountW-1:0] taken_count;
  logic [LaneLog2-1:0] last_lane;
  logic                any_taken;
  logic                last_open;
  logic                last_beat;
  logic                run_end;
  logic [  LaneLog2:0] end_granule;
  logic [  LaneLog2:0] lane_sum;
  logic                row_carry;
  logic [  LaneLog2:0] position         [Lanes];
  logic [  LaneLog2:0] pending_position;

  always_comb begin
    case (state_i.rec_code)
      2'd1: granules = 2'd2;
      2'd2: granules = 2'd3;
      default: granules = 2'd1;
    endcase

    starts = '1;
    if (granules == 2'd2) begin
      starts = state_i.phase[0] ? start_mask(2, 1) : start_mask(2, 0);
    end else if (granules == 2'd3) begin
      case (state_i.phase)
        2'd1: starts = start_mask(3, 1);
        2'd2: starts = start_mask(3, 2);
        default: starts = start_mask(3, 0);
      endcase
    end

    // the run fills its last beat up to its tail, every other beat whole
    end_granule = {state_i.tail == '0, state_i.tail};
    last_beat   = state_i.last_burst && beat_last_i;
    run_end     = state_i.valid && !state_i.killed && last_beat;

    // take the starts that lie inside the run
    taken_count = '0;
    last_lane   = '0;
    for (int unsigned g = 0; g < Lanes; g++) begin
      order[g] = taken_count;
      taken[g] = state_i.valid && !state_i.killed && starts[g]
                 && (!last_beat || 32'(g) < 32'(end_granule));
      if (taken[g]) begin
        taken_count = taken_count + 1'b1;
        last_lane   = LaneLog2'(g);
      end
    end
    any_taken = taken_count != '0;
    last_open = any_taken && 32'(last_lane) + 32'(granules) > Lanes;

    lane_sum  = (LaneLog2 + 1)'(state_i.rq_lane) + (LaneLog2 + 1)'(taken_count);
    row_carry = lane_sum[LaneLog2];
  end

  always_comb begin
    update_o = '0;

    // record writes
    for (int unsigned g = 0; g < Lanes; g++) begin
      position[g] = (LaneLog2 + 1)'(state_i.rq_lane) + (LaneLog2 + 1)'(order[g]);
      if (taken[g]) begin
        update_o.rq_we[position[g][LaneLog2-1:0]] = 1'b1;
        update_o.rq_waddr[position[g][LaneLog2-1:0]] = position[g][LaneLog2] ? state_i.rq_row_next
                                                                             : state_i.rq_row;
        update_o.rq_wdata[position[g][LaneLog2-1:0]].prefix = prefix_at(beat_i, g);
        update_o.rq_wdata[position[g][LaneLog2-1:0]].seq = {state_i.wr_row, LaneLog2'(g)};
      end
    end

    update_o.close       = run_end;
    update_o.pending     = last_open && !update_o.close;
    update_o.last_valid  = any_taken;
    update_o.last_prefix = prefix_at(beat_i, 32'(last_lane));
    update_o.end_seq     = {state_i.wr_row, LaneLog2'(0)} + RhSeqW'(end_granule);
    update_o.end_lane    = lane_sum[LaneLog2-1:0];

    // the pending record is the last one taken
    pending_position     = lane_sum - 1'b1;
    update_o.pending_row = pending_position[LaneLog2] ? state_i.rq_row_next : state_i.rq_row;
    if (lane_sum == '0) begin
      update_o.pending_row = state_i.rq_row;
    end

    // record queue position, rounded up to a row when the run closes
    update_o.rq_lane = lane_sum[LaneLog2-1:0];
    update_o.rq_row  = row_carry ? state_i.rq_row_next : state_i.rq_row;
    if (update_o.close && lane_sum[LaneLog2-1:0] != '0) begin
      update_o.rq_lane = '0;
      update_o.rq_row  = row_carry ? state_i.rq_row_next2 : state_i.rq_row_next;
    end

    // phase of the next beat
    update_o.phase = '0;
    if (!update_o.close) begin
      if (granules == 2'd3) begin
        case (state_i.phase)
          2'd1: update_o.phase = 2'((1 + Lanes) % 3);
          2'd2: update_o.phase = 2'((2 + Lanes) % 3);
          default: update_o.phase = 2'(Lanes % 3);
        endcase
      end
    end
  end

endmodule
