module rh_rungen_slot_count
  import rh_pkg::*;
#(
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               push_i,
    input logic [RhSlotW-1:0] push_slot_i,
    input logic               pop_i,
    input logic [RhSlotW-1:0] pop_slot_i,
    input logic [RhSlots-1:0] killed_i,

    output logic [RhSlots-1:0][CountW-1:0] live_o,
    output logic [RhSlots-1:0][CountW-1:0] dead_o
);

  logic [RhSlots-1:0][CountW-1:0] live_q;
  logic [RhSlots-1:0][CountW-1:0] dead_q;
  logic [RhSlots-1:0]             push;
  logic [RhSlots-1:0]             pop;

  always_comb begin
    for (int unsigned slot = 0; slot < RhSlots; slot++) begin
      push[slot] = push_i && push_slot_i == slot[RhSlotW-1:0];
      pop[slot]  = pop_i && pop_slot_i == slot[RhSlotW-1:0];
    end
  end

  // A kill turns every entry of the slot dead, one entering in that cycle included, so the dead
  // entries of a slot are always older than its live ones and a pop takes a dead one first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      dead_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < RhSlots; slot++) begin
        if (killed_i[slot]) begin
          live_q[slot] <= '0;
          dead_q[slot] <= dead_q[slot] + live_q[slot] + CountW'(push[slot]) - CountW'(pop[slot]);
        end else if (dead_q[slot] != '0) begin
          live_q[slot] <= live_q[slot] + CountW'(push[slot]);
          dead_q[slot] <= dead_q[slot] - CountW'(pop[slot]);
        end else begin
          live_q[slot] <= live_q[slot] + CountW'(push[slot]) - CountW'(pop[slot]);
        end
      end
    end
  end

  assign live_o = live_q;
  assign dead_o = dead_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  for (genvar slot = 0; slot < RhSlots; slot++) begin : gen_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop[slot] |-> live_q[slot] != '0 || dead_q[slot] != '0)
    else $error("rh_rungen_slot_count: pop of slot %0d with nothing counted", slot);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(live_q[slot]) + 32'(dead_q[slot]) <= Depth)
    else $error("rh_rungen_slot_count: slot %0d counts more entries than the queue holds", slot);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
