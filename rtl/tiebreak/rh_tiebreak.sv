module rh_tiebreak
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned FanIn = Cfg.fan_in,
    localparam int unsigned Items = rh_tie_items(Cfg),
    localparam int unsigned BeatBits = Cfg.lanes * 128,
    localparam int unsigned RowPorts = RhEngines * RhEnginePorts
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

    output logic        [RowPorts-1:0]               row_req_valid_o,
    output rh_row_req_t [RowPorts-1:0]               row_req_o,
    input  logic        [RowPorts-1:0]               row_gnt_i,
    input  logic        [RowPorts-1:0][BeatBits-1:0] row_data_i,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned Nodes = FanIn - 1;
  localparam int unsigned NodeIdxW = $clog2(Nodes > 1 ? Nodes : 2);
  localparam int unsigned Contexts = 2 * RhEngines;
  localparam int unsigned ContextW = $clog2(Contexts);
  localparam int unsigned Pairs = Items / 2;
  localparam int unsigned GranuleW = Lanes > 1 ? $clog2(Lanes) : 1;
  localparam int unsigned KeyWords = (Cfg.max_key + 7) / 8;
  localparam int unsigned KeyBytes = 8 * KeyWords;
  localparam int unsigned WordW = KeyWords > 1 ? $clog2(KeyWords) : 1;
  localparam int unsigned Cands = Contexts * Pairs / RowPorts;

  // every pair of a context has one fixed port, so each key byte has one source
  function automatic int unsigned port_of(int unsigned owner, int unsigned pair);
    return (pair + owner * Pairs) % RowPorts;
  endfunction

  // candidates of a port in context order, then pair order
  function automatic int unsigned cand_of(int unsigned owner, int unsigned pair);
    int unsigned count;
    count = 0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      for (int unsigned j = 0; j < Pairs; j++) begin
        if ((c < owner || (c == owner && j < pair)) && port_of(c, j) == port_of(owner, pair)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  function automatic int unsigned pair_at(int unsigned port, int unsigned cand);
    for (int unsigned c = 0; c < Contexts; c++) begin
      for (int unsigned j = 0; j < Pairs; j++) begin
        if (port_of(c, j) == port && cand_of(c, j) == cand) begin
          return c * Pairs + j;
        end
      end
    end
    return 0;
  endfunction

  logic         [    Nodes-1:0]                                       node_live;
  logic         [    Nodes-1:0]                                       node_gnt;
  logic         [ NodeIdxW-1:0]                                       node_idx;
  logic                                                               node_any;
  logic                                                               context_free;
  logic         [ ContextW-1:0]                                       free_context;
  logic                                                               accept;

  logic         [ Contexts-1:0]                                       context_busy;
  logic         [ Contexts-1:0]                                       context_dead;
  logic         [ Contexts-1:0]                                       context_loaded;
  rh_tie_hdr_t  [ Contexts-1:0]                                       context_hdr;
  rh_tie_item_t [ Contexts-1:0][  Items-1:0]                          context_items;
  logic         [ Contexts-1:0][  Pairs-1:0]                          context_read_valid;
  rh_row_req_t  [ Contexts-1:0][  Pairs-1:0]                          context_read;
  logic         [ Contexts-1:0][  Pairs-1:0][ 1:0][GranuleW-1:0]      context_read_granule;
  logic         [ Contexts-1:0][  Pairs-1:0]                          context_read_gnt;
  logic         [ Contexts-1:0][  Pairs-1:0]                          context_arrive;
  rh_row_req_t  [ Contexts-1:0][  Pairs-1:0]                          context_arrive_row;
  logic         [ Contexts-1:0][  Pairs-1:0][ 1:0][KeyBytes-1:0][7:0] context_arrive_key;
  logic         [ Contexts-1:0][  Items-1:0][63:0]                    context_word;
  logic         [RhEngines-1:0][  WordW-1:0]                          word_index;
  logic         [ Contexts-1:0]                                       context_release;

  logic         [RhEngines-1:0]                                       engine_busy;
  logic         [RhEngines-1:0][RhSlotW-1:0]                          engine_slot;

  // a request of a slot being killed is never taken
  // The kill is matched on every node before the arbiter, so no slot select of the granted node
  // lies between valid and ready.
  always_comb begin
    for (int n = 0; n < Nodes; n++) begin
      node_live[n] = tie_req_valid_i[n] && !(kill_valid_i && kill_slot_i == tie_req_hdr_i[n].slot);
    end
  end

  // node selection, higher levels first
  rh_tiebreak_arb #(
      .Nodes(Nodes)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i  (node_live),
      .take_i (accept),
      .gnt_o  (node_gnt),
      .idx_o  (node_idx),
      .valid_o(node_any)
  );

  // a context of an idle engine first, else any free context
  always_comb begin
    context_free = 1'b0;
    free_context = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (!context_busy[c]) begin
        context_free = 1'b1;
        free_context = ContextW'(c);
      end
    end
    for (int e = RhEngines - 1; e >= 0; e--) begin
      if (!context_busy[2*e] && !context_busy[2*e+1]) begin
        free_context = ContextW'(2 * e);
      end
    end
  end

  assign accept = node_any && context_free;
  assign tie_req_ready_o = accept ? node_gnt : '0;

  // request contexts
  for (genvar c = 0; c < Contexts; c++) begin : gen_context
    rh_tiebreak_context #(
        .Cfg(Cfg)
    ) u_context (
        .clk_i,
        .rst_ni,
        .accept_i      (accept && free_context == ContextW'(c)),
        .hdr_i         (tie_req_hdr_i[node_idx]),
        .items_i       (tie_req_items_i[node_idx]),
        .kill_valid_i  (kill_valid_i),
        .kill_slot_i   (kill_slot_i),
        .busy_o        (context_busy[c]),
        .dead_o        (context_dead[c]),
        .loaded_o      (context_loaded[c]),
        .hdr_o         (context_hdr[c]),
        .items_o       (context_items[c]),
        .read_valid_o  (context_read_valid[c]),
        .read_o        (context_read[c]),
        .read_granule_o(context_read_granule[c]),
        .read_gnt_i    (context_read_gnt[c]),
        .arrive_i      (context_arrive[c]),
        .arrive_row_i  (context_arrive_row[c]),
        .arrive_key_i  (context_arrive_key[c]),
        .word_index_i  (word_index[c/2]),
        .word_o        (context_word[c]),
        .release_i     (context_release[c])
    );
  end

  // row ports, each with the pairs of every context that use it
  logic        [RowPorts-1:0][Cands-1:0]                             cand_valid;
  logic        [RowPorts-1:0][Cands-1:0][ RhNodeW-1:0]               cand_node;
  rh_row_req_t [RowPorts-1:0][Cands-1:0]                             cand_row;
  logic        [RowPorts-1:0][Cands-1:0][         1:0][GranuleW-1:0] cand_granule;
  logic        [RowPorts-1:0][Cands-1:0]                             port_gnt;
  logic        [RowPorts-1:0][Cands-1:0]                             port_arrive;
  rh_row_req_t [RowPorts-1:0]                                        port_row;
  logic        [RowPorts-1:0][      1:0][KeyBytes-1:0][         7:0] port_key;

  for (genvar p = 0; p < RowPorts; p++) begin : gen_port
    for (genvar k = 0; k < Cands; k++) begin : gen_cand
      localparam int unsigned Owner = pair_at(p, k) / Pairs;
      localparam int unsigned Pair = pair_at(p, k) % Pairs;

      assign cand_valid[p][k]   = context_read_valid[Owner][Pair];
      assign cand_node[p][k]    = context_hdr[Owner].node;
      assign cand_row[p][k]     = context_read[Owner][Pair];
      assign cand_granule[p][k] = context_read_granule[Owner][Pair];
    end

    rh_tiebreak_port #(
        .Cfg  (Cfg),
        .Cands(Cands)
    ) u_port (
        .clk_i,
        .rst_ni,
        .cand_valid_i   (cand_valid[p]),
        .cand_node_i    (cand_node[p]),
        .cand_row_i     (cand_row[p]),
        .cand_granule_i (cand_granule[p]),
        .row_req_valid_o(row_req_valid_o[p]),
        .row_req_o      (row_req_o[p]),
        .row_gnt_i      (row_gnt_i[p]),
        .row_data_i     (row_data_i[p]),
        .gnt_o          (port_gnt[p]),
        .arrive_o       (port_arrive[p]),
        .arrive_row_o   (port_row[p]),
        .arrive_key_o   (port_key[p])
    );
  end

  // grants and arrivals back to the pairs
  for (genvar c = 0; c < Contexts; c++) begin : gen_route
    for (genvar j = 0; j < Pairs; j++) begin : gen_pair
      localparam int unsigned Port = port_of(c, j);
      localparam int unsigned Cand = cand_of(c, j);

      if (Cand >= Cands) begin : gen_bad_spread
        $error("rh_tiebreak: the pairs do not spread evenly over the row ports");
      end

      assign context_read_gnt[c][j]   = port_gnt[Port][Cand];
      assign context_arrive[c][j]     = port_arrive[Port][Cand];
      assign context_arrive_row[c][j] = port_row[Port];
      assign context_arrive_key[c][j] = port_key[Port];
    end
  end

  // compare engines, each with two contexts
  for (genvar e = 0; e < RhEngines; e++) begin : gen_engine
    rh_tiebreak_engine #(
        .Cfg(Cfg)
    ) u_engine (
        .clk_i,
        .rst_ni,
        .context_loaded_i (context_loaded[2*e+:2]),
        .context_dead_i   (context_dead[2*e+:2]),
        .context_hdr_i    (context_hdr[2*e+:2]),
        .context_items_i  (context_items[2*e+:2]),
        .context_word_i   (context_word[2*e+:2]),
        .word_index_o     (word_index[e]),
        .context_release_o(context_release[2*e+:2]),
        .kill_valid_i     (kill_valid_i),
        .kill_slot_i      (kill_slot_i),
        .rsp_valid_o      (tie_rsp_valid_o[e]),
        .rsp_o            (tie_rsp_o[e]),
        .rsp_rank_o       (tie_rsp_rank_o[e]),
        .busy_o           (engine_busy[e]),
        .busy_slot_o      (engine_slot[e])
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
  for (genvar n = 0; n < Nodes; n++) begin : gen_node_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tie_req_valid_i[n] && !tie_req_ready_o[n] && !kill_valid_i |=> tie_req_valid_i[n] ||
        kill_valid_i)
    else $error("rh_tiebreak: node %0d withdrew a request", n + 1);
  end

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
