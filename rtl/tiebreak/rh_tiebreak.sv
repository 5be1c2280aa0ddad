module rh_tiebreak
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned FanIn = Cfg.fan_in,
    localparam int unsigned BeatBits = Cfg.lanes * 128,
    localparam int unsigned RowPorts = RhEngines * RhEnginePorts
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [FanIn-2:0]              tie_req_valid_i,
    output logic         [FanIn-2:0]              tie_req_ready_o,
    input  rh_tie_hdr_t  [FanIn-2:0]              tie_req_hdr_i,
    input  rh_tie_item_t [FanIn-2:0][2*Lanes-1:0] tie_req_items_i,

    output logic [RhEngines-1:0]                           tie_rsp_valid_o,
    output logic [RhEngines-1:0][RhNodeW-1:0]              tie_rsp_node_o,
    output logic [RhEngines-1:0][2*Lanes-1:0][RhRankW-1:0] tie_rsp_rank_o,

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
  localparam int unsigned EngineW = $clog2(RhEngines);

  logic [    Nodes-1:0]              node_gnt;
  logic [ NodeIdxW-1:0]              node_idx;
  logic                              node_any;
  logic                              engine_free;
  logic [  EngineW-1:0]              free_engine;
  logic                              accept;
  logic [RhEngines-1:0]              engine_ready;
  logic [RhEngines-1:0]              engine_busy;
  logic [RhEngines-1:0][RhSlotW-1:0] engine_slot;

  logic [  RhSlots-1:0]              drain_q;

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

  always_comb begin
    engine_free = 1'b0;
    free_engine = '0;
    for (int e = RhEngines - 1; e >= 0; e--) begin
      if (engine_ready[e]) begin
        engine_free = 1'b1;
        free_engine = EngineW'(e);
      end
    end
  end

  // a request of a slot being killed is never taken
  assign accept = node_any && engine_free &&
                  !(kill_valid_i && kill_slot_i == tie_req_hdr_i[node_idx].slot);
  assign tie_req_ready_o = accept ? node_gnt : '0;

  // engines
  for (genvar e = 0; e < RhEngines; e++) begin : gen_engine
    localparam int unsigned Base = e * RhEnginePorts;

    rh_tiebreak_engine #(
        .Cfg(Cfg)
    ) u_engine (
        .clk_i,
        .rst_ni,
        .req_valid_i    (accept && free_engine == EngineW'(e)),
        .req_ready_o    (engine_ready[e]),
        .req_hdr_i      (tie_req_hdr_i[node_idx]),
        .req_items_i    (tie_req_items_i[node_idx]),
        .row_req_valid_o(row_req_valid_o[Base+:RhEnginePorts]),
        .row_req_o      (row_req_o[Base+:RhEnginePorts]),
        .row_gnt_i      (row_gnt_i[Base+:RhEnginePorts]),
        .row_data_i     (row_data_i[Base+:RhEnginePorts]),
        .rsp_valid_o    (tie_rsp_valid_o[e]),
        .rsp_node_o     (tie_rsp_node_o[e]),
        .rsp_rank_o     (tie_rsp_rank_o[e]),
        .kill_valid_i   (kill_valid_i),
        .kill_slot_i    (kill_slot_i),
        .busy_o         (engine_busy[e]),
        .busy_slot_o    (engine_slot[e])
    );
  end

  // drain report, one slot per cycle
  always_comb begin
    quiet_valid_o = 1'b0;
    quiet_slot_o  = '0;
    for (int s = RhSlots - 1; s >= 0; s--) begin
      logic held;
      held = 1'b0;
      for (int e = 0; e < RhEngines; e++) begin
        held = held || (engine_busy[e] && engine_slot[e] == RhSlotW'(s));
      end
      if (drain_q[s] && !held) begin
        quiet_valid_o = 1'b1;
        quiet_slot_o  = RhSlotW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else begin
      for (int s = 0; s < RhSlots; s++) begin
        if (kill_valid_i && kill_slot_i == RhSlotW'(s)) begin
          drain_q[s] <= 1'b1;
        end else if (quiet_valid_o && quiet_slot_o == RhSlotW'(s)) begin
          drain_q[s] <= 1'b0;
        end
      end
    end
  end

  // record sizes do not change where a suffix starts, so the codes are not needed here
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
        tie_rsp_valid_o[e] && tie_rsp_valid_o[f] |-> tie_rsp_node_o[e] != tie_rsp_node_o[f])
      else $error("rh_tiebreak: engines %0d and %0d reply to one node", e, f);
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
