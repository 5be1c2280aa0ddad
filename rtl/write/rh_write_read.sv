module rh_write_read
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type granule_req_t = rh_granule_req_t,
    parameter int unsigned Blocks = 4,
    localparam int unsigned BlockW = $clog2(Blocks),
    localparam int unsigned Steps = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         take_i,
    output logic                         take_ready_o,
    input  rh_tree_rec_t [Cfg.lanes-1:0] take_recs_i,
    input  logic                         take_end_i,
    input  logic         [          1:0] take_code_i,
    input  logic         [   BlockW-1:0] take_id_i,
    input  logic         [  RhSlotW-1:0] take_slot_i,

    input  logic                         rq_live_i,
    input  rh_tree_rec_t [Cfg.lanes-1:0] rq_recs_i,
    input  logic         [          1:0] rq_code_i,
    input  logic         [   BlockW-1:0] rq_id_i,
    output logic                         rq_more_o,

    output logic         [Cfg.lanes-1:0]                    granule_req_valid_o,
    output granule_req_t [Cfg.lanes-1:0]                    granule_req_o,
    input  logic         [Cfg.lanes-1:0][RhWordCreditW-1:0] granule_credit_i,
    input  logic         [Cfg.lanes-1:0]                    granule_rsp_valid_i,
    input  logic         [Cfg.lanes-1:0][            127:0] granule_rsp_i,

    output logic [Blocks-1:0]              busy_o,
    output logic [Blocks-1:0][RhSlotW-1:0] entry_slot_o,

    input  logic [BlockW-1:0]                                      join_id_i,
    output logic [ Steps-1:0][Cfg.lanes-1:0][RhGranuleBytes*8-1:0] join_granules_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneIdxW = $clog2(Lanes);
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);
  localparam int unsigned GranuleBits = 8 * RhGranuleBytes;
  localparam int unsigned BlockGranules = Steps * Lanes;
  localparam int unsigned RankW = $clog2(BlockGranules);
  localparam int unsigned StepW = $clog2(Steps);
  localparam int unsigned PendingW = $clog2(BlockGranules + 1);
  localparam int unsigned TagDepth = RhWordOtherEntries + RhWordLatency;

  typedef struct packed {
    logic [RankW-1:0] rank;
    logic [1:0]       granule;
  } place_t;

  typedef struct packed {
    logic [BlockW-1:0] id;
    logic [StepW-1:0]  step;
  } read_tag_t;

  // Granule n of a block belongs to real record n div r and is its granule n mod r, for records of
  // r granules. The table is formed at elaboration, so no divider is built.
  function automatic place_t [Steps-1:0][BlockGranules-1:0] place_table();
    place_t [Steps-1:0][BlockGranules-1:0] table_out;
    for (int unsigned r = 0; r < Steps; r++) begin
      for (int unsigned n = 0; n < BlockGranules; n++) begin
        table_out[r][n].rank    = RankW'(n / (r + 1));
        table_out[r][n].granule = 2'(n % (r + 1));
      end
    end
    return table_out;
  endfunction

  localparam place_t [Steps-1:0][BlockGranules-1:0] PlaceTable = place_table();

  function automatic logic [1:0] code_row(logic [1:0] code);
    return code == 2'd3 ? 2'd0 : code;
  endfunction

  // next step from the request stage, or from the block being taken
  logic                                        rq_more_q;
  logic         [     StepW-1:0]               rq_step_q;
  logic                                        src_rq;
  rh_tree_rec_t [     Lanes-1:0]               src_recs;
  logic                                        src_end;
  logic         [           1:0]               src_row;
  logic         [     StepW-1:0]               src_step;
  logic         [    BlockW-1:0]               src_id;
  logic         [     Lanes-1:0]               src_real;
  logic         [LaneCountW-1:0]               src_count;
  logic         [     Lanes-1:0][LaneIdxW-1:0] src_order;

  assign src_rq   = rq_live_i && rq_more_q;
  assign src_recs = src_rq ? rq_recs_i : take_recs_i;
  assign src_end  = !src_rq && take_end_i;
  assign src_row  = code_row(src_rq ? rq_code_i : take_code_i);
  assign src_step = src_rq ? rq_step_q : '0;
  assign src_id   = src_rq ? rq_id_i : take_id_i;

  always_comb begin
    src_count = '0;
    src_order = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      src_real[l] = !src_end && !src_recs[l].pad;
      if (src_real[l]) begin
        src_order[src_count[LaneIdxW-1:0]] = LaneIdxW'(l);
      end
      src_count = src_count + LaneCountW'(src_real[l]);
    end
  end

  // reads of one step
  logic         [   Lanes-1:0] load_valid;
  granule_req_t [   Lanes-1:0] load_req;
  logic                        load_more;
  logic         [PendingW-1:0] load_count;

  always_comb begin
    load_count = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      place_t                place;
      logic   [LaneIdxW-1:0] lane;
      place = '0;
      for (int unsigned r = 0; r < Steps; r++) begin
        for (int unsigned k = 0; k < Steps; k++) begin
          if (32'(src_row) == r && 32'(src_step) == k) begin
            place = PlaceTable[r][k*Lanes+j];
          end
        end
      end
      lane = src_order[place.rank[LaneIdxW-1:0]];
      load_valid[j] = 32'(place.rank) < 32'(src_count);
      load_req[j] = '0;
      load_req[j].leaf = src_recs[lane].run;
      load_req[j].granule = src_recs[lane].seq[RhGranuleAddrW-1:0] + RhGranuleAddrW'(place.granule);
      load_count = load_count + PendingW'(load_valid[j]);
    end
    load_more = 1'b0;
    for (int unsigned r = 0; r < Steps; r++) begin
      for (int unsigned k = 0; k + 1 < Steps; k++) begin
        if (32'(src_row) == r && 32'(src_step) == k
            && 32'(PlaceTable[r][(k+1)*Lanes].rank) < 32'(src_count)) begin
          load_more = 1'b1;
        end
      end
    end
  end

  // A step is loaded only in a cycle in which every read of the step before it is presented, so
  // the reads of a port stay in order and no read waits in the register behind a newer one.
  logic         [Lanes-1:0]                    read_valid_q;
  granule_req_t [Lanes-1:0]                    read_req_q;
  read_tag_t                                   read_tag_q;
  logic         [Lanes-1:0]                    credit_ok;
  logic         [Lanes-1:0][RhWordCreditW-1:0] credit_q;
  logic         [Lanes-1:0]                    presented_q;
  logic                                        load_ready;
  logic                                        load;

  // The credit of the cycle before, less the read presented in it, is a lower bound of the port's
  // credit now, because one read takes at most one entry. It keeps the credit input off the
  // request valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q    <= '0;
      presented_q <= '0;
    end else begin
      credit_q    <= granule_credit_i;
      presented_q <= granule_req_valid_o;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      credit_ok[j] = credit_q[j] != RhWordCreditW'(presented_q[j]);
    end
  end

  assign granule_req_valid_o = read_valid_q & credit_ok;
  assign granule_req_o       = read_req_q;
  assign load_ready          = (read_valid_q & ~credit_ok) == '0;
  assign load                = load_ready && (src_rq || take_i);
  assign take_ready_o        = load_ready && !src_rq;
  assign rq_more_o           = rq_more_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_req_q   <= '0;
      read_tag_q   <= '0;
      rq_more_q    <= 1'b0;
      rq_step_q    <= '0;
    end else begin
      read_valid_q <= read_valid_q & ~credit_ok;
      if (load) begin
        read_valid_q    <= load_valid;
        read_req_q      <= load_req;
        read_tag_q.id   <= src_id;
        read_tag_q.step <= src_step;
        rq_more_q       <= load_more;
        rq_step_q       <= src_step + 1'b1;
      end
    end
  end

  // tags of reads in flight
  read_tag_t [Lanes-1:0] rsp_tag;
  logic      [Lanes-1:0] tag_ready;
  logic      [Lanes-1:0] tag_valid;

  for (genvar j = 0; j < Lanes; j++) begin : gen_tags
    rh_fifo #(
        .T    (read_tag_t),
        .Depth(TagDepth)
    ) u_tags (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (granule_req_valid_o[j]),
        .in_ready_o (tag_ready[j]),
        .in_data_i  (read_tag_q),
        .out_valid_o(tag_valid[j]),
        .out_ready_i(granule_rsp_valid_i[j]),
        .out_data_o (rsp_tag[j]),
        // verilator lint_off PINCONNECTEMPTY
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  // reads outstanding per block entry
  logic [Blocks-1:0][PendingW-1:0] pending_q;
  logic [Blocks-1:0][PendingW-1:0] pending_next;
  logic [Blocks-1:0]               busy_q;
  logic [Blocks-1:0][ RhSlotW-1:0] entry_slot_q;

  always_comb begin
    for (int unsigned b = 0; b < Blocks; b++) begin
      pending_next[b] = pending_q[b];
      if (load && src_id == BlockW'(b)) begin
        pending_next[b] = pending_next[b] + load_count;
      end
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (granule_rsp_valid_i[j] && rsp_tag[j].id == BlockW'(b)) begin
          pending_next[b] = pending_next[b] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      busy_q       <= '0;
      entry_slot_q <= '0;
    end else begin
      pending_q <= pending_next;
      for (int unsigned b = 0; b < Blocks; b++) begin
        busy_q[b] <= pending_next[b] != '0;
      end
      if (take_i) begin
        entry_slot_q[take_id_i] <= take_slot_i;
      end
    end
  end

  assign busy_o       = busy_q;
  assign entry_slot_o = entry_slot_q;

  // Granule n of a block sits in row n div lanes, column n mod lanes of its entry, so each port
  // writes only its own column and the entry is never cleared.
  logic [Blocks-1:0][Steps-1:0][Lanes-1:0][GranuleBits-1:0] granule_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      if (granule_rsp_valid_i[j]) begin
        granule_q[rsp_tag[j].id][rsp_tag[j].step][j] <= granule_rsp_i[j];
      end
    end
  end

  assign join_granules_o = granule_q[join_id_i];

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  for (genvar j = 0; j < Lanes; j++) begin : gen_port_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      granule_req_valid_o[j] |-> granule_credit_i[j] != '0)
    else $error("rh_write_read: write read presented with no credit");

    assert property (@(posedge clk_i) disable iff (!rst_ni) presented_q[j] |-> credit_q[j] != '0)
    else $error("rh_write_read: credit bound below the read presented on it");

    assert property (@(posedge clk_i) disable iff (!rst_ni) granule_req_valid_o[j] |-> tag_ready[j])
    else $error("rh_write_read: more write reads in flight than the tag queue holds");

    assert property (@(posedge clk_i) disable iff (!rst_ni) granule_rsp_valid_i[j] |-> tag_valid[j])
    else $error("rh_write_read: granule without a read in flight");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      granule_rsp_valid_i[j] |-> pending_q[rsp_tag[j].id] != '0)
    else $error("rh_write_read: granule for a block entry with no read outstanding");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> take_ready_o)
  else $error("rh_write_read: block taken while the read register is held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> !busy_q[take_id_i])
  else $error("rh_write_read: block entry taken with reads outstanding");

  for (genvar b = 0; b < Blocks; b++) begin : gen_entry_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[b] == (pending_q[b] != '0))
    else $error("rh_write_read: busy flag of entry %0d out of step", b);

    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pending_q[b]) <= BlockGranules)
    else $error("rh_write_read: entry %0d counts more reads than a block holds", b);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
