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
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned RowBytes = Lanes * 16;
  localparam int unsigned OffsetW = $clog2(RowBytes);
  localparam int unsigned KeyWords = (Cfg.max_key + 7) / 8;
  localparam int unsigned KeyBytes = 8 * KeyWords;

  // every pair of a context has one fixed port, so each key byte has one source
  function automatic int unsigned port_of(int unsigned owner, int unsigned pair);
    return (pair + owner * Pairs) % RowPorts;
  endfunction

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
  logic         [ Contexts-1:0][  Pairs-1:0][ 1:0][ OffsetW-1:0]      context_read_offset;
  logic         [ Contexts-1:0][  Pairs-1:0]                          context_read_gnt;
  logic         [ Contexts-1:0][  Pairs-1:0]                          context_arrive;
  rh_row_req_t  [ Contexts-1:0][  Pairs-1:0]                          context_arrive_row;
  logic         [ Contexts-1:0][  Pairs-1:0][ 1:0][KeyBytes-1:0][7:0] context_arrive_key;
  logic         [ Contexts-1:0][  Items-1:0][63:0]                    context_word;
  logic         [ Contexts-1:0]                                       context_shift;
  logic         [ Contexts-1:0]                                       context_release;

  logic         [RhEngines-1:0]                                       engine_busy;
  logic         [RhEngines-1:0][RhSlotW-1:0]                          engine_slot;

  // node selection, higher levels first
  rh_tiebreak_arb #(
      .Nodes(Nodes)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i  (tie_req_valid_i),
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

  // a request of a slot being killed is never taken
  assign accept = node_any && context_free &&
                  !(kill_valid_i && kill_slot_i == tie_req_hdr_i[node_idx].slot);
  assign tie_req_ready_o = accept ? node_gnt : '0;

  // request contexts
  for (genvar c = 0; c < Contexts; c++) begin : gen_context
    rh_tiebreak_context #(
        .Cfg(Cfg)
    ) u_context (
        .clk_i,
        .rst_ni,
        .accept_i     (accept && free_context == ContextW'(c)),
        .hdr_i        (tie_req_hdr_i[node_idx]),
        .items_i      (tie_req_items_i[node_idx]),
        .kill_valid_i (kill_valid_i),
        .kill_slot_i  (kill_slot_i),
        .busy_o       (context_busy[c]),
        .dead_o       (context_dead[c]),
        .loaded_o     (context_loaded[c]),
        .hdr_o        (context_hdr[c]),
        .items_o      (context_items[c]),
        .read_valid_o (context_read_valid[c]),
        .read_o       (context_read[c]),
        .read_offset_o(context_read_offset[c]),
        .read_gnt_i   (context_read_gnt[c]),
        .arrive_i     (context_arrive[c]),
        .arrive_row_i (context_arrive_row[c]),
        .arrive_key_i (context_arrive_key[c]),
        .word_o       (context_word[c]),
        .shift_i      (context_shift[c]),
        .release_i    (context_release[c])
    );
  end

  // row ports, the read of the highest tree level first
  typedef struct packed {
    logic                    valid;
    logic [ContextW-1:0]     owner;
    logic [PairW-1:0]        pair;
    rh_row_req_t             row;
    logic [1:0][OffsetW-1:0] offset;
  } flight_t;

  logic    [RowPorts-1:0]                                      port_pick;
  logic    [RowPorts-1:0][    ContextW-1:0]                    port_owner;
  logic    [RowPorts-1:0][       PairW-1:0]                    port_pair;
  flight_t [RowPorts-1:0][RhRowLatency-1:0]                    flight_q;
  logic    [RowPorts-1:0][             1:0][KeyBytes-1:0][7:0] port_key;

  for (genvar p = 0; p < RowPorts; p++) begin : gen_port
    always_comb begin
      logic [RhNodeW-1:0] best;
      port_pick[p]  = 1'b0;
      port_owner[p] = '0;
      port_pair[p]  = '0;
      best          = '1;
      for (int c = 0; c < Contexts; c++) begin
        for (int j = 0; j < Pairs; j++) begin
          if (port_of(
                  c, j
              ) == p && context_read_valid[c][j] &&
                  (!port_pick[p] || context_hdr[c].node < best)) begin
            port_pick[p]  = 1'b1;
            port_owner[p] = ContextW'(c);
            port_pair[p]  = PairW'(j);
            best          = context_hdr[c].node;
          end
        end
      end
    end

    assign row_req_valid_o[p] = port_pick[p];
    assign row_req_o[p]       = context_read[port_owner[p]][port_pair[p]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[p] <= '0;
      end else begin
        flight_q[p][0] <= '{
            valid: port_pick[p] && row_gnt_i[p],
            owner: port_owner[p],
            pair: port_pair[p],
            row: row_req_o[p],
            offset: context_read_offset[port_owner[p]][port_pair[p]]
        };
        for (int d = 1; d < RhRowLatency; d++) begin
          flight_q[p][d] <= flight_q[p][d-1];
        end
      end
    end

    // the row turned so that each record of the pair starts at byte 0
    for (genvar m = 0; m < 2; m++) begin : gen_member
      for (genvar b = 0; b < KeyBytes; b++) begin : gen_byte
        logic [OffsetW-1:0] index;
        assign index = flight_q[p][RhRowLatency-1].offset[m] + OffsetW'(b % RowBytes);
        assign port_key[p][m][b] = row_data_i[p][8*index+:8];
      end
    end
  end

  // grants and arrivals back to the pairs
  for (genvar c = 0; c < Contexts; c++) begin : gen_route
    for (genvar j = 0; j < Pairs; j++) begin : gen_pair
      localparam int unsigned Port = port_of(c, j);
      // the offsets of an arrival are used at the port, not in the pair
      // verilator lint_off UNUSEDSIGNAL
      flight_t arrival;
      // verilator lint_on UNUSEDSIGNAL

      assign arrival = flight_q[Port][RhRowLatency-1];
      assign context_read_gnt[c][j] = port_pick[Port] && row_gnt_i[Port] &&
                                  port_owner[Port] == ContextW'(c) && port_pair[Port] == PairW'(j);
      assign context_arrive[c][j] = arrival.valid && arrival.owner == ContextW'(c) &&
                                arrival.pair == PairW'(j);
      assign context_arrive_row[c][j] = arrival.row;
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
        .context_shift_o  (context_shift[2*e+:2]),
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

  for (genvar p = 0; p < RowPorts; p++) begin : gen_port_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) (row_gnt_i[p] && !row_req_valid_o[p]) == 1'b0)
    else $error("rh_tiebreak: grant on idle port %0d", p);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
