module rh_mtree
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned FanIn = Cfg.fan_in,
    localparam int unsigned Items = rh_tie_items(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [FanIn-1:0]              leaf_valid_i,
    output logic         [FanIn-1:0]              leaf_ready_o,
    input  logic         [FanIn-1:0]              leaf_end_i,
    input  logic         [FanIn-1:0][RhSlotW-1:0] leaf_slot_i,
    input  rh_tree_rec_t [FanIn-1:0][  Lanes-1:0] leaf_recs_i,

    output logic                       root_valid_o,
    input  logic                       root_ready_i,
    output logic                       root_end_o,
    output logic         [RhSlotW-1:0] root_slot_o,
    output rh_tree_rec_t [  Lanes-1:0] root_recs_o,

    input logic [RhSlots-1:0][5:0] slot_key_len_i,

    output logic         [FanIn-2:0]            tie_req_valid_o,
    input  logic         [FanIn-2:0]            tie_req_ready_i,
    output rh_tie_hdr_t  [FanIn-2:0]            tie_req_hdr_o,
    output rh_tie_item_t [FanIn-2:0][Items-1:0] tie_req_items_o,

    input logic        [RhEngines-1:0]                         tie_rsp_valid_i,
    input rh_tie_rsp_t [RhEngines-1:0]                         tie_rsp_i,
    input logic        [RhEngines-1:0][Items-1:0][RhRankW-1:0] tie_rsp_rank_i,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned Stages = $clog2(2 * Lanes);
  localparam int unsigned Reserve = Stages + 2;
  localparam int unsigned Depth = Reserve + 1;
  localparam int unsigned RootCountW = $clog2(Depth + 1);
  localparam int unsigned KillAge = 3;

  typedef struct packed {
    logic                     last;
    logic [RhSlotW-1:0]       slot;
    rh_tree_rec_t [Lanes-1:0] recs;
  } token_t;

  // node outputs by heap index, entry 0 is the root queue
  logic         [  FanIn-1:0]              up_valid;
  logic         [  FanIn-1:0]              up_end;
  logic         [  FanIn-1:0][RhSlotW-1:0] up_slot;
  rh_tree_rec_t [  FanIn-1:0][  Lanes-1:0] up_recs;
  // entry 0 and the room of leaf-side inputs are not used, since rh_fetch has a ready handshake
  // verilator lint_off UNUSEDSIGNAL
  logic         [  FanIn-1:0]              up_room;
  logic         [  FanIn-1:0][RhSlots-1:0] node_holds;
  // verilator lint_on UNUSEDSIGNAL

  // the killed flags are kept inside the quiet tracker, the tree only needs them with the kill
  // verilator lint_off UNUSEDSIGNAL
  logic         [RhSlots-1:0]              dead_q;
  // verilator lint_on UNUSEDSIGNAL
  logic         [RhSlots-1:0]              dead;
  logic         [RhSlots-1:0]              holds_q;
  logic         [RhSlots-1:0]              age_zero;
  logic         [RhSlots-1:0][        1:0] age_q;

  // nodes in heap order
  for (genvar n = 1; n < FanIn; n++) begin : gen_node
    logic         [1:0]              in_valid;
    logic         [1:0]              in_ready;
    logic         [1:0]              in_end;
    logic         [1:0][RhSlotW-1:0] in_slot;
    rh_tree_rec_t [1:0][  Lanes-1:0] in_recs;
    // verilator lint_off UNUSEDSIGNAL
    logic         [1:0]              in_room;
    // verilator lint_on UNUSEDSIGNAL

    for (genvar x = 0; x < 2; x++) begin : gen_child
      localparam int unsigned Child = 2 * n + x;
      if (Child >= FanIn) begin : gen_leaf
        assign in_valid[x]               = leaf_valid_i[Child-FanIn];
        assign in_end[x]                 = leaf_end_i[Child-FanIn];
        assign in_slot[x]                = leaf_slot_i[Child-FanIn];
        assign in_recs[x]                = leaf_recs_i[Child-FanIn];
        assign leaf_ready_o[Child-FanIn] = in_ready[x];
      end else begin : gen_inner
        assign in_valid[x]    = up_valid[Child];
        assign in_end[x]      = up_end[Child];
        assign in_slot[x]     = up_slot[Child];
        assign in_recs[x]     = up_recs[Child];
        assign up_room[Child] = in_room[x];
      end
    end

    rh_mtree_node #(
        .Cfg    (Cfg),
        .Depth  (Depth),
        .Reserve(Reserve)
    ) u_node (
        .clk_i,
        .rst_ni,
        .node_id_i      (RhNodeW'(n)),
        .in_valid_i     (in_valid),
        .in_ready_o     (in_ready),
        .in_end_i       (in_end),
        .in_slot_i      (in_slot),
        .in_recs_i      (in_recs),
        .in_room_o      (in_room),
        .out_valid_o    (up_valid[n]),
        .out_end_o      (up_end[n]),
        .out_slot_o     (up_slot[n]),
        .out_recs_o     (up_recs[n]),
        .out_room_i     (up_room[n]),
        .slot_key_len_i (slot_key_len_i),
        .dead_i         (dead),
        .tie_req_valid_o(tie_req_valid_o[n-1]),
        .tie_req_ready_i(tie_req_ready_i[n-1]),
        .tie_req_hdr_o  (tie_req_hdr_o[n-1]),
        .tie_req_items_o(tie_req_items_o[n-1]),
        .tie_rsp_valid_i(tie_rsp_valid_i),
        .tie_rsp_i      (tie_rsp_i),
        .tie_rsp_rank_i (tie_rsp_rank_i),
        .holds_o        (node_holds[n])
    );

`ifndef SYNTHESIS
    // verilator lint_off SYNCASYNCNET
    for (genvar x = 0; x < 2; x++) begin : gen_push_check
      if (2 * n + x < FanIn) begin : gen_inner
        assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid[x] |-> in_ready[x])
        else $error("rh_mtree: node %0d pushed into a full queue", 2 * n + x);
      end
    end
    // verilator lint_on SYNCASYNCNET
`endif
  end

  // root queue
  token_t                  root_in;
  token_t                  root_out;
  logic                    root_in_ready;
  logic   [RootCountW-1:0] root_count;

  assign root_in = '{last: up_end[1], slot: up_slot[1], recs: up_recs[1]};

  rh_fifo #(
      .T    (token_t),
      .Depth(Depth)
  ) u_root_fifo (
      .clk_i,
      .rst_ni,
      .in_valid_i (up_valid[1]),
      .in_ready_o (root_in_ready),
      .in_data_i  (root_in),
      .out_valid_o(root_valid_o),
      .out_ready_i(root_ready_i),
      .out_data_o (root_out),
      .count_o    (root_count)
  );

  assign up_room[1]    = root_count <= RootCountW'(Depth - Reserve);
  assign root_end_o    = root_out.last;
  assign root_slot_o   = root_out.slot;
  assign root_recs_o   = root_out.recs;

  // heap index 0 is unused
  assign up_valid[0]   = 1'b0;
  assign up_end[0]     = 1'b0;
  assign up_slot[0]    = '0;
  assign up_recs[0]    = '0;
  assign up_room[0]    = 1'b0;
  assign node_holds[0] = '0;

  // root queue blocks per slot
  logic                               root_push;
  logic                               root_pop;
  logic [RhSlots-1:0]                 root_holds;
  logic [RhSlots-1:0][RootCountW-1:0] root_slot_count;

  assign root_push = up_valid[1] && root_in_ready;
  assign root_pop  = root_valid_o && root_ready_i;

  for (genvar s = 0; s < RhSlots; s++) begin : gen_root_slot
    logic slot_push;
    logic slot_pop;

    assign slot_push     = root_push && up_slot[1] == RhSlotW'(s);
    assign slot_pop      = root_pop && root_out.slot == RhSlotW'(s);
    assign root_holds[s] = root_slot_count[s] != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        root_slot_count[s] <= '0;
      end else if (slot_push && !slot_pop) begin
        root_slot_count[s] <= root_slot_count[s] + 1'b1;
      end else if (slot_pop && !slot_push) begin
        root_slot_count[s] <= root_slot_count[s] - 1'b1;
      end
    end
  end

  // kill and drain; the age covers the registered holds and the node pipelines, and the root queue
  // counts in directly, since a stalled root keeps a killed slot's blocks until they are taken
  logic [RhSlots-1:0] held;

  rh_quiet_track u_quiet (
      .clk_i,
      .rst_ni,
      .kill_valid_i (kill_valid_i),
      .kill_slot_i  (kill_slot_i),
      .held_i       (held),
      .killed_o     (dead_q),
      .killing_o    (dead),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );

  for (genvar s = 0; s < RhSlots; s++) begin : gen_slot
    logic held_now;

    always_comb begin
      held_now = 1'b0;
      for (int n = 1; n < FanIn; n++) begin
        held_now = held_now || node_holds[n][s];
      end
    end

    assign age_zero[s] = age_q[s] == '0;
    assign held[s]     = holds_q[s] || root_holds[s] || !age_zero[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[s]   <= '0;
        holds_q[s] <= 1'b0;
      end else begin
        holds_q[s] <= held_now;
        if (kill_valid_i && kill_slot_i == RhSlotW'(s)) begin
          age_q[s] <= 2'(KillAge);
        end else if (!age_zero[s]) begin
          age_q[s] <= age_q[s] - 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_valid[1] |-> root_in_ready)
  else $error("rh_mtree: root node pushed into a full queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_valid_o && !root_ready_i |=> root_valid_o && $stable(
      root_out
  ))
  else $error("rh_mtree: root block changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_valid_o |-> !(quiet_valid_o && quiet_slot_o == root_out.slot))
  else $error("rh_mtree: quiet while a block of the slot is in the root queue");

  logic [RootCountW-1:0] root_slot_sum;

  always_comb begin
    root_slot_sum = '0;
    for (int s = 0; s < RhSlots; s++) begin
      root_slot_sum = root_slot_sum + root_slot_count[s];
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) root_count == root_slot_sum)
  else $error("rh_mtree: root queue slot counts disagree with its fill");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
