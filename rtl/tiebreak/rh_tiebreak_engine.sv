module rh_tiebreak_engine
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned FirstRegisters = 1,
    localparam int unsigned Items = rh_tie_items(Cfg),
    localparam int unsigned Window = rh_tie_window(Cfg),
    localparam int unsigned Ends = 4,
    localparam int unsigned LevelW = 3,
    // a position in the merged order of a request is below 2 x Window
    localparam int unsigned PositionW = $clog2(2 * Window)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [       1:0]                                      context_ready_i,
    input  logic [       1:0]                                      context_first_i,
    input  logic [       1:0][        LevelW-1:0]                  context_level_i,
    input  logic [       1:0][RhTieRegisters-1:0][Items-1:0][63:0] context_word_i,
    input  logic [       1:0][RhTieRegisters-1:0][      7:0]       context_byte_enable_i,
    input  logic [       1:0][          Ends-1:0][     63:0]       context_end_word_i,
    output logic [       1:0]                                      context_compare_o,
    output logic                                                   low_half_o,
    output logic                                                   end_equal_o,
    output logic [Window-1:0][        Window-1:0]                  differ_o,
    output logic [Window-1:0][        Window-1:0]                  less_o,

    input logic        [1:0]                         context_finish_i,
    input logic        [1:0]                         context_dead_i,
    input rh_tie_hdr_t [1:0]                         context_hdr_i,
    input logic        [1:0][ Items-1:0]             context_valid_i,
    input logic        [1:0][Window-1:0][Window-1:0] context_less_i,
    input logic        [1:0]                         context_tied_i,

    input logic               kill_valid_i,
    input logic [RhSlotW-1:0] kill_slot_i,

    output logic                                     rsp_valid_o,
    output rh_tie_rsp_t                              rsp_o,
    output logic        [  Items-1:0][PositionW-1:0] rsp_rank_o,
    output logic                                     busy_o,
    output logic        [RhSlotW-1:0]                busy_slot_o
);

  localparam int unsigned CountW = $clog2(Window + 1);

  // the array passes to the other context only between words, the higher tree level first
  logic low_due_q;
  logic low_context_q;
  logic start;
  logic start_context;
  logic compare_context;

  always_comb begin
    start = !low_due_q && |context_ready_i;
    if (&context_ready_i) begin
      start_context = context_level_i[1] < context_level_i[0];
    end else begin
      start_context = context_ready_i[1];
    end
  end

  assign compare_context = low_due_q ? low_context_q : start_context;
  assign low_half_o      = low_due_q;

  always_comb begin
    context_compare_o = '0;
    if (low_due_q || start) begin
      context_compare_o[compare_context] = 1'b1;
    end
  end

  // end prefixes, compared with the high half of word 1
  logic [Ends-1:0][63:0] end_word;

  assign end_word = context_end_word_i[start_context];
  assign end_equal_o = end_word[0] == end_word[1] && end_word[1] == end_word[2] &&
      end_word[2] == end_word[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_due_q     <= 1'b0;
      low_context_q <= 1'b0;
    end else begin
      low_due_q <= start && !(context_first_i[start_context] && !end_equal_o);
      if (start) begin
        low_context_q <= start_context;
      end
    end
  end

  // One AND-OR per operand bit picks context, register and half, and the byte enables mask the
  // bytes past key_len. A context with one register leaves its second register unconnected.
  logic [1:0][RhTieRegisters-1:0][7:0] high_enable;
  logic [1:0][RhTieRegisters-1:0][3:0] low_enable;
  logic [Items-1:0][31:0] half;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < RhTieRegisters; r++) begin
        high_enable[c][r] = '0;
        low_enable[c][r]  = '0;
        if (r < (c == 0 ? FirstRegisters : 1)) begin
          high_enable[c][r] = {8{!low_due_q && start_context == 1'(c)}} & context_byte_enable_i[c][r];
          low_enable[c][r] = {4{low_due_q && low_context_q == 1'(c)}} &
              context_byte_enable_i[c][r][3:0];
        end
      end
    end
    for (int i = 0; i < Items; i++) begin
      half[i] = '0;
      for (int c = 0; c < 2; c++) begin
        for (int r = 0; r < RhTieRegisters; r++) begin
          if (r < (c == 0 ? FirstRegisters : 1)) begin
            for (int b = 0; b < 4; b++) begin
              half[i][8*b+:8] = half[i][8*b+:8] |
                  (context_word_i[c][r][i][32+8*b+:8] & {8{high_enable[c][r][4+b]}}) |
                  (context_word_i[c][r][i][8*b+:8] & {8{low_enable[c][r][b]}});
            end
          end
        end
      end
    end
  end

  for (genvar i = 0; i < Window; i++) begin : gen_row
    rh_tiebreak_compare #(
        .Width(Window)
    ) u_compare (
        .a_i     (half[i]),
        .b_i     (half[Window+:Window]),
        .less_o  (less_o[i]),
        .differ_o(differ_o[i])
    );
  end

  // co-ranks, positions and settled counts; the less flag of a pair tied on every word holds its
  // run order
  logic                                    finish_ok;
  logic                                    finish_context;
  // key length and record size are not needed once the words are compared
  // verilator lint_off UNUSEDSIGNAL
  rh_tie_hdr_t                             finish_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic        [ Items-1:0]                finish_valid;
  logic        [Window-1:0][   Window-1:0] precedes;
  logic        [Window-1:0][   CountW-1:0] co_a;
  logic        [Window-1:0][   CountW-1:0] co_b;
  logic        [CountW-1:0]                count_a;
  logic        [CountW-1:0]                count_b;
  logic        [CountW-1:0]                last_a;
  logic        [CountW-1:0]                last_b;
  rh_tie_rsp_t                             finish_rsp;
  logic        [ Items-1:0][PositionW-1:0] finish_rank;

  assign finish_context = context_finish_i[1];
  assign finish_ok      = |(context_finish_i & ~context_dead_i);
  assign finish_hdr     = context_hdr_i[finish_context];
  assign finish_valid   = context_valid_i[finish_context];
  assign precedes       = context_less_i[finish_context];

  always_comb begin
    count_a = '0;
    count_b = '0;
    for (int i = 0; i < Window; i++) begin
      count_a = count_a + CountW'(finish_valid[i]);
      count_b = count_b + CountW'(finish_valid[Window+i]);
    end
    last_a = count_a - 1'b1;
    last_b = count_b - 1'b1;
    for (int i = 0; i < Window; i++) begin
      co_a[i] = '0;
      co_b[i] = '0;
      for (int j = 0; j < Window; j++) begin
        co_a[i] = co_a[i] + CountW'(finish_valid[Window+j] && !precedes[i][j]);
        co_b[i] = co_b[i] + CountW'(finish_valid[j] && precedes[j][i]);
      end
    end
    finish_rank = '0;
    for (int i = 0; i < Window; i++) begin
      if (finish_valid[i]) begin
        finish_rank[i] = PositionW'(i) + PositionW'(co_a[i]);
      end
      if (finish_valid[Window+i]) begin
        finish_rank[Window+i] = PositionW'(i) + PositionW'(co_b[i]);
      end
    end
    finish_rsp      = '0;
    finish_rsp.node = finish_hdr.node;
    finish_rsp.slot = finish_hdr.slot;
    finish_rsp.tag  = finish_hdr.tag;
    finish_rsp.tied = context_tied_i[finish_context];
    if (finish_hdr.a_ended && finish_hdr.b_ended) begin
      finish_rsp.settled_a = RhRankW'(count_a);
      finish_rsp.settled_b = RhRankW'(count_b);
    end else if (finish_hdr.b_ended || (!finish_hdr.a_ended && precedes[last_a][last_b])) begin
      finish_rsp.settled_a = RhRankW'(count_a);
      finish_rsp.settled_b = RhRankW'(co_a[last_a]);
    end else begin
      finish_rsp.settled_a = RhRankW'(co_b[last_b]);
      finish_rsp.settled_b = RhRankW'(count_b);
    end
  end

  // reply register, not driven in the cycle of a kill of its slot
  logic                                   rsp_valid_q;
  rh_tie_rsp_t                            rsp_q;
  logic        [Items-1:0][PositionW-1:0] rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= finish_ok;
    end
  end

  rh_gated_reg #(
      .T(rh_tie_rsp_t)
  ) u_rsp (
      .clk_i,
      .enable_i(finish_ok),
      .data_i  (finish_rsp),
      .data_o  (rsp_q)
  );

  rh_gated_reg #(
      .T(logic [Items-1:0][PositionW-1:0])
  ) u_rank (
      .clk_i,
      .enable_i(finish_ok),
      .data_i  (finish_rank),
      .data_o  (rank_q)
  );

  assign rsp_valid_o = rsp_valid_q && !(kill_valid_i && kill_slot_i == rsp_q.slot);
  assign rsp_o       = rsp_q;
  assign rsp_rank_o  = rank_q;
  assign busy_o      = rsp_valid_q;
  assign busy_slot_o = rsp_q.slot;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // with both halves in order every row of the precedes matrix is a thermometer code
  logic ordered;

  always_comb begin
    ordered = 1'b1;
    for (int i = 0; i < Window; i++) begin
      for (int j = 0; j + 1 < Window; j++) begin
        if (finish_valid[i] && finish_valid[Window+j+1] && precedes[i][j] &&
            !precedes[i][j+1]) begin
          ordered = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish_ok && ordered |-> 32'(finish_rsp.settled_a) + 32'(finish_rsp.settled_b) >=
      (32'(count_a) < 32'(count_b) ? 32'(count_a) : 32'(count_b)))
  else $error("rh_tiebreak_engine: fewer records settled than the shorter half");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&context_finish_i))
  else $error("rh_tiebreak_engine: both contexts finish in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    low_due_q |-> !context_finish_i[low_context_q])
  else $error("rh_tiebreak_engine: reply between the halves of a word");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
