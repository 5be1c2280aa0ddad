module rh_mtree_tie_model
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned KeyBits = 4,
    parameter int unsigned SuffixW = 2,
    parameter int unsigned HandleW = 5,
    localparam int unsigned Window = rh_tie_window(Cfg),
    localparam int unsigned Items = rh_tie_items(Cfg),
    localparam int unsigned FullW = KeyBits + SuffixW,
    localparam int unsigned EngineW = $clog2(RhEngines)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [RhNodeW-1:0] node_id_i,
    input logic [1:0][RhRunW-1:0] run_i,
    input logic [1:0][2**HandleW-1:0][FullW-1:0] keys_i,

    input  logic                     req_valid_i,
    output logic                     req_ready_o,
    input  rh_tie_hdr_t              req_hdr_i,
    input  rh_tie_item_t [Items-1:0] req_items_i,

    output logic        [RhEngines-1:0]                         rsp_valid_o,
    output rh_tie_rsp_t [RhEngines-1:0]                         rsp_o,
    output logic        [RhEngines-1:0][Items-1:0][RhRankW-1:0] rsp_rank_o,

    input logic                                                  ready_choice_i,
    input logic                                                  answer_choice_i,
    input logic        [  EngineW-1:0]                           engine_choice_i,
    input logic        [    Items-1:0][RhRankW-1:0]              spare_rank_i,
    input logic        [RhEngines-1:0]                           other_valid_i,
    input rh_tie_rsp_t [RhEngines-1:0]                           other_rsp_i,
    input logic        [RhEngines-1:0][  Items-1:0][RhRankW-1:0] other_rank_i,

    output logic taken_o,
    output logic answered_o
);

  localparam int unsigned CountW = $clog2(Window + 1);

  // full key of a handle, looked up in the stream buffer of its run
  function automatic logic [FullW-1:0] key_of(rh_tie_item_t item);
    logic [HandleW-1:0] handle;
    handle = item.seq[HandleW-1:0];
    return item.run == run_i[0] ? keys_i[0][handle] : keys_i[1][handle];
  endfunction

  // a cross pair that ties on every key byte goes to the lower run id
  function automatic logic precedes(rh_tie_item_t first, rh_tie_item_t second);
    logic [FullW-1:0] first_key;
    logic [FullW-1:0] second_key;
    first_key  = key_of(first);
    second_key = key_of(second);
    if (first_key != second_key) return first_key < second_key;
    return first.run < second.run;
  endfunction

  rh_tie_item_t [Window-1:0]              items_a;
  rh_tie_item_t [Window-1:0]              items_b;
  logic         [CountW-1:0]              count_a;
  logic         [CountW-1:0]              count_b;
  logic         [Window-1:0][ CountW-1:0] co_a;
  logic         [Window-1:0][ CountW-1:0] co_b;
  logic                                   last_a_first;
  logic         [CountW-1:0]              before_last_a;
  logic         [CountW-1:0]              before_last_b;
  logic                                   prefix_tie;
  rh_tie_rsp_t                            answer;
  logic         [ Items-1:0][RhRankW-1:0] answer_rank;

  assign items_a = req_items_i[Window-1:0];
  assign items_b = req_items_i[Items-1:Window];

  // merged order of the request
  always_comb begin
    count_a = '0;
    count_b = '0;
    for (int i = 0; i < Window; i++) begin
      count_a = count_a + CountW'(items_a[i].valid);
      count_b = count_b + CountW'(items_b[i].valid);
    end

    prefix_tie = 1'b0;
    for (int i = 0; i < Window; i++) begin
      co_a[i] = '0;
      co_b[i] = '0;
      for (int j = 0; j < Window; j++) begin
        if (items_a[i].valid && items_b[j].valid && precedes(items_b[j], items_a[i])) begin
          co_a[i] = co_a[i] + 1'b1;
        end
        if (items_a[j].valid && items_b[i].valid && precedes(items_a[j], items_b[i])) begin
          co_b[i] = co_b[i] + 1'b1;
        end
        if (items_a[i].valid && items_b[j].valid && key_of(
                items_a[i]
            ) >> SuffixW == key_of(
                items_b[j]
            ) >> SuffixW) begin
          prefix_tie = 1'b1;
        end
      end
    end

    answer_rank = spare_rank_i;
    for (int i = 0; i < Window; i++) begin
      if (items_a[i].valid) answer_rank[i] = RhRankW'(i) + RhRankW'(co_a[i]);
      if (items_b[i].valid) answer_rank[Window+i] = RhRankW'(i) + RhRankW'(co_b[i]);
    end

    // settled records are those up to the earlier of the two last records; an input that ends
    // inside the request has no last record
    last_a_first  = 1'b0;
    before_last_a = '0;
    before_last_b = '0;
    for (int i = 0; i < Window; i++) begin
      if (CountW'(i + 1) == count_a) before_last_a = co_a[i];
      if (CountW'(i + 1) == count_b) before_last_b = co_b[i];
    end
    for (int i = 0; i < Window; i++) begin
      for (int j = 0; j < Window; j++) begin
        if (CountW'(i + 1) == count_a && CountW'(j + 1) == count_b) begin
          last_a_first = precedes(items_a[i], items_b[j]);
        end
      end
    end

    answer      = '0;
    answer.node = req_hdr_i.node;
    answer.slot = req_hdr_i.slot;
    answer.tag  = req_hdr_i.tag;
    answer.tied = prefix_tie;
    if (req_hdr_i.a_ended && req_hdr_i.b_ended) begin
      answer.settled_a = RhRankW'(count_a);
      answer.settled_b = RhRankW'(count_b);
    end else if (req_hdr_i.b_ended || (!req_hdr_i.a_ended && last_a_first)) begin
      answer.settled_a = RhRankW'(count_a);
      answer.settled_b = RhRankW'(before_last_a);
    end else begin
      answer.settled_a = RhRankW'(before_last_b);
      answer.settled_b = RhRankW'(count_b);
    end
  end

  // one request in flight, answered after a free delay of at least one cycle on a free engine
  logic                                   pending_q;
  rh_tie_rsp_t                            reply_q;
  logic        [  Items-1:0][RhRankW-1:0] reply_rank_q;
  logic        [EngineW-1:0]              engine_q;
  logic                                   answer_now;

  assign req_ready_o = ready_choice_i && !pending_q;
  assign taken_o     = req_valid_i && req_ready_o;
  assign answer_now  = pending_q && answer_choice_i;
  assign answered_o  = answer_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (taken_o) begin
      pending_q <= 1'b1;
    end else if (answer_now) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (taken_o) begin
      reply_q      <= answer;
      reply_rank_q <= answer_rank;
      engine_q     <= engine_choice_i;
    end
  end

  // the other engines may carry replies to other nodes
  always_comb begin
    for (int e = 0; e < RhEngines; e++) begin
      if (answer_now && engine_q == EngineW'(e)) begin
        rsp_valid_o[e] = 1'b1;
        rsp_o[e]       = reply_q;
        rsp_rank_o[e]  = reply_rank_q;
      end else begin
        rsp_valid_o[e] = other_valid_i[e];
        rsp_o[e]       = other_rsp_i[e];
        rsp_rank_o[e]  = other_rank_i[e];
      end
      assume (!other_valid_i[e] || other_rsp_i[e].node != node_id_i);
    end
  end

  // request protocol as the engines rely on it
`ifdef NODE_ORDER
  always_comb begin
    if (rst_ni) begin
      assert (!(req_valid_i && pending_q));
      if (req_valid_i) begin
        assert (req_hdr_i.node == node_id_i);
        assert (req_hdr_i.key_len > 6'd8);
        assert (items_a[0].valid && items_b[0].valid);
        for (int i = 0; i + 1 < Window; i++) begin
          assert (items_a[i].valid || !items_a[i+1].valid);
          assert (items_b[i].valid || !items_b[i+1].valid);
          if (items_a[i+1].valid) assert (items_a[i+1].seq == items_a[i].seq + 1'b1);
          if (items_b[i+1].valid) assert (items_b[i+1].seq == items_b[i].seq + 1'b1);
        end
        for (int i = 0; i < Window; i++) begin
          if (items_a[i].valid) assert (items_a[i].run == run_i[0]);
          if (items_b[i].valid) assert (items_b[i].run == run_i[1]);
        end
      end
    end
  end
`endif

endmodule
