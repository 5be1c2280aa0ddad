module rh_tiebreak_engine
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned Items = rh_tie_items(Cfg),
    localparam int unsigned Window = rh_tie_window(Cfg),
    localparam int unsigned KeyWords = (Cfg.max_key + 7) / 8,
    localparam int unsigned WordW = KeyWords > 1 ? $clog2(KeyWords) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [      1:0]                  context_loaded_i,
    input  logic         [      1:0]                  context_dead_i,
    input  rh_tie_hdr_t  [      1:0]                  context_hdr_i,
    input  rh_tie_item_t [      1:0][Items-1:0]       context_items_i,
    input  logic         [      1:0][Items-1:0][63:0] context_word_i,
    output logic         [WordW-1:0]                  word_index_o,
    output logic         [      1:0]                  context_release_o,

    input logic               kill_valid_i,
    input logic [RhSlotW-1:0] kill_slot_i,

    output logic                                   rsp_valid_o,
    output rh_tie_rsp_t                            rsp_o,
    output logic        [  Items-1:0][RhRankW-1:0] rsp_rank_o,
    output logic                                   busy_o,
    output logic        [RhSlotW-1:0]              busy_slot_o
);

  localparam int unsigned CountW = $clog2(Window + 1);

  logic                                  active_q;
  logic                                  current_q;
  logic        [       2:0]              word_q;
  logic                                  finish_q;
  logic                                  finish_context_q;
  logic        [Window-1:0][ Window-1:0] decided_q;
  logic        [Window-1:0][ Window-1:0] less_q;
  logic                                  tied_q;

  logic                                  start;
  logic                                  start_context;
  logic                                  last_word;
  logic        [       2:0]              words;
  logic                                  abort;

  logic                                  rsp_valid_q;
  rh_tie_rsp_t                           rsp_q;
  logic        [ Items-1:0][RhRankW-1:0] rank_q;

  // the array takes a loaded context once the last word of the one precedes is compared, the
  // higher tree level first
  logic        [       1:0]              candidate;

  always_comb begin
    candidate = context_loaded_i;
    if (finish_q) begin
      candidate[finish_context_q] = 1'b0;
    end
    if (active_q) begin
      candidate[current_q] = 1'b0;
    end
    start         = (!active_q || abort) && |candidate;
    start_context = &candidate ? context_hdr_i[1].node < context_hdr_i[0].node : candidate[1];
  end

  assign words     = 3'((context_hdr_i[current_q].key_len + 6'd7) >> 3);
  assign last_word = active_q && !abort && word_q + 1'b1 == words;
  assign abort     = active_q && context_dead_i[current_q];

  // the context and word under compare; a start compares word 0 of the new context
  logic                   compare_context;
  logic                   continuing;
  logic [      5:0]       compare_len;
  logic [      7:0]       byte_mask;
  logic [     63:0]       word_mask;
  logic [Items-1:0][63:0] word;

  assign continuing      = active_q && !abort;
  assign compare_context = continuing ? current_q : start_context;
  assign word_index_o    = continuing ? WordW'(word_q) : '0;
  assign compare_len     = context_hdr_i[compare_context].key_len;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      byte_mask[b] = {2'b00, (continuing ? word_q : 3'd0), 3'(b)} < {2'b00, compare_len};
      word_mask[63-8*b-:8] = {8{byte_mask[b]}};
    end
    for (int i = 0; i < Items; i++) begin
      word[i] = context_word_i[compare_context][i] & word_mask;
    end
  end

  // cross compares, one row of B words per A word
  logic [Window-1:0][Window-1:0] word_less;
  logic [Window-1:0][Window-1:0] word_differ;
  logic                          word_tied;

  for (genvar i = 0; i < Window; i++) begin : gen_row
    rh_tiebreak_compare #(
        .Width(Window)
    ) u_compare (
        .a_i     (word[i]),
        .b_i     (word[Window+:Window]),
        .less_o  (word_less[i]),
        .differ_o(word_differ[i])
    );
  end

  always_comb begin
    word_tied = 1'b0;
    for (int i = 0; i < Window; i++) begin
      for (int j = 0; j < Window; j++) begin
        if (context_items_i[compare_context][i].valid &&
            context_items_i[compare_context][Window+j].valid && !word_differ[i][j]) begin
          word_tied = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      decided_q <= word_differ;
      less_q    <= word_less;
      tied_q    <= word_tied;
    end else if (active_q) begin
      for (int i = 0; i < Window; i++) begin
        for (int j = 0; j < Window; j++) begin
          if (!decided_q[i][j]) begin
            decided_q[i][j] <= word_differ[i][j];
            less_q[i][j]    <= word_less[i][j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= 1'b0;
      current_q        <= 1'b0;
      word_q           <= '0;
      finish_q         <= 1'b0;
      finish_context_q <= 1'b0;
    end else begin
      finish_q         <= last_word;
      finish_context_q <= current_q;
      if (start) begin
        active_q  <= 1'b1;
        current_q <= start_context;
        word_q    <= 3'd1;
      end else if (last_word || abort) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  // co-ranks, positions and settled counts; a full key tie between runs goes to run id
  // key length and record size are not needed once the words are compared
  // verilator lint_off UNUSEDSIGNAL
  rh_tie_hdr_t                            finish_hdr;
  // verilator lint_on UNUSEDSIGNAL
  rh_tie_item_t [ Items-1:0]              finish_items;
  logic         [Window-1:0][ Window-1:0] precedes;
  logic         [Window-1:0][ CountW-1:0] co_a;
  logic         [Window-1:0][ CountW-1:0] co_b;
  logic         [CountW-1:0]              count_a;
  logic         [CountW-1:0]              count_b;
  logic         [CountW-1:0]              last_a;
  logic         [CountW-1:0]              last_b;
  rh_tie_rsp_t                            finish_rsp;
  logic         [ Items-1:0][RhRankW-1:0] finish_rank;
  logic                                   finish_ok;

  assign finish_hdr   = context_hdr_i[finish_context_q];
  assign finish_items = context_items_i[finish_context_q];
  assign finish_ok    = finish_q && !context_dead_i[finish_context_q];

  always_comb begin
    for (int i = 0; i < Window; i++) begin
      for (int j = 0; j < Window; j++) begin
        precedes[i][j] = decided_q[i][j] ? less_q[i][j] :
            finish_items[i].run < finish_items[Window+j].run;
      end
    end
    count_a = '0;
    count_b = '0;
    for (int i = 0; i < Window; i++) begin
      count_a = count_a + CountW'(finish_items[i].valid);
      count_b = count_b + CountW'(finish_items[Window+i].valid);
    end
    last_a = count_a - 1'b1;
    last_b = count_b - 1'b1;
    for (int i = 0; i < Window; i++) begin
      co_a[i] = '0;
      co_b[i] = '0;
      for (int j = 0; j < Window; j++) begin
        co_a[i] = co_a[i] + CountW'(finish_items[Window+j].valid && !precedes[i][j]);
        co_b[i] = co_b[i] + CountW'(finish_items[j].valid && precedes[j][i]);
      end
    end
    finish_rank = '0;
    for (int i = 0; i < Window; i++) begin
      if (finish_items[i].valid) begin
        finish_rank[i] = RhRankW'(i) + RhRankW'(co_a[i]);
      end
      if (finish_items[Window+i].valid) begin
        finish_rank[Window+i] = RhRankW'(i) + RhRankW'(co_b[i]);
      end
    end
    finish_rsp      = '0;
    finish_rsp.node = finish_hdr.node;
    finish_rsp.slot = finish_hdr.slot;
    finish_rsp.tag  = finish_hdr.tag;
    finish_rsp.tied = tied_q;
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

  always_comb begin
    context_release_o = '0;
    if (finish_q) begin
      context_release_o[finish_context_q] = 1'b1;
    end
  end

  // reply register, not loaded or driven in the cycle of a kill of its slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= finish_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_ok) begin
      rsp_q  <= finish_rsp;
      rank_q <= finish_rank;
    end
  end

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
        if (finish_items[i].valid && finish_items[Window+j+1].valid && precedes[i][j] &&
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

  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> context_hdr_i[start_context].key_len > 6'd8)
  else $error("rh_tiebreak_engine: request for a key of one word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) continuing |-> context_loaded_i[current_q])
  else $error("rh_tiebreak_engine: compare before every key is in");

  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_q |-> !active_q || current_q != finish_context_q)
  else $error("rh_tiebreak_engine: context compared again precedes its reply");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
