module rh_quiet_track
  import rh_pkg::*;
#(
    parameter  int unsigned Slots = RhSlots,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             kill_valid_i,
    input logic [SlotW-1:0] kill_slot_i,
    input logic [Slots-1:0] held_i,

    output logic [Slots-1:0] killed_o,
    output logic [Slots-1:0] killing_o,

    output logic             quiet_valid_o,
    output logic [SlotW-1:0] quiet_slot_o
);

  logic [Slots-1:0] killed_q;
  logic [Slots-1:0] kill_now;
  logic [Slots-1:0] quiet_ready;
  logic [SlotW-1:0] quiet_pick;

  always_comb begin
    kill_now = '0;
    if (kill_valid_i) begin
      kill_now[kill_slot_i] = 1'b1;
    end
  end

  assign killed_o = killed_q;
  assign killing_o = killed_q | kill_now;

  // a kill in the quiet cycle holds the quiet back one cycle, so it is never lost
  assign quiet_ready = killed_q & ~held_i & ~kill_now;

  always_comb begin
    quiet_pick = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (quiet_ready[s]) begin
        quiet_pick = SlotW'(s);
      end
    end
  end

  assign quiet_valid_o = |quiet_ready;
  assign quiet_slot_o  = quiet_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= '0;
    end else begin
      killed_q <= (killed_q & ~(quiet_valid_o ? Slots'(1) << quiet_pick : '0)) | kill_now;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_valid_o |-> killed_q[quiet_slot_o])
  else $error("rh_quiet_track: quiet for a slot that was not killed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_valid_o |-> !held_i[quiet_slot_o])
  else $error("rh_quiet_track: quiet while the slot is still held");

  logic             cleared_q;
  logic [SlotW-1:0] cleared_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q      <= 1'b0;
      cleared_slot_q <= '0;
    end else begin
      cleared_q      <= quiet_valid_o && !kill_now[quiet_slot_o];
      cleared_slot_q <= quiet_slot_o;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) cleared_q |-> !killed_q[cleared_slot_q])
  else $error("rh_quiet_track: killed flag kept after its quiet");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
