module rh_rungen_writer
  import rh_pkg::*;
#(
    parameter rh_cfg_t     Cfg      = RhCfgDefault,
    parameter type         rec_t    = logic,
    parameter type         run_t    = logic,
    parameter int unsigned KeyBytes = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  rec_t in_rec_i,
    // the run length travels with the run but is not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  run_t in_run_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic in_first_i,
    input  logic in_last_i,

    output logic                                 wr_req_valid_o,
    input  logic                                 wr_req_ready_i,
    output rh_mem_req_t                          wr_req_o,
    output logic                                 wr_data_valid_o,
    input  logic                                 wr_data_ready_i,
    output logic        [ rh_beat_bits(Cfg)-1:0] wr_data_o,
    output logic        [rh_beat_bytes(Cfg)-1:0] wr_strb_o,
    output logic                                 wr_data_last_o,
    input  logic                                 wr_rsp_valid_i,
    input  rh_wr_rsp_t                           wr_rsp_i,

    output logic       rpt_valid_o,
    output rh_report_t rpt_o,

    input  logic [RhSlots-1:0] killed_i,
    input  logic [RhSlots-1:0] kill_now_i,
    output logic [RhSlots-1:0] holds_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned GranuleW = 128;
  localparam int unsigned GranuleBytes = RhGranuleBytes;
  localparam int unsigned RecGranules = (KeyBytes + 8) / 16;
  localparam int unsigned AccGranules = Lanes + 2 * RecGranules;
  localparam int unsigned AccCountW = $clog2(AccGranules + 1);
  localparam int unsigned DataDepth = 2 * RhMaxBurstBytes / BeatBytes;
  localparam int unsigned BurstBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned BurstW = $clog2(BurstBeats + 1);
  localparam int unsigned PendingW = $clog2(DataDepth + 1) + 1;
  localparam int unsigned OutstandingW = 10;
  localparam int unsigned BurstBoundaryW = $clog2(RhMaxBurstBytes);
  localparam logic [3:0] UnitRungen = 4'd2;

  typedef struct packed {
    logic [BeatBits-1:0]  data;
    logic [BeatBytes-1:0] strb;
  } beat_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [RhAddrW-1:0] addr;
    logic [7:0]         len;
    logic               job_end;
  } burst_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [7:0]         len;
    logic               send;
  } token_t;

  // packer state
  logic       [         AccGranules-1:0][    GranuleW-1:0] acc_q;
  logic       [           AccCountW-1:0]                   acc_count_q;
  logic                                                    run_open_q;
  logic                                                    run_closing_q;
  logic       [             RhSlotW-1:0]                   run_slot_q;
  logic                                                    run_job_last_q;
  logic       [             RhAddrW-1:0]                   beat_addr_q;
  logic       [             RhAddrW-1:0]                   burst_addr_q;
  logic       [              BurstW-1:0]                   burst_beats_q;

  logic       [RecGranules*GranuleW-1:0]                   image;
  logic       [           AccCountW-1:0]                   rec_granules;
  logic                                                    in_drop;
  logic                                                    accept;
  logic                                                    run_abort;
  logic                                                    emit;
  logic                                                    final_beat;
  logic                                                    burst_end;
  logic       [           AccCountW-1:0]                   taken;
  logic       [           AccCountW-1:0]                   remaining;
  logic       [             RhAddrW-1:0]                   next_beat_addr;
  beat_t                                                   beat;

  logic                                                    data_in_ready;
  logic                                                    data_out_valid;
  logic                                                    data_out_ready;
  beat_t                                                   data_out;
  logic                                                    burst_push;
  logic                                                    burst_in_ready;
  logic                                                    token_in_ready;
  burst_t                                                  burst_in;
  logic                                                    burst_valid;
  logic                                                    burst_pop;
  logic                                                    req_send;
  logic                                                    req_held_q;
  burst_t                                                  burst_head;
  logic                                                    token_push;
  token_t                                                  token_in;
  logic                                                    token_valid;
  logic                                                    token_pop;
  token_t                                                  token_head;
  logic       [                     7:0]                   token_beat_q;

  logic       [             RhSlots-1:0][    PendingW-1:0] pending_q;
  logic       [             RhSlots-1:0][OutstandingW-1:0] outstanding_q;
  logic       [             RhSlots-1:0]                   issued_q;
  logic       [             RhSlots-1:0]                   error_q;
  logic       [             RhSlots-1:0][             1:0] error_resp_q;
  logic       [             RhSlots-1:0]                   error_sent_q;
  logic       [             RhSlots-1:0]                   slot_drop;
  logic       [             RhSlots-1:0]                   report_ready;
  logic       [             RhSlots-1:0]                   report_pick;
  logic                                                    rpt_valid_q;
  rh_report_t                                              rpt_q;

  rh_rungen_pack #(
      .rec_t   (rec_t),
      .KeyBytes(KeyBytes)
  ) u_pack (
      .rec_i     (in_rec_i),
      .rec_code_i(in_run_i.rec_code),
      .image_o   (image)
  );

  // packer
  assign rec_granules = AccCountW'(in_run_i.rec_code) + 1'b1;
  assign in_drop = killed_i[in_run_i.slot];
  assign in_ready_o     = in_drop ||
      (!run_abort && !run_closing_q && 32'(acc_count_q) + RecGranules <= AccGranules &&
       (run_open_q || in_first_i));
  assign accept = in_valid_i && in_ready_o && !in_drop;
  assign run_abort = run_open_q && killed_i[run_slot_q];

  assign final_beat = run_closing_q && 32'(acc_count_q) <= Lanes;
  assign emit           = run_open_q && !run_abort && data_in_ready &&
      (32'(acc_count_q) >= Lanes || (run_closing_q && acc_count_q != '0));
  assign taken = emit ? (final_beat ? acc_count_q : AccCountW'(Lanes)) : '0;
  assign remaining = acc_count_q - taken;
  assign next_beat_addr = beat_addr_q + RhAddrW'(BeatBytes);
  assign burst_end = final_beat || next_beat_addr[BurstBoundaryW-1:0] == '0;

  always_comb begin
    beat.data = '0;
    beat.strb = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      beat.data[lane*GranuleW+:GranuleW] = acc_q[lane];
      if (lane < 32'(acc_count_q)) begin
        beat.strb[lane*GranuleBytes+:GranuleBytes] = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_count_q    <= '0;
      run_open_q     <= 1'b0;
      run_closing_q  <= 1'b0;
      run_slot_q     <= '0;
      run_job_last_q <= 1'b0;
      beat_addr_q    <= '0;
      burst_addr_q   <= '0;
      burst_beats_q  <= '0;
    end else if (run_abort) begin
      acc_count_q   <= '0;
      run_open_q    <= 1'b0;
      run_closing_q <= 1'b0;
      burst_beats_q <= '0;
    end else begin
      acc_count_q <= remaining + (accept ? rec_granules : '0);
      if (emit) begin
        beat_addr_q <= next_beat_addr;
        if (burst_end) begin
          burst_addr_q  <= next_beat_addr;
          burst_beats_q <= '0;
        end else begin
          burst_beats_q <= burst_beats_q + 1'b1;
        end
        if (final_beat) begin
          run_open_q    <= 1'b0;
          run_closing_q <= 1'b0;
        end
      end
      if (accept) begin
        if (in_first_i) begin
          run_open_q     <= 1'b1;
          run_slot_q     <= in_run_i.slot;
          run_job_last_q <= in_run_i.job_last;
          beat_addr_q    <= in_run_i.run_addr;
          burst_addr_q   <= in_run_i.run_addr;
          burst_beats_q  <= '0;
        end
        if (in_last_i) begin
          run_closing_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < AccGranules; slot++) begin
      if (slot < 32'(remaining)) begin
        acc_q[slot] <= acc_q[slot+32'(taken)];
      end else begin
        for (int unsigned part = 0; part < RecGranules; part++) begin
          if (slot == 32'(remaining) + part) begin
            acc_q[slot] <= image[part*GranuleW+:GranuleW];
          end
        end
      end
    end
  end

  // burst data, one burst completed before its request
  rh_fifo_ram #(
      .T    (beat_t),
      .Depth(DataDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (data_in_ready),
      .in_data_i  (beat),
      .out_valid_o(data_out_valid),
      .out_ready_i(data_out_ready),
      .out_data_o (data_out),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    burst_push       = 1'b0;
    burst_in.slot    = run_slot_q;
    burst_in.addr    = burst_addr_q;
    burst_in.len     = 8'(burst_beats_q);
    burst_in.job_end = run_job_last_q && final_beat;
    if (emit && burst_end) begin
      burst_push = 1'b1;
    end else if (run_abort && burst_beats_q != '0) begin
      burst_push   = 1'b1;
      burst_in.len = 8'(burst_beats_q - 1'b1);
    end
  end

  rh_fifo_gated #(
      .T    (burst_t),
      .Depth(DataDepth)
  ) u_burst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_push),
      .in_ready_o (burst_in_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // a killed or failed slot's bursts are dropped, except one already presented, which stays up
  // until taken; the kill at the port counts here because the rest of the unit sees it a cycle later
  assign slot_drop      = killed_i | kill_now_i | error_q;
  assign req_send       = !slot_drop[burst_head.slot] || req_held_q;
  assign wr_req_valid_o = burst_valid && req_send;
  assign wr_req_o.slot  = burst_head.slot;
  assign wr_req_o.addr  = burst_head.addr;
  assign wr_req_o.len   = burst_head.len;
  assign wr_req_o.tag   = RhTagW'(burst_head.slot);
  assign burst_pop      = burst_valid && (!req_send || wr_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= 1'b0;
    end else begin
      req_held_q <= wr_req_valid_o && !wr_req_ready_i;
    end
  end

  assign token_push    = burst_pop;
  assign token_in.slot = burst_head.slot;
  assign token_in.len  = burst_head.len;
  assign token_in.send = req_send;

  rh_fifo_gated #(
      .T    (token_t),
      .Depth(DataDepth)
  ) u_token (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (token_push),
      .in_ready_o (token_in_ready),
      .in_data_i  (token_in),
      .out_valid_o(token_valid),
      .out_ready_i(token_pop),
      .out_data_o (token_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // data beats in request order
  assign wr_data_valid_o = token_valid && token_head.send && data_out_valid;
  assign wr_data_o       = data_out.data;
  assign wr_strb_o       = data_out.strb;
  assign wr_data_last_o  = token_beat_q == token_head.len;
  assign data_out_ready  = token_valid && (token_head.send ? wr_data_ready_i : 1'b1);
  assign token_pop       = data_out_valid && data_out_ready && token_beat_q == token_head.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_beat_q <= '0;
    end else if (data_out_valid && data_out_ready) begin
      token_beat_q <= token_pop ? '0 : token_beat_q + 1'b1;
    end
  end

  // per-slot accounting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      outstanding_q <= '0;
      issued_q      <= '0;
      error_q       <= '0;
      error_resp_q  <= '0;
      error_sent_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < RhSlots; slot++) begin
        pending_q[slot] <= pending_q[slot] +
            PendingW'(burst_push && burst_in.slot == slot[RhSlotW-1:0]) -
            PendingW'(token_pop && token_head.slot == slot[RhSlotW-1:0]);
        outstanding_q[slot] <= outstanding_q[slot] +
            OutstandingW'(wr_req_valid_o && wr_req_ready_i &&
                          burst_head.slot == slot[RhSlotW-1:0]) -
            OutstandingW'(wr_rsp_valid_i && wr_rsp_i.tag[RhSlotW-1:0] == slot[RhSlotW-1:0]);
        if (wr_req_valid_o && wr_req_ready_i && burst_head.slot == slot[RhSlotW-1:0] &&
            burst_head.job_end) begin
          issued_q[slot] <= 1'b1;
        end
        if (wr_rsp_valid_i && wr_rsp_i.tag[RhSlotW-1:0] == slot[RhSlotW-1:0] &&
            wr_rsp_i.resp != AxiRespOkay && !error_q[slot]) begin
          error_q[slot]      <= 1'b1;
          error_resp_q[slot] <= wr_rsp_i.resp;
        end
        // a failed slot keeps its mark after the report, so nothing reports again before the kill
        if (report_pick[slot]) begin
          issued_q[slot]     <= 1'b0;
          error_sent_q[slot] <= error_q[slot];
        end
        if (killed_i[slot]) begin
          issued_q[slot]     <= 1'b0;
          error_q[slot]      <= 1'b0;
          error_sent_q[slot] <= 1'b0;
        end
      end
    end
  end

  // reports, one per cycle, an error as soon as its response is in
  always_comb begin
    report_pick = '0;
    for (int unsigned slot = 0; slot < RhSlots; slot++) begin
      report_ready[slot] = !killed_i[slot] && !error_sent_q[slot] &&
          (error_q[slot] || (issued_q[slot] && outstanding_q[slot] == '0));
    end
    for (int slot = RhSlots - 1; slot >= 0; slot--) begin
      if (report_ready[slot]) begin
        report_pick       = '0;
        report_pick[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= 1'b0;
      rpt_q       <= '0;
    end else begin
      rpt_valid_q <= report_pick != '0;
      for (int unsigned slot = 0; slot < RhSlots; slot++) begin
        if (report_pick[slot]) begin
          rpt_q.slot   <= slot[RhSlotW-1:0];
          rpt_q.status <= error_q[slot] ? StatusBusError : StatusOk;
          rpt_q.detail <= error_q[slot] ? {18'd0, UnitRungen, error_resp_q[slot]} : '0;
        end
      end
    end
  end

  assign rpt_valid_o = rpt_valid_q && !killed_i[rpt_q.slot] && !kill_now_i[rpt_q.slot];
  assign rpt_o       = rpt_q;

  always_comb begin
    holds_o = '0;
    for (int unsigned slot = 0; slot < RhSlots; slot++) begin
      holds_o[slot] = pending_q[slot] != '0 || outstanding_q[slot] != '0 || issued_q[slot];
    end
    if (run_open_q) begin
      holds_o[run_slot_q] = 1'b1;
    end
    if (rpt_valid_q) begin
      holds_o[rpt_q.slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("rh_rungen_writer: request dropped while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ))
  else $error("rh_rungen_writer: data changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o |-> 32'(wr_req_o.len) < BurstBeats &&
        32'(wr_req_o.addr[11:0]) + (32'(wr_req_o.len) + 1) * BeatBytes <= 4096)
  else $error("rh_rungen_writer: burst too long or across 4 KiB");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !in_first_i |-> run_open_q && in_run_i.slot == run_slot_q)
  else $error("rh_rungen_writer: record outside an open run");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> beat_addr_q[$clog2(
      BeatBytes
  )-1:0] == '0)
  else $error("rh_rungen_writer: beat not aligned");

  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_push |-> burst_in_ready)
  else $error("rh_rungen_writer: burst queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) token_push |-> token_in_ready)
  else $error("rh_rungen_writer: token queue overflow");

  for (genvar slot = 0; slot < RhSlots; slot++) begin : gen_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid_i && wr_rsp_i.tag[RhSlotW-1:0] == slot |-> outstanding_q[slot] != '0)
    else $error("rh_rungen_writer: response without a request");

    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q[slot] != '1)
    else $error("rh_rungen_writer: outstanding count overflow");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
