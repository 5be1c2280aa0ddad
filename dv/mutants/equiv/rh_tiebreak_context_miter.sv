module rh_tiebreak_context_miter
  import rh_pkg::*;
#(
    parameter int unsigned Registers = 1,
    localparam rh_cfg_t Cfg = '{fan_in: 8, lanes: 4, max_key: 40},
    localparam int unsigned Items = rh_tie_items(Cfg),
    localparam int unsigned Window = rh_tie_window(Cfg),
    localparam int unsigned Ends = 4,
    localparam int unsigned Slots = Items + Ends,
    localparam int unsigned StepW = 3,
    localparam int unsigned LevelW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  accept_i,
    input rh_tie_hdr_t                           hdr_i,
    input rh_tie_item_t [ Items-1:0]             items_i,
    input logic         [Window-1:0][Window-1:0] run_less_i,

    input logic               kill_valid_i,
    input logic [RhSlotW-1:0] kill_slot_i,

    input logic [Slots-1:0]                     slot_take_i,
    input logic [Slots-1:0]                     slot_arrive_i,
    input logic [Slots-1:0][RhTieRegisterW-1:0] slot_arrive_reg_i,
    input logic [Slots-1:0][              63:0] slot_arrive_word_i,

    input logic                          compare_i,
    input logic                          low_half_i,
    input logic                          end_equal_i,
    input logic [Window-1:0][Window-1:0] differ_i,
    input logic [Window-1:0][Window-1:0] less_i
);

  typedef struct packed {
    logic                                  busy;
    logic                                  dead;
    rh_tie_hdr_t                           hdr;
    logic [Items-1:0]                      item_valid;
    logic [LevelW-1:0]                     level;
    logic [Slots-1:0]                      slot_want;
    logic [Slots-1:0][RhRunW-1:0]          slot_leaf;
    logic [Slots-1:0][RhGranuleAddrW-1:0]  slot_granule;
    logic [Slots-1:0][StepW-1:0]           slot_word;
    logic [Slots-1:0][RhTieRegisterW-1:0]  slot_reg;
    logic                                  ready;
    logic                                  first;
    logic [Registers-1:0][Items-1:0][63:0] word;
    logic [Registers-1:0][7:0]             byte_enable;
    logic [Ends-1:0][63:0]                 end_word;
    logic                                  finish;
    logic [Window-1:0][Window-1:0]         less;
    logic                                  tied;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  rh_tiebreak_context #(
      .Cfg      (Cfg),
      .Registers(Registers)
  ) u_original (
      .clk_i,
      .rst_ni,
      .accept_i,
      .hdr_i,
      .items_i,
      .run_less_i,
      .kill_valid_i,
      .kill_slot_i,
      .busy_o        (original.busy),
      .dead_o        (original.dead),
      .hdr_o         (original.hdr),
      .item_valid_o  (original.item_valid),
      .level_o       (original.level),
      .slot_want_o   (original.slot_want),
      .slot_leaf_o   (original.slot_leaf),
      .slot_granule_o(original.slot_granule),
      .slot_word_o   (original.slot_word),
      .slot_reg_o    (original.slot_reg),
      .slot_take_i,
      .slot_arrive_i,
      .slot_arrive_reg_i,
      .slot_arrive_word_i,
      .ready_o       (original.ready),
      .first_o       (original.first),
      .word_o        (original.word),
      .byte_enable_o (original.byte_enable),
      .end_word_o    (original.end_word),
      .compare_i,
      .low_half_i,
      .end_equal_i,
      .differ_i,
      .less_i,
      .finish_o      (original.finish),
      .less_o        (original.less),
      .tied_o        (original.tied)
  );

  rh_tiebreak_context_mutant #(
      .Cfg      (Cfg),
      .Registers(Registers)
  ) u_mutant (
      .clk_i,
      .rst_ni,
      .accept_i,
      .hdr_i,
      .items_i,
      .run_less_i,
      .kill_valid_i,
      .kill_slot_i,
      .busy_o        (mutant.busy),
      .dead_o        (mutant.dead),
      .hdr_o         (mutant.hdr),
      .item_valid_o  (mutant.item_valid),
      .level_o       (mutant.level),
      .slot_want_o   (mutant.slot_want),
      .slot_leaf_o   (mutant.slot_leaf),
      .slot_granule_o(mutant.slot_granule),
      .slot_word_o   (mutant.slot_word),
      .slot_reg_o    (mutant.slot_reg),
      .slot_take_i,
      .slot_arrive_i,
      .slot_arrive_reg_i,
      .slot_arrive_word_i,
      .ready_o       (mutant.ready),
      .first_o       (mutant.first),
      .word_o        (mutant.word),
      .byte_enable_o (mutant.byte_enable),
      .end_word_o    (mutant.end_word),
      .compare_i,
      .low_half_i,
      .end_equal_i,
      .differ_i,
      .less_i,
      .finish_o      (mutant.finish),
      .less_o        (mutant.less),
      .tied_o        (mutant.tied)
  );

  // reset in the first cycle, inputs free after it
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The request and word registers have no reset, so both copies are assumed to power up with the
  // same contents in them.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (u_original.hdr_q == u_mutant.hdr_q);
      assume (u_original.items_q == u_mutant.items_q);
      assume (u_original.item_word_q == u_mutant.item_word_q);
      assume (u_original.end_word_q == u_mutant.end_word_q);
    end
  end

  // every output, in reset and out of it
  always_comb begin
    assert (original.busy == mutant.busy);
`ifdef DEAD_WHILE_BUSY
    // rh_tiebreak_engine reads dead_o only to mask finish_o, which an idle context never asserts
    assert ((original.busy && original.dead) == (mutant.busy && mutant.dead));
`else
    assert (original.dead == mutant.dead);
`endif
    assert (original.hdr == mutant.hdr);
    assert (original.item_valid == mutant.item_valid);
    assert (original.level == mutant.level);
    assert (original.slot_want == mutant.slot_want);
    assert (original.slot_leaf == mutant.slot_leaf);
    assert (original.slot_granule == mutant.slot_granule);
    assert (original.slot_word == mutant.slot_word);
    assert (original.slot_reg == mutant.slot_reg);
    assert (original.ready == mutant.ready);
    assert (original.first == mutant.first);
    assert (original.word == mutant.word);
    assert (original.byte_enable == mutant.byte_enable);
    assert (original.end_word == mutant.end_word);
    assert (original.finish == mutant.finish);
    assert (original.less == mutant.less);
    assert (original.tied == mutant.tied);
  end

endmodule
