module rh_fetch_granule_port
  import rh_pkg::*;
#(
    parameter int unsigned Leaves = 32,
    parameter int unsigned Lanes = 4,
    parameter type granule_req_t = rh_granule_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                             req_valid_i,
    input  granule_req_t                     req_i,
    output logic         [RhWordCreditW-1:0] credit_o,

    output logic                      present_o,
    output logic         [Leaves-1:0] present_leaf_o,
    output granule_req_t              present_req_o,
    input  logic                      gnt_i,

    input  logic [Leaves-1:0][127:0] leaf_granule_i,
    output logic                     rsp_valid_o,
    output logic [     127:0]        rsp_o
);

  localparam int unsigned Entries = RhWordOtherEntries;
  localparam int unsigned EntryIdxW = $clog2(Entries);

  // At 8 lanes a refused read waits in an ordered buffer, and a new read goes behind it. Below 8
  // lanes every read is granted when presented, so nothing is buffered.
  if (Lanes == 8) begin : gen_buffer
    logic                             buffered;
    granule_req_t [      Entries-1:0] entry_q;
    logic         [    EntryIdxW-1:0] head_q;
    logic         [RhWordCreditW-1:0] count_q;
    logic         [RhWordCreditW-1:0] count_next;
    logic         [RhWordCreditW-1:0] credit_q;
    logic                             store;

    assign buffered      = count_q != '0;
    assign present_o     = buffered || req_valid_i;
    assign present_req_o = buffered ? entry_q[head_q] : req_i;
    assign store         = req_valid_i && (buffered || !gnt_i);
    assign count_next    = count_q - RhWordCreditW'(buffered && gnt_i) + RhWordCreditW'(store);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q  <= '0;
        head_q   <= '0;
        count_q  <= '0;
        credit_q <= RhWordCreditW'(Entries);
      end else begin
        count_q  <= count_next;
        credit_q <= RhWordCreditW'(Entries) - count_next;
        if (store) begin
          entry_q[EntryIdxW'(head_q+EntryIdxW'(count_q))] <= req_i;
        end
        if (buffered && gnt_i) begin
          head_q <= head_q + 1'b1;
        end
      end
    end

    assign credit_o = credit_q;

`ifndef SYNTHESIS
    // reset in the assertions reads as a synchronous use of an asynchronous net
    // verilator lint_off SYNCASYNCNET
    logic [$clog2(3*Lanes+1)-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!present_o || gnt_i) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> credit_q != '0)
    else $error("rh_fetch_granule_port: write read presented into a full buffer");

    // write_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q) < 3 * Lanes)
    else $error("rh_fetch_granule_port: write read waits %0d cycles", wait_q);
    // verilator lint_on SYNCASYNCNET
`endif
  end else begin : gen_direct
    assign present_o     = req_valid_i;
    assign present_req_o = req_i;
    assign credit_o      = RhWordCreditW'(Entries);
  end

  // Leaf of the presented read, decoded once for all leaves. A leaf field past the last leaf gives
  // no bit, so no leaf takes the read.
  assign present_leaf_o = Leaves'(1) << present_req_o.leaf;

  // Leaf pick registered in the grant cycle, granule on the port two cycles after the grant. The
  // leaves give the halves in bank order, and the halves of a granule in an odd entry are swapped
  // here, once for all leaves.
  logic [Leaves-1:0] leaf_pick_q;
  logic              read_valid_q;
  logic              parity_q;
  logic [     127:0] granule;
  logic              rsp_valid_q;
  logic [     127:0] rsp_q;

  always_comb begin
    granule = '0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      granule = granule | {128{leaf_pick_q[i]}} & leaf_granule_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_pick_q  <= '0;
      read_valid_q <= 1'b0;
      parity_q     <= 1'b0;
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
    end else begin
      leaf_pick_q  <= gnt_i ? present_leaf_o : '0;
      read_valid_q <= gnt_i;
      parity_q     <= present_req_o.granule[2];
      rsp_valid_q  <= read_valid_q;
      if (read_valid_q) begin
        rsp_q <= parity_q ? {granule[63:0], granule[127:64]} : granule;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> present_o)
  else $error("rh_fetch_granule_port: grant without a write read");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
