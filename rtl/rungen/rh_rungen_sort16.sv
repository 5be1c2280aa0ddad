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
  localparam int unsigned StagesPerLevel = 2;
  localparam int unsigned Latency = Levels * StagesPerLevel;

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

  rec_t [Levels:0][Records-1:0] level_recs;

  assign level_recs[0] = in_recs_i;

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    for (genvar lane = 0; lane < Records; lane++) begin : gen_lane
      localparam int Partner = partner(level, lane);

      if (Partner > lane) begin : gen_cell
        rh_rungen_cmp_exch #(
            .rec_t(rec_t)
        ) u_cell (
            .clk_i (clk_i),
            .a_i   (level_recs[level][lane]),
            .b_i   (level_recs[level][Partner]),
            .low_o (level_recs[level+1][lane]),
            .high_o(level_recs[level+1][Partner])
        );
      end else if (Partner < 0) begin : gen_pass
        rec_t [StagesPerLevel-1:0] delay_q;

        always_ff @(posedge clk_i) begin
          delay_q[0] <= level_recs[level][lane];
          delay_q[1] <= delay_q[0];
        end

        assign level_recs[level+1][lane] = delay_q[1];
      end
    end
  end

  assign out_recs_o = level_recs[Levels];

  // valid and side information
  logic  [Latency-1:0] valid_q;
  info_t [Latency-1:0] info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    info_q <= {info_q[Latency-2:0], in_info_i};
  end

  assign out_valid_o = valid_q[Latency-1];
  assign out_info_o  = info_q[Latency-1];

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  for (genvar lane = 0; lane < Records - 1; lane++) begin : gen_order_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_recs_o[lane] <= out_recs_o[lane+1])
    else $error("rh_rungen_sort16: output lane %0d out of order", lane);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
