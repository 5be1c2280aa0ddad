module rh_tiebreak_port
  import rh_pkg::*;
#(
    parameter int unsigned Cands = 7,
    parameter type word_req_t = rh_word_req_t,
    parameter type word_rsp_t = rh_word_rsp_t,
    parameter logic [Cands-1:0] CandRoot = '0,
    parameter logic [Cands-1:0][RhTieContextW-1:0] CandContext = '0,
    parameter logic [Cands-1:0][RhTieSlotW-1:0] CandSlot = '0,
    parameter logic [Cands-1:0] CandPresent = '1,
    localparam int unsigned StepW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ RhTieContexts-1:0][ RhTieContexts-1:0] context_before_i,
    input  logic [         Cands-1:0]                     cand_want_i,
    input  logic [         Cands-1:0][        RhRunW-1:0] cand_leaf_i,
    input  logic [         Cands-1:0][RhGranuleAddrW-1:0] cand_granule_i,
    input  logic [         Cands-1:0][         StepW-1:0] cand_word_i,
    input  logic [         Cands-1:0][RhTieRegisterW-1:0] cand_reg_i,
    output logic [         Cands-1:0]                     cand_take_o,
    output logic [         Cands-1:0]                     cand_arrive_o,
    output logic [RhTieRegisterW-1:0]                     arrive_reg_o,
    output logic [              63:0]                     arrive_word_o,

    output logic            word_req_valid_o,
    output word_req_t       word_req_o,
    input  rh_word_credit_t word_credit_i,
    input  logic            word_rsp_valid_i,
    input  word_rsp_t       word_rsp_i
);

  // the root's read first, then the highest tree level, then the lowest context and slot
  logic [Cands-1:0] root_want;
  logic [Cands-1:0] other_want;
  logic [Cands-1:0] pick;
  logic [Cands-1:0][Cands-1:0] ahead;

  // candidate l goes before k; two slots of one context go in slot order
  always_comb begin
    for (int k = 0; k < Cands; k++) begin
      for (int l = 0; l < Cands; l++) begin
        if (CandContext[l] == CandContext[k]) begin
          ahead[l][k] = l < k;
        end else begin
          ahead[l][k] = context_before_i[CandContext[l]][CandContext[k]];
        end
      end
    end
  end

  assign root_want  = cand_want_i & CandRoot & {Cands{word_credit_i.root}};
  assign other_want = cand_want_i & ~CandRoot & {Cands{word_credit_i.other != '0}};

  always_comb begin
    for (int k = 0; k < Cands; k++) begin
      pick[k] = root_want[k];
      for (int l = 0; l < k; l++) begin
        if (root_want[l]) begin
          pick[k] = 1'b0;
        end
      end
      if (other_want[k] && root_want == '0) begin
        pick[k] = 1'b1;
        for (int l = 0; l < Cands; l++) begin
          if (other_want[l] && ahead[l][k]) begin
            pick[k] = 1'b0;
          end
        end
      end
    end
  end

  // the word index is added to the granule of the picked read only, once per port
  logic [RhGranuleAddrW-1:0] granule;
  logic [         StepW-1:0] word;

  always_comb begin
    word_req_o = '0;
    granule    = '0;
    word       = '0;
    for (int k = 0; k < Cands; k++) begin
      if (pick[k]) begin
        granule                   = granule | cand_granule_i[k];
        word                      = word | cand_word_i[k];
        word_req_o.leaf           = word_req_o.leaf | cand_leaf_i[k];
        word_req_o.root           = word_req_o.root | CandRoot[k];
        word_req_o.tag.context_id = word_req_o.tag.context_id | CandContext[k];
        word_req_o.tag.slot       = word_req_o.tag.slot | CandSlot[k];
        word_req_o.tag.word_reg   = word_req_o.tag.word_reg | cand_reg_i[k];
      end
    end
    word_req_o.addr = {granule, 1'b0} + RhWordAddrW'(word);
  end

  assign word_req_valid_o = |pick;
  assign cand_take_o      = pick;

  // returned words by their tag
  always_comb begin
    for (int k = 0; k < Cands; k++) begin
      cand_arrive_o[k] = word_rsp_valid_i && CandPresent[k] &&
          word_rsp_i.tag.context_id == CandContext[k] &&
          word_rsp_i.tag.slot == CandSlot[k];
    end
  end

  assign arrive_reg_o  = word_rsp_i.tag.word_reg;
  assign arrive_word_o = word_rsp_i.word;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick))
  else $error("rh_tiebreak_port: more than one read written");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_req_valid_o |-> (word_req_o.root ? word_credit_i.root : word_credit_i.other != '0))
  else $error("rh_tiebreak_port: read written without a free buffer entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) word_rsp_valid_i |-> $onehot(
      cand_arrive_o
  ))
  else $error("rh_tiebreak_port: word with a tag of no slot on this port");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|(root_want | other_want)) |-> word_req_valid_o)
  else $error("rh_tiebreak_port: a pending read with a free entry was not written");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
