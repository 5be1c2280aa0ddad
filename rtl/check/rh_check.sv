module rh_check
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  rh_check_cmd_t cmd_i,

    input  logic                       chk_valid_i,
    output logic                       chk_ready_o,
    input  logic       [  RhSlotW-1:0] chk_slot_i,
    input  logic       [Cfg.lanes-1:0] chk_mask_i,
    input  rh_joined_t [Cfg.lanes-1:0] chk_recs_i,
    input  logic                       chk_last_i,

    output logic               rpt_valid_o,
    output rh_extract_report_t rpt_o,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned OrderW = RhKeyW + RhIndexW;
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);

  typedef logic [OrderW-1:0] order_t;

  // command
  logic                           cmd_loaded_q;
  // key_len is not needed because key bytes past it are zero in every record
  // verilator lint_off UNUSEDSIGNAL
  rh_check_cmd_t                  cmd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                           take_cmd;
  logic                           killed_cmd;

  // stage one: input block
  logic                           s1_valid_q;
  logic                           s1_last_q;
  logic          [     Lanes-1:0] s1_mask_q;
  rh_joined_t    [     Lanes-1:0] s1_recs_q;
  logic                           take_block;
  logic                           drop_block;

  // stage two: per-lane results
  logic                           s2_valid_q;
  logic                           s2_last_q;
  logic                           s2_bad_q;
  logic          [LaneCountW-1:0] s2_count_q;
  logic          [          31:0] s2_sum_q;

  // running state
  logic                           have_prev_q;
  order_t                         prev_q;
  logic                           order_bad_q;
  logic          [  RhCountW-1:0] count_q;
  logic          [          31:0] sum_q;
  logic                           finish_q;

  logic          [   RhSlots-1:0] killed;
  logic                           pipe_busy;

  function automatic order_t order_of(rh_joined_t rec);
    return {rec.key, rec.index};
  endfunction

  // command and stream acceptance
  assign killed_cmd = cmd_loaded_q && killed[cmd_q.slot];
  assign cmd_ready_o = !cmd_loaded_q && !finish_q;
  assign take_cmd = cmd_valid_i && cmd_ready_o;

  assign drop_block = chk_valid_i && killed[chk_slot_i];
  assign take_block = chk_valid_i && !drop_block && cmd_loaded_q && !killed_cmd
                      && chk_slot_i == cmd_q.slot && !finish_q && !(s1_valid_q && s1_last_q);
  assign chk_ready_o = take_block || drop_block;

  // stage two inputs
  logic                    lane_bad      [Lanes];
  logic   [          31:0] lane_hash_sum;
  logic   [LaneCountW-1:0] lane_count;
  order_t                  block_last;
  logic                    block_any;

  always_comb begin
    order_t carry;
    logic   carry_valid;
    carry         = prev_q;
    carry_valid   = have_prev_q;
    lane_hash_sum = '0;
    lane_count    = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      lane_bad[l] = s1_mask_q[l] && carry_valid && order_of(s1_recs_q[l]) <= carry;
      if (s1_mask_q[l]) begin
        carry         = order_of(s1_recs_q[l]);
        carry_valid   = 1'b1;
        lane_hash_sum = lane_hash_sum + rh_index_hash(s1_recs_q[l].index);
        lane_count    = lane_count + 1'b1;
      end
    end
    block_last = carry;
    block_any  = |s1_mask_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_loaded_q <= 1'b0;
      cmd_q        <= '0;
      s1_valid_q   <= 1'b0;
      s1_last_q    <= 1'b0;
      s1_mask_q    <= '0;
      s1_recs_q    <= '0;
      s2_valid_q   <= 1'b0;
      s2_last_q    <= 1'b0;
      s2_bad_q     <= 1'b0;
      s2_count_q   <= '0;
      s2_sum_q     <= '0;
      have_prev_q  <= 1'b0;
      prev_q       <= '0;
      order_bad_q  <= 1'b0;
      count_q      <= '0;
      sum_q        <= '0;
      finish_q     <= 1'b0;
    end else begin
      // stage one
      s1_valid_q <= take_block;
      if (take_block) begin
        s1_last_q <= chk_last_i;
        s1_mask_q <= chk_mask_i;
        s1_recs_q <= chk_recs_i;
      end

      // stage two, the previous record carries across blocks
      s2_valid_q <= s1_valid_q && !killed_cmd;
      if (s1_valid_q) begin
        s2_last_q  <= s1_last_q;
        s2_bad_q   <= 1'b0;
        s2_count_q <= lane_count;
        s2_sum_q   <= lane_hash_sum;
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (lane_bad[l]) begin
            s2_bad_q <= 1'b1;
          end
        end
        if (block_any) begin
          prev_q      <= block_last;
          have_prev_q <= 1'b1;
        end
      end

      // totals
      if (s2_valid_q) begin
        count_q     <= count_q + RhCountW'(s2_count_q);
        sum_q       <= sum_q + s2_sum_q;
        order_bad_q <= order_bad_q || s2_bad_q;
        if (s2_last_q) begin
          finish_q <= 1'b1;
        end
      end

      // report and reset for the next job
      if (finish_q || killed_cmd && !s1_valid_q && !s2_valid_q) begin
        finish_q     <= 1'b0;
        cmd_loaded_q <= 1'b0;
        have_prev_q  <= 1'b0;
        order_bad_q  <= 1'b0;
        count_q      <= '0;
        sum_q        <= '0;
      end

      if (take_cmd) begin
        cmd_loaded_q <= 1'b1;
        cmd_q        <= cmd_i;
      end
    end
  end

  // report
  logic [        2:0] detail_bits;
  logic [RhSlots-1:0] killing;

  assign detail_bits[CheckDetailOrder]    = order_bad_q;
  assign detail_bits[CheckDetailCount]    = count_q != cmd_q.count;
  assign detail_bits[CheckDetailChecksum] = sum_q != cmd_q.checksum;

  // a kill that meets the report in the same cycle wins
  always_comb begin
    rpt_valid_o    = finish_q && !killing[cmd_q.slot];
    rpt_o          = '0;
    rpt_o.slot     = cmd_q.slot;
    rpt_o.count    = count_q;
    rpt_o.checksum = sum_q;
    rpt_o.status   = StatusOk;
    if (cmd_q.enable && detail_bits != '0) begin
      rpt_o.status = StatusCheckError;
      rpt_o.detail = 24'(detail_bits);
    end
  end

  // kill and quiet
  logic [RhSlots-1:0] slot_held;

  assign pipe_busy = s1_valid_q || s2_valid_q || finish_q;

  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      slot_held[s] = cmd_loaded_q && cmd_q.slot == RhSlotW'(s);
    end
  end

  rh_quiet_track #(
      .Slots(RhSlots)
  ) u_quiet (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_valid_i (kill_valid_i),
      .kill_slot_i  (kill_slot_i),
      .held_i       (slot_held),
      .killed_o     (killed),
      .killing_o    (killing),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_valid_i && !chk_ready_o |=> chk_valid_i && $stable(
      chk_slot_i
  ) && $stable(
      chk_mask_i
  ))
  else $error("rh_check: stream input changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_cmd |-> !cmd_loaded_q)
  else $error("rh_check: command taken while one is loaded");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_valid_o |-> !pipe_busy || finish_q)
  else $error("rh_check: report with records in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill_valid_i && rpt_valid_o |-> kill_slot_i != rpt_o.slot)
  else $error("rh_check: report in the cycle of a kill of its slot");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
