module rh_axi_grant
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter bit Write = 1'b0,
    parameter logic [3:0][3:0] Units = '0,
    parameter logic [3:0] SlotHold = '1,
    parameter int unsigned QueueDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [3:0] req_valid_i,
    output logic        [3:0] req_ready_o,
    input  rh_mem_req_t [3:0] req_i,
    input  logic        [3:0] answered_i,

    input rh_slot_windows_t [RhSlots-1:0] windows_i,

    output logic               fault_valid_o,
    output logic [RhSlotW-1:0] fault_slot_o,
    output logic [        3:0] fault_unit_o,

    output logic      head_valid_o,
    input  logic      head_pop_i,
    output rh_grant_t head_o,

    output logic busy_o
);

  localparam int unsigned Clients = 4;
  localparam int unsigned ReservedW = $clog2(QueueDepth + 1);
  localparam int unsigned OpenW = 9;

  logic                                     room_q;
  logic        [ReservedW-1:0]              reserved_q;
  logic        [ReservedW-1:0]              reserved_d;
  logic        [  Clients-1:0]              arb_req;
  logic        [  Clients-1:0]              arb_gnt;
  logic        [RhClientW-1:0]              arb_idx;
  logic                                     arb_valid;
  logic        [  Clients-1:0][  OpenW-1:0] open_q;
  logic        [  Clients-1:0][RhSlotW-1:0] open_slot_q;
  logic        [  Clients-1:0]              slot_ok;

  logic        [  Clients-1:0]              buffer_valid;
  rh_mem_req_t [  Clients-1:0]              buffer_req;

  logic                                     guard_valid;
  rh_grant_t                                guard_entry;
  logic                                     queue_ready;
  logic        [ReservedW-1:0]              queue_count;

  // client buffers
  for (genvar c = 0; c < Clients; c++) begin : gen_client
    rh_skid #(
        .T(rh_mem_req_t)
    ) i_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (req_valid_i[c]),
        .in_ready_o (req_ready_o[c]),
        .in_data_i  (req_i[c]),
        .out_valid_o(buffer_valid[c]),
        .out_ready_i(arb_gnt[c]),
        .out_data_o (buffer_req[c])
    );
  end

  // arbitration, only while the queue has room for every granted request
  assign arb_req = room_q ? buffer_valid & slot_ok : '0;

  rh_rr_arb #(
      .N(Clients)
  ) i_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (arb_req),
      .take_i (arb_valid),
      .gnt_o  (arb_gnt),
      .idx_o  (arb_idx),
      .valid_o(arb_valid)
  );

  // A held client changes slot only when all its bursts are answered. The slot is part of the
  // AXI ID, so bursts of one client and tag under two slots could otherwise return out of order.
  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      slot_ok[c] = !SlotHold[c] || open_q[c] == '0 || buffer_req[c].slot == open_slot_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      open_slot_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        open_q[c] <= open_q[c] + OpenW'(arb_gnt[c]) - OpenW'(answered_i[c]);
        if (arb_gnt[c]) begin
          open_slot_q[c] <= buffer_req[c].slot;
        end
      end
    end
  end

  // window check, fed by the granted head
  rh_axi_guard #(
      .Cfg  (Cfg),
      .Write(Write)
  ) i_guard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (arb_valid),
      .in_client_i (arb_idx),
      .in_req_i    (buffer_req[arb_idx]),
      .windows_i   (windows_i),
      .out_valid_o (guard_valid),
      .out_client_o(guard_entry.client),
      .out_req_o   (guard_entry.req),
      .out_allow_o (guard_entry.allow)
  );

  // fault report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o <= 1'b0;
      fault_slot_o  <= '0;
      fault_unit_o  <= '0;
    end else begin
      fault_valid_o <= guard_valid && !guard_entry.allow;
      if (guard_valid && !guard_entry.allow) begin
        fault_slot_o <= guard_entry.req.slot;
        fault_unit_o <= Units[guard_entry.client];
      end
    end
  end

  // grant order queue, rejected requests included
  rh_fifo #(
      .T    (rh_grant_t),
      .Depth(QueueDepth)
  ) i_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (guard_valid),
      .in_ready_o (queue_ready),
      .in_data_i  (guard_entry),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_pop_i),
      .out_data_o (head_o),
      .count_o    (queue_count)
  );

  // requests from grant to queue exit
  always_comb begin
    reserved_d = reserved_q;
    if (arb_valid && !head_pop_i) begin
      reserved_d = reserved_q + 1'b1;
    end else if (head_pop_i && !arb_valid) begin
      reserved_d = reserved_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      room_q     <= 1'b0;
    end else begin
      reserved_q <= reserved_d;
      room_q     <= reserved_d != ReservedW'(QueueDepth);
    end
  end

  assign busy_o = reserved_q != '0 || buffer_valid != '0;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  for (genvar c = 0; c < Clients; c++) begin : gen_client_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) answered_i[c] |-> open_q[c] != '0)
    else $error("rh_axi_grant: open count of client %0d underflows", c);

    if (SlotHold[c]) begin : gen_hold_check
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        arb_gnt[c] && open_q[c] != '0 |-> buffer_req[c].slot == open_slot_q[c])
      else $error("rh_axi_grant: client %0d granted another slot with bursts open", c);
    end
  end

  assert property (@(posedge clk_i) !rst_ni |-> req_ready_o == '0 && !head_valid_o &&
                                               !fault_valid_o)
  else $error("rh_axi_grant: output high in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[0] |-> req_i[0].slot == '0)
  else $error("rh_axi_grant: host request with a slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_gnt))
  else $error("rh_axi_grant: two buffer heads granted in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (arb_gnt & ~buffer_valid) == '0)
  else $error("rh_axi_grant: grant of an empty client buffer");

  for (genvar c = 0; c < Clients; c++) begin : gen_request_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[c] && !req_ready_o[c] |=> req_valid_i[c] && $stable(
        req_i[c]
    ))
    else $error("rh_axi_grant: client %0d withdrew or changed a request before it was taken", c);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_valid |-> queue_ready)
  else $error("rh_axi_grant: queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop_i |-> head_valid_o)
  else $error("rh_axi_grant: pop of an empty queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop_i |-> reserved_q != '0)
  else $error("rh_axi_grant: reserved count underflows");

  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= reserved_q)
  else $error("rh_axi_grant: queue holds more than was granted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q <= ReservedW'(QueueDepth))
  else $error("rh_axi_grant: reserved count above the queue depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_valid |-> guard_entry.allow ||
                                                          guard_entry.client != '0)
  else $error("rh_axi_grant: host request rejected");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
