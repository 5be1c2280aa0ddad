// one stream buffer leaf of rh_fetch with its bank at the default, with the struct types that
// rh_fetch binds
module rh_syn_fetch_leaf
  import rh_pkg::*;
  import rh_fetch_pkg::*;
#(
    // rh_fetch ties the index of every leaf to a constant, so the part takes it as a parameter
    parameter int unsigned LeafIdx = 0,

    localparam rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned Ports = RhEngineWordPorts,
    localparam int unsigned BeatAddrW = RhAddrW - rh_beat_log2(Cfg),
    localparam int unsigned RowIdxW = $clog2(rh_buf_rows(Cfg)),
    localparam int unsigned BurstW = $clog2(RhMaxBurstBytes / (Lanes * 16) + 1),
    localparam int unsigned GroupW = RhFetchGroupW,
    localparam int unsigned RunDepth = RhFetchRunDepth,

    localparam type desc_t = rh_fetch_types#(Cfg)::desc_t,
    localparam type rq_rec_t = rh_fetch_rq_rec_t,
    localparam type rx_state_t = rh_fetch_types#(Cfg)::rx_state_t,
    localparam type rx_update_t = rh_fetch_types#(Cfg)::rx_update_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  desc_valid_i,
    output logic  desc_ready_o,
    input  desc_t desc_i,

    input logic [RhSlots-1:0] killing_i,

    output logic                 elig_o,
    output logic                 offer_o,
    output logic                 urgent_o,
    output logic                 starved_o,
    output logic [RhPrefixW-1:0] key_o,
    output logic [   BurstW-1:0] burst_beats_o,
    output logic [BeatAddrW-1:0] burst_addr_o,
    output logic [  RhSlotW-1:0] burst_slot_o,
    output logic [   GroupW-1:0] burst_group_o,
    input  logic                 issue_i,
    output logic                 run_done_valid_o,
    output logic [   GroupW-1:0] run_done_group_o,

    output logic       [       GroupW-1:0] rx_group_o,
    input  logic                           beat_valid_i,
    input  logic                           beat_last_i,
    input  logic       [Cfg.lanes*128-1:0] beat_data_i,
    output rx_state_t                      rx_state_o,
    input  rx_update_t                     update_i,

    input logic    [Lanes-1:0]              rq_we_i,
    input logic    [Lanes-1:0][RowIdxW-1:0] rq_waddr_i,
    input rq_rec_t [Lanes-1:0]              rq_wdata_i,

    input  logic             [            Lanes-1:0]        granule_valid_i,
    input  rh_granule_req_t  [            Lanes-1:0]        granule_req_i,
    input  logic             [            Lanes-1:0]        granule_gnt_i,
    input  logic             [            Ports-1:0]        word_valid_i,
    input  rh_word_present_t [            Ports-1:0]        word_req_i,
    output logic             [            Ports-1:0]        word_gnt_o,
    output logic             [RhLeafWordOutputs-1:0][ 63:0] leaf_word_o,
    output logic             [            Lanes-1:0][127:0] granule_data_o,

    input logic     [Lanes-1:0] free_valid_i,
    input rh_free_t [Lanes-1:0] free_i,

    output logic                       leaf_valid_o,
    input  logic                       leaf_ready_i,
    output logic                       leaf_end_o,
    output logic         [RhSlotW-1:0] leaf_slot_o,
    output rh_tree_rec_t [  Lanes-1:0] leaf_recs_o,

    output logic [RhSlots-1:0] holds_slot_o
);

  rh_fetch_leaf #(
      .Cfg          (Cfg),
      .Ports        (Ports),
      .word_req_t   (rh_word_present_t),
      .granule_req_t(rh_granule_req_t),
      .GroupW       (GroupW),
      .RunDepth     (RunDepth),
      .desc_t       (desc_t),
      .rq_rec_t     (rq_rec_t),
      .rx_state_t   (rx_state_t),
      .rx_update_t  (rx_update_t)
  ) u_leaf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .leaf_idx_i      (RhRunW'(LeafIdx)),
      .desc_valid_i    (desc_valid_i),
      .desc_ready_o    (desc_ready_o),
      .desc_i          (desc_i),
      .killing_i       (killing_i),
      .elig_o          (elig_o),
      .offer_o         (offer_o),
      .urgent_o        (urgent_o),
      .starved_o       (starved_o),
      .key_o           (key_o),
      .burst_beats_o   (burst_beats_o),
      .burst_addr_o    (burst_addr_o),
      .burst_slot_o    (burst_slot_o),
      .burst_group_o   (burst_group_o),
      .issue_i         (issue_i),
      .run_done_valid_o(run_done_valid_o),
      .run_done_group_o(run_done_group_o),
      .rx_group_o      (rx_group_o),
      .beat_valid_i    (beat_valid_i),
      .beat_last_i     (beat_last_i),
      .beat_data_i     (beat_data_i),
      .rx_state_o      (rx_state_o),
      .update_i        (update_i),
      .rq_we_i         (rq_we_i),
      .rq_waddr_i      (rq_waddr_i),
      .rq_wdata_i      (rq_wdata_i),
      .granule_valid_i (granule_valid_i),
      .granule_req_i   (granule_req_i),
      .granule_gnt_i   (granule_gnt_i),
      .word_valid_i    (word_valid_i),
      .word_req_i      (word_req_i),
      .word_gnt_o      (word_gnt_o),
      .leaf_word_o     (leaf_word_o),
      .granule_data_o  (granule_data_o),
      .free_valid_i    (free_valid_i),
      .free_i          (free_i),
      .leaf_valid_o    (leaf_valid_o),
      .leaf_ready_i    (leaf_ready_i),
      .leaf_end_o      (leaf_end_o),
      .leaf_slot_o     (leaf_slot_o),
      .leaf_recs_o     (leaf_recs_o),
      .holds_slot_o    (holds_slot_o)
  );

endmodule
