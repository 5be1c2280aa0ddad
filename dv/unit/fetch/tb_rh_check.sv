module tb_rh_check;
  import rh_pkg::*;

  parameter int unsigned Lanes = 4;
  parameter int unsigned Seed = 3;

  localparam rh_cfg_t Cfg = '{fan_in: 8, lanes: Lanes, max_key: 40};

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  logic                             cmd_valid_i;
  logic                             cmd_ready_o;
  rh_check_cmd_t                    cmd_i;
  logic                             chk_valid_i;
  logic                             chk_ready_o;
  logic               [RhSlotW-1:0] chk_slot_i;
  logic               [  Lanes-1:0] chk_mask_i;
  rh_joined_t         [  Lanes-1:0] chk_recs_i;
  logic                             chk_last_i;
  logic                             rpt_valid_o;
  rh_extract_report_t               rpt_o;
  logic                             kill_valid_i;
  logic               [RhSlotW-1:0] kill_slot_i;
  logic                             quiet_valid_o;
  logic               [RhSlotW-1:0] quiet_slot_o;

  rh_check #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .chk_valid_i  (chk_valid_i),
      .chk_ready_o  (chk_ready_o),
      .chk_slot_i   (chk_slot_i),
      .chk_mask_i   (chk_mask_i),
      .chk_recs_i   (chk_recs_i),
      .chk_last_i   (chk_last_i),
      .rpt_valid_o  (rpt_valid_o),
      .rpt_o        (rpt_o),
      .kill_valid_i (kill_valid_i),
      .kill_slot_i  (kill_slot_i),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );

  typedef enum int unsigned {
    CaseGood,
    CaseDuplicate,
    CaseSwap,
    CaseBadCount,
    CaseDisabled,
    CaseEqualKeys,
    CaseKill
  } case_e;

  int unsigned errors = 0;
  int unsigned reports_seen = 0;
  int unsigned quiets_seen = 0;
  rh_extract_report_t last_report;

  int unsigned report_cycle = 0;
  int unsigned accept_cycle = 0;
  int unsigned blocks_taken = 0;
  int unsigned cmds_taken = 0;

  always @(posedge clk_i) begin
    if (rst_ni && rpt_valid_o) begin
      reports_seen++;
      last_report  = rpt_o;
      report_cycle = cycle;
    end
    if (rst_ni && quiet_valid_o) quiets_seen++;
    if (rst_ni && chk_valid_i && chk_ready_o) begin
      accept_cycle = cycle;
      blocks_taken++;
    end
    if (rst_ni && cmd_valid_i && cmd_ready_o) cmds_taken++;
  end

  // every kill leaves one quiet owed for its slot, and a quiet never shares a cycle with a kill
  // of its own slot, because that kill would then go unanswered
  int unsigned cycle = 0;
  int unsigned kill_cycle = 0;
  int unsigned quiet_cycle = 0;
  bit          quiet_owed      [RhSlots];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (quiet_valid_o) begin
        if (kill_valid_i && kill_slot_i == quiet_slot_o) begin
          $display("FAIL quiet of slot %0d in the cycle of its kill", quiet_slot_o);
          errors++;
        end
        if (!quiet_owed[quiet_slot_o]) begin
          $display("FAIL quiet of slot %0d without a kill", quiet_slot_o);
          errors++;
        end
        quiet_owed[quiet_slot_o] = 1'b0;
        quiet_cycle = cycle;
      end
      if (kill_valid_i) begin
        quiet_owed[kill_slot_i] = 1'b1;
        kill_cycle = cycle;
      end
    end
    cycle++;
  end

  // sorted records; a few distinct key values make equal keys common
  task automatic make_records(ref rh_joined_t recs[$], input int unsigned count,
                              input int unsigned key_len);
    recs.delete();
    for (int unsigned k = 0; k < count; k++) begin
      rh_joined_t r;
      r       = '0;
      r.index = 32'($urandom);
      for (int unsigned b = 0; b < key_len; b++) r.key[RhKeyW-1-8*b-:8] = 8'($urandom_range(0, 2));
      recs.push_back(r);
    end
    for (int unsigned i = 1; i < recs.size(); i++) begin
      for (
          int unsigned j = i;
          j > 0 && {recs[j].key, recs[j].index} < {recs[j-1].key, recs[j-1].index};
          j--
      ) begin
        rh_joined_t t;
        t = recs[j];
        recs[j] = recs[j-1];
        recs[j-1] = t;
      end
    end
  endtask

  // expected detail bits from the records as sent
  function automatic logic [2:0] model_detail(rh_joined_t recs[$], rh_check_cmd_t cmd);
    logic [ 2:0] detail;
    logic [31:0] sum;
    detail = '0;
    sum    = '0;
    for (int unsigned k = 0; k < recs.size(); k++) begin
      sum += recs[k].index ^ (recs[k].index << 11);
      if (k > 0 && {recs[k].key, recs[k].index} <= {recs[k-1].key, recs[k-1].index})
        detail[0] = 1'b1;
    end
    if (32'(recs.size()) != cmd.count) detail[1] = 1'b1;
    if (sum != cmd.checksum) detail[2] = 1'b1;
    return detail;
  endfunction

  task automatic send_stream(rh_joined_t recs[$], int unsigned slot, int kill_at);
    int unsigned k;
    int unsigned blocks;
    int unsigned gap;
    bit          done;
    k      = 0;
    blocks = 0;
    done   = 1'b0;
    while (!done) begin
      logic [Lanes-1:0] mask;
      rh_joined_t [Lanes-1:0] lanes;
      bit last;
      mask  = '0;
      lanes = '0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (k < recs.size() && $urandom_range(0, 5) != 0) begin
          mask[l]  = 1'b1;
          lanes[l] = recs[k];
          k++;
        end
      end
      last = k == recs.size() && $urandom_range(0, 1) == 0;
      chk_valid_i <= 1'b1;
      chk_slot_i  <= RhSlotW'(slot);
      chk_mask_i  <= mask;
      chk_recs_i  <= lanes;
      chk_last_i  <= last;
      @(posedge clk_i);
      while (!chk_ready_o) @(posedge clk_i);
      blocks++;
      if (kill_at >= 0 && blocks == kill_at) begin
        chk_valid_i  <= 1'b0;
        kill_valid_i <= 1'b1;
        kill_slot_i  <= RhSlotW'(slot);
        @(posedge clk_i);
        kill_valid_i <= 1'b0;
        return;
      end
      done = last;
      gap  = $urandom_range(0, 2);
      // valid drops only when no block follows at once
      if (gap != 0 || done) chk_valid_i <= 1'b0;
      for (int unsigned w = 0; w < gap && !done; w++) @(posedge clk_i);
    end
  endtask

  task automatic run_case(case_e kind);
    rh_joined_t    recs[$];
    rh_check_cmd_t cmd;
    logic [31:0]   sum;
    logic [2:0]    want;
    int unsigned   reports_before;
    int unsigned   key_len;
    key_len = $urandom_range(1, 40);
    make_records(recs, $urandom_range(3, 40), kind == CaseEqualKeys ? 0 : key_len);
    sum = '0;
    foreach (recs[k]) sum += recs[k].index ^ (recs[k].index << 11);
    cmd          = '0;
    cmd.slot     = RhSlotW'($urandom_range(0, RhSlots - 1));
    cmd.enable   = kind != CaseDisabled;
    cmd.count    = RhCountW'(recs.size()) + (kind == CaseBadCount ? 1 : 0);
    cmd.checksum = sum;
    cmd.key_len  = 6'(key_len);

    // corruptions are applied after the command was formed from the clean stream
    case (kind)
      CaseDuplicate: recs.insert(recs.size() / 2, recs[recs.size()/2]);
      CaseSwap: begin
        int unsigned i;
        i = 0;
        while (i + 1 < recs.size() && recs[i].key == recs[i+1].key) i++;
        if (i + 1 < recs.size()) begin
          rh_joined_t t;
          t = recs[i];
          recs[i] = recs[i+1];
          recs[i+1] = t;
        end
      end
      CaseDisabled: begin
        rh_joined_t t;
        t = recs[0];
        recs[0] = recs[recs.size()-1];
        recs[recs.size()-1] = t;
        recs.push_back(recs[0]);
      end
      default: ;
    endcase
    want = model_detail(recs, cmd);

    reports_before = reports_seen;
    cmd_valid_i <= 1'b1;
    cmd_i       <= cmd;
    @(posedge clk_i);
    while (!cmd_ready_o) @(posedge clk_i);
    cmd_valid_i <= 1'b0;
    if (kind == CaseKill) begin
      int unsigned quiets;
      quiets = quiets_seen;
      send_stream(recs, cmd.slot, 1);
      repeat (20) @(posedge clk_i);
      if (quiets_seen != quiets + 1) begin
        $display("FAIL kill: %0d quiet pulses", quiets_seen - quiets);
        errors++;
      end
      if (reports_seen != reports_before) begin
        $display("FAIL kill: a report was sent for the killed slot");
        errors++;
      end
      return;
    end
    send_stream(recs, cmd.slot, -1);
    for (int unsigned w = 0; w < 50 && reports_seen == reports_before; w++) @(posedge clk_i);
    if (reports_seen != reports_before + 1) begin
      $display("FAIL case %s: %0d reports", kind.name(), reports_seen - reports_before);
      errors++;
      return;
    end
    if (last_report.count != RhCountW'(recs.size()) || last_report.slot != cmd.slot) begin
      $display("FAIL case %s: count %0d, expected %0d", kind.name(), last_report.count,
               recs.size());
      errors++;
    end
    if (!cmd.enable || want == '0) begin
      if (last_report.status != StatusOk) begin
        $display("FAIL case %s: status %h, expected OK", kind.name(), last_report.status);
        errors++;
      end
    end else if (last_report.status != StatusCheckError || last_report.detail != 24'(want)) begin
      $display("FAIL case %s: status %h detail %b, expected detail %b", kind.name(),
               last_report.status, last_report.detail, want);
      errors++;
    end
    if (kind == CaseDuplicate && want != 3'b111 || kind == CaseSwap && want != 3'b001) begin
      $display("FAIL case %s: the corruption did not give the intended detail %b", kind.name(),
               want);
      errors++;
    end
  endtask

  // a second kill lands offset cycles from the quiet of the first one; the probe run has none
  task automatic run_quiet_kill(int unsigned slot, int unsigned other_slot, int offset, bit probe,
                                inout int unsigned delay);
    rh_joined_t    recs[$];
    rh_check_cmd_t cmd;
    make_records(recs, 3 * Lanes, 8);
    cmd       = '0;
    cmd.slot  = RhSlotW'(slot);
    cmd.count = RhCountW'(recs.size());
    cmd_valid_i <= 1'b1;
    cmd_i       <= cmd;
    @(posedge clk_i);
    while (!cmd_ready_o) @(posedge clk_i);
    cmd_valid_i <= 1'b0;

    chk_valid_i <= 1'b1;
    chk_slot_i  <= RhSlotW'(slot);
    chk_mask_i  <= '1;
    chk_last_i  <= 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) chk_recs_i[l] <= recs[l];
    @(posedge clk_i);
    while (!chk_ready_o) @(posedge clk_i);
    chk_valid_i  <= 1'b0;
    kill_valid_i <= 1'b1;
    kill_slot_i  <= RhSlotW'(slot);
    @(posedge clk_i);
    kill_valid_i <= 1'b0;
    if (probe) begin
      for (int unsigned w = 0; w < 40 && quiet_owed[slot]; w++) @(posedge clk_i);
      delay = quiet_cycle - kill_cycle;
      if (quiet_owed[slot] || delay < 2) begin
        $display("FAIL quiet probe: no quiet two or more cycles after the kill");
        errors++;
      end
    end else begin
      repeat (int'(delay) + offset - 1) @(posedge clk_i);
      kill_valid_i <= 1'b1;
      kill_slot_i  <= RhSlotW'(other_slot);
      @(posedge clk_i);
      kill_valid_i <= 1'b0;
    end
    repeat (30) @(posedge clk_i);
    for (int unsigned s = 0; s < RhSlots; s++) begin
      if (quiet_owed[s]) begin
        $display("FAIL kill of slot %0d at offset %0d from the quiet never answered", s, offset);
        errors++;
      end
    end
  endtask

  // kills are driven at the falling edge so that they land in a chosen cycle number
  task automatic kill_in_cycle(int unsigned slot, int unsigned at);
    while (cycle < at) @(negedge clk_i);
    if (cycle != at) begin
      $display("FAIL kill planned for cycle %0d, now at %0d", at, cycle);
      errors++;
    end
    kill_valid_i = 1'b1;
    kill_slot_i  = RhSlotW'(slot);
    @(negedge clk_i);
    kill_valid_i = 1'b0;
  endtask

  // one job of a single full block that is also the last, driven and ended at falling edges
  task automatic send_job(rh_check_cmd_t cmd, rh_joined_t recs[$]);
    int unsigned taken;
    taken       = cmds_taken;
    cmd_valid_i = 1'b1;
    cmd_i       = cmd;
    do @(negedge clk_i); while (cmds_taken == taken);
    cmd_valid_i = 1'b0;
    taken       = blocks_taken;
    chk_valid_i = 1'b1;
    chk_slot_i  = cmd.slot;
    chk_mask_i  = '1;
    chk_last_i  = 1'b1;
    for (int unsigned l = 0; l < Lanes; l++) chk_recs_i[l] = recs[l];
    do @(negedge clk_i); while (blocks_taken == taken);
    chk_valid_i = 1'b0;
  endtask

  // a kill lands offset cycles from the report cycle; with second set, another kill of the slot
  // lands quiet_offset cycles from the quiet that the first kill gets on its own (lag cycles
  // after it, measured by the run without a second kill)
  task automatic run_report_kill(int unsigned slot, int offset, bit second, int quiet_offset,
                                 int unsigned delay, inout int unsigned lag);
    rh_joined_t    recs[$];
    rh_check_cmd_t cmd;
    int unsigned   reports_before;
    int unsigned   quiets_before;
    int unsigned   kill_at;
    int unsigned   quiets_want;
    logic [31:0]   sum;
    make_records(recs, Lanes, 8);
    sum = '0;
    foreach (recs[k]) sum += recs[k].index ^ (recs[k].index << 11);
    cmd            = '0;
    cmd.slot       = RhSlotW'(slot);
    cmd.enable     = 1'b1;
    cmd.count      = RhCountW'(recs.size());
    cmd.checksum   = sum;
    cmd.key_len    = 6'd8;
    reports_before = reports_seen;
    quiets_before  = quiets_seen;

    send_job(cmd, recs);
    kill_at = accept_cycle + delay + 32'(offset);
    kill_in_cycle(slot, kill_at);
    quiets_want = 1;
    if (second) begin
      kill_in_cycle(slot, kill_at + lag + 32'(quiet_offset));
      if (quiet_offset > 0) quiets_want = 2;
    end
    for (int unsigned w = 0; w < 40 && quiet_owed[slot]; w++) @(negedge clk_i);
    if (!second) lag = quiet_cycle - kill_at;
    repeat (10) @(negedge clk_i);

    // the report stands only when the kill came after the report cycle
    if (offset > 0) begin
      if (reports_seen != reports_before + 1) begin
        $display("FAIL kill %0d cycles after the report: %0d reports", offset,
                 reports_seen - reports_before);
        errors++;
      end else if (last_report.slot != cmd.slot || last_report.status != StatusOk ||
                   last_report.count != cmd.count || last_report.checksum != cmd.checksum) begin
        $display("FAIL kill %0d cycles after the report: wrong report", offset);
        errors++;
      end
    end else if (reports_seen != reports_before) begin
      $display("FAIL kill %0d cycles from the report: the killed job was reported", offset);
      errors++;
    end
    if (quiets_seen != quiets_before + quiets_want) begin
      $display("FAIL kill %0d cycles from the report, second kill %0d from the quiet: %0d quiets",
               offset, quiet_offset, quiets_seen - quiets_before);
      errors++;
    end
    for (int unsigned s = 0; s < RhSlots; s++) begin
      if (quiet_owed[s]) begin
        $display("FAIL kill %0d cycles from the report: kill of slot %0d never answered", offset,
                 s);
        errors++;
      end
    end
  endtask

  initial begin
    repeat (200000) @(posedge clk_i);
    $fatal(1, "FAIL tb_rh_check: watchdog");
  end

  initial begin
    void'($urandom(Seed));
    cmd_valid_i  = 1'b0;
    cmd_i        = '0;
    chk_valid_i  = 1'b0;
    chk_slot_i   = '0;
    chk_mask_i   = '0;
    chk_recs_i   = '0;
    chk_last_i   = 1'b0;
    kill_valid_i = 1'b0;
    kill_slot_i  = '0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    for (int unsigned round = 0; round < 20; round++) begin
      for (int unsigned kind = 0; kind <= CaseKill; kind++) begin
        run_case(case_e'(kind));
      end
    end

    // kill of the same slot and of another one around the quiet cycle
    begin
      int unsigned delay;
      delay = 0;
      run_quiet_kill(1, 1, 0, 1'b1, delay);
      for (int offset = -1; offset <= 1; offset++) begin
        run_quiet_kill(1, 1, offset, 1'b0, delay);
        run_quiet_kill(1, 2, offset, 1'b0, delay);
      end
    end

    // kill swept over the report cycle, then a second kill around the quiet that follows
    begin
      rh_joined_t    recs[$];
      rh_check_cmd_t cmd;
      int unsigned   delay;
      int unsigned   lag;
      int unsigned   reports_before;
      make_records(recs, Lanes, 8);
      cmd            = '0;
      cmd.slot       = RhSlotW'(2);
      cmd.count      = RhCountW'(recs.size());
      reports_before = reports_seen;
      @(negedge clk_i);
      send_job(cmd, recs);
      repeat (20) @(negedge clk_i);
      delay = report_cycle - accept_cycle;
      if (reports_seen != reports_before + 1 || delay == 0) begin
        $display("FAIL report probe: no report after the last block");
        errors++;
      end
      for (int offset = -2; offset <= 2; offset++) begin
        lag = 0;
        run_report_kill(3, offset, 1'b0, 0, delay, lag);
        for (int quiet_offset = -1; quiet_offset <= 1; quiet_offset++) begin
          // with the quiet one cycle after the kill, the cycle before it is the first kill
          if (int'(lag) + quiet_offset >= 1) begin
            run_report_kill(3, offset, 1'b1, quiet_offset, delay, lag);
          end
        end
        @(posedge clk_i);
        run_case(CaseGood);
      end
    end

    if (errors != 0) $fatal(1, "FAIL tb_rh_check: %0d errors", errors);
    $display("PASS tb_rh_check lanes %0d: %0d reports, %0d quiet pulses", Lanes, reports_seen,
             quiets_seen);
    $finish;
  end

endmodule
