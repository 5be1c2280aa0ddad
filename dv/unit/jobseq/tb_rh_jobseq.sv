module tb_rh_jobseq;
  import rh_pkg::*;
  import tb_rh_jobseq_model::*;

  parameter int unsigned FanIn = 32;
  parameter int unsigned Lanes = 4;
  parameter int unsigned MaxKey = 40;
  parameter int unsigned RandomJobs = 160;

  localparam rh_cfg_t Cfg = '{fan_in: FanIn, lanes: Lanes, max_key: MaxKey};
  localparam int unsigned Units = 8;
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam logic [31:0] SeedBase = 32'h6a0b_5eed;

  // quiet numbering
  localparam int unsigned UnitExtract = 0;
  localparam int unsigned UnitRungen = 1;
  localparam int unsigned UnitFetch = 2;
  localparam int unsigned UnitMtree = 3;
  localparam int unsigned UnitTiebreak = 4;
  localparam int unsigned UnitWrite = 5;
  localparam int unsigned UnitCheck = 6;
  localparam int unsigned UnitGather = 7;

  typedef struct {
    longint unsigned due;
    int job_id;
    int group;
    logic [RhSlotW-1:0] slot;
    logic [7:0] status;
    logic [23:0] detail;
    logic [31:0] count;
    logic [31:0] checksum;
  } item_t;

  typedef struct {
    longint unsigned due;
    logic [RhSlotW-1:0] slot;
  } quiet_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;
  int known_issues;

  // dut ports
  logic desc_valid;
  logic desc_ready;
  rh_desc_t desc;
  logic slot_free;
  rh_global_t global_settings;
  logic cpl_valid;
  logic cpl_ready;
  rh_cpl_t cpl;
  logic abort_valid;
  logic [31:0] abort_tag;
  logic abort_miss;
  logic [RhSlots-1:0] slots_busy;
  rh_slot_windows_t [RhSlots-1:0] windows;
  logic [RhSlots-1:0][5:0] slot_key_len;
  logic [RhSlots-1:0][1:0] slot_rec_code;
  logic extract_cmd_valid;
  logic extract_cmd_ready;
  rh_extract_cmd_t extract_cmd;
  logic rungen_cmd_valid;
  logic rungen_cmd_ready;
  rh_rungen_cmd_t rungen_cmd;
  logic fetch_cmd_valid;
  logic fetch_cmd_ready;
  rh_group_cmd_t fetch_cmd;
  logic write_cmd_valid;
  logic write_cmd_ready;
  rh_group_cmd_t write_cmd;
  logic check_cmd_valid;
  logic check_cmd_ready;
  rh_check_cmd_t check_cmd;
  logic gather_cmd_valid;
  logic gather_cmd_ready;
  rh_gather_cmd_t gather_cmd;
  logic extract_rpt_valid;
  rh_extract_report_t extract_rpt;
  logic rungen_rpt_valid;
  rh_report_t rungen_rpt;
  logic fetch_rpt_valid;
  rh_report_t fetch_rpt;
  logic write_rpt_valid;
  rh_report_t write_rpt;
  logic gather_rpt_valid;
  rh_report_t gather_rpt;
  logic check_rpt_valid;
  rh_extract_report_t check_rpt;
  logic [1:0] fault_valid;
  logic [1:0][RhSlotW-1:0] fault_slot;
  logic [1:0][3:0] fault_unit;
  logic kill_valid;
  logic [RhSlotW-1:0] kill_slot;
  logic [Units-1:0] quiet_valid;
  logic [Units-1:0][RhSlotW-1:0] quiet_slot;
  logic [RhSlots-1:0] rd_pending;

  rh_jobseq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_i             (desc),
      .slot_free_o        (slot_free),
      .global_i           (global_settings),
      .cpl_valid_o        (cpl_valid),
      .cpl_ready_i        (cpl_ready),
      .cpl_o              (cpl),
      .abort_valid_i      (abort_valid),
      .abort_tag_i        (abort_tag),
      .abort_miss_o       (abort_miss),
      .slots_busy_o       (slots_busy),
      .windows_o          (windows),
      .slot_key_len_o     (slot_key_len),
      .slot_rec_code_o    (slot_rec_code),
      .extract_cmd_valid_o(extract_cmd_valid),
      .extract_cmd_ready_i(extract_cmd_ready),
      .extract_cmd_o      (extract_cmd),
      .rungen_cmd_valid_o (rungen_cmd_valid),
      .rungen_cmd_ready_i (rungen_cmd_ready),
      .rungen_cmd_o       (rungen_cmd),
      .fetch_cmd_valid_o  (fetch_cmd_valid),
      .fetch_cmd_ready_i  (fetch_cmd_ready),
      .fetch_cmd_o        (fetch_cmd),
      .write_cmd_valid_o  (write_cmd_valid),
      .write_cmd_ready_i  (write_cmd_ready),
      .write_cmd_o        (write_cmd),
      .check_cmd_valid_o  (check_cmd_valid),
      .check_cmd_ready_i  (check_cmd_ready),
      .check_cmd_o        (check_cmd),
      .gather_cmd_valid_o (gather_cmd_valid),
      .gather_cmd_ready_i (gather_cmd_ready),
      .gather_cmd_o       (gather_cmd),
      .extract_rpt_valid_i(extract_rpt_valid),
      .extract_rpt_i      (extract_rpt),
      .rungen_rpt_valid_i (rungen_rpt_valid),
      .rungen_rpt_i       (rungen_rpt),
      .fetch_rpt_valid_i  (fetch_rpt_valid),
      .fetch_rpt_i        (fetch_rpt),
      .write_rpt_valid_i  (write_rpt_valid),
      .write_rpt_i        (write_rpt),
      .gather_rpt_valid_i (gather_rpt_valid),
      .gather_rpt_i       (gather_rpt),
      .check_rpt_valid_i  (check_rpt_valid),
      .check_rpt_i        (check_rpt),
      .fault_valid_i      (fault_valid),
      .fault_slot_i       (fault_slot),
      .fault_unit_i       (fault_unit),
      .kill_valid_o       (kill_valid),
      .kill_slot_o        (kill_slot),
      .quiet_valid_i      (quiet_valid),
      .quiet_slot_i       (quiet_slot),
      .rd_pending_i       (rd_pending)
  );

  logic [7:0] write_group_q;

  // testbench state
  job_c jobs[$];
  job_c submit_q[$];
  job_c slot_job[RhSlots];
  job_c pending_accept;
  item_t pending[Units][$];
  quiet_t quiets[Units][$];
  int unsigned ready_percent[Units];
  int unsigned delay_max[Units];
  bit hold[Units];
  int unsigned quiet_delay_max;
  int unsigned cpl_ready_percent;
  bit cpl_ready_forced;
  bit cpl_ready_force_value;
  bit global_toggle;
  int global_held_cycles;
  logic [RhSlots-1:0] busy_prev;
  bit commit_pending;

  // Read requests of a killed slot still in the read multiplexer. Every other kill keeps them past
  // its last quiet, so that the completion must wait for them.
  longint unsigned pending_until[RhSlots];
  longint unsigned pending_last_high[RhSlots];
  bit pending_seen[RhSlots];
  int unsigned pending_gated = 0;
  rh_cpl_t commit_cpl;
  longint unsigned commit_cycle;
  bit abort_pending;
  logic [31:0] abort_pending_tag;
  longint unsigned abort_cycle;
  int last_front_seq;
  int last_rungen_seq;
  int next_id;
  int completions;
  int misses;
  int kills;
  int status_seen[256];
  int max_busy;
  logic [31:0] rng;

  // scheduled stimulus from the test sequence
  bit abort_request;
  logic [31:0] abort_request_tag;
  bit fault_request[2];
  logic [RhSlotW-1:0] fault_request_slot[2];
  logic [3:0] fault_request_unit[2];

  function automatic int unsigned random_below(int unsigned limit);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return limit == 0 ? 0 : rng % limit;
  endfunction

  function automatic string group_text(rh_group_cmd_t command);
    return $sformatf(
        "slot %0d src %h log2 %0d runs %0d last %0d total %0d rec %0d key %0d final %0d dst %h",
        command.slot,
        command.src_base,
        command.run_log2,
        command.runs,
        command.last_count,
        command.total,
        command.rec_code,
        command.key_len,
        command.final_pass,
        command.dst_base
    );
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR [cycle %0d] %s", cycle, message);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // jobs
  function automatic job_c find_in_flight(logic [31:0] tag, longint unsigned at);
    job_c found;
    found = null;
    foreach (jobs[i]) begin
      if (jobs[i].accepted && jobs[i].accept_cycle < at && !jobs[i].committed
          && jobs[i].desc.tag == tag) begin
        if (found == null || jobs[i].seq < found.seq) begin
          found = jobs[i];
        end
      end
    end
    return found;
  endfunction

  // the cause that takes effect first wins, an error beats an abort taking
  // effect in the same cycle, and a window fault replaces a bus error
  function automatic void add_cause(job_c job, longint unsigned effect, logic [7:0] status,
                                    logic [23:0] detail, bit is_abort);
    bit replace;
    if (!job.cause_set) begin
      replace = 1'b1;
    end else if (effect < job.cause_cycle) begin
      replace = !(status == StatusBusError && job.cause_status == StatusWindowFault);
    end else if (effect == job.cause_cycle) begin
      replace = (job.cause_abort && !is_abort)
          || (status == StatusWindowFault && job.cause_status == StatusBusError);
    end else begin
      replace = status == StatusWindowFault && job.cause_status == StatusBusError;
    end
    if (!job.cause_set || effect < job.cause_cycle) job.cause_cycle = effect;
    job.cause_set = 1'b1;
    if (replace) begin
      job.cause_status = status;
      job.cause_detail = detail;
      job.cause_abort  = is_abort;
    end
  endfunction

  function automatic bit after_cause(job_c job);
    return job.cause_set && cycle > job.cause_cycle;
  endfunction

  function automatic void schedule(int unsigned unit, job_c job, int group, logic [7:0] status,
                                   logic [23:0] detail, logic [31:0] count, logic [31:0] checksum);
    item_t item;
    longint unsigned due;
    due = cycle + 1 + random_below(delay_max[unit] + 1);
    if (pending[unit].size() != 0 && pending[unit][$].due > due) begin
      due = pending[unit][$].due;
    end
    item.due = due;
    item.job_id = job.id;
    item.group = group;
    item.slot = job.slot;
    item.status = status;
    item.detail = detail;
    item.count = count;
    item.checksum = checksum;
    pending[unit].push_back(item);
  endfunction

  function automatic job_c job_of(int id);
    foreach (jobs[i]) begin
      if (jobs[i].id == id) return jobs[i];
    end
    return null;
  endfunction

  function automatic logic [7:0] injected(job_c job, int unsigned unit, int group,
                                          output logic [23:0] detail);
    detail = '0;
    if (job.inject_unit == int'(unit) && (job.inject_group < 0 || job.inject_group == group)) begin
      detail = job.inject_detail;
      return job.inject_status;
    end
    return StatusOk;
  endfunction

  // commands against the model
  task automatic on_extract(rh_extract_cmd_t command);
    job_c job;
    rh_extract_cmd_t expected;
    logic [23:0] detail;
    logic [7:0] status;
    job = slot_job[command.slot];
    if (job == null || !job.runs || after_cause(job) || job.extract_seen) begin
      fail($sformatf("extract command for slot %0d without a running job", command.slot));
      return;
    end
    job.extract_seen = 1'b1;
    expected = '0;
    expected.slot = job.slot;
    expected.hdr_base = job.desc.hdr_base;
    expected.hdr_stride = job.desc.hdr_stride;
    expected.count = job.desc.count;
    expected.field_count = job.desc.field_count[3:0];
    expected.fields = job.desc.fields;
    expected.key_len = 6'(job.model.key_len);
    if (command != expected)
      fail($sformatf("job %0d extract command %h, expected %h", job.id, command, expected));
    if (job.seq <= last_front_seq)
      fail($sformatf("job %0d entered the front out of order", job.id));
    last_front_seq = job.seq;
    if (windows[job.slot] != job.model.windows) begin
      fail($sformatf("job %0d windows %h, expected %h", job.id, windows[job.slot], job.model.windows
           ));
    end
    job.windows_checked = 1'b1;
    if (slot_key_len[job.slot] != 6'(job.model.key_len) || slot_rec_code[job.slot] != 2'(job.model.rec_code)) begin
      fail($sformatf(
           "job %0d slot key length %0d record code %0d",
           job.id,
           slot_key_len[job.slot],
           slot_rec_code[job.slot]
           ));
    end
    status = injected(job, UnitExtract, -1, detail);
    schedule(UnitExtract, job, 0, status, detail, job.desc.count, job.model.checksum);
  endtask

  task automatic on_rungen(rh_rungen_cmd_t command);
    job_c job;
    rh_rungen_cmd_t expected;
    logic [23:0] detail;
    logic [7:0] status;
    job = slot_job[command.slot];
    if (job == null || !job.runs || after_cause(job) || job.rungen_seen) begin
      fail($sformatf("run generation command for slot %0d without a running job", command.slot));
      return;
    end
    job.rungen_seen = 1'b1;
    expected = '0;
    expected.slot = job.slot;
    expected.count = job.desc.count;
    expected.rec_code = 2'(job.model.rec_code);
    expected.run_log2 = 6'(job.model.run_log2);
    expected.dst_base = job.desc.scratch_base;
    if (command != expected)
      fail($sformatf("job %0d rungen command %h, expected %h", job.id, command, expected));
    if (job.seq <= last_rungen_seq) fail($sformatf("job %0d run generation out of order", job.id));
    last_rungen_seq = job.seq;
    status = injected(job, UnitRungen, -1, detail);
    schedule(UnitRungen, job, 0, status, detail, 0, 0);
  endtask

  task automatic on_group(int unsigned unit, rh_group_cmd_t command);
    job_c job;
    rh_group_cmd_t expected;
    int index;
    int pass;
    logic [23:0] detail;
    logic [7:0] status;
    job = slot_job[command.slot];
    if (job == null || !job.runs || after_cause(job)) begin
      fail($sformatf("group command for slot %0d without a running job", command.slot));
      return;
    end
    index = unit == UnitFetch ? job.fetch_index : job.write_index;
    if (index >= job.model.groups.size()) begin
      fail($sformatf("job %0d extra group command %s", job.id, group_text(command)));
      return;
    end
    expected = job.model.groups[index];
    expected.slot = job.slot;
    pass = job.model.group_pass[index];
    if (command != expected) begin
      fail($sformatf(
           "job %0d group %0d (unit %0d) %s, expected %s",
           job.id,
           index,
           unit,
           group_text(
               command
           ),
           group_text(
               expected
           )
           ));
    end
    if (pass == 0 && !(job.rungen_done && job.extract_done)) begin
      fail($sformatf("job %0d first pass before the run generation report", job.id));
    end
    if (pass > 0 && job.writes_done[pass-1] != job.model.pass_groups[pass-1]) begin
      fail($sformatf("job %0d pass %0d before pass %0d was written", job.id, pass + 1, pass));
    end
    if (command.final_pass && unit == UnitWrite) begin
      final_order.push_back(job);
      match_check_order();
    end
    if (unit == UnitFetch) job.fetch_index++;
    else job.write_index++;
    status = injected(job, unit, index, detail);
    schedule(unit, job, pass, status, detail, 0, 0);
  endtask

  // rh_check serves its commands in order, so check commands follow the order of final passes;
  // a killed job may leave one of the two out
  job_c final_order[$];
  job_c check_order[$];

  task automatic match_check_order();
    while (final_order.size() != 0 && check_order.size() != 0) begin
      if (final_order[0] == check_order[0]) begin
        void'(final_order.pop_front());
        void'(check_order.pop_front());
      end else if (final_order[0].cause_set) begin
        void'(final_order.pop_front());
      end else if (check_order[0].cause_set) begin
        void'(check_order.pop_front());
      end else begin
        fail($sformatf(
             "check command of job %0d out of the order of final passes, job %0d expected",
             check_order[0].id,
             final_order[0].id
             ));
        void'(final_order.pop_front());
        void'(check_order.pop_front());
      end
    end
  endtask

  task automatic on_check(rh_check_cmd_t command);
    job_c job;
    rh_check_cmd_t expected;
    logic [23:0] detail;
    logic [7:0] status;
    int final_pass;
    job = slot_job[command.slot];
    if (job == null || !job.runs || after_cause(job) || job.check_seen) begin
      fail($sformatf("check command for slot %0d without a running job", command.slot));
      return;
    end
    job.check_seen = 1'b1;
    check_order.push_back(job);
    match_check_order();
    expected = '0;
    expected.slot = job.slot;
    expected.enable = job.settings.check_enable;
    expected.count = job.in_count;
    expected.checksum = job.in_checksum;
    expected.key_len = 6'(job.model.key_len);
    if (command != expected)
      fail($sformatf("job %0d check command %h, expected %h", job.id, command, expected));
    if (!job.extract_done)
      fail($sformatf("job %0d check command before the extract report", job.id));
    final_pass = job.model.pass_groups.size() - 1;
    if (final_pass > 0 && job.writes_done[final_pass-1] != job.model.pass_groups[final_pass-1]) begin
      fail($sformatf("job %0d check command before the last intermediate pass was written", job.id
           ));
    end
    status = injected(job, UnitCheck, -1, detail);
    if (status == StatusOk) begin
      schedule(UnitCheck, job, 0, StatusOk, 0, job.desc.count, job.model.checksum);
    end else begin
      schedule(UnitCheck, job, 0, status, detail, 0, 0);
    end
  endtask

  task automatic on_gather(rh_gather_cmd_t command);
    job_c job;
    rh_gather_cmd_t expected;
    logic [23:0] detail;
    logic [7:0] status;
    int final_pass;
    job = slot_job[command.slot];
    if (job == null || !job.runs || after_cause(job) || job.gather_seen || !job.desc.flags[0]) begin
      fail($sformatf("gather command for slot %0d without a gathering job", command.slot));
      return;
    end
    job.gather_seen = 1'b1;
    expected = '0;
    expected.slot = job.slot;
    expected.index_base = job.desc.index_base;
    expected.count = job.desc.count;
    expected.trace_base = job.desc.trace_base;
    expected.trace_len = job.desc.trace_len[RhTraceLenW-1:0];
    expected.out_base = job.desc.trace_out_base;
    if (command != expected)
      fail($sformatf("job %0d gather command %h, expected %h", job.id, command, expected));
    final_pass = job.model.pass_groups.size() - 1;
    if (job.writes_done[final_pass] != job.model.pass_groups[final_pass]
        || job.fetches_done != job.model.groups.size() || !job.check_done) begin
      fail($sformatf("job %0d gather before the final pass and check were reported", job.id));
    end
    status = injected(job, UnitGather, -1, detail);
    schedule(UnitGather, job, 0, status, detail, 0, 0);
  endtask

  // reports as the dut samples them
  task automatic on_report(int unsigned unit, logic [RhSlotW-1:0] slot, logic [7:0] status,
                           logic [23:0] detail, logic [31:0] count, logic [31:0] checksum,
                           int group);
    job_c job;
    job = slot_job[slot];
    if (job == null) begin
      fail($sformatf("report from unit %0d for empty slot %0d", unit, slot));
      return;
    end
    if (job.cause_set && cycle >= job.cause_cycle) return;
    if (status != StatusOk && !(unit == UnitCheck && status == StatusCheckError)) begin
      add_cause(job, cycle + 1, status, detail, 1'b0);
      return;
    end
    unique case (unit)
      UnitExtract: begin
        job.extract_done = 1'b1;
        job.in_count = count;
        job.in_checksum = checksum;
      end
      UnitRungen: job.rungen_done = 1'b1;
      UnitFetch: job.fetches_done++;
      UnitWrite: job.writes_done[group]++;
      UnitCheck: begin
        job.check_done = 1'b1;
        job.check_status = status;
        job.check_detail = detail;
        job.check_count = count;
        job.check_checksum = checksum;
      end
      default: job.gather_done = 1'b1;
    endcase
  endtask

  // completion against the model
  task automatic on_completion(job_c job, rh_cpl_t got);
    rh_cpl_t expected;
    int final_pass;
    expected = '0;
    expected.tag = job.desc.tag;
    if (job.cause_set) begin
      expected.status = job.cause_status;
      expected.detail = job.cause_detail;
      if (!job.killed) fail($sformatf("job %0d completed without its kill", job.id));
      if (job.quiets != Units)
        fail($sformatf("job %0d completed after %0d quiets", job.id, job.quiets));
    end else if (job.model.status != StatusOk) begin
      expected.status = job.model.status;
    end else if (job.desc.count == 0) begin
      expected.status = StatusOk;
    end else begin
      final_pass = job.model.pass_groups.size() - 1;
      if (job.fetch_index != job.model.groups.size() || job.write_index != job.model.groups.size()) begin
        fail($sformatf(
             "job %0d completed after %0d of %0d groups",
             job.id,
             job.write_index,
             job.model.groups.size()
             ));
      end
      if (job.writes_done[final_pass] != job.model.pass_groups[final_pass] || !job.check_done) begin
        fail($sformatf("job %0d completed before its final reports", job.id));
      end
      if (job.inject_unit == int'(UnitCheck) && job.inject_status == StatusCheckError) begin
        expected.status = StatusCheckError;
        expected.detail = job.inject_detail;
        if (job.gather_seen) fail($sformatf("job %0d gathered after a check error", job.id));
      end else begin
        expected.status = StatusOk;
        expected.count = job.desc.count;
        expected.checksum = job.model.checksum;
        if (job.desc.flags[0] && !job.gather_done)
          fail($sformatf("job %0d completed before gather", job.id));
      end
    end
    if (job.killed && !job.cause_set) fail($sformatf("job %0d killed without a cause", job.id));
    if (got != expected)
      fail($sformatf("job %0d completion %h, expected %h", job.id, got, expected));
    job.got = got;
    status_seen[got.status]++;
    completions++;
  endtask

  // everything the testbench sees and drives, once per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_prev <= '0;
      rd_pending <= '0;
      desc_valid <= 1'b0;
      desc <= '0;
      cpl_ready <= 1'b0;
      abort_valid <= 1'b0;
      abort_tag <= '0;
      extract_cmd_ready <= 1'b0;
      rungen_cmd_ready <= 1'b0;
      fetch_cmd_ready <= 1'b0;
      write_cmd_ready <= 1'b0;
      check_cmd_ready <= 1'b0;
      gather_cmd_ready <= 1'b0;
      extract_rpt_valid <= 1'b0;
      rungen_rpt_valid <= 1'b0;
      fetch_rpt_valid <= 1'b0;
      write_rpt_valid <= 1'b0;
      gather_rpt_valid <= 1'b0;
      check_rpt_valid <= 1'b0;
      extract_rpt <= '0;
      rungen_rpt <= '0;
      fetch_rpt <= '0;
      write_rpt <= '0;
      gather_rpt <= '0;
      check_rpt <= '0;
      write_group_q <= '0;
      fault_valid <= '0;
      fault_slot <= '0;
      fault_unit <= '0;
      quiet_valid <= '0;
      quiet_slot <= '0;
    end else begin
      logic [RhSlots-1:0] fresh;
      logic [RhSlots-1:0] freed;
      bit [Units-1:0] deliver;
      item_t out[Units];
      fresh = slots_busy & ~busy_prev;
      freed = busy_prev & ~slots_busy;

      // slot of the job accepted last cycle
      if (pending_accept != null) begin
        if ($countones(fresh) != 1) begin
          fail($sformatf("accepted job %0d got no slot (%b)", pending_accept.id, fresh));
        end else begin
          for (int s = 0; s < RhSlots; s++) begin
            if (fresh[s]) begin
              pending_accept.slot = RhSlotW'(s);
              slot_job[s] = pending_accept;
            end
          end
        end
        pending_accept = null;
      end else if (fresh != '0) begin
        fail($sformatf("slot busy without acceptance (%b)", fresh));
      end

      // completion committed last cycle
      if (commit_pending) begin
        if ($countones(freed) != 1) begin
          fail($sformatf("completion committed but %b slots freed", freed));
        end else begin
          for (int s = 0; s < RhSlots; s++) begin
            if (freed[s]) begin
              if (slot_job[s] == null || slot_job[s].desc.tag != commit_cpl.tag) begin
                fail($sformatf("completion tag %h from slot %0d of another job", commit_cpl.tag, s
                     ));
              end else begin
                if (slot_job[s].killed && pending_seen[s] && pending_last_high[s] >= commit_cycle)
                  fail($sformatf(
                       "slot %0d completed with a read request pending in cycle %0d",
                       s,
                       pending_last_high[s]
                       ));
                pending_seen[s] = 1'b0;
                slot_job[s].committed = 1'b1;
                slot_job[s].commit_cycle = commit_cycle;
                on_completion(slot_job[s], commit_cpl);
              end
              slot_job[s] = null;
            end
          end
        end
        commit_pending = 1'b0;
      end else if (freed != '0) begin
        fail($sformatf("slot freed without completion (%b)", freed));
      end

      // abort of last cycle, after that cycle's commit
      if (abort_pending) begin
        job_c target;
        target = find_in_flight(abort_pending_tag, abort_cycle);
        if (target != null && target.committed && target.commit_cycle <= abort_cycle) target = null;
        if (target == null) begin
          if (!abort_miss)
            fail(
                $sformatf(
                "abort of tag %h at cycle %0d not flagged as a miss", abort_pending_tag, abort_cycle
                ));
          misses++;
        end else begin
          if (abort_miss) fail($sformatf("abort of job %0d flagged as a miss", target.id));
          target.abort_hit = 1'b1;
          add_cause(target, abort_cycle, StatusAborted, '0, 1'b1);
        end
        abort_pending = 1'b0;
      end else if (abort_miss) begin
        fail("abort miss without an abort");
      end

      if ($countones(slots_busy) > max_busy) max_busy = $countones(slots_busy);
      if (desc_valid && !desc_ready && global_toggle) global_held_cycles++;
      if (desc_ready && !slot_free) fail("descriptor ready without a free slot");
      if (slot_free != (slots_busy != '1)) fail("slot free disagrees with busy slots");

      // commands, checked before this cycle's reports
      if (extract_cmd_valid && extract_cmd_ready) on_extract(extract_cmd);
      if (rungen_cmd_valid && rungen_cmd_ready) on_rungen(rungen_cmd);
      if (fetch_cmd_valid && fetch_cmd_ready) on_group(UnitFetch, fetch_cmd);
      if (write_cmd_valid && write_cmd_ready) on_group(UnitWrite, write_cmd);
      if (check_cmd_valid && check_cmd_ready) on_check(check_cmd);
      if (gather_cmd_valid && gather_cmd_ready) on_gather(gather_cmd);

      // acceptance
      if (desc_valid && desc_ready) begin
        job_c job;
        job = submit_q.pop_front();
        job.accepted = 1'b1;
        job.accept_cycle = cycle;
        job.settings = global_settings;
        model_job(job, Cfg);
        pending_accept = job;
      end

      // completion handshake
      if (cpl_valid && cpl_ready) begin
        commit_pending = 1'b1;
        commit_cpl = cpl;
        commit_cycle = cycle;
      end

      // abort sampled this cycle
      if (abort_valid) begin
        abort_pending = 1'b1;
        abort_pending_tag = abort_tag;
        abort_cycle = cycle;
      end

      // read requests pending
      for (int s = 0; s < RhSlots; s++) begin
        if (rd_pending[s]) begin
          pending_last_high[s] = cycle;
          pending_seen[s] = 1'b1;
        end
      end

      // kill pulse
      if (kill_valid) begin
        job_c job;
        kills++;
        if (kills % 2 == 0) begin
          pending_until[kill_slot] = cycle + quiet_delay_max + 2 + random_below(8);
          pending_gated++;
        end else begin
          pending_until[kill_slot] = cycle + random_below(quiet_delay_max + 1);
        end
        job = slot_job[kill_slot];
        if (job == null || !job.cause_set || job.killed || cycle <= job.cause_cycle) begin
          fail($sformatf("unexpected kill of slot %0d", kill_slot));
        end
        if (job != null) job.killed = 1'b1;
        for (int unsigned u = 0; u < Units; u++) begin
          quiet_t entry;
          for (int i = pending[u].size() - 1; i >= 0; i--) begin
            if (pending[u][i].slot == kill_slot) pending[u].delete(i);
          end
          entry.slot = kill_slot;
          entry.due  = cycle + random_below(quiet_delay_max + 1);
          if (quiets[u].size() != 0 && quiets[u][$].due >= entry.due)
            entry.due = quiets[u][$].due + 1;
          quiets[u].push_back(entry);
        end
      end

      // quiet pulses seen by the dut
      for (int unsigned u = 0; u < Units; u++) begin
        if (quiet_valid[u]) begin
          if (slot_job[quiet_slot[u]] == null) fail("quiet for an empty slot");
          else slot_job[quiet_slot[u]].quiets++;
        end
      end

      // reports seen by the dut
      if (extract_rpt_valid) begin
        on_report(UnitExtract, extract_rpt.slot, extract_rpt.status, extract_rpt.detail,
                  extract_rpt.count, extract_rpt.checksum, 0);
      end
      if (rungen_rpt_valid)
        on_report(UnitRungen, rungen_rpt.slot, rungen_rpt.status, rungen_rpt.detail, 0, 0, 0);
      if (fetch_rpt_valid)
        on_report(UnitFetch, fetch_rpt.slot, fetch_rpt.status, fetch_rpt.detail, 0, 0, 0);
      if (write_rpt_valid) begin
        on_report(UnitWrite, write_rpt.slot, write_rpt.status, write_rpt.detail, 0, 0,
                  write_group_q);
      end
      if (check_rpt_valid) begin
        on_report(UnitCheck, check_rpt.slot, check_rpt.status, check_rpt.detail, check_rpt.count,
                  check_rpt.checksum, 0);
      end
      if (gather_rpt_valid)
        on_report(UnitGather, gather_rpt.slot, gather_rpt.status, gather_rpt.detail, 0, 0, 0);
      for (int f = 0; f < 2; f++) begin
        if (fault_valid[f] && slot_job[fault_slot[f]] != null) begin
          job_c job;
          job = slot_job[fault_slot[f]];
          add_cause(job, cycle + 1, StatusWindowFault, {18'd0, fault_unit[f], 2'd0}, 1'b0);
        end
      end

      if (cycle > WatchdogCycles) begin
        $display("ERROR watchdog expired at cycle %0d", cycle);
        $fatal(1, "watchdog");
      end

      busy_prev <= slots_busy;

      // drive the next cycle
      // descriptor source
      if (desc_valid && desc_ready) begin
        desc_valid <= 1'b0;
      end else if (!desc_valid && submit_q.size() != 0) begin
        desc_valid <= 1'b1;
        desc <= submit_q[0].desc;
      end

      if (global_toggle) begin
        global_settings.check_enable <= 1'(random_below(2));
        global_settings.run_cap_log2 <= random_below(3) == 0 ? 5'(random_below(14)) : 5'd0;
      end

      cpl_ready <= cpl_ready_forced ? cpl_ready_force_value : random_below(100) < cpl_ready_percent;
      abort_valid <= abort_request;
      abort_tag <= abort_request_tag;
      abort_request = 1'b0;
      for (int f = 0; f < 2; f++) begin
        fault_valid[f] <= fault_request[f];
        fault_slot[f]  <= fault_request_slot[f];
        fault_unit[f]  <= fault_request_unit[f];
        fault_request[f] = 1'b0;
      end

      extract_cmd_ready <= random_below(100) < ready_percent[UnitExtract];
      rungen_cmd_ready  <= random_below(100) < ready_percent[UnitRungen];
      fetch_cmd_ready   <= random_below(100) < ready_percent[UnitFetch];
      write_cmd_ready   <= random_below(100) < ready_percent[UnitWrite];
      check_cmd_ready   <= random_below(100) < ready_percent[UnitCheck];
      gather_cmd_ready  <= random_below(100) < ready_percent[UnitGather];

      // reports due
      deliver = '0;
      for (int unsigned u = 0; u < Units; u++) begin
        out[u] = '{default: 0};
        if (pending[u].size() != 0 && pending[u][0].due <= cycle && !hold[u]) begin
          deliver[u] = 1'b1;
          out[u] = pending[u].pop_front();
        end
      end
      extract_rpt_valid <= deliver[UnitExtract];
      extract_rpt <= '{
          slot: out[UnitExtract].slot,
          count: out[UnitExtract].count,
          checksum: out[UnitExtract].checksum,
          status: out[UnitExtract].status,
          detail: out[UnitExtract].detail
      };
      rungen_rpt_valid <= deliver[UnitRungen];
      rungen_rpt <= '{
          slot: out[UnitRungen].slot,
          status: out[UnitRungen].status,
          detail: out[UnitRungen].detail
      };
      fetch_rpt_valid <= deliver[UnitFetch];
      fetch_rpt <= '{
          slot: out[UnitFetch].slot,
          status: out[UnitFetch].status,
          detail: out[UnitFetch].detail
      };
      write_rpt_valid <= deliver[UnitWrite];
      write_rpt <= '{
          slot: out[UnitWrite].slot,
          status: out[UnitWrite].status,
          detail: out[UnitWrite].detail
      };
      write_group_q <= 8'(out[UnitWrite].group);
      check_rpt_valid <= deliver[UnitCheck];
      check_rpt <= '{
          slot: out[UnitCheck].slot,
          count: out[UnitCheck].count,
          checksum: out[UnitCheck].checksum,
          status: out[UnitCheck].status,
          detail: out[UnitCheck].detail
      };
      gather_rpt_valid <= deliver[UnitGather];
      gather_rpt <= '{
          slot: out[UnitGather].slot,
          status: out[UnitGather].status,
          detail: out[UnitGather].detail
      };

      for (int s = 0; s < RhSlots; s++) rd_pending[s] <= cycle < pending_until[s];

      // quiet after kill
      for (int unsigned u = 0; u < Units; u++) begin
        quiet_valid[u] <= 1'b0;
        if (quiets[u].size() != 0 && quiets[u][0].due <= cycle) begin
          quiet_t entry;
          entry = quiets[u].pop_front();
          quiet_valid[u] <= 1'b1;
          quiet_slot[u]  <= entry.slot;
        end
      end
    end
    cycle <= cycle + 1;
  end


  `include "tb_rh_jobseq_tests.svh"

endmodule
