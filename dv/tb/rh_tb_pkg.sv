`include "rh_axi_typedef.svh"

package rh_tb_pkg;

  `RH_AXIL_TYPEDEF(rh_axil, 12)

  localparam int unsigned LineBytes = 64;
  localparam int unsigned MaxBeatBytes = 128;

  typedef logic [8*LineBytes-1:0] line_t;
  typedef logic [8*MaxBeatBytes-1:0] beat_t;
  typedef logic [MaxBeatBytes-1:0] strb_t;

  // logging
  int log_fd;
  longint unsigned cycle = 0;
  int unsigned error_count = 0;

  function automatic void tb_error(string kind, string msg);
    error_count++;
    $fdisplay(log_fd, "ERROR %s %0d %s", kind, cycle, msg);
    $display("ERROR %s cycle %0d %s", kind, cycle, msg);
  endfunction

  function automatic void tb_watchdog(string msg);
    $fdisplay(log_fd, "WATCHDOG %0d %s", cycle, msg);
    $fflush(log_fd);
    $fatal(1, "watchdog: %s", msg);
  endfunction

  function automatic void tb_note(string msg);
    $fdisplay(log_fd, "%s", msg);
  endfunction

  // sparse byte memory, stored by 64-byte line
  class sparse_mem;
    line_t lines[longint unsigned];
    bit written[longint unsigned];

    // unwritten bytes read as a pattern of their address
    static function logic [7:0] fill(longint unsigned addr);
      return 8'(addr ^ (addr >> 8) ^ 8'h5A);
    endfunction

    function line_t get_line(longint unsigned line);
      line_t value;
      if (lines.exists(line)) return lines[line];
      for (int i = 0; i < LineBytes; i++) value[8*i+:8] = fill(line * LineBytes + i);
      return value;
    endfunction

    function logic [7:0] read_byte(longint unsigned addr);
      line_t value = get_line(addr / LineBytes);
      return value[8*(addr%LineBytes)+:8];
    endfunction

    function void write_byte(longint unsigned addr, logic [7:0] data);
      longint unsigned line = addr / LineBytes;
      line_t value = get_line(line);
      value[8*(addr%LineBytes)+:8] = data;
      lines[line] = value;
    endfunction

    // beat-aligned accesses, beats of 32 bytes share a line
    function beat_t read_beat(longint unsigned addr, int unsigned nbytes);
      beat_t value = '0;
      if (nbytes < LineBytes) begin
        line_t line = get_line(addr / LineBytes);
        for (int i = 0; i < nbytes; i++) value[8*i+:8] = line[8*((addr%LineBytes)+i)+:8];
        return value;
      end
      for (int unsigned offset = 0; offset < nbytes; offset += LineBytes)
      value[8*offset+:8*LineBytes] = get_line((addr + offset) / LineBytes);
      return value;
    endfunction

    function void write_beat(longint unsigned addr, beat_t data, strb_t strb, int unsigned nbytes);
      for (int unsigned offset = 0; offset < nbytes; offset += LineBytes) begin
        longint unsigned line = (addr + offset) / LineBytes;
        int unsigned first = (addr + offset) % LineBytes;
        int unsigned span = nbytes - offset < LineBytes ? nbytes - offset : LineBytes;
        line_t value;
        if (strb[offset+:LineBytes] == '0) continue;
        value = get_line(line);
        for (int i = 0; i < span; i++)
        if (strb[offset+i]) value[8*(first+i)+:8] = data[8*(offset+i)+:8];
        lines[line] = value;
      end
    endfunction
  endclass

  // memory model settings, changed by the case script
  class mem_settings;
    int unsigned read_lat_min = 1;
    int unsigned read_lat_max = 1;
    int unsigned write_lat_min = 1;
    int unsigned write_lat_max = 1;
    bit reorder = 0;
    bit interleave = 0;
    int unsigned stall_ar = 0;
    int unsigned stall_r = 0;
    int unsigned stall_aw = 0;
    int unsigned stall_w = 0;
    int unsigned stall_b = 0;
    // error ranges
    longint unsigned err_lo[$];
    longint unsigned err_hi[$];
    logic [1:0] err_resp[$];
    bit err_read[$];
    bit err_write[$];
    int unsigned err_rate = 0;
    logic [1:0] err_rate_resp = 2'b10;
    // error on the nth burst of one client that starts inside a range, on one read beat or all
    longint unsigned nth_lo[$];
    longint unsigned nth_hi[$];
    bit nth_write[$];
    int unsigned nth_client[$];
    int unsigned nth_left[$];
    logic [1:0] nth_resp[$];
    int nth_beat[$];
    // A gated error response waits in the memory until the script gives it a cycle. The memory
    // sets ready once it could present the response in order, and presents it so that its
    // handshake falls on cycle at, then sets sent.
    bit nth_gate[$];
    bit gate_ready[$];
    longint unsigned gate_at[$];
    longint unsigned gate_sent[$];
    // patches applied at the first read that overlaps their trigger range
    longint unsigned patch_lo[$];
    longint unsigned patch_hi[$];
    longint unsigned patch_addr[$];
    int unsigned patch_len[$];
    logic [511:0] patch_data[$];
    // read hold of one slot, and optionally one client, taken at the AR
    bit hold_on = 0;
    int unsigned hold_slot = 0;
    int hold_client = -1;
    longint unsigned hold_cycles = 0;
    int unsigned hold_taken = 0;
    bit hold_release = 0;
    // ARREADY held low for a number of cycles, and the cycles an AR waited meanwhile
    int unsigned ar_hold = 0;
    int unsigned ar_hold_waits = 0;

    function bit holds(int unsigned slot, int unsigned client);
      return hold_on && slot == hold_slot && (hold_client < 0 || client == hold_client);
    endfunction

    function logic [1:0] response(longint unsigned lo, longint unsigned hi, bit is_write);
      foreach (err_lo[i])
      if (lo < err_hi[i] && err_lo[i] < hi && (is_write ? err_write[i] : err_read[i]))
        return err_resp[i];
      if (err_rate != 0 && ($urandom % 1000) < err_rate) return err_rate_resp;
      return 2'b00;
    endfunction

    // the entry whose count runs out at this burst, or -1
    function int nth_error(longint unsigned addr, bit is_write, int unsigned client);
      int hit = -1;
      foreach (nth_lo[i]) begin
        if (nth_left[i] == 0 || nth_write[i] != is_write || nth_client[i] != client) continue;
        if (addr < nth_lo[i] || addr >= nth_hi[i]) continue;
        nth_left[i]--;
        if (nth_left[i] == 0) hit = i;
      end
      return hit;
    endfunction

    function void apply_patches(longint unsigned lo, longint unsigned hi, sparse_mem target);
      for (int i = patch_lo.size() - 1; i >= 0; i--) begin
        if (!(lo < patch_hi[i] && patch_lo[i] < hi)) continue;
        for (int b = 0; b < patch_len[i]; b++)
        target.write_byte(patch_addr[i] + b, patch_data[i][8*b+:8]);
        tb_note($sformatf("CORRUPT %0d %012h %0d", cycle, patch_addr[i], patch_len[i]));
        patch_lo.delete(i);
        patch_hi.delete(i);
        patch_addr.delete(i);
        patch_len.delete(i);
        patch_data.delete(i);
      end
    endfunction
  endclass

  // job windows as the testbench knows them
  typedef enum int {
    KindHeader,
    KindTrace,
    KindScratch,
    KindIndex,
    KindTraceOut
  } win_kind_e;

  class window_t;
    win_kind_e kind;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned round_lo;
    longint unsigned round_hi;
    bit read;
    bit write;
    longint unsigned events;
    longint unsigned read_events;
    longint unsigned write_events;
  endclass

  class job_t;
    int uid;
    int unsigned tag;
    bit active;
    bit done;
    window_t windows[$];
    longint unsigned submit_cycle;
    longint unsigned abort_cycle;
    bit aborted;
    longint unsigned done_cycle;
    // index-list writes
    longint unsigned index_bytes;
    longint unsigned index_first;
    longint unsigned index_last;
    longint unsigned wbeats_before_first;
    longint unsigned wbeats_at_last;
    // index-list beats by the cycle of their W handshake, which can come before the AW
    longint unsigned index_w_first;
    longint unsigned index_w_last;
    longint unsigned index_bytes_before_abort;
    longint unsigned index_w_last_before_abort;
    // run-generation writes to scratch
    longint unsigned rungen_beats;
    longint unsigned rungen_last;
    longint unsigned rungen_bytes;
    // run-generation bytes and index bytes at the latest ABORT write of any job
    longint unsigned rungen_bytes_at_abort;
    longint unsigned index_bytes_at_abort;
    longint unsigned scratch_reads_at_abort;
    // reads under the job's slot, and the slot that must stay quiet after an aborted completion
    longint unsigned slot_reads;
    longint unsigned reads_after_abort;
    longint unsigned reads_at_done;
    int quiet_slot = -1;
    longint unsigned quiet_requests;
    // first error response under the job's slot, and the requests of the slot after it
    longint unsigned error_cycle;
    longint unsigned requests_after_error;
    longint unsigned last_request_after_error;
    // index-list beats paired with their AW
    longint unsigned index_beats;
  endclass

  class env_state;
    job_t jobs[$];
    longint unsigned ring_lo[2];
    longint unsigned ring_hi[2];
    bit ring_valid[2];
    longint unsigned cpl_lo;
    longint unsigned cpl_hi;
    bit cpl_valid;
    int unsigned beat_bytes;
    longint unsigned wbeats;
    longint unsigned violations;
    longint unsigned ar_count;
    longint unsigned aw_count;
    int unsigned mem_outstanding;
    // completion write attempts by tag, descriptor reads by ring
    int unsigned cpl_tries[int unsigned];
    int unsigned desc_reads[2];
    longint unsigned desc_read_cycle[2];
    // job bound to each slot of the AXI ID, from its first request to its completion entry
    job_t slot_job[4];
    // aborted job whose completion entry is written, per slot, until a new job takes the slot
    job_t quiet_job[4];
    // strobed index-list bytes of every job since the block's reset
    longint unsigned index_bytes_total;
    // print descriptor reads and completion entries
    bit ring_log;

    function job_t find_uid(int uid);
      foreach (jobs[i]) if (jobs[i].uid == uid) return jobs[i];
      return null;
    endfunction

    // oldest job in flight with this tag
    function job_t find_active_tag(int unsigned tag);
      foreach (jobs[i]) if (jobs[i].active && jobs[i].tag == tag) return jobs[i];
      return null;
    endfunction

    function void release_job(job_t job);
      foreach (slot_job[s]) if (slot_job[s] == job) slot_job[s] = null;
    endfunction

    function void violation(string kind, string msg);
      violations++;
      tb_error(kind, msg);
    endfunction
  endclass

  sparse_mem mem = new();
  mem_settings mem_cfg = new();
  env_state env = new();

endpackage
