module rh_rungen_sort16 #(
    parameter type         rec_t  = logic,
    parameter type         info_t = logic,
    parameter int unsigned WordW  = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  rec_t  [15:0] in_recs_i,
    input  info_t        in_info_i,

    output logic                    out_valid_o,
    output logic                    out_last_o,
    output logic  [15:0][WordW-1:0] out_words_o,
    output info_t                   out_info_o
);

  localparam int unsigned Records = 16;
  localparam int unsigned Words = ($bits(rec_t) + WordW - 1) / WordW;
  localparam int unsigned Levels = 10;
  localparam int unsigned RegisterEvery = 2;
  localparam int unsigned WideW = Words * WordW;
  localparam int unsigned LeftW = $clog2(Words + 1);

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

  // serializer, most significant word first; the record is zero-extended at the top
  logic  [Records-1:0][WideW-1:0] serial_q;
  logic  [  LeftW-1:0]            left_q;
  logic  [  LeftW-1:0]            left;
  logic                           ready_q;
  info_t                          serial_info_q;

  always_comb begin
    left = left_q == '0 ? '0 : left_q - 1'b1;
    if (in_valid_i) begin
      left = LeftW'(Words);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q  <= '0;
      ready_q <= 1'b0;
    end else begin
      left_q  <= left;
      ready_q <= 32'(left) <= 1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Records; lane++) begin
      if (in_valid_i) begin
        serial_q[lane] <= WideW'(in_recs_i[lane]);
      end else begin
        serial_q[lane] <= serial_q[lane] << WordW;
      end
    end
    if (in_valid_i) begin
      serial_info_q <= in_info_i;
    end
  end

  assign in_ready_o = ready_q;

  // a register after every second level, so a path holds two 64-bit compares and their selects
  logic  [  Levels:0][Records-1:0][WordW-1:0] level_words;
  logic  [Levels-1:0][Records-1:0][WordW-1:0] level_next;
  logic  [  Levels:0]                         level_valid;
  logic  [Levels-1:0]                         level_first;
  logic  [  Levels:0]                         level_last;
  info_t [  Levels:0]                         level_info;

  always_comb begin
    level_valid[0] = left_q != '0;
    level_first[0] = 32'(left_q) == Words;
    level_last[0]  = left_q == LeftW'(1);
    level_info[0]  = serial_info_q;
    for (int unsigned lane = 0; lane < Records; lane++) begin
      level_words[0][lane] = serial_q[lane][WideW-1-:WordW];
    end
  end

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    for (genvar lane = 0; lane < Records; lane++) begin : gen_lane
      localparam int Partner = partner(level, lane);

      if (Partner > lane) begin : gen_cell
        rh_rungen_cmp_exch #(
            .WordW(WordW)
        ) u_cell (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .valid_i(level_valid[level]),
            .first_i(level_first[level]),
            .a_i    (level_words[level][lane]),
            .b_i    (level_words[level][Partner]),
            .low_o  (level_next[level][lane]),
            .high_o (level_next[level][Partner])
        );
      end else if (Partner < 0) begin : gen_pass
        assign level_next[level][lane] = level_words[level][lane];
      end
    end

    if (level % RegisterEvery == RegisterEvery - 1 || level + 1 == Levels) begin : gen_register
      logic  [Records-1:0][WordW-1:0] words_q;
      info_t                          info_q;
      logic                           valid_q;
      logic                           last_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
          last_q  <= 1'b0;
        end else begin
          valid_q <= level_valid[level];
          last_q  <= level_last[level];
        end
      end

      always_ff @(posedge clk_i) begin
        words_q <= level_next[level];
        info_q  <= level_info[level];
      end

      assign level_words[level+1] = words_q;
      assign level_info[level+1]  = info_q;
      assign level_valid[level+1] = valid_q;
      assign level_last[level+1]  = last_q;

      if (level + 1 < Levels) begin : gen_first
        logic first_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            first_q <= 1'b0;
          end else begin
            first_q <= level_first[level];
          end
        end

        assign level_first[level+1] = first_q;
      end
    end else begin : gen_through
      assign level_words[level+1] = level_next[level];
      assign level_info[level+1]  = level_info[level];
      assign level_valid[level+1] = level_valid[level];
      assign level_first[level+1] = level_first[level];
      assign level_last[level+1]  = level_last[level];
    end
  end

  assign out_valid_o = level_valid[Levels];
  assign out_last_o  = level_last[Levels];
  assign out_words_o = level_words[Levels];
  assign out_info_o  = level_info[Levels];

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o)
  else $error("rh_rungen_sort16: group while the serializer is busy");

  // whole records rebuilt from the output words must leave in order
  logic [Records-1:0][WideW-1:0] check_q;

  always_ff @(posedge clk_i) begin
    if (out_valid_o) begin
      for (int unsigned lane = 0; lane < Records; lane++) begin
        check_q[lane] <= {check_q[lane][WideW-WordW-1:0], out_words_o[lane]};
      end
    end
  end

  logic check_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_ready_q <= 1'b0;
    end else begin
      check_ready_q <= out_valid_o && out_last_o;
    end
  end

  for (genvar lane = 0; lane < Records - 1; lane++) begin : gen_order_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_ready_q |-> check_q[lane] <= check_q[lane+1])
    else $error("rh_rungen_sort16: output lane %0d out of order", lane);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
