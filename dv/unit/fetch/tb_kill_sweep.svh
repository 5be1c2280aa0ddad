// kill sweep: a second kill one cycle before, in and one cycle after the quiet cycle of a first
// kill, of the same slot and of another; a reference trial gives the release cycle, and a slot is
// expected quiet in the first cycle it is killed, released and not killed again, lowest first.
// The including testbench declares kill_valid, kill_slot, quiet_valid, quiet_slot, cycle, fail(),
// sweep_active, sweep_cmd_valid and sweep_cmd, and supplies the command as sweep_command(slot).
// It also declares KillLatency, the cycles from the kill port to the unit's own kill, and
// kill_seen_valid and kill_seen_slot, the kill as the unit's quiet tracker sees it.
localparam int unsigned SweepSlot = 1;
localparam int unsigned SweepOther = 3;

typedef enum int {
  SweepIdle,
  SweepSend,
  SweepRun,
  SweepDone
} sweep_e;

sweep_e                        sweep_state = SweepIdle;
bit                            sweep_check;
int                            sweep_offset;
int unsigned                   sweep_second;
longint unsigned               sweep_release;
longint unsigned               sweep_delay;
longint unsigned               sweep_kill_cycle;
longint unsigned               sweep_end;
int unsigned                   sweep_quiets;
int unsigned                   sweep_expected;
bit                            sweep_kill_valid = 1'b0;
logic            [RhSlotW-1:0] sweep_kill_slot = '0;
bit                            main_kill_valid;
logic            [RhSlotW-1:0] main_kill_slot;
bit                            model_killed            [RhSlots];

assign kill_valid = main_kill_valid || sweep_kill_valid;
assign kill_slot  = sweep_kill_valid ? sweep_kill_slot : main_kill_slot;

always @(posedge clk_i) begin
  if (rst_ni && sweep_active) begin
    int pick;
    pick = -1;
    for (int s = 0; s < RhSlots; s++) begin
      if (pick < 0 && model_killed[s] && !(kill_seen_valid && kill_seen_slot == RhSlotW'(s))
          && (s != SweepSlot || cycle >= sweep_release)) begin
        pick = s;
      end
    end
    if (quiet_valid) sweep_quiets++;
    if (sweep_check && (quiet_valid != (pick >= 0) || quiet_valid && quiet_slot != RhSlotW'(pick)))
      fail($sformatf(
           "sweep offset %0d slot %0d: quiet %0d slot %0d in cycle %0d, expected %0d",
           sweep_offset,
           sweep_second,
           quiet_valid,
           quiet_slot,
           cycle - sweep_kill_cycle,
           pick
           ));
    if (!sweep_check && quiet_valid && sweep_release == 0) begin
      sweep_release = cycle;
    end
    if (quiet_valid) model_killed[quiet_slot] = 1'b0;
    if (kill_seen_valid) model_killed[kill_seen_slot] = 1'b1;

    case (sweep_state)
      SweepSend: begin
        sweep_cmd_valid <= 1'b1;
        if (cmd_valid_i && cmd_ready_o) begin
          sweep_cmd_valid  <= 1'b0;
          sweep_kill_valid <= 1'b1;
          sweep_kill_slot  <= RhSlotW'(SweepSlot);
          sweep_kill_cycle = cycle + 1;
          sweep_end        = cycle + 60;
          if (sweep_check) sweep_release = sweep_kill_cycle + sweep_delay;
          sweep_state <= SweepRun;
        end
      end
      SweepRun: begin
        sweep_kill_valid <= 1'b0;
        if (sweep_check && longint'(cycle) + 1 == longint'(sweep_release) + sweep_offset) begin
          sweep_kill_valid <= 1'b1;
          sweep_kill_slot  <= RhSlotW'(sweep_second);
        end
        if (cycle == sweep_end) sweep_state <= SweepDone;
      end
      default: ;
    endcase
  end
end

task automatic sweep_trial(bit check, int offset, int unsigned second);
  sweep_check    = check;
  sweep_offset   = offset;
  sweep_second   = second;
  sweep_quiets   = 0;
  sweep_expected = !check ? 1 : second == SweepSlot && offset + int'(KillLatency) <= 0 ? 1 : 2;
  if (!check) sweep_release = 0;
  sweep_cmd = sweep_command(RhSlotW'(SweepSlot));
  @(posedge clk_i);
  sweep_state = SweepSend;
  while (sweep_state != SweepDone) @(posedge clk_i);
  sweep_state = SweepIdle;
  if (sweep_quiets != sweep_expected)
    fail($sformatf(
         "sweep offset %0d slot %0d: %0d quiet pulses, expected %0d",
         offset,
         second,
         sweep_quiets,
         sweep_expected
         ));
  foreach (model_killed[s])
    if (model_killed[s]) fail($sformatf("sweep offset %0d: slot %0d never quiet", offset, s));
  if (!check) begin
    sweep_delay = sweep_release - sweep_kill_cycle;
    $display("kill sweep: slot %0d released %0d cycles after its kill", SweepSlot, sweep_delay);
  end
endtask

task automatic kill_sweep();
  foreach (model_killed[s]) model_killed[s] = 1'b0;
  sweep_active = 1'b1;
  sweep_trial(1'b0, 0, SweepSlot);
  if (sweep_delay < 2) fail("kill sweep: the slot is released too early");
  for (int offset = -1; offset <= 1; offset++) begin
    sweep_trial(1'b1, offset, SweepSlot);
    sweep_trial(1'b1, offset, SweepOther);
  end
  sweep_active = 1'b0;
endtask
