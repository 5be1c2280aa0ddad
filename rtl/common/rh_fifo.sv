module rh_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    parameter bit GatedEntries = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;
  localparam logic [CountW-1:0] Full = CountW'(Depth);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  if (Depth < 1) begin : gen_bad_depth
    $error("rh_fifo needs Depth >= 1");
  end

  function automatic logic [PtrW-1:0] next_slot(logic [PtrW-1:0] slot);
    if (slot == LastSlot) return '0;
    return slot + 1'b1;
  endfunction

  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              ready_q;
  logic              push;
  logic              pop;

  // handshakes
  assign push        = in_valid_i && ready_q;
  assign pop         = out_valid_o && out_ready_i;

  assign in_ready_o  = ready_q;
  assign out_valid_o = count_q != '0;
  assign count_o     = count_q;

  // occupancy
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // ready is a flop so that it stays low in reset and carries no path from out_ready_i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      ready_q     <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      count_q <= count_d;
      ready_q <= count_d != Full;
      if (push) begin
        write_ptr_q <= next_slot(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_slot(read_ptr_q);
      end
    end
  end

  // storage
  if (GatedEntries) begin : gen_gated
    T [Depth-1:0] storage_q;

    // entries written in place through a clock gate each, so a held entry needs no mux
    for (genvar slot = 0; slot < Depth; slot++) begin : gen_entry
      rh_gated_reg #(
          .T(T)
      ) u_entry (
          .clk_i   (clk_i),
          .enable_i(push && write_ptr_q == PtrW'(slot)),
          .data_i  (in_data_i),
          .data_o  (storage_q[slot])
      );
    end

    assign out_data_o = storage_q[read_ptr_q];
  end else begin : gen_flops
    T storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (push) begin
        storage_q[write_ptr_q] <= in_data_i;
      end
    end

    assign out_data_o = storage_q[read_ptr_q];
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q != Full)
  else $error("rh_fifo: push when full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("rh_fifo: pop when empty");

  if (2 ** CountW - 1 > Depth) begin : gen_count_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full)
    else $error("rh_fifo: count above depth");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("rh_fifo: output changed while stalled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
