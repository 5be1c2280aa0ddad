module rh_fetch_word_port
  import rh_pkg::*;
#(
    parameter int unsigned Leaves = 32,
    parameter type word_req_t = rh_word_req_t,
    parameter type word_rsp_t = rh_word_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            req_valid_i,
    input  word_req_t       req_i,
    output rh_word_credit_t credit_o,

    output logic      present_o,
    output word_req_t present_req_o,
    input  logic      gnt_i,

    input  logic      [Leaves-1:0][63:0] leaf_word_i,
    output logic                         rsp_valid_o,
    output word_rsp_t                    rsp_o
);

  localparam int unsigned Others = RhWordOtherEntries;
  localparam int unsigned OtherIdxW = $clog2(Others);
  localparam int unsigned LeafW = $clog2(Leaves);

  // root entry and the ordered entries of other nodes
  logic                                root_valid_q;
  word_req_t                           root_q;
  word_req_t       [       Others-1:0] other_q;
  logic            [    OtherIdxW-1:0] other_head_q;
  logic            [RhWordCreditW-1:0] other_count_q;
  rh_word_credit_t                     credit_q;

  logic                                root_next;
  logic            [RhWordCreditW-1:0] other_count_next;
  logic                                take_root;
  logic                                take_other;

  assign present_o = root_valid_q || other_count_q != '0;
  assign present_req_o = root_valid_q ? root_q : other_q[other_head_q];
  assign take_root = gnt_i && root_valid_q;
  assign take_other = gnt_i && !root_valid_q;

  always_comb begin
    root_next = root_valid_q && !take_root || req_valid_i && req_i.root;
    other_count_next = other_count_q - RhWordCreditW'(take_other)
                       + RhWordCreditW'(req_valid_i && !req_i.root);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid_q  <= 1'b0;
      root_q        <= '0;
      other_q       <= '0;
      other_head_q  <= '0;
      other_count_q <= '0;
      credit_q      <= '{root: 1'b1, other: RhWordCreditW'(Others)};
    end else begin
      root_valid_q  <= root_next;
      other_count_q <= other_count_next;
      if (req_valid_i && req_i.root) begin
        root_q <= req_i;
      end
      if (req_valid_i && !req_i.root) begin
        other_q[OtherIdxW'(other_head_q+OtherIdxW'(other_count_q))] <= req_i;
      end
      if (take_other) begin
        other_head_q <= other_head_q + 1'b1;
      end
      credit_q <= '{root: !root_next, other: RhWordCreditW'(Others) - other_count_next};
    end
  end

  assign credit_o = credit_q;

  // leaf pick registered in the grant cycle, word on the port two cycles after the grant
  logic      [          Leaves-1:0] leaf_pick_q;
  logic                             read_valid_q;
  logic      [$bits(req_i.tag)-1:0] read_tag_q;
  logic      [                63:0] word;
  logic                             rsp_valid_q;
  word_rsp_t                        rsp_q;

  always_comb begin
    word = '0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      word = word | {64{leaf_pick_q[i]}} & leaf_word_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_pick_q  <= '0;
      read_valid_q <= 1'b0;
      read_tag_q   <= '0;
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
    end else begin
      leaf_pick_q  <= gnt_i ? Leaves'(1) << present_req_o.leaf[LeafW-1:0] : '0;
      read_valid_q <= gnt_i;
      if (gnt_i) begin
        read_tag_q <= present_req_o.tag;
      end
      rsp_valid_q <= read_valid_q;
      if (read_valid_q) begin
        // byte 0 of the word goes to the most significant byte, so that words compare as keys
        rsp_q.word <= {<<8{word}};
        rsp_q.tag  <= read_tag_q;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> (req_i.root ? credit_q.root : credit_q.other != '0))
  else $error("rh_fetch_word_port: read written without a free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> present_o)
  else $error("rh_fetch_word_port: grant without a buffered read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(other_count_q) <= Others)
  else $error("rh_fetch_word_port: request buffer overrun");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q.root == !root_valid_q && 32'(credit_q.other) == Others - 32'(other_count_q))
  else $error("rh_fetch_word_port: credit differs from the buffer");

  // a refused read is presented again unchanged
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    present_o && !gnt_i && root_valid_q |=> present_o && present_req_o == $past(
      present_req_o
  ))
  else $error("rh_fetch_word_port: refused root read not presented again");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    present_o && !gnt_i && !root_valid_q && !(req_valid_i && req_i.root) |=>
    present_req_o == $past(
      present_req_o
  ))
  else $error("rh_fetch_word_port: refused read not presented again");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
