module rh_extract
  import rh_pkg::*;
  import rh_extract_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            cmd_valid_i,
    output logic            cmd_ready_o,
    input  rh_extract_cmd_t cmd_i,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output rh_mem_req_t rd_req_o,

    input logic                               rd_rsp_valid_i,
    input rh_rd_rsp_t                         rd_rsp_i,
    input logic       [rh_beat_bits(Cfg)-1:0] rd_data_i,

    output logic                        key_valid_o,
    input  logic                        key_ready_i,
    output rh_key_rec_t [Cfg.lanes-1:0] key_recs_o,
    output logic        [Cfg.lanes-1:0] key_mask_o,
    output logic        [  RhSlotW-1:0] key_slot_o,
    output logic                        key_last_o,

    output logic               rpt_valid_o,
    output rh_extract_report_t rpt_o,

    input logic               kill_valid_i,
    input logic [RhSlotW-1:0] kill_slot_i,

    output logic               quiet_valid_o,
    output logic [RhSlotW-1:0] quiet_slot_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned MaxKey = Cfg.max_key;
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned Levels = $clog2(Lanes);
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);
  localparam int unsigned BufferBeats = RhxBufferBytes / rh_beat_bytes(Cfg);
  localparam int unsigned BurstCountW = $clog2(BufferBeats + 1);
  localparam logic [3:0] UnitExtract = 4'd1;

  typedef struct packed {
    logic [RhSlotW-1:0]                slot;
    logic [Lanes-1:0]                  mask;
    logic                              last;
    logic                              dead;
    logic                              error;
    logic [1:0]                        resp;
    logic [Lanes-1:0][31:0]            index;
    logic [Lanes-1:0][MaxKey-1:0][7:0] key;
  } out_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [Lanes-1:0]   mask;
    logic               last;
    logic               dead;
    logic               error;
    logic [1:0]         resp;
  } out_control_t;

  typedef struct packed {
    logic [31:0]            index;
    logic [MaxKey-1:0][7:0] key;
  } out_lane_t;

  // job bookkeeping per slot
  logic              [    RhSlots-1:0]                             present_q;
  logic              [    RhSlots-1:0]                             killed;
  logic              [    RhSlots-1:0]                             failed_q;
  logic              [    RhSlots-1:0]                             error_pending_q;
  logic              [    RhSlots-1:0]                             error_sent_q;
  logic              [    RhSlots-1:0][            1:0]            error_resp_q;
  logic              [    RhSlots-1:0]                             killing;
  logic              [    RhSlots-1:0]                             held;
  logic              [    RhSlots-1:0][BurstCountW-1:0]            bursts_q;

  // request side
  logic                                                            drop_valid;
  logic              [    RhSlotW-1:0]                             drop_slot;
  logic                                                            release_valid;
  logic                                                            job_valid;
  logic                                                            job_ready;
  rh_extract_job_t                                                 job;
  logic                                                            job_dead_q;
  logic                                                            next_valid;
  logic                                                            next_ready;
  rh_extract_job_t                                                 next_job;
  logic                                                            burst_valid;
  logic                                                            burst_ready;
  rh_extract_burst_t                                               burst;
  logic                                                            burst_idle;
  logic                                                            fail_valid;
  logic              [    RhSlotW-1:0]                             fail_slot;
  logic              [            1:0]                             fail_resp;
  logic                                                            done_valid;
  logic              [    RhSlotW-1:0]                             done_slot;
  logic                                                            beat_valid;
  logic                                                            beat_ready;
  rh_extract_beat_t                                                beat;
  logic              [   BeatBits-1:0]                             beat_data;

  // pipeline
  logic                                                            space;
  logic                                                            s1_valid;
  logic              [    RhSlotW-1:0]                             s1_slot;
  logic              [      Lanes-1:0]                             s1_mask;
  logic                                                            s1_last;
  logic                                                            s1_dead;
  logic                                                            s1_error;
  logic              [            1:0]                             s1_resp;
  logic              [      Lanes-1:0][           31:0]            s1_index;
  logic              [      Lanes-1:0][RhMaxFields-1:0][ 7:0][7:0] s1_bytes;
  rh_extract_field_t [RhMaxFields-1:0]                             s1_fields;
  logic              [      Lanes-1:0][     MaxKey-1:0][ 7:0]      s1_key;

  // output
  out_t                                                            push_entry;
  logic                                                            out_valid;
  logic                                                            out_ready;
  out_t                                                            head;
  out_control_t                                                    head_control;
  out_lane_t         [      Lanes-1:0]                             head_lane;
  logic              [  OutCountW-1:0]                             out_count;
  logic                                                            out_in_ready;
  logic                                                            gone;
  logic                                                            drop_head;
  logic                                                            closing;
  logic              [    RhSlots-1:0][  OutCountW-1:0]            queued_q;
  logic              [    RhSlots-1:0][  OutCountW-1:0]            queued_d;
  logic              [    RhSlots-1:0][  OutCountW-1:0]            stale_q;
  logic                                                            sent;
  logic              [           31:0]                             count_q;
  logic              [      Lanes-1:0][           31:0]            sum_q;
  logic              [           31:0]                             count_next;
  logic              [      Lanes-1:0][           31:0]            sum_next;
  logic              [ LaneCountW-1:0]                             sent_count;

  // report reduction
  logic              [       Levels:0]                             red_valid_q;
  logic              [       Levels:0][    RhSlotW-1:0]            red_slot_q;
  logic              [       Levels:0]                             red_error_q;
  logic              [       Levels:0][            1:0]            red_resp_q;
  logic              [       Levels:0][           31:0]            red_count_q;
  logic              [       Levels:0][      Lanes-1:0][31:0]      red_sum_q;
  logic                                                            exit_valid;
  logic              [    RhSlotW-1:0]                             exit_slot;
  logic                                                            exit_report;
  logic                                                            error_ready;
  logic              [    RhSlotW-1:0]                             error_slot;
  logic                                                            error_report;

  // request generator
  rh_extract_req #(
      .Cfg(Cfg)
  ) u_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .stop_i         (killed | failed_q),
      .drop_valid_o   (drop_valid),
      .drop_slot_o    (drop_slot),
      .release_valid_o(release_valid),
      .job_valid_o    (next_valid),
      .job_ready_i    (next_ready),
      .job_o          (next_job),
      .burst_valid_o  (burst_valid),
      .burst_ready_i  (burst_ready),
      .burst_o        (burst),
      .burst_idle_i   (burst_idle),
      .beat_pop_i     (beat_ready),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o)
  );

  // one job queued, so the next job's reads can start while the span assembler finishes
  rh_fifo #(
      .T    (rh_extract_job_t),
      .Depth(1)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (next_valid),
      .in_ready_o (next_ready),
      .in_data_i  (next_job),
      .out_valid_o(job_valid),
      .out_ready_i(job_ready),
      .out_data_o (job),
      // verilator lint_off PINCONNECTEMPTY
      // the occupancy of a one-entry queue is its valid
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // dead flag of the queued job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_dead_q <= 1'b0;
    end else if (next_valid && next_ready) begin
      job_dead_q <= killing[next_job.slot];
    end else if (job_valid && killing[job.slot]) begin
      job_dead_q <= 1'b1;
    end
  end

  // read data
  rh_extract_beat #(
      .Cfg(Cfg)
  ) u_beat (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .burst_valid_i (burst_valid),
      .burst_ready_o (burst_ready),
      .burst_i       (burst),
      .burst_idle_o  (burst_idle),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .rd_data_i     (rd_data_i),
      .fail_valid_o  (fail_valid),
      .fail_slot_o   (fail_slot),
      .fail_resp_o   (fail_resp),
      .done_valid_o  (done_valid),
      .done_slot_o   (done_slot),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready),
      .beat_o        (beat),
      .beat_data_o   (beat_data)
  );

  // the pipeline runs without stalls, so a group starts only with room for everything in flight
  assign space = 32'(out_count) + 32'(s1_valid) < OutDepth;

  rh_extract_span #(
      .Cfg(Cfg)
  ) u_span (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job),
      .job_dead_i    (job_dead_q),
      .beat_valid_i  (beat_valid),
      .beat_ready_o  (beat_ready),
      .beat_i        (beat),
      .beat_data_i   (beat_data),
      .killing_i     (killing),
      .space_i       (space),
      .group_valid_o (s1_valid),
      .group_slot_o  (s1_slot),
      .group_mask_o  (s1_mask),
      .group_last_o  (s1_last),
      .group_dead_o  (s1_dead),
      .group_error_o (s1_error),
      .group_resp_o  (s1_resp),
      .group_index_o (s1_index),
      .group_bytes_o (s1_bytes),
      .group_fields_o(s1_fields)
  );

  // key map and placement per lane, straight into the output buffer
  for (genvar j = 0; j < Lanes; j++) begin : gen_key
    rh_extract_key #(
        .Cfg(Cfg)
    ) u_key (
        .bytes_i (s1_bytes[j]),
        .fields_i(s1_fields),
        .key_o   (s1_key[j])
    );
  end

  // output buffer
  // Each lane has its own queue, pushed and popped with the control queue, because one queue of
  // whole groups would be inferred as a flop memory above the synthesis limit.
  always_comb begin
    push_entry       = '0;
    push_entry.slot  = s1_slot;
    push_entry.mask  = s1_mask;
    push_entry.last  = s1_last;
    push_entry.dead  = s1_dead;
    push_entry.error = s1_error;
    push_entry.resp  = s1_resp;
    push_entry.index = s1_index;
    push_entry.key   = s1_key;
  end

  rh_fifo #(
      .T    (out_control_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(s1_valid),
      .in_ready_o(out_in_ready),
      .in_data_i(
      '{
          slot: push_entry.slot,
          mask: push_entry.mask,
          last: push_entry.last,
          dead: push_entry.dead,
          error: push_entry.error,
          resp: push_entry.resp
      }
      ),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o(head_control),
      .count_o(out_count)
  );

  for (genvar j = 0; j < Lanes; j++) begin : gen_out_lane
    // verilator lint_off PINCONNECTEMPTY
    // the lane queues move with the control queue, whose flags and count stand for them
    rh_fifo #(
        .T    (out_lane_t),
        .Depth(OutDepth)
    ) u_out_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (s1_valid),
        .in_ready_o (),
        .in_data_i  ('{index: push_entry.index[j], key: push_entry.key[j]}),
        .out_valid_o(),
        .out_ready_i(out_ready),
        .out_data_o (head_lane[j]),
        .count_o    ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  always_comb begin
    head       = '0;
    head.slot  = head_control.slot;
    head.mask  = head_control.mask;
    head.last  = head_control.last;
    head.dead  = head_control.dead;
    head.error = head_control.error;
    head.resp  = head_control.resp;
    for (int unsigned j = 0; j < Lanes; j++) begin
      head.index[j] = head_lane[j].index;
      head.key[j]   = head_lane[j].key;
    end
  end

  // tokens and entries of killed slots leave without a handshake
  assign gone = killed[head.slot] || stale_q[head.slot] != '0;
  assign drop_head = out_valid && (gone || head.mask == '0);
  assign key_valid_o = out_valid && !drop_head;
  assign out_ready = drop_head || key_ready_i;
  assign sent = key_valid_o && key_ready_i;
  assign closing = out_valid && out_ready && head.last && !gone && !head.dead;

  // entries per slot, and those left behind a quiet
  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      queued_d[s] = queued_q[s] +
          OutCountW'(s1_valid && !s1_dead && s1_slot == RhSlotW'(s)) -
          OutCountW'(out_valid && out_ready && !head.dead && head.slot == RhSlotW'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      stale_q  <= '0;
    end else begin
      queued_q <= queued_d;
      if (out_valid && out_ready && !head.dead && stale_q[head.slot] != '0) begin
        stale_q[head.slot] <= stale_q[head.slot] - 1'b1;
      end
      if (quiet_valid_o) begin
        stale_q[quiet_slot_o] <= queued_d[quiet_slot_o];
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      key_recs_o[j].key = '0;
      for (int unsigned k = 0; k < MaxKey; k++) begin
        key_recs_o[j].key[RhKeyW-1-8*k-:8] = head.key[j][k];
      end
      key_recs_o[j].index = head.index[j];
    end
  end

  assign key_mask_o = head.mask;
  assign key_slot_o = head.slot;
  assign key_last_o = head.last;

  // count and checksum of the records sent
  always_comb begin
    sent_count = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      sent_count  = sent_count + LaneCountW'(head.mask[j]);
      sum_next[j] = sum_q[j] + (sent && head.mask[j] ? rh_index_hash(head.index[j]) : 32'd0);
    end
    count_next = count_q + (sent ? 32'(sent_count) : 32'd0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      sum_q   <= '0;
    end else if (out_valid && out_ready) begin
      if (head.last) begin
        count_q <= '0;
        sum_q   <= '0;
      end else begin
        count_q <= count_next;
        sum_q   <= sum_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_valid_q <= '0;
    end else begin
      red_valid_q[0] <= closing;
      for (int unsigned l = 1; l <= Levels; l++) begin
        red_valid_q[l] <= red_valid_q[l-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (closing) begin
      red_slot_q[0]  <= head.slot;
      red_error_q[0] <= head.error;
      red_resp_q[0]  <= head.resp;
      red_count_q[0] <= count_next;
      red_sum_q[0]   <= sum_next;
    end
    for (int unsigned l = 1; l <= Levels; l++) begin
      if (red_valid_q[l-1]) begin
        red_slot_q[l]  <= red_slot_q[l-1];
        red_error_q[l] <= red_error_q[l-1];
        red_resp_q[l]  <= red_resp_q[l-1];
        red_count_q[l] <= red_count_q[l-1];
        red_sum_q[l]   <= '0;
        for (int unsigned j = 0; j < (Lanes >> l); j++) begin
          red_sum_q[l][j] <= red_sum_q[l-1][2*j] + red_sum_q[l-1][2*j+1];
        end
      end
    end
  end

  assign exit_valid = red_valid_q[Levels];
  assign exit_slot = red_slot_q[Levels];

  // a bus error is reported when its beat arrives and the job's own end is then not reported; the
  // error waits while a job end takes the port, and it is dropped once the slot is being killed
  assign exit_report = exit_valid && !killing[exit_slot] &&
      !(error_pending_q[exit_slot] || error_sent_q[exit_slot]);

  always_comb begin
    error_ready = 1'b0;
    error_slot  = '0;
    for (int s = RhSlots - 1; s >= 0; s--) begin
      if (error_pending_q[s] && !killing[s]) begin
        error_ready = 1'b1;
        error_slot  = RhSlotW'(s);
      end
    end
  end

  assign error_report = error_ready && !exit_report;

  // report, suppressed for a killed slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_o <= 1'b0;
      rpt_o       <= '0;
    end else begin
      rpt_valid_o <= exit_report || error_report;
      if (exit_report) begin
        rpt_o.slot     <= exit_slot;
        rpt_o.count    <= red_count_q[Levels];
        rpt_o.checksum <= red_sum_q[Levels][0];
        rpt_o.status   <= StatusOk;
        rpt_o.detail   <= '0;
      end else if (error_report) begin
        rpt_o.slot     <= error_slot;
        rpt_o.count    <= '0;
        rpt_o.checksum <= '0;
        rpt_o.status   <= StatusBusError;
        rpt_o.detail   <= 24'({UnitExtract, error_resp_q[error_slot]});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_pending_q <= '0;
      error_sent_q    <= '0;
      error_resp_q    <= '0;
    end else begin
      if (fail_valid && !failed_q[fail_slot] && !error_sent_q[fail_slot]) begin
        error_pending_q[fail_slot] <= 1'b1;
        error_resp_q[fail_slot]    <= fail_resp;
      end
      if (error_report) begin
        error_pending_q[error_slot] <= 1'b0;
        error_sent_q[error_slot]    <= 1'b1;
      end
      for (int unsigned s = 0; s < RhSlots; s++) begin
        if (killing[s]) begin
          error_pending_q[s] <= 1'b0;
          error_sent_q[s]    <= 1'b0;
        end
      end
    end
  end

  // slots killed and quiet
  rh_quiet_track #(
      .Slots(RhSlots)
  ) u_quiet (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_valid_i (kill_valid_i),
      .kill_slot_i  (kill_slot_i),
      .held_i       (held),
      .killed_o     (killed),
      .killing_o    (killing),
      .quiet_valid_o(quiet_valid_o),
      .quiet_slot_o (quiet_slot_o)
  );

  // A killed slot waits only for the request generator, its bursts in flight and a token in the
  // report stages. Its queued job, beats and output entries are dead or stale instead.
  always_comb begin
    held = present_q;
    for (int unsigned s = 0; s < RhSlots; s++) begin
      if (bursts_q[s] != '0) begin
        held[s] = 1'b1;
      end
    end
    for (int unsigned l = 0; l <= Levels; l++) begin
      if (red_valid_q[l]) begin
        held[red_slot_q[l]] = 1'b1;
      end
    end
  end

  // read bursts in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      for (int unsigned s = 0; s < RhSlots; s++) begin
        bursts_q[s] <= bursts_q[s] +
            BurstCountW'(burst_valid && burst_ready && !burst.marker && burst.slot == RhSlotW'(s)) -
            BurstCountW'(done_valid && done_slot == RhSlotW'(s));
      end
    end
  end

  // commands in the request generator, and failed slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      failed_q  <= '0;
    end else begin
      if (fail_valid) begin
        failed_q[fail_slot] <= 1'b1;
      end
      if (exit_valid) begin
        failed_q[exit_slot] <= 1'b0;
      end
      if (quiet_valid_o) begin
        failed_q[quiet_slot_o] <= 1'b0;
      end
      if (drop_valid || release_valid) begin
        present_q[drop_slot] <= 1'b0;
      end
      if (cmd_valid_i && cmd_ready_o) begin
        present_q[cmd_i.slot] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid |-> out_in_ready)
  else $error("rh_extract: output buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_valid_o && !key_ready_i && !kill_valid_i |=> key_valid_o && $stable(
      key_recs_o
  ) && $stable(
      key_mask_o
  ))
  else $error("rh_extract: key output changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) key_valid_o |-> key_mask_o[0])
  else $error("rh_extract: key beat without lane 0");

  // jobs in the unit and slots killed since their last command, kept for the checks only
  logic [RhSlots-1:0] inside_q;
  logic [RhSlots-1:0] cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
      cut_q    <= '0;
    end else begin
      if (drop_valid) begin
        inside_q[drop_slot] <= 1'b0;
      end
      if (exit_valid) begin
        inside_q[exit_slot] <= 1'b0;
      end
      if (quiet_valid_o) begin
        inside_q[quiet_slot_o] <= 1'b0;
      end
      if (cmd_valid_i && cmd_ready_o) begin
        inside_q[cmd_i.slot] <= 1'b1;
        cut_q[cmd_i.slot]    <= 1'b0;
      end
      if (kill_valid_i) begin
        cut_q[kill_slot_i] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_ready_o |-> !inside_q[cmd_i.slot])
  else $error("rh_extract: command for a slot already held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) key_valid_o |-> !cut_q[key_slot_o])
  else $error("rh_extract: key beat of a slot after its kill");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_valid_o |-> !cut_q[rpt_o.slot])
  else $error("rh_extract: report of a slot after its kill");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> bursts_q[done_slot] != '0)
  else $error("rh_extract: burst answered with none in flight");

  for (genvar s = 0; s < RhSlots; s++) begin : gen_slot_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid && burst_ready && !burst.marker && burst.slot == RhSlotW'(s) |->
          bursts_q[s] != BurstCountW'(BufferBeats) || done_valid && done_slot == RhSlotW'(s))
    else $error("rh_extract: burst counter wraps");

    assert property (@(posedge clk_i) disable iff (!rst_ni) stale_q[s] <= queued_q[s])
    else $error("rh_extract: stale count above the entries of its slot");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && out_ready && !head.dead && head.slot == RhSlotW'(s) |-> queued_q[s] != '0)
    else $error("rh_extract: entry count underflows");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quiet_valid_o |=> !(s1_valid && !s1_dead && s1_slot == $past(
      quiet_slot_o
  )))
  else $error("rh_extract: live group of a slot loaded in its quiet cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && head.dead |-> head.mask == '0)
  else $error("rh_extract: dead entry with records");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_ready_o |-> cmd_i.count != '0)
  else $error("rh_extract: command without records");

  assert property (@(posedge clk_i) disable iff (!rst_ni) exit_valid |-> inside_q[exit_slot])
  else $error("rh_extract: job end for a slot not held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    exit_valid && red_error_q[Levels] && !killing[exit_slot] |->
        (error_pending_q[exit_slot] || error_sent_q[exit_slot]) &&
        error_resp_q[exit_slot] == red_resp_q[Levels])
  else $error("rh_extract: failed job end without its error report");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    exit_valid && !red_error_q[Levels] |-> !error_pending_q[exit_slot] && !error_sent_q[exit_slot])
  else $error("rh_extract: error report for a job that ends without an error");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
