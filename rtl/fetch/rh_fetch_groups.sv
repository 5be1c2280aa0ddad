module rh_fetch_groups
  import rh_pkg::*;
#(
    parameter int unsigned Leaves = 32,
    parameter int unsigned Groups = 4,
    parameter int unsigned GroupW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic               cmd_valid_i,
    input  logic               cmd_ready_i,
    input  logic [RhSlotW-1:0] cmd_slot_i,
    output logic               full_o,
    output logic [ GroupW-1:0] alloc_group_o,

    input logic              issue_i,
    input logic [GroupW-1:0] issue_group_i,

    input logic              beat_valid_i,
    input logic              beat_last_i,
    input logic [       1:0] beat_resp_i,
    input logic [GroupW-1:0] beat_group_i,

    input logic [Leaves-1:0]             done_valid_i,
    input logic [Leaves-1:0][GroupW-1:0] done_group_i,

    input logic               disp_busy_i,
    input logic [RhSlotW-1:0] disp_slot_i,
    input logic [ GroupW-1:0] disp_group_i,
    input logic               ar_valid_i,
    input logic [RhSlotW-1:0] ar_slot_i,
    input logic [RhSlots-1:0] leaf_held_i,

    output logic                     rpt_valid_o,
    output rh_report_t               rpt_o,
    output logic       [RhSlots-1:0] failed_o,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic [RhSlots-1:0] killed_o,
    output logic [RhSlots-1:0] killing_o,
    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned InflightW = $clog2(RhRdBursts + 1);
  localparam int unsigned UnitFetch = 3;

  typedef struct packed {
    logic                 killed;
    logic [RhSlotW-1:0]   slot;
    logic [Leaves-1:0]    done;
    logic [InflightW-1:0] bursts;
    logic                 error;
  } group_t;

  // group table
  group_t [ Groups-1:0] group_q;
  logic   [   GroupW:0] alloc_ptr_q;
  logic   [   GroupW:0] head_ptr_q;
  group_t               head_entry;
  logic                 head_valid;
  logic                 head_ready;
  logic                 head_report;
  logic                 head_retire;
  logic                 beat_last;
  logic   [ Groups-1:0] beat_error;
  logic                 error_valid_q;
  logic   [RhSlotW-1:0] error_slot_q;
  logic   [        1:0] error_resp_q;

  assign full_o = (alloc_ptr_q - head_ptr_q) == (GroupW + 1)'(Groups);
  assign alloc_group_o = alloc_ptr_q[GroupW-1:0];
  assign head_valid = alloc_ptr_q != head_ptr_q;
  assign head_entry = group_q[head_ptr_q[GroupW-1:0]];
  assign beat_last = beat_valid_i && beat_last_i;

  // A group whose error was reported retires silently, and the head's report waits a cycle while
  // an error report holds the port.
  assign head_ready = head_valid && !head_entry.killed && head_entry.done == '1
                      && head_entry.bursts == '0;
  assign head_report = head_ready && !head_entry.error && !error_valid_q;
  assign head_retire = head_report || head_ready && head_entry.error
                       || head_valid && head_entry.killed && head_entry.bursts == '0
                       && !(disp_busy_i && disp_group_i == head_ptr_q[GroupW-1:0])
                       && !issue_i;

  // first error beat of each group
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      beat_error[g] = beat_valid_i && beat_group_i == GroupW'(g) && beat_resp_i != AxiRespOkay
                      && !group_q[g].error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q     <= '0;
      alloc_ptr_q <= '0;
      head_ptr_q  <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_q[g].bursts <= group_q[g].bursts + InflightW'(issue_i && issue_group_i == GroupW'(g))
                             - InflightW'(beat_last && beat_group_i == GroupW'(g));
        for (int unsigned i = 0; i < Leaves; i++) begin
          if (done_valid_i[i] && done_group_i[i] == GroupW'(g)) begin
            group_q[g].done[i] <= 1'b1;
          end
        end
        if (beat_error[g]) begin
          group_q[g].error <= 1'b1;
        end
        if (kill_valid_i && group_q[g].slot == kill_slot_i) begin
          group_q[g].killed <= 1'b1;
        end
      end
      if (head_retire) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (cmd_valid_i && cmd_ready_i) begin
        group_q[alloc_ptr_q[GroupW-1:0]] <= '{
            killed: killing_o[cmd_slot_i],
            slot: cmd_slot_i,
            done: '0,
            bursts: '0,
            error: 1'b0
        };
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
    end
  end

  // Error report, sent in the cycle after the beat wherever the group sits. A group killed
  // before the beat, or in the beat's cycle, is not reported.
  logic error_load;

  always_comb begin
    error_load = 1'b0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (beat_error[g] && !group_q[g].killed
          && !(kill_valid_i && group_q[g].slot == kill_slot_i)) begin
        error_load = 1'b1;
      end
    end
  end

  // A reported slot is failed until its kill, which always follows the report, and it issues no
  // further burst. The slot comes from the group entry, never from the beat's ID, because a late
  // beat of a killed job can arrive after its slot was given to a new job.
  logic [RhSlots-1:0] failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_slot_q  <= '0;
      error_resp_q  <= '0;
      failed_q      <= '0;
    end else begin
      error_valid_q <= error_load;
      if (error_load) begin
        error_slot_q <= group_q[beat_group_i].slot;
        error_resp_q <= beat_resp_i;
        failed_q[group_q[beat_group_i].slot] <= 1'b1;
      end
      if (kill_valid_i) begin
        failed_q[kill_slot_i] <= 1'b0;
      end
    end
  end

  assign failed_o = failed_q;

  always_comb begin
    rpt_valid_o  = error_valid_q || head_report;
    rpt_o        = '0;
    rpt_o.slot   = head_entry.slot;
    rpt_o.status = StatusOk;
    if (error_valid_q) begin
      rpt_o.slot   = error_slot_q;
      rpt_o.status = StatusBusError;
      rpt_o.detail = 24'({4'(UnitFetch), error_resp_q});
    end
  end

  // Kill and quiet. A killed group keeps its place and its burst count, and it retires at the head
  // once its bursts are answered, so a late beat never finds its entry taken. It holds its slot
  // from the kill on no longer, so the quiet waits neither for an older group nor for the memory.
  logic [RhSlots-1:0] slot_held;
  logic [ Groups-1:0] group_live;
  logic [ Groups-1:0] group_holds;
  logic [ GroupW-1:0] group_offset;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_offset   = GroupW'(g) - head_ptr_q[GroupW-1:0];
      group_live[g]  = {1'b0, group_offset} < alloc_ptr_q - head_ptr_q;
      group_holds[g] = group_live[g] && !group_q[g].killed;
    end
  end

  always_comb begin
    slot_held = leaf_held_i;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_holds[g]) begin
        slot_held[group_q[g].slot] = 1'b1;
      end
    end
    if (disp_busy_i) begin
      slot_held[disp_slot_i] = 1'b1;
    end
    if (ar_valid_i) begin
      slot_held[ar_slot_i] = 1'b1;
    end
  end

  rh_quiet_track u_quiet (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_valid_i (kill_valid_i),
      .kill_slot_i  (kill_slot_i),
      .held_i       (slot_held),
      .killed_o     (killed_o),
      .killing_o    (killing_o),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET

  // a killed group gets no new burst, so its count only falls
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !group_q[issue_group_i].killed)
  else $error("rh_fetch: burst issued for a killed group");

  // a slot reported quiet has no live group and nothing in any leaf
  logic [RhSlots-1:0] slot_live;

  always_comb begin
    slot_live = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_holds[g]) begin
        slot_live[group_q[g].slot] = 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet_valid_o |-> !slot_live[quiet_slot_o] && !leaf_held_i[quiet_slot_o]
    && !(ar_valid_i && ar_slot_i == quiet_slot_o))
  else $error("rh_fetch: slot %0d quiet with a live group or a leaf entry left", quiet_slot_o);

  // an error is reported only for a slot not killed before its beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_valid_q |-> !killed_o[error_slot_q])
  else $error("rh_fetch: bus error reported for killed slot %0d", error_slot_q);

  // a group with an error never reports OK
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpt_valid_o && rpt_o.status == StatusOk |-> !head_entry.error)
  else $error("rh_fetch: OK report for a group with a read error");

  // a killed group is never retired while a beat of it can still arrive
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_retire |-> head_entry.bursts == '0)
  else $error("rh_fetch: group retired with bursts in flight");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
