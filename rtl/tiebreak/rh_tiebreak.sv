module rh_tiebreak
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type word_req_t = rh_word_req_t,
    parameter type word_rsp_t = rh_word_rsp_t,
    localparam int unsigned FanIn = Cfg.fan_in,
    localparam int unsigned Items = rh_tie_items(Cfg),
    localparam int unsigned Ports = RhEngineWordPorts
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [FanIn-2:0]            tie_req_valid_i,
    output logic         [FanIn-2:0]            tie_req_ready_o,
    input  rh_tie_hdr_t  [FanIn-2:0]            tie_req_hdr_i,
    input  rh_tie_item_t [FanIn-2:0][Items-1:0] tie_req_items_i,

    output logic        [RhEngines-1:0]                         tie_rsp_valid_o,
    output rh_tie_rsp_t [RhEngines-1:0]                         tie_rsp_o,
    output logic        [RhEngines-1:0][Items-1:0][RhRankW-1:0] tie_rsp_rank_o,

    input logic [RhSlots-1:0][1:0] slot_rec_code_i,

    output logic            [Ports-1:0] word_req_valid_o,
    output word_req_t       [Ports-1:0] word_req_o,
    input  rh_word_credit_t [Ports-1:0] word_credit_i,
    input  logic            [Ports-1:0] word_rsp_valid_i,
    input  word_rsp_t       [Ports-1:0] word_rsp_i,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned Nodes = FanIn - 1;
  localparam int unsigned Window = rh_tie_window(Cfg);
  localparam int unsigned Contexts = RhTieContexts;
  localparam int unsigned ContextW = RhTieContextW;
  localparam int unsigned Slots = rh_tie_slots(Cfg);
  localparam int unsigned Ends = 4;
  localparam int unsigned Cands = (Contexts * Slots + Ports - 1) / Ports;
  localparam int unsigned LevelW = 3;
  localparam int unsigned StepW = 3;

  // slot i of context c reads on port (i + Slots x c) mod Ports
  function automatic int unsigned port_of(int unsigned owner, int unsigned slot);
    return (slot + owner * Slots) % Ports;
  endfunction

  // candidates of a port in context order, then slot order
  function automatic int unsigned cand_of(int unsigned owner, int unsigned slot);
    int unsigned count;
    count = 0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if ((c < owner || (c == owner && s < slot)) && port_of(c, s) == port_of(owner, slot)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  function automatic int unsigned slot_at(int unsigned port, int unsigned cand);
    for (int unsigned c = 0; c < Contexts; c++) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (port_of(c, s) == port && cand_of(c, s) == cand) begin
          return c * Slots + s;
        end
      end
    end
    return Contexts * Slots;
  endfunction

  // candidate tables of one port, an absent candidate marked by the context count
  typedef logic [Cands-1:0] cand_flags_t;
  typedef logic [Cands-1:0][RhTieContextW-1:0] cand_context_t;
  typedef logic [Cands-1:0][RhTieSlotW-1:0] cand_slot_t;

  function automatic cand_flags_t root_table(int unsigned port);
    cand_flags_t entries;
    entries = '0;
    for (int unsigned k = 0; k < Cands; k++) begin
      entries[k] = slot_at(port, k) < Slots;
    end
    return entries;
  endfunction

  function automatic cand_context_t context_table(int unsigned port);
    cand_context_t entries;
    entries = '0;
    for (int unsigned k = 0; k < Cands; k++) begin
      entries[k] = RhTieContextW'(slot_at(port, k) / Slots);
    end
    return entries;
  endfunction

  function automatic cand_slot_t slot_table(int unsigned port);
    cand_slot_t entries;
    entries = '0;
    for (int unsigned k = 0; k < Cands; k++) begin
      entries[k] = RhTieSlotW'(slot_at(port, k) % Slots);
    end
    return entries;
  endfunction

  function automatic cand_flags_t present_table(int unsigned port);
    cand_flags_t entries;
    entries = '0;
    for (int unsigned k = 0; k < Cands; k++) begin
      entries[k] = slot_at(port, k) < Contexts * Slots;
    end
    return entries;
  endfunction

  // context signals
  logic        [ Contexts-1:0]                                               context_busy;
  logic        [ Contexts-1:0]                                               context_dead;
  rh_tie_hdr_t [ Contexts-1:0]                                               context_hdr;
  logic        [ Contexts-1:0][         Items-1:0]                           context_valid;
  logic        [ Contexts-1:0][        LevelW-1:0]                           context_level;
  logic        [ Contexts-1:0][         Slots-1:0]                           slot_want;
  logic        [ Contexts-1:0][         Slots-1:0][        RhRunW-1:0]       slot_leaf;
  logic        [ Contexts-1:0][         Slots-1:0][RhGranuleAddrW-1:0]       slot_granule;
  logic        [ Contexts-1:0][         Slots-1:0][         StepW-1:0]       slot_word;
  logic        [ Contexts-1:0][         Slots-1:0][RhTieRegisterW-1:0]       slot_reg;
  logic        [ Contexts-1:0][         Slots-1:0]                           slot_take;
  logic        [ Contexts-1:0][         Slots-1:0]                           slot_arrive;
  logic        [ Contexts-1:0][         Slots-1:0][RhTieRegisterW-1:0]       slot_arrive_reg;
  logic        [ Contexts-1:0][         Slots-1:0][              63:0]       slot_arrive_word;
  logic        [ Contexts-1:0]                                               context_ready;
  logic        [ Contexts-1:0]                                               context_first;
  logic        [ Contexts-1:0][RhTieRegisters-1:0][         Items-1:0][63:0] context_word;
  logic        [ Contexts-1:0][RhTieRegisters-1:0][               7:0]       context_byte_enable;
  logic        [ Contexts-1:0][          Ends-1:0][              63:0]       context_end_word;
  logic        [ Contexts-1:0]                                               context_compare;
  logic        [ Contexts-1:0]                                               context_finish;
  logic        [ Contexts-1:0][        Window-1:0][        Window-1:0]       context_less;
  logic        [ Contexts-1:0]                                               context_tied;
  logic        [ Contexts-1:0]                                               context_accept;

  logic        [RhEngines-1:0]                                               engine_low_half;
  logic        [RhEngines-1:0]                                               engine_end_equal;
  logic        [RhEngines-1:0][        Window-1:0][        Window-1:0]       engine_differ;
  logic        [RhEngines-1:0][        Window-1:0][        Window-1:0]       engine_less;
  logic        [RhEngines-1:0]                                               engine_busy;
  logic        [RhEngines-1:0][       RhSlotW-1:0]                           engine_slot;

  // root requests go to context 0 of engine 0, which takes no other
  logic                                                                      root_accept;

  assign root_accept = tie_req_valid_i[0] && !context_busy[0] &&
      !(kill_valid_i && kill_slot_i == tie_req_hdr_i[0].slot);
  assign tie_req_ready_o[0] = root_accept;

  // other nodes, higher levels first, into a context of an idle engine if there is one
  logic                other_accept;
  logic [ContextW-1:0] free_context;
  logic                context_free;

  always_comb begin
    context_free = 1'b0;
    free_context = '0;
    for (int c = Contexts - 1; c >= 1; c--) begin
      if (!context_busy[c]) begin
        context_free = 1'b1;
        free_context = ContextW'(c);
      end
    end
    for (int c = Contexts - 1; c >= 1; c--) begin
      if (!context_busy[c] && !context_busy[c^1]) begin
        free_context = ContextW'(c);
      end
    end
  end

  rh_tie_hdr_t              other_hdr;
  rh_tie_item_t [Items-1:0] other_items;

  if (Nodes > 1) begin : gen_others
    localparam int unsigned Others = Nodes - 1;
    logic [Others-1:0] node_live;
    logic [Others-1:0] node_gnt;
    logic              node_any;

    // the kill is matched on every node before the arbiter, so no slot select of the granted
    // node lies between valid and ready
    always_comb begin
      for (int n = 0; n < Others; n++) begin
        node_live[n] = tie_req_valid_i[n+1] &&
            !(kill_valid_i && kill_slot_i == tie_req_hdr_i[n+1].slot);
      end
    end

    // verilator lint_off PINCONNECTEMPTY
    rh_tiebreak_arb #(
        .Nodes(Others),
        .First(2)
    ) u_arb (
        .clk_i,
        .rst_ni,
        .req_i  (node_live),
        .take_i (other_accept),
        .gnt_o  (node_gnt),
        .idx_o  (),
        .valid_o(node_any)
    );
    // verilator lint_on PINCONNECTEMPTY

    assign other_accept = node_any && context_free;
    assign tie_req_ready_o[Nodes-1:1] = other_accept ? node_gnt : '0;

    // the granted request by AND-OR over the one-hot grant
    always_comb begin
      other_hdr   = '0;
      other_items = '0;
      for (int n = 0; n < Others; n++) begin
        other_hdr = other_hdr | (tie_req_hdr_i[n+1] & {$bits(rh_tie_hdr_t) {node_gnt[n]}});
        other_items = other_items |
            (tie_req_items_i[n+1] & {$bits(rh_tie_item_t[Items-1:0]) {node_gnt[n]}});
      end
    end
  end else begin : gen_root_only
    assign other_accept = 1'b0;
    assign other_hdr    = '0;
    assign other_items  = '0;
  end

  always_comb begin
    context_accept    = '0;
    context_accept[0] = root_accept;
    if (other_accept) begin
      context_accept[free_context] = 1'b1;
    end
  end

  // Run order of every cross pair, loaded with the request. A pair that ties on every key word
  // keeps it, so the engines need no run compare of their own.
  function automatic logic [Window-1:0][Window-1:0] run_order(rh_tie_item_t [Items-1:0] items);
    logic [Window-1:0][Window-1:0] less;
    for (int i = 0; i < Window; i++) begin
      for (int j = 0; j < Window; j++) begin
        less[i][j] = items[i].run < items[Window+j].run;
      end
    end
    return less;
  endfunction

  logic [Window-1:0][Window-1:0] root_run_less;
  logic [Window-1:0][Window-1:0] other_run_less;

  assign root_run_less  = run_order(tie_req_items_i[0]);
  assign other_run_less = run_order(other_items);

  // request contexts, the root's with two word registers per slot
  for (genvar c = 0; c < Contexts; c++) begin : gen_context
    localparam int unsigned Registers = c == 0 ? RhTieRegisters : 1;
    logic [Registers-1:0][Items-1:0][63:0] word;
    logic [Registers-1:0][      7:0]       byte_enable;

    rh_tiebreak_context #(
        .Cfg      (Cfg),
        .Registers(Registers)
    ) u_context (
        .clk_i,
        .rst_ni,
        .accept_i          (context_accept[c]),
        .hdr_i             (c == 0 ? tie_req_hdr_i[0] : other_hdr),
        .items_i           (c == 0 ? tie_req_items_i[0] : other_items),
        .run_less_i        (c == 0 ? root_run_less : other_run_less),
        .kill_valid_i      (kill_valid_i),
        .kill_slot_i       (kill_slot_i),
        .busy_o            (context_busy[c]),
        .dead_o            (context_dead[c]),
        .hdr_o             (context_hdr[c]),
        .item_valid_o      (context_valid[c]),
        .level_o           (context_level[c]),
        .slot_want_o       (slot_want[c]),
        .slot_leaf_o       (slot_leaf[c]),
        .slot_granule_o    (slot_granule[c]),
        .slot_word_o       (slot_word[c]),
        .slot_reg_o        (slot_reg[c]),
        .slot_take_i       (slot_take[c]),
        .slot_arrive_i     (slot_arrive[c]),
        .slot_arrive_reg_i (slot_arrive_reg[c]),
        .slot_arrive_word_i(slot_arrive_word[c]),
        .ready_o           (context_ready[c]),
        .first_o           (context_first[c]),
        .word_o            (word),
        .byte_enable_o     (byte_enable),
        .end_word_o        (context_end_word[c]),
        .compare_i         (context_compare[c]),
        .low_half_i        (engine_low_half[c/2]),
        .end_equal_i       (engine_end_equal[c/2]),
        .differ_i          (engine_differ[c/2]),
        .less_i            (engine_less[c/2]),
        .finish_o          (context_finish[c]),
        .less_o            (context_less[c]),
        .tied_o            (context_tied[c])
    );

    // an engine reads the second register of its first context only
    assign context_word[c]        = $bits(context_word[c])'(word);
    assign context_byte_enable[c] = $bits(context_byte_enable[c])'(byte_enable);
  end

  // read order of the contexts, once for every port: the higher tree level first, then the
  // lower context
  logic [Contexts-1:0][Contexts-1:0] context_before;

  always_comb begin
    for (int a = 0; a < Contexts; a++) begin
      for (int b = 0; b < Contexts; b++) begin
        context_before[a][b] = context_level[a] < context_level[b] ||
            (a < b && context_level[a] == context_level[b]);
      end
    end
  end

  // word ports, each with the slots of every context that read on it
  logic [Ports-1:0][         Cands-1:0]                     cand_want;
  logic [Ports-1:0][         Cands-1:0][        RhRunW-1:0] cand_leaf;
  logic [Ports-1:0][         Cands-1:0][RhGranuleAddrW-1:0] cand_granule;
  logic [Ports-1:0][         Cands-1:0][         StepW-1:0] cand_word;
  logic [Ports-1:0][         Cands-1:0][RhTieRegisterW-1:0] cand_reg;
  logic [Ports-1:0][         Cands-1:0]                     cand_take;
  logic [Ports-1:0][         Cands-1:0]                     cand_arrive;
  logic [Ports-1:0][RhTieRegisterW-1:0]                     port_arrive_reg;
  logic [Ports-1:0][              63:0]                     port_arrive_word;

  for (genvar p = 0; p < Ports; p++) begin : gen_port
    for (genvar k = 0; k < Cands; k++) begin : gen_cand
      localparam int unsigned Flat = slot_at(p, k);
      localparam int unsigned Owner = Flat / Slots;
      localparam int unsigned Slot = Flat % Slots;

      if (Flat < Contexts * Slots) begin : gen_present
        assign cand_want[p][k] = slot_want[Owner][Slot];
        assign cand_leaf[p][k] = slot_leaf[Owner][Slot];
        assign cand_granule[p][k] = slot_granule[Owner][Slot];
        assign cand_word[p][k] = slot_word[Owner][Slot];
        assign cand_reg[p][k] = slot_reg[Owner][Slot];
      end else begin : gen_absent
        assign cand_want[p][k] = 1'b0;
        assign cand_leaf[p][k] = '0;
        assign cand_granule[p][k] = '0;
        assign cand_word[p][k] = '0;
        assign cand_reg[p][k] = '0;
      end
    end

    rh_tiebreak_port #(
        .Cands      (Cands),
        .word_req_t (word_req_t),
        .word_rsp_t (word_rsp_t),
        .CandRoot   (root_table(p)),
        .CandContext(context_table(p)),
        .CandSlot   (slot_table(p)),
        .CandPresent(present_table(p))
    ) u_port (
        .clk_i,
        .rst_ni,
        .cand_want_i     (cand_want[p]),
        .context_before_i(context_before),
        .cand_leaf_i     (cand_leaf[p]),
        .cand_granule_i  (cand_granule[p]),
        .cand_word_i     (cand_word[p]),
        .cand_reg_i      (cand_reg[p]),
        .cand_take_o     (cand_take[p]),
        .cand_arrive_o   (cand_arrive[p]),
        .arrive_reg_o    (port_arrive_reg[p]),
        .arrive_word_o   (port_arrive_word[p]),
        .word_req_valid_o(word_req_valid_o[p]),
        .word_req_o      (word_req_o[p]),
        .word_credit_i   (word_credit_i[p]),
        .word_rsp_valid_i(word_rsp_valid_i[p]),
        .word_rsp_i      (word_rsp_i[p])
    );
  end

  // writes and returned words back to the slots
  for (genvar c = 0; c < Contexts; c++) begin : gen_route
    for (genvar s = 0; s < Slots; s++) begin : gen_slot
      localparam int unsigned Port = port_of(c, s);
      localparam int unsigned Cand = cand_of(c, s);

      assign slot_take[c][s]        = cand_take[Port][Cand];
      assign slot_arrive[c][s]      = cand_arrive[Port][Cand];
      assign slot_arrive_reg[c][s]  = port_arrive_reg[Port];
      assign slot_arrive_word[c][s] = port_arrive_word[Port];
    end
  end

  // compare engines, each with two contexts; the ranks leave them at the width of a position
  localparam int unsigned PositionW = $clog2(2 * Window);
  logic [RhEngines-1:0][Items-1:0][PositionW-1:0] engine_rank;

  always_comb begin
    for (int e = 0; e < RhEngines; e++) begin
      for (int i = 0; i < Items; i++) begin
        tie_rsp_rank_o[e][i] = RhRankW'(engine_rank[e][i]);
      end
    end
  end

  for (genvar e = 0; e < RhEngines; e++) begin : gen_engine
    rh_tiebreak_engine #(
        .Cfg           (Cfg),
        .FirstRegisters(e == 0 ? RhTieRegisters : 1)
    ) u_engine (
        .clk_i,
        .rst_ni,
        .context_ready_i      (context_ready[2*e+:2]),
        .context_first_i      (context_first[2*e+:2]),
        .context_level_i      (context_level[2*e+:2]),
        .context_word_i       (context_word[2*e+:2]),
        .context_byte_enable_i(context_byte_enable[2*e+:2]),
        .context_end_word_i   (context_end_word[2*e+:2]),
        .context_compare_o    (context_compare[2*e+:2]),
        .low_half_o           (engine_low_half[e]),
        .end_equal_o          (engine_end_equal[e]),
        .differ_o             (engine_differ[e]),
        .less_o               (engine_less[e]),
        .context_finish_i     (context_finish[2*e+:2]),
        .context_dead_i       (context_dead[2*e+:2]),
        .context_hdr_i        (context_hdr[2*e+:2]),
        .context_valid_i      (context_valid[2*e+:2]),
        .context_less_i       (context_less[2*e+:2]),
        .context_tied_i       (context_tied[2*e+:2]),
        .kill_valid_i         (kill_valid_i),
        .kill_slot_i          (kill_slot_i),
        .rsp_valid_o          (tie_rsp_valid_o[e]),
        .rsp_o                (tie_rsp_o[e]),
        .rsp_rank_o           (engine_rank[e]),
        .busy_o               (engine_busy[e]),
        .busy_slot_o          (engine_slot[e])
    );
  end

  // drain report once no context or reply holds the slot
  logic [RhSlots-1:0] held;

  always_comb begin
    held = '0;
    for (int c = 0; c < Contexts; c++) begin
      if (context_busy[c]) begin
        held[context_hdr[c].slot] = 1'b1;
      end
    end
    for (int e = 0; e < RhEngines; e++) begin
      if (engine_busy[e]) begin
        held[engine_slot[e]] = 1'b1;
      end
    end
  end

  // the killed flags live in the tracker; contexts see the kill directly
  // verilator lint_off PINCONNECTEMPTY
  rh_quiet_track u_quiet (
      .clk_i,
      .rst_ni,
      .kill_valid_i (kill_valid_i),
      .kill_slot_i  (kill_slot_i),
      .held_i       (held),
      .killed_o     (),
      .killing_o    (),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );
  // verilator lint_on PINCONNECTEMPTY

  // record sizes do not change where a key starts, so the codes are not needed here
  logic unused_rec_code;
  assign unused_rec_code = ^slot_rec_code_i;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  if (Slots * Contexts % Ports != 0) begin : gen_bad_spread
    $error("rh_tiebreak: the slots do not spread evenly over the word ports");
  end

  for (genvar n = 0; n < Nodes; n++) begin : gen_node_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tie_req_valid_i[n] && !tie_req_ready_o[n] && !kill_valid_i |=> tie_req_valid_i[n] ||
        kill_valid_i)
    else $error("rh_tiebreak: node %0d withdrew a request", n + 1);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_accept |-> tie_req_hdr_i[0].node == RhNodeW'(1))
  else $error("rh_tiebreak: root context given a request of another node");

  for (genvar e = 0; e < RhEngines; e++) begin : gen_reply_check
    for (genvar f = e + 1; f < RhEngines; f++) begin : gen_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        tie_rsp_valid_o[e] && tie_rsp_valid_o[f] |-> tie_rsp_o[e].node != tie_rsp_o[f].node)
      else $error("rh_tiebreak: engines %0d and %0d reply to one node", e, f);
    end
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
