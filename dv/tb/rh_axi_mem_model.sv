module rh_axi_mem_model
  import rh_tb_pkg::*;
#(
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic,
    parameter int unsigned BeatBytes = 64
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  localparam int unsigned BeatLog2 = $clog2(BeatBytes);
  localparam int unsigned DataW = 8 * BeatBytes;
  localparam int unsigned IdW = $bits(req_i.ar.id);

  typedef struct {
    logic [IdW-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned ready;
    longint unsigned held_until;
    logic [1:0] resp;
    int err_beat;
    int gate;
  } burst_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } wbeat_t;

  burst_t reads[$];
  burst_t writes[$];
  wbeat_t wdata[$];
  burst_t responses[$];
  int read_current;
  longint unsigned now;
  bit ar_held;

  function automatic int unsigned latency(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + $urandom % (hi - lo + 1);
  endfunction

  function automatic bit stall(int unsigned percent);
    return percent != 0 && ($urandom % 100) < percent;
  endfunction

  // Pick a burst whose latency has run out and that is the oldest of its id. A held burst is
  // passed over, also without reordering, but still keeps the younger bursts of its id behind it.
  // Those younger bursts are passed over too when the held burst is a gated one, because in
  // order they would otherwise stop every other id until the gate opens.
  function automatic int pick(ref burst_t queue[$], input bit reorder);
    int candidates[$];
    int unsigned free = 0;
    foreach (queue[i]) begin
      bit older_same_id = 0;
      bit behind_gate = 0;
      if (!reorder && free != 0) break;
      if (queue[i].held_until > now) continue;
      for (int j = 0; j < i; j++)
      if (queue[j].id == queue[i].id && queue[j].gate >= 0 && queue[j].held_until > now)
        behind_gate = 1;
      if (behind_gate) continue;
      free++;
      for (int j = 0; j < i; j++) if (queue[j].id == queue[i].id) older_same_id = 1;
      if (!older_same_id && queue[i].ready <= now) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  // A gated burst is ready once its latency has run out and no older burst of its id is left.
  // It is presented, past any stall, in the cycle before its handshake is due.
  function automatic int gated(ref burst_t queue[$]);
    int due = -1;
    foreach (queue[i]) begin
      bit older_same_id = 0;
      int gate = queue[i].gate;
      if (gate < 0 || mem_cfg.gate_sent[gate] != 0) continue;
      for (int j = 0; j < i; j++) if (queue[j].id == queue[i].id) older_same_id = 1;
      mem_cfg.gate_ready[gate] = !older_same_id && queue[i].ready <= now;
      if (mem_cfg.gate_at[gate] != 0 && cycle + 1 >= mem_cfg.gate_at[gate]) begin
        if (!mem_cfg.gate_ready[gate])
          tb_error("ERRGATE", $sformatf("gated error %0d not ready at its cycle", gate));
        else if (due < 0) due = i;
      end
    end
    return due;
  endfunction

  function automatic void gate_sent(ref burst_t queue[$], input int index);
    mem_cfg.gate_sent[queue[index].gate] = cycle + 1;
    queue[index].held_until = 0;
    tb_note($sformatf(
            "ERRGATE %0d %0d %03h %012h",
            queue[index].gate,
            cycle + 1,
            queue[index].id,
            queue[index].addr
            ));
  endfunction

  // an armed nth-burst error overrides the range errors of the burst
  function automatic void nth_error(ref burst_t item, input bit is_write);
    int hit = mem_cfg.nth_error(item.addr, is_write, int'(item.id[7:6]));
    item.err_beat = -1;
    item.gate = -1;
    if (hit < 0) return;
    item.resp = mem_cfg.nth_resp[hit];
    if (!is_write) item.err_beat = mem_cfg.nth_beat[hit];
    if (mem_cfg.nth_gate[hit]) begin
      item.gate = hit;
      item.held_until = '1;
    end
    tb_note($sformatf(
            "ERRNTH %0d %0d %03h %012h %0d", cycle, is_write, item.id, item.addr, item.resp));
  endfunction

  function automatic void check_request(string channel, logic [IdW-1:0] id, longint unsigned addr,
                                        int unsigned len, int unsigned size, int unsigned burst,
                                        int unsigned cache, int unsigned prot);
    longint unsigned bytes = longint'(len + 1) << size;
    string where = $sformatf("%s id=%03h addr=%012h len=%0d", channel, id, addr, len);
    if (burst != 1) tb_error("AXI_BURST", {where, $sformatf(" burst=%0d", burst)});
    if (size != BeatLog2) tb_error("AXI_SIZE", {where, $sformatf(" size=%0d", size)});
    if (bytes > 1024) tb_error("AXI_LEN", where);
    if (addr % BeatBytes != 0) tb_error("AXI_ALIGN", where);
    if ((addr >> 12) != ((addr + bytes - 1) >> 12)) tb_error("AXI_4K", where);
    if (cache != 0 || prot != 0) tb_error("AXI_CACHE_PROT", where);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      wdata.delete();
      responses.delete();
      read_current <= -1;
      ar_held <= 1'b0;
      rsp_o <= '0;
      now <= 0;
    end else begin
      axi_rsp_t next;
      int current;
      next = rsp_o;
      current = read_current;
      now <= now + 1;

      // read addresses
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst_t item;
        automatic longint unsigned addr = longint'(req_i.ar.addr);
        check_request("AR", req_i.ar.id, addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst,
                      req_i.ar.cache, req_i.ar.prot);
        item.id = req_i.ar.id;
        item.addr = addr;
        item.len = req_i.ar.len;
        item.beat = 0;
        item.ready = now + latency(mem_cfg.read_lat_min, mem_cfg.read_lat_max);
        item.held_until = 0;
        if (mem_cfg.holds(IdW > 8 ? int'(req_i.ar.id >> 8) : 0, int'(req_i.ar.id[7:6]))) begin
          item.held_until = mem_cfg.hold_cycles != 0 ? now + mem_cfg.hold_cycles : '1;
          mem_cfg.hold_taken++;
          tb_note($sformatf("HOLD %0d %03h %012h %0d", cycle, req_i.ar.id, addr, item.held_until));
        end
        item.resp = mem_cfg.response(addr, addr + (longint'(req_i.ar.len) + 1) * BeatBytes, 0);
        nth_error(item, 0);
        mem_cfg.apply_patches(addr, addr + (longint'(req_i.ar.len) + 1) * BeatBytes, mem);
        reads.push_back(item);
      end
      next.ar_ready = !stall(mem_cfg.stall_ar);

      // ARREADY hold of the case script
      if (ar_held && req_i.ar_valid) mem_cfg.ar_hold_waits++;
      if (mem_cfg.ar_hold != 0) begin
        next.ar_ready = 1'b0;
        mem_cfg.ar_hold--;
        ar_held <= 1'b1;
      end else begin
        if (ar_held) tb_note($sformatf("ARHOLD END %0d %0d", cycle, mem_cfg.ar_hold_waits));
        ar_held <= 1'b0;
      end

      // held reads go back to their own latency at a release
      if (mem_cfg.hold_release) begin
        int unsigned released = 0;
        foreach (reads[i]) begin
          if (reads[i].held_until > now) released++;
          reads[i].held_until = 0;
        end
        mem_cfg.hold_release = 0;
        tb_note($sformatf("RELEASE %0d %0d", cycle, released));
        if (released == 0) tb_error("HOLD_RELEASE", "no read burst was still held at the release");
      end

      // read data, a whole burst at a time unless beats of different ids interleave
      if (rsp_o.r_valid && req_i.r_ready) begin
        reads[current].beat++;
        if (reads[current].beat > reads[current].len) begin
          reads.delete(current);
          current = -1;
        end else if (mem_cfg.interleave) begin
          current = -1;
        end
      end
      if (!rsp_o.r_valid || req_i.r_ready) begin
        automatic int due = gated(reads);
        next.r_valid = 1'b0;
        // a due gated burst goes ahead, interleaved with a burst of another id if need be
        if (due >= 0) begin
          current = due;
          gate_sent(reads, due);
        end
        if (current < 0) current = pick(reads, mem_cfg.reorder);
        if (current >= 0 && (due >= 0 || !stall(mem_cfg.stall_r))) begin
          automatic burst_t item = reads[current];
          automatic beat_t  value = mem.read_beat(item.addr + item.beat * BeatBytes, BeatBytes);
          next.r_valid = 1'b1;
          next.r.id = item.id;
          next.r.data = value[DataW-1:0];
          next.r.resp = item.err_beat < 0 || item.beat == item.err_beat ? item.resp : 2'b00;
          next.r.last = item.beat == item.len;
        end
      end
      read_current <= current;

      // write addresses and data
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst_t item;
        automatic longint unsigned addr = longint'(req_i.aw.addr);
        check_request("AW", req_i.aw.id, addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst,
                      req_i.aw.cache, req_i.aw.prot);
        item.id = req_i.aw.id;
        item.addr = addr;
        item.len = req_i.aw.len;
        item.beat = 0;
        item.ready = 0;
        item.held_until = 0;
        item.resp = mem_cfg.response(addr, addr + (longint'(req_i.aw.len) + 1) * BeatBytes, 1);
        nth_error(item, 1);
        writes.push_back(item);
      end
      next.aw_ready = !stall(mem_cfg.stall_aw);
      if (req_i.w_valid && rsp_o.w_ready) begin
        wbeat_t item;
        item.data = req_i.w.data;
        item.strb = req_i.w.strb;
        item.last = req_i.w.last;
        wdata.push_back(item);
      end
      next.w_ready = !stall(mem_cfg.stall_w);

      // commit beats to their bursts
      while (writes.size() != 0 && wdata.size() != 0) begin
        automatic wbeat_t item = wdata.pop_front();
        automatic burst_t head = writes[0];
        automatic bit expect_last = head.beat == head.len;
        if (item.last != expect_last)
          tb_error("AXI_WLAST", $sformatf(
                   "id=%03h addr=%012h beat=%0d len=%0d wlast=%0d",
                   head.id,
                   head.addr,
                   head.beat,
                   head.len,
                   item.last
                   ));
        if (head.resp == 2'b00)
          mem.write_beat(head.addr + head.beat * BeatBytes, beat_t'(item.data), strb_t'(item.strb),
                         BeatBytes);
        writes[0].beat++;
        if (expect_last) begin
          head = writes.pop_front();
          head.ready = now + latency(mem_cfg.write_lat_min, mem_cfg.write_lat_max);
          responses.push_back(head);
        end
      end

      // write responses
      if (rsp_o.b_valid && req_i.b_ready) next.b_valid = 1'b0;
      if (!next.b_valid) begin
        automatic int due = gated(responses);
        automatic int index = due >= 0 ? due : pick(responses, mem_cfg.reorder);
        if (due >= 0) gate_sent(responses, due);
        if (index >= 0 && (due >= 0 || !stall(mem_cfg.stall_b))) begin
          next.b_valid = 1'b1;
          next.b.id = responses[index].id;
          next.b.resp = responses[index].resp;
          responses.delete(index);
        end
      end

      rsp_o <= next;
      env.mem_outstanding = reads.size() + writes.size() + wdata.size() + responses.size()
          + int'(next.r_valid) + int'(next.b_valid);
    end
  end

  // payload stable while valid waits for ready
  property stable_while_waiting(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (stable_while_waiting(req_i.ar_valid, rsp_o.ar_ready, req_i.ar))
  else tb_error("AXI_AR_STABLE", "AR changed or dropped while waiting");
  assert property (stable_while_waiting(req_i.aw_valid, rsp_o.aw_ready, req_i.aw))
  else tb_error("AXI_AW_STABLE", "AW changed or dropped while waiting");
  assert property (stable_while_waiting(req_i.w_valid, rsp_o.w_ready, req_i.w))
  else tb_error("AXI_W_STABLE", "W changed or dropped while waiting");

endmodule
