module rh_rungen_sort16 #(
    parameter type rec_t  = logic,
    parameter type info_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         in_valid_i,
    input rec_t  [15:0] in_recs_i,
    input info_t        in_info_i,

    output logic         out_valid_o,
    output rec_t  [15:0] out_recs_o,
    output info_t        out_info_o
);

  localparam int unsigned Records = 16;
  localparam int unsigned Levels = 10;
  localparam int unsigned StepsPerLevel = 2;
  localparam int unsigned Latency = Levels * StepsPerLevel + 1;

  // batcher merge size and distance of each level
  function automatic int level_merge(int level);
    int count;
    count = 0;
    for (int merge = 1; merge < Records; merge *= 2) begin
      for (int distance = merge; distance >= 1; distance /= 2) begin
        if (count == level) return merge;
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int level_distance(int level);
    int count;
    count = 0;
    for (int merge = 1; merge < Records; merge *= 2) begin
      for (int distance = merge; distance >= 1; distance /= 2) begin
        if (count == level) return distance;
        count++;
      end
    end
    return 0;
  endfunction

  // partner lane of a lane in one level, or -1 when it passes through
  function automatic int partner(int level, int lane);
    int merge;
    int distance;
    merge    = level_merge(level);
    distance = level_distance(level);
    for (int base = distance % merge; base < Records - distance; base += 2 * distance) begin
      for (int offset = 0; offset < distance; offset++) begin
        if (base + offset + distance < Records &&
            (base + offset) / (2 * merge) == (base + offset + distance) / (2 * merge)) begin
          if (lane == base + offset) return base + offset + distance;
          if (lane == base + offset + distance) return base + offset;
        end
      end
    end
    return -1;
  endfunction

  // one register per level, loaded every second cycle at most, so each level compares and swaps
  // the group it holds over two cycles
  rec_t  [   Levels:0][Records-1:0] level_q;
  rec_t  [ Levels-1:0][Records-1:0] level_next;
  info_t [   Levels:0]              info_q;
  logic  [Latency-1:0]              step_q;

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    for (genvar lane = 0; lane < Records; lane++) begin : gen_lane
      localparam int Partner = partner(level, lane);

      if (Partner > lane) begin : gen_cell
        rh_rungen_cmp_exch #(
            .rec_t(rec_t)
        ) u_cell (
            .clk_i (clk_i),
            .a_i   (level_q[level][lane]),
            .b_i   (level_q[level][Partner]),
            .low_o (level_next[level][lane]),
            .high_o(level_next[level][Partner])
        );
      end else if (Partner < 0) begin : gen_pass
        assign level_next[level][lane] = level_q[level][lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[Latency-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      level_q[0] <= in_recs_i;
      info_q[0]  <= in_info_i;
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      if (step_q[StepsPerLevel*level+1]) begin
        level_q[level+1] <= level_next[level];
        info_q[level+1]  <= info_q[level];
      end
    end
  end

  assign out_valid_o = step_q[Latency-1];
  assign out_recs_o  = level_q[Levels];
  assign out_info_o  = info_q[Levels];

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !step_q[0])
  else $error("rh_rungen_sort16: groups in consecutive cycles");

  for (genvar lane = 0; lane < Records - 1; lane++) begin : gen_order_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_recs_o[lane] <= out_recs_o[lane+1])
    else $error("rh_rungen_sort16: output lane %0d out of order", lane);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
