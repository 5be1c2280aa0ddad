module rh_tb_timeline
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          fetch_cmd_valid_i,
    input logic          fetch_cmd_ready_i,
    input rh_group_cmd_t fetch_cmd_i,
    input logic          write_cmd_valid_i,
    input logic          write_cmd_ready_i,
    input rh_group_cmd_t write_cmd_i,
    input logic          check_cmd_valid_i,
    input logic          check_cmd_ready_i,
    input rh_check_cmd_t check_cmd_i,

    input logic        rd_req_valid_i,
    input logic        rd_req_ready_i,
    input rh_mem_req_t rd_req_i,
    input logic        rd_rsp_valid_i,
    input rh_rd_rsp_t  rd_rsp_i,

    input logic               root_valid_i,
    input logic               root_ready_i,
    input logic               root_end_i,
    input logic [RhSlotW-1:0] root_slot_i,

    input logic        wr_req_valid_i,
    input logic        wr_req_ready_i,
    input rh_mem_req_t wr_req_i,
    input logic        wr_data_valid_i,
    input logic        wr_data_ready_i,
    input logic        wr_rsp_valid_i,
    input rh_wr_rsp_t  wr_rsp_i
);

  import rh_tb_pkg::cycle;

  localparam int unsigned FanIn = Cfg.fan_in;
  localparam longint Never = -1;

  typedef enum int {
    EvFetchCmd,
    EvWriteCmd,
    EvCheckCmd,
    EvReadRequest,
    EvReadBurst,
    EvBufferBeat,
    EvRootRecord,
    EvAwRequest,
    EvAw,
    EvW,
    Events
  } event_e;

  // first cycle of each event of a slot's final pass, and the last of a few
  longint first_q[RhSlots][Events];
  longint last_read_q[RhSlots];
  longint last_end_q[RhSlots];
  longint last_aw_q[RhSlots];
  longint last_w_q[RhSlots];
  longint last_b_q[RhSlots];
  longint leaf_first_q[RhSlots][FanIn];
  longint leaf_last_q[RhSlots][FanIn];
  longint check_pending_q[RhSlots];
  bit final_q[RhSlots];

  // slots of the bursts in flight per leaf, and of the write bursts in order
  int unsigned burst_slot_q[FanIn][$];
  int unsigned aw_slot_q[$];
  int unsigned aw_beats_q[$];
  int unsigned tag_slot_q[int unsigned];
  int unsigned w_beat_q;

  int last_final_slot_q;

  function automatic string event_name(event_e which);
    case (which)
      EvFetchCmd: return "group command taken by rh_fetch";
      EvWriteCmd: return "group command taken by rh_write";
      EvCheckCmd: return "check command taken by rh_check";
      EvReadRequest: return "first read burst requested";
      EvReadBurst: return "first read burst granted";
      EvBufferBeat: return "first beat into a stream buffer";
      EvRootRecord: return "first record at the root";
      EvAwRequest: return "first AW of rh_write requested";
      EvAw: return "first AW of rh_write granted";
      default: return "first W beat of rh_write";
    endcase
  endfunction

  function automatic void note(int unsigned slot, event_e which);
    if (final_q[slot] && first_q[slot][which] == Never) first_q[slot][which] = longint'(cycle);
  endfunction

  function automatic void clear(int unsigned slot);
    final_q[slot] = 1'b1;
    for (int e = 0; e < Events; e++) first_q[slot][e] = Never;
    first_q[slot][EvCheckCmd] = check_pending_q[slot];
    check_pending_q[slot] = Never;
    last_read_q[slot] = Never;
    last_end_q[slot]  = Never;
    last_aw_q[slot]   = Never;
    last_w_q[slot]    = Never;
    last_b_q[slot]    = Never;
    for (int unsigned l = 0; l < FanIn; l++) begin
      leaf_first_q[slot][l] = Never;
      leaf_last_q[slot][l]  = Never;
    end
  endfunction

  function automatic void line(string what, longint at, longint origin);
    if (at == Never) $display("TIMELINE %-40s never", what);
    else $display("TIMELINE %-40s cycle %0d, %0d", what, at, at - origin);
  endfunction

  // one block of lines per changeover, relative to the old job's last index-list beat
  function automatic void report(int unsigned from, int unsigned to);
    longint origin = last_w_q[from];
    longint worst = Never;
    int worst_leaf = -1;
    $display("TIMELINE changeover from slot %0d to slot %0d at cycle %0d", from, to, origin);
    line("last read burst of the old job", last_read_q[from], origin);
    line("end marker of the old job at the root", last_end_q[from], origin);
    line("last AW of the old job", last_aw_q[from], origin);
    line("last write response of the old job", last_b_q[from], origin);
    for (int e = 0; e < Events; e++) line(event_name(event_e'(e)), first_q[to][e], origin);
    for (int unsigned l = 0; l < FanIn; l++) begin
      if (leaf_first_q[to][l] != Never && leaf_last_q[from][l] != Never
          && leaf_first_q[to][l] - leaf_last_q[from][l] > worst) begin
        worst = leaf_first_q[to][l] - leaf_last_q[from][l];
        worst_leaf = l;
      end
    end
    if (worst_leaf < 0) $display("TIMELINE %-40s none", "leaf wait for the first burst");
    else
      $display(
          "TIMELINE %-40s %0d cycles at most, at leaf %0d",
          "leaf wait for the first burst",
          worst,
          worst_leaf
      );
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (final_q[s]) begin
        check_pending_q[s] = Never;
        clear(s);
        final_q[s] = 1'b0;
      end
      foreach (burst_slot_q[l]) burst_slot_q[l].delete();
      aw_slot_q.delete();
      aw_beats_q.delete();
      tag_slot_q.delete();
      w_beat_q = 0;
      last_final_slot_q = -1;
    end else begin
      // commands; the first final-pass command of a slot starts its record
      if (write_cmd_valid_i && write_cmd_ready_i) begin
        if (!write_cmd_i.final_pass) final_q[write_cmd_i.slot] = 1'b0;
        else if (!final_q[write_cmd_i.slot] || first_q[write_cmd_i.slot][EvWriteCmd] != Never)
          clear(write_cmd_i.slot);
        note(write_cmd_i.slot, EvWriteCmd);
      end
      if (fetch_cmd_valid_i && fetch_cmd_ready_i) begin
        if (!fetch_cmd_i.final_pass) final_q[fetch_cmd_i.slot] = 1'b0;
        else if (!final_q[fetch_cmd_i.slot] || first_q[fetch_cmd_i.slot][EvFetchCmd] != Never)
          clear(fetch_cmd_i.slot);
        note(fetch_cmd_i.slot, EvFetchCmd);
      end

      // the check command may come before or after the group commands
      if (check_cmd_valid_i && check_cmd_ready_i) begin
        if (final_q[check_cmd_i.slot] && first_q[check_cmd_i.slot][EvCheckCmd] == Never)
          first_q[check_cmd_i.slot][EvCheckCmd] = longint'(cycle);
        else check_pending_q[check_cmd_i.slot] = longint'(cycle);
      end

      // reads; a leaf has one ID, so its bursts return in order
      // a request waits at the multiplexer while its client has bursts of another slot open
      if (rd_req_valid_i) note(rd_req_i.slot, EvReadRequest);
      if (wr_req_valid_i) note(wr_req_i.slot, EvAwRequest);

      if (rd_req_valid_i && rd_req_ready_i) begin
        automatic int unsigned leaf = int'(rd_req_i.tag) % FanIn;
        burst_slot_q[leaf].push_back(rd_req_i.slot);
        note(rd_req_i.slot, EvReadBurst);
        if (final_q[rd_req_i.slot]) begin
          last_read_q[rd_req_i.slot] = longint'(cycle);
          if (leaf_first_q[rd_req_i.slot][leaf] == Never)
            leaf_first_q[rd_req_i.slot][leaf] = longint'(cycle);
          leaf_last_q[rd_req_i.slot][leaf] = longint'(cycle);
        end
      end
      if (rd_rsp_valid_i) begin
        automatic int unsigned leaf = int'(rd_rsp_i.tag) % FanIn;
        if (burst_slot_q[leaf].size() != 0) begin
          note(burst_slot_q[leaf][0], EvBufferBeat);
          if (rd_rsp_i.last) void'(burst_slot_q[leaf].pop_front());
        end
      end

      // root
      if (root_valid_i && root_ready_i) begin
        if (root_end_i) begin
          if (final_q[root_slot_i]) last_end_q[root_slot_i] = longint'(cycle);
        end else begin
          note(root_slot_i, EvRootRecord);
        end
      end

      // writes
      if (wr_req_valid_i && wr_req_ready_i) begin
        aw_slot_q.push_back(wr_req_i.slot);
        aw_beats_q.push_back(int'(wr_req_i.len) + 1);
        tag_slot_q[int'(wr_req_i.tag)] = wr_req_i.slot;
        note(wr_req_i.slot, EvAw);
        if (final_q[wr_req_i.slot]) last_aw_q[wr_req_i.slot] = longint'(cycle);
      end
      if (wr_rsp_valid_i && tag_slot_q.exists(int'(wr_rsp_i.tag))) begin
        automatic int unsigned slot = tag_slot_q[int'(wr_rsp_i.tag)];
        if (final_q[slot]) last_b_q[slot] = longint'(cycle);
      end
      if (wr_data_valid_i && wr_data_ready_i && aw_slot_q.size() != 0) begin
        automatic int unsigned slot = aw_slot_q[0];
        if (final_q[slot]) begin
          if (first_q[slot][EvW] == Never && last_final_slot_q >= 0
              && last_final_slot_q != int'(slot)) begin
            first_q[slot][EvW] = longint'(cycle);
            report(last_final_slot_q, slot);
          end
          note(slot, EvW);
          last_w_q[slot] = longint'(cycle);
          last_final_slot_q = slot;
        end
        w_beat_q++;
        if (w_beat_q == aw_beats_q[0]) begin
          w_beat_q = 0;
          void'(aw_slot_q.pop_front());
          void'(aw_beats_q.pop_front());
        end
      end
    end
  end

endmodule

bind rh_top rh_tb_timeline #(
    .Cfg(Cfg)
) u_timeline (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .fetch_cmd_valid_i(fetch_cmd_valid),
    .fetch_cmd_ready_i(fetch_cmd_ready),
    .fetch_cmd_i      (fetch_cmd),
    .write_cmd_valid_i(write_cmd_valid),
    .write_cmd_ready_i(write_cmd_ready),
    .write_cmd_i      (write_cmd),
    .check_cmd_valid_i(check_cmd_valid),
    .check_cmd_ready_i(check_cmd_ready),
    .check_cmd_i      (check_cmd),
    .rd_req_valid_i   (rd_req_valid[RdClientFetch]),
    .rd_req_ready_i   (rd_req_ready[RdClientFetch]),
    .rd_req_i         (rd_req[RdClientFetch]),
    .rd_rsp_valid_i   (rd_rsp_valid[RdClientFetch]),
    .rd_rsp_i         (rd_rsp),
    .root_valid_i     (root_valid),
    .root_ready_i     (root_ready),
    .root_end_i       (root_end),
    .root_slot_i      (root_slot),
    .wr_req_valid_i   (wr_req_valid[WrClientWrite]),
    .wr_req_ready_i   (wr_req_ready[WrClientWrite]),
    .wr_req_i         (wr_req[WrClientWrite]),
    .wr_data_valid_i  (wr_data_valid[WrClientWrite]),
    .wr_data_ready_i  (wr_data_ready[WrClientWrite]),
    .wr_rsp_valid_i   (wr_rsp_valid[WrClientWrite]),
    .wr_rsp_i         (wr_rsp)
);
