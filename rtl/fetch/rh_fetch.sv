module rh_fetch
  import rh_pkg::*;
  import rh_fetch_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type word_req_t = rh_word_req_t,
    parameter type word_rsp_t = rh_word_rsp_t,
    parameter type granule_req_t = rh_granule_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  rh_group_cmd_t cmd_i,

    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    output rh_mem_req_t                     rd_req_o,
    input  logic                            rd_rsp_valid_i,
    input  rh_rd_rsp_t                      rd_rsp_i,
    input  logic        [Cfg.lanes*128-1:0] rd_data_i,

    output logic         [Cfg.fan_in-1:0]                leaf_valid_o,
    input  logic         [Cfg.fan_in-1:0]                leaf_ready_i,
    output logic         [Cfg.fan_in-1:0]                leaf_end_o,
    output logic         [Cfg.fan_in-1:0][  RhSlotW-1:0] leaf_slot_o,
    output rh_tree_rec_t [Cfg.fan_in-1:0][Cfg.lanes-1:0] leaf_recs_o,

    input  logic            [RhEngineWordPorts-1:0] word_req_valid_i,
    input  word_req_t       [RhEngineWordPorts-1:0] word_req_i,
    output rh_word_credit_t [RhEngineWordPorts-1:0] word_credit_o,
    output logic            [RhEngineWordPorts-1:0] word_rsp_valid_o,
    output word_rsp_t       [RhEngineWordPorts-1:0] word_rsp_o,

    input  logic         [Cfg.lanes-1:0]                    granule_req_valid_i,
    input  granule_req_t [Cfg.lanes-1:0]                    granule_req_i,
    output logic         [Cfg.lanes-1:0][RhWordCreditW-1:0] granule_credit_o,
    output logic         [Cfg.lanes-1:0]                    granule_rsp_valid_o,
    output logic         [Cfg.lanes-1:0][            127:0] granule_rsp_o,

    input logic     [Cfg.lanes-1:0] free_valid_i,
    input rh_free_t [Cfg.lanes-1:0] free_i,

    output logic       rpt_valid_o,
    output rh_report_t rpt_o,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned FanIn = Cfg.fan_in;
  localparam int unsigned Ports = RhEngineWordPorts;
  localparam int unsigned Outputs = RhLeafWordOutputs;
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
  localparam int unsigned LeafW = $clog2(FanIn);
  localparam int unsigned Rows = rh_buf_rows(Cfg);
  localparam int unsigned MaxBeats = RhMaxBurstBytes / (Lanes * 16);
  localparam int unsigned BurstW = $clog2(MaxBeats + 1);
  localparam int unsigned RunDepth = RhFetchRunDepth;
  localparam int unsigned Groups = RhFetchGroups;
  localparam int unsigned GroupW = RhFetchGroupW;
  localparam int unsigned InflightW = $clog2(RhRdBursts + 1);
  // scheduler registers, then one cycle for the leaf to apply an issue
  localparam int unsigned SchedLatency = 2 + (LeafW + 1) / 2;
  localparam int unsigned CoolW = $clog2(SchedLatency + 1);

  typedef rh_fetch_types#(Cfg)::desc_t desc_t;
  typedef rh_fetch_rq_rec_t rq_rec_t;
  typedef rh_fetch_types#(Cfg)::rx_state_t rx_state_t;
  typedef rh_fetch_types#(Cfg)::rx_update_t rx_update_t;

  logic  [RhSlots-1:0] killed;
  logic  [RhSlots-1:0] killing;
  logic  [RhSlots-1:0] failed;
  logic                group_full;
  logic  [ GroupW-1:0] alloc_group;

  // dispatcher
  logic                disp_busy;
  logic  [RhSlotW-1:0] disp_slot;
  logic  [ GroupW-1:0] disp_group;
  logic  [  FanIn-1:0] desc_valid;
  logic  [  FanIn-1:0] desc_ready;
  desc_t               disp_desc;

  rh_fetch_dispatch #(
      .Cfg   (Cfg),
      .GroupW(GroupW),
      .desc_t(desc_t)
  ) u_dispatch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .group_full_i (group_full),
      .alloc_group_i(alloc_group),
      .killed_i     (killed),
      .busy_o       (disp_busy),
      .busy_slot_o  (disp_slot),
      .busy_group_o (disp_group),
      .desc_valid_o (desc_valid),
      .desc_ready_i (desc_ready),
      .desc_o       (disp_desc)
  );

  // leaves
  logic       [   FanIn-1:0]                       leaf_elig;
  logic       [   FanIn-1:0]                       leaf_offer;
  logic       [   FanIn-1:0]                       leaf_urgent;
  logic       [   FanIn-1:0]                       leaf_starved;
  logic       [   FanIn-1:0][RhPrefixW-1:0]        leaf_key;
  logic       [   FanIn-1:0][   BurstW-1:0]        leaf_burst_beats;
  logic       [   FanIn-1:0][BeatAddrW-1:0]        leaf_burst_addr;
  logic       [   FanIn-1:0][  RhSlotW-1:0]        leaf_burst_slot;
  logic       [   FanIn-1:0][   GroupW-1:0]        leaf_burst_group;
  logic       [   FanIn-1:0]                       leaf_issue;
  logic       [   FanIn-1:0]                       leaf_done_valid;
  logic       [   FanIn-1:0][   GroupW-1:0]        leaf_done_group;
  logic       [   FanIn-1:0][   GroupW-1:0]        leaf_rx_group;
  logic       [   FanIn-1:0][    Ports-1:0]        leaf_word_gnt;
  logic       [   FanIn-1:0][  Outputs-1:0][ 63:0] leaf_word;
  logic       [   FanIn-1:0][    Lanes-1:0][127:0] leaf_granule;
  logic       [   FanIn-1:0][  RhSlots-1:0]        leaf_holds;

  // read beat, registered once for all leaves because only one leaf takes it
  logic                                            r_valid_q;
  rh_rd_rsp_t                                      r_rsp_q;
  logic       [BeatBits-1:0]                       r_data_q;
  logic       [   LeafW-1:0]                       r_leaf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_rsp_q   <= '0;
    end else begin
      r_valid_q <= rd_rsp_valid_i;
      if (rd_rsp_valid_i) begin
        r_rsp_q <= rd_rsp_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      r_data_q <= rd_data_i;
    end
  end

  assign r_leaf = r_rsp_q.tag[LeafW-1:0];

  // One decode serves the leaf that takes the beat, and one register holds its record queue
  // writes for every leaf.
  localparam int unsigned RqIdxW = $clog2(Rows);

  rx_state_t  [FanIn-1:0]             leaf_rx_state;
  rx_state_t                          rx_state;
  rx_update_t                         rx_update;
  logic       [Lanes-1:0]             rq_we_q;
  logic       [LeafW-1:0]             rq_leaf_q;
  logic       [Lanes-1:0][RqIdxW-1:0] rq_waddr_q;
  rq_rec_t    [Lanes-1:0]             rq_wdata_q;

  assign rx_state = r_valid_q ? leaf_rx_state[r_leaf] : '0;

  rh_fetch_decode #(
      .Cfg        (Cfg),
      .rx_state_t (rx_state_t),
      .rx_update_t(rx_update_t)
  ) u_decode (
      .beat_i     (r_data_q),
      .beat_last_i(r_rsp_q.last),
      .state_i    (rx_state),
      .update_o   (rx_update)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_we_q   <= '0;
      rq_leaf_q <= '0;
    end else begin
      rq_we_q   <= rx_update.rq_we;
      rq_leaf_q <= r_leaf;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      rq_waddr_q[l] <= rx_update.rq_waddr[l][RqIdxW-1:0];
    end
    rq_wdata_q <= rx_update.rq_wdata;
  end

  // Engine word ports and write granule ports. A word port presents its read from registers. Each
  // port gives the leaf of its read one-hot, so that each leaf takes the reads of its own bit and
  // compares no leaf field.
  logic             [Ports-1:0]            word_present;
  logic             [Ports-1:0][FanIn-1:0] word_present_leaf;
  rh_word_present_t [Ports-1:0]            word_present_req;
  logic             [Ports-1:0]            word_gnt;
  logic             [FanIn-1:0][Ports-1:0] leaf_word_valid;
  logic             [Lanes-1:0]            granule_present;
  logic             [Lanes-1:0][FanIn-1:0] granule_present_leaf;
  granule_req_t     [Lanes-1:0]            granule_present_req;
  logic             [Lanes-1:0]            granule_gnt;
  logic             [FanIn-1:0][Lanes-1:0] leaf_granule_valid;

  always_comb begin
    word_gnt = '0;
    for (int unsigned i = 0; i < FanIn; i++) begin
      word_gnt = word_gnt | leaf_word_gnt[i];
    end
  end

  // write granule grants, decided once from the presented reads rather than by the leaves
  rh_fetch_granule_grant #(
      .Cfg          (Cfg),
      .Leaves       (FanIn),
      .granule_req_t(granule_req_t)
  ) u_granule_grant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .present_i    (granule_present),
      .present_req_i(granule_present_req),
      .gnt_o        (granule_gnt)
  );

  always_comb begin
    for (int unsigned i = 0; i < FanIn; i++) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        leaf_word_valid[i][p] = word_present[p] && word_present_leaf[p][i];
      end
      for (int unsigned n = 0; n < Lanes; n++) begin
        leaf_granule_valid[i][n] = granule_present[n] && granule_present_leaf[n][i];
      end
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : gen_word_port
    logic [FanIn-1:0][63:0] class_word;

    for (genvar i = 0; i < FanIn; i++) begin : gen_class
      assign class_word[i] = leaf_word[i][p%Outputs];
    end

    rh_fetch_word_port #(
        .Leaves    (FanIn),
        .word_req_t(word_req_t),
        .word_rsp_t(word_rsp_t)
    ) u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (word_req_valid_i[p]),
        .req_i         (word_req_i[p]),
        .credit_o      (word_credit_o[p]),
        .present_o     (word_present[p]),
        .present_leaf_o(word_present_leaf[p]),
        .present_req_o (word_present_req[p]),
        .gnt_i         (word_gnt[p]),
        .leaf_word_i   (class_word),
        .rsp_valid_o   (word_rsp_valid_o[p]),
        .rsp_o         (word_rsp_o[p])
    );
  end

  for (genvar n = 0; n < Lanes; n++) begin : gen_granule_port
    logic [FanIn-1:0][127:0] port_granule;

    for (genvar i = 0; i < FanIn; i++) begin : gen_leaf_granule
      assign port_granule[i] = leaf_granule[i][n];
    end

    rh_fetch_granule_port #(
        .Leaves       (FanIn),
        .Lanes        (Lanes),
        .granule_req_t(granule_req_t)
    ) u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (granule_req_valid_i[n]),
        .req_i         (granule_req_i[n]),
        .credit_o      (granule_credit_o[n]),
        .present_o     (granule_present[n]),
        .present_leaf_o(granule_present_leaf[n]),
        .present_req_o (granule_present_req[n]),
        .gnt_i         (granule_gnt[n]),
        .leaf_granule_i(port_granule),
        .rsp_valid_o   (granule_rsp_valid_o[n]),
        .rsp_o         (granule_rsp_o[n])
    );
  end

  for (genvar i = 0; i < FanIn; i++) begin : gen_leaf
    rh_fetch_leaf #(
        .Cfg          (Cfg),
        .Ports        (Ports),
        .word_req_t   (rh_word_present_t),
        .granule_req_t(granule_req_t),
        .GroupW       (GroupW),
        .RunDepth     (RunDepth),
        .desc_t       (desc_t),
        .rq_rec_t     (rq_rec_t),
        .rx_state_t   (rx_state_t),
        .rx_update_t  (rx_update_t)
    ) u_leaf (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .leaf_idx_i      (RhRunW'(i)),
        .desc_valid_i    (desc_valid[i]),
        .desc_ready_o    (desc_ready[i]),
        .desc_i          (disp_desc),
        .killing_i       (killing),
        .elig_o          (leaf_elig[i]),
        .offer_o         (leaf_offer[i]),
        .urgent_o        (leaf_urgent[i]),
        .starved_o       (leaf_starved[i]),
        .key_o           (leaf_key[i]),
        .burst_beats_o   (leaf_burst_beats[i]),
        .burst_addr_o    (leaf_burst_addr[i]),
        .burst_slot_o    (leaf_burst_slot[i]),
        .burst_group_o   (leaf_burst_group[i]),
        .issue_i         (leaf_issue[i]),
        .run_done_valid_o(leaf_done_valid[i]),
        .run_done_group_o(leaf_done_group[i]),
        .rx_group_o      (leaf_rx_group[i]),
        .beat_valid_i    (r_valid_q && r_leaf == LeafW'(i)),
        .beat_last_i     (r_rsp_q.last),
        .beat_data_i     (r_data_q),
        .rx_state_o      (leaf_rx_state[i]),
        .update_i        (rx_update),
        .rq_we_i         (rq_leaf_q == LeafW'(i) ? rq_we_q : '0),
        .rq_waddr_i      (rq_waddr_q),
        .rq_wdata_i      (rq_wdata_q),
        .granule_valid_i (leaf_granule_valid[i]),
        .granule_req_i   (granule_present_req),
        .granule_gnt_i   (granule_gnt),
        .word_valid_i    (leaf_word_valid[i]),
        .word_req_i      (word_present_req),
        .word_gnt_o      (leaf_word_gnt[i]),
        .leaf_word_o     (leaf_word[i]),
        .granule_data_o  (leaf_granule[i]),
        .free_valid_i    (free_valid_i),
        .free_i          (free_i),
        .leaf_valid_o    (leaf_valid_o[i]),
        .leaf_ready_i    (leaf_ready_i[i]),
        .leaf_end_o      (leaf_end_o[i]),
        .leaf_slot_o     (leaf_slot_o[i]),
        .leaf_recs_o     (leaf_recs_o[i]),
        .holds_slot_o    (leaf_holds[i])
    );
  end

  // refill scheduler
  logic                        pick_valid;
  logic        [    LeafW-1:0] pick_idx;
  logic        [    FanIn-1:0] pick_onehot;
  logic                        pick_offer;
  logic        [   BurstW-1:0] pick_beats;
  logic        [BeatAddrW-1:0] pick_addr;
  logic        [  RhSlotW-1:0] pick_slot;
  logic        [   GroupW-1:0] pick_group;
  logic                        issue;
  logic        [    CoolW-1:0] cool_q;
  logic        [InflightW-1:0] inflight_q;
  logic                        ar_valid_q;
  rh_mem_req_t                 ar_q;
  logic                        r_last;

  // A slot with a reported read error stops issuing from the cycle after the report is loaded,
  // offers already registered included, and its leaves leave the pick.
  logic        [    FanIn-1:0] leaf_live;
  logic        [    FanIn-1:0] sched_elig;

  always_comb begin
    for (int unsigned i = 0; i < FanIn; i++) begin
      leaf_live[i]  = !failed[leaf_burst_slot[i]];
      sched_elig[i] = leaf_elig[i] && leaf_live[i];
    end
  end

  rh_fetch_sched #(
      .Leaves(FanIn),
      .KeyW  (RhPrefixW)
  ) u_sched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .elig_i      (sched_elig),
      .urgent_i    (leaf_urgent),
      .key_i       (leaf_key),
      .take_i      (issue),
      .take_idx_i  (pick_idx),
      .pick_valid_o(pick_valid),
      .pick_idx_o  (pick_idx)
  );

  // the picked leaf's offer, selected one-hot to keep the pick's fan-out low
  always_comb begin
    pick_onehot = '0;
    pick_onehot[pick_idx] = 1'b1;
    pick_offer = 1'b0;
    pick_beats = '0;
    pick_addr = '0;
    pick_slot = '0;
    pick_group = '0;
    for (int unsigned i = 0; i < FanIn; i++) begin
      if (pick_onehot[i]) begin
        pick_offer = pick_offer | (leaf_offer[i] && leaf_live[i]);
        pick_beats = pick_beats | leaf_burst_beats[i];
        pick_addr  = pick_addr | leaf_burst_addr[i];
        pick_slot  = pick_slot | leaf_burst_slot[i];
        pick_group = pick_group | leaf_burst_group[i];
      end
    end
  end

  // picks made before the last issue took effect are ignored, so every pick is exact
  assign issue  = pick_valid && cool_q == '0 && pick_offer
                  && inflight_q != InflightW'(RhRdBursts) && (!ar_valid_q || rd_req_ready_i);
  assign r_last = r_valid_q && r_rsp_q.last;
  assign leaf_issue = issue ? pick_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cool_q     <= '0;
      inflight_q <= '0;
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
    end else begin
      if (issue) begin
        cool_q <= CoolW'(SchedLatency);
      end else if (cool_q != '0) begin
        cool_q <= cool_q - 1'b1;
      end
      inflight_q <= inflight_q + InflightW'(issue) - InflightW'(r_last);
      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_q.slot  <= pick_slot;
        ar_q.addr  <= {pick_addr, BeatLog2'(0)};
        ar_q.len   <= 8'(pick_beats - 1'b1);
        ar_q.tag   <= RhTagW'(pick_idx);
      end else if (rd_req_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign rd_req_valid_o = ar_valid_q;
  assign rd_req_o       = ar_q;

  // group table, reports and quiet
  logic [RhSlots-1:0] leaf_held;

  always_comb begin
    leaf_held = '0;
    for (int unsigned i = 0; i < FanIn; i++) begin
      leaf_held = leaf_held | leaf_holds[i];
    end
  end

  rh_fetch_groups #(
      .Leaves(FanIn),
      .Groups(Groups),
      .GroupW(GroupW)
  ) u_groups (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_i  (cmd_ready_o),
      .cmd_slot_i   (cmd_i.slot),
      .full_o       (group_full),
      .alloc_group_o(alloc_group),
      .issue_i      (issue),
      .issue_group_i(pick_group),
      .beat_valid_i (r_valid_q),
      .beat_last_i  (r_rsp_q.last),
      .beat_resp_i  (r_rsp_q.resp),
      .beat_group_i (leaf_rx_group[r_leaf]),
      .done_valid_i (leaf_done_valid),
      .done_group_i (leaf_done_group),
      .disp_busy_i  (disp_busy),
      .disp_slot_i  (disp_slot),
      .disp_group_i (disp_group),
      .ar_valid_i   (ar_valid_q),
      .ar_slot_i    (ar_q.slot),
      .leaf_held_i  (leaf_held),
      .rpt_valid_o  (rpt_valid_o),
      .rpt_o        (rpt_o),
      .failed_o     (failed),
      .kill_valid_i (kill_valid_i),
      .kill_slot_i  (kill_slot_i),
      .killed_o     (killed),
      .killing_o    (killing),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= InflightW'(RhRdBursts))
  else $error("rh_fetch: more than %0d bursts in flight", RhRdBursts);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("rh_fetch: read request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |->
    32'(rd_req_o.addr[11:0]) + (32'(rd_req_o.len) + 1) * (Lanes * 16) <= 4096
    && (32'(rd_req_o.len) + 1) * (Lanes * 16) <= RhMaxBurstBytes)
  else $error("rh_fetch: burst crosses a page or exceeds 1 KiB");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_last |-> inflight_q != '0)
  else $error("rh_fetch: burst end without a burst in flight");

  // after its quiet, a slot sees no request and no block until a command of it is taken again
  logic [RhSlots-1:0] slot_quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_quiet_q <= '0;
    end else begin
      for (int unsigned s = 0; s < RhSlots; s++) begin
        if (cmd_valid_i && cmd_ready_o && cmd_i.slot == RhSlotW'(s)) begin
          slot_quiet_q[s] <= 1'b0;
        end else if (quiet_valid_o && quiet_slot_o == RhSlotW'(s)) begin
          slot_quiet_q[s] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> !slot_quiet_q[rd_req_o.slot])
  else $error("rh_fetch: read request of slot %0d after its quiet", rd_req_o.slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_valid_o |-> !slot_quiet_q[rpt_o.slot])
  else $error("rh_fetch: report of slot %0d after its quiet", rpt_o.slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !failed[pick_slot])
  else $error("rh_fetch: burst issued for slot %0d after its read error", pick_slot);

  for (genvar i = 0; i < FanIn; i++) begin : gen_quiet_block
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_valid_o[i] |-> !slot_quiet_q[leaf_slot_o[i]])
    else $error("rh_fetch: leaf %0d offers a block of slot %0d after its quiet", i, leaf_slot_o[i]);
  end

  // a starved leaf with room for a beat gets a burst within FanIn issues
  logic [FanIn-1:0][$clog2(FanIn+2)-1:0] starve_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < FanIn; i++) begin
        if (!leaf_starved[i] || leaf_issue[i]) begin
          starve_wait_q[i] <= '0;
        end else if (issue) begin
          starve_wait_q[i] <= starve_wait_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < FanIn; i++) begin : gen_starve
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(starve_wait_q[i]) < FanIn)
    else $error("rh_fetch: starved leaf %0d passed over %0d times", i, starve_wait_q[i]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_update.rq_we != '0 |-> r_valid_q)
  else $error("rh_fetch: record queue write without a read beat");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
