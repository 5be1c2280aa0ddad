module rh_axi_rd_mux
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic,
    parameter logic [3:0] SlotHold = '1,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [3:0] req_valid_i,
    output logic        [3:0] req_ready_o,
    input  rh_mem_req_t [3:0] req_i,

    output logic       [         3:0] rsp_valid_o,
    output rh_rd_rsp_t                rsp_o,
    output logic       [BeatBits-1:0] rsp_data_o,

    input rh_slot_windows_t [RhSlots-1:0] windows_i,

    output logic               fault_valid_o,
    output logic [RhSlotW-1:0] fault_slot_o,
    output logic [        3:0] fault_unit_o,

    output axi_req_t axi_req_o,
    // the response struct also carries the write channels, which this master ignores
    // verilator lint_off UNUSEDSIGNAL
    input  axi_rsp_t axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic               idle_o,
    output logic [RhSlots-1:0] slot_pending_o
);

  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned Clients = 4;
  localparam int unsigned OutstandingW = 9;
  localparam int unsigned PendingW = 5;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef struct packed {
    rh_axi_id_t         id;
    logic [RhAddrW-1:0] addr;
    logic [7:0]         len;
  } ar_t;

  logic       [Clients-1:0]                                answered;
  logic                                                    head_valid;
  logic                                                    head_pop;
  rh_grant_t                                               head;
  logic                                                    grant_busy;

  logic                                                    ar_push;
  logic                                                    ar_ready;
  ar_t                                                     ar_in;
  logic                                                    ar_valid;
  ar_t                                                     ar_out;

  logic                                                    r_ready_q;
  logic                                                    r_fire;
  rh_axi_id_t                                              r_id;
  logic       [Clients-1:0][RhSlots-1:0][OutstandingW-1:0] outstanding_q;
  logic       [Clients-1:0][RhSlots-1:0]                   issue;
  logic       [Clients-1:0][RhSlots-1:0]                   retire;
  logic                                                    local_open;
  logic                                                    local_beat;
  logic                                                    local_last;
  logic       [        7:0]                                local_count_q;

  // grant stage
  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      answered[c] = rsp_valid_o[c] && rsp_o.last;
    end
  end

  rh_axi_grant #(
      .Cfg(Cfg),
      .Write(1'b0),
      .Units({4'd5, 4'd3, 4'd1, 4'd0}),
      .SlotHold(SlotHold)
  ) i_grant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .answered_i   (answered),
      .windows_i    (windows_i),
      .fault_valid_o(fault_valid_o),
      .fault_slot_o (fault_slot_o),
      .fault_unit_o (fault_unit_o),
      .head_valid_o (head_valid),
      .head_pop_i   (head_pop),
      .head_o       (head),
      .busy_o       (grant_busy)
  );

  // address issue
  assign ar_push = head_valid && head.allow;
  assign ar_in = '{
          id: '{slot: head.req.slot, client: head.client, tag: head.req.tag},
          addr: head.req.addr,
          len: head.req.len
      };

  rh_skid #(
      .T(ar_t)
  ) i_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (ar_out)
  );

  // A rejected request is answered only after every earlier burst of its client and slot has
  // returned, and it holds the queue meanwhile. AXI orders only bursts of one ID, so bursts of the
  // client under other slots may return before or after it, as at the port.
  assign local_open = head_valid && !head.allow && outstanding_q[head.client][head.req.slot] == '0;
  assign local_beat = local_open && !r_fire;
  assign local_last = local_count_q == head.req.len;
  assign head_pop   = ar_push ? ar_ready : local_beat && local_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_count_q <= '0;
    end else if (local_beat) begin
      local_count_q <= local_last ? '0 : local_count_q + 1'b1;
    end
  end

  // bursts in flight per client and slot
  assign r_fire = axi_rsp_i.r_valid && r_ready_q;
  assign r_id   = rh_axi_id_t'(axi_rsp_i.r.id);

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      for (int s = 0; s < RhSlots; s++) begin
        issue[c][s] = ar_push && ar_ready && head.client == RhClientW'(c) &&
            head.req.slot == RhSlotW'(s);
        retire[c][s] = r_fire && axi_rsp_i.r.last && r_id.client == RhClientW'(c) &&
            r_id.slot == RhSlotW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        for (int s = 0; s < RhSlots; s++) begin
          if (issue[c][s] && !retire[c][s]) begin
            outstanding_q[c][s] <= outstanding_q[c][s] + 1'b1;
          end else if (retire[c][s] && !issue[c][s]) begin
            outstanding_q[c][s] <= outstanding_q[c][s] - 1'b1;
          end
        end
      end
    end
  end

  // response to the clients
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q   <= 1'b0;
      rsp_valid_o <= '0;
      rsp_o       <= '0;
    end else begin
      r_ready_q   <= 1'b1;
      rsp_valid_o <= '0;
      if (r_fire) begin
        rsp_valid_o[r_id.client] <= 1'b1;
        rsp_o <= '{tag: r_id.tag, resp: axi_rsp_i.r.resp, last: axi_rsp_i.r.last};
      end else if (local_beat) begin
        rsp_valid_o[head.client] <= 1'b1;
        rsp_o <= '{tag: head.req.tag, resp: AxiRespSlverr, last: local_last};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      rsp_data_o <= axi_rsp_i.r.data;
    end else if (local_beat) begin
      rsp_data_o <= '0;
    end
  end

  // port
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = ar_out.id;
    axi_req_o.ar.addr  = ar_out.addr;
    axi_req_o.ar.len   = ar_out.len;
    axi_req_o.ar.size  = 3'(BeatLog2);
    axi_req_o.ar.burst = BurstIncr;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready_q;
  end

  assign idle_o = !grant_busy && !ar_valid && outstanding_q == '0 && rsp_valid_o == '0;

  // Requests per slot taken and not yet sent on AR or answered locally. A killed job completes only
  // once its count is zero, so no AR of it follows its completion and its window fault is in time.
  // The flag stays set one cycle after the count reaches zero, because the window fault of a
  // rejected request reaches rh_jobseq through two registers and its local answer can end one
  // cycle after the guard.
  logic [RhSlots-1:0][PendingW-1:0] pending_q;
  logic [RhSlots-1:0]               released_q;
  // every client buffer can take a request in the same cycle
  logic [RhSlots-1:0][         2:0] pending_take;
  // an AR and the last local beat of another request can leave in one cycle
  logic [RhSlots-1:0][         1:0] pending_send;

  always_comb begin
    pending_take = '0;
    pending_send = '0;
    for (int c = 0; c < Clients; c++) begin
      if (req_valid_i[c] && req_ready_o[c]) begin
        pending_take[req_i[c].slot] = pending_take[req_i[c].slot] + 1'b1;
      end
    end
    if (ar_valid && axi_rsp_i.ar_ready) begin
      pending_send[ar_out.id.slot] = pending_send[ar_out.id.slot] + 1'b1;
    end
    if (local_beat && local_last) begin
      pending_send[head.req.slot] = pending_send[head.req.slot] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      released_q <= '0;
    end else begin
      for (int s = 0; s < RhSlots; s++) begin
        pending_q[s]  <= pending_q[s] + PendingW'(pending_take[s]) - PendingW'(pending_send[s]);
        released_q[s] <= pending_send[s] != '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < RhSlots; s++) begin
      slot_pending_o[s] = pending_q[s] != '0 || released_q[s];
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  logic [Clients-1:0][OutstandingW:0] open_bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_bursts_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        open_bursts_q[c] <= open_bursts_q[c] + (OutstandingW + 1)'(req_valid_i[c] && req_ready_o[c])
            - (OutstandingW + 1)'(rsp_valid_o[c] && rsp_o.last);
      end
    end
  end

  for (genvar c = 0; c < Clients; c++) begin : gen_client_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o[c] && rsp_o.last |-> open_bursts_q[c] != '0)
    else $error("rh_axi_rd_mux: last beat for client %0d without an open burst", c);

    for (genvar s = 0; s < RhSlots; s++) begin : gen_slot_checks
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire[c][s] |-> outstanding_q[c][s] != '0)
      else $error("rh_axi_rd_mux: outstanding count of client %0d slot %0d underflows", c, s);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue[c][s] && !retire[c][s] |-> outstanding_q[c][s] != '1)
      else $error("rh_axi_rd_mux: outstanding count of client %0d slot %0d overflows", c, s);
    end
  end

  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.ar_valid && !axi_req_o.r_ready &&
                                               req_ready_o == '0 && rsp_valid_o == '0)
  else $error("rh_axi_rd_mux: handshake output high in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("rh_axi_rd_mux: AR changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rsp_valid_o))
  else $error("rh_axi_rd_mux: response to two clients");

  for (genvar s = 0; s < RhSlots; s++) begin : gen_pending_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      PendingW'(pending_send[s]) > PendingW'(pending_take[s]) |-> pending_q[s] >= PendingW'(pending_send[s]))
    else $error("rh_axi_rd_mux: slot %0d sends a request it never took", s);

    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[s] != '1)
    else $error("rh_axi_rd_mux: pending count of slot %0d overflows", s);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
