package rh_host_pkg;

  import rh_pkg::*;
  import rh_tb_pkg::*;

  localparam int unsigned AccessLimit = 20000;

  class rh_host;
    virtual rh_tb_if vif;
    rh_axil_req_t req;
    longint unsigned ring_base[2];
    int unsigned ring_log2[2];
    int unsigned ring_tail[2];
    longint unsigned cpl_base;
    int unsigned cpl_log2;
    int unsigned cpl_head;
    int unsigned completions;
    int unsigned irq_polls;
    int unsigned poll_interval = 256;

    function new(virtual rh_tb_if vif);
      this.vif = vif;
      req = '0;
    endfunction

    task automatic tick(int unsigned count = 1);
      repeat (count) @(vif.cb);
    endtask

    task automatic drive();
      vif.cb.req <= req;
    endtask

    task automatic reg_write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
      bit aw_done = 0;
      bit w_done = 0;
      int unsigned waited = 0;
      req.aw.addr  = addr;
      req.aw.prot  = '0;
      req.aw_valid = 1'b1;
      req.w.data   = data;
      req.w.strb   = 4'hF;
      req.w_valid  = 1'b1;
      req.b_ready  = 1'b1;
      drive();
      do begin
        @(vif.cb);
        if (req.aw_valid && vif.cb.rsp.aw_ready) begin
          aw_done = 1;
          req.aw_valid = 1'b0;
        end
        if (req.w_valid && vif.cb.rsp.w_ready) begin
          w_done = 1;
          req.w_valid = 1'b0;
        end
        drive();
        if (++waited > AccessLimit)
          tb_watchdog($sformatf("register write %03h not accepted", addr));
      end while (!(aw_done && w_done));
      do begin
        @(vif.cb);
        if (++waited > AccessLimit) tb_watchdog($sformatf("no write response for %03h", addr));
      end while (!vif.cb.rsp.b_valid);
      resp = vif.cb.rsp.b_resp;
      req.b_ready = 1'b0;
      drive();
    endtask

    task automatic reg_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
      int unsigned waited = 0;
      req.ar.addr  = addr;
      req.ar.prot  = '0;
      req.ar_valid = 1'b1;
      req.r_ready  = 1'b1;
      drive();
      do begin
        @(vif.cb);
        if (++waited > AccessLimit) tb_watchdog($sformatf("register read %03h not accepted", addr));
      end while (!vif.cb.rsp.ar_ready);
      req.ar_valid = 1'b0;
      drive();
      do begin
        @(vif.cb);
        if (++waited > AccessLimit) tb_watchdog($sformatf("no read data for %03h", addr));
      end while (!vif.cb.rsp.r_valid);
      data = vif.cb.rsp.r_data;
      resp = vif.cb.rsp.r_resp;
      req.r_ready = 1'b0;
      drive();
    endtask

    task automatic write(logic [11:0] addr, logic [31:0] data);
      logic [1:0] resp;
      reg_write(addr, data, resp);
      if (resp != 2'b00) tb_error("REG_RESP", $sformatf("write %03h resp %0d", addr, resp));
    endtask

    task automatic read(logic [11:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      reg_read(addr, data, resp);
      if (resp != 2'b00) tb_error("REG_RESP", $sformatf("read %03h resp %0d", addr, resp));
    endtask

    // Two writes, the second presented a given number of cycles after the first. The block may
    // take the second before it answers the first, so both responses can land on any pair of
    // edges. The cycles at which the responses are seen are returned.
    task automatic write_pair(logic [11:0] first_addr, logic [31:0] first_data,
                              logic [11:0] second_addr, logic [31:0] second_data,
                              int unsigned delay, output longint unsigned first_done,
                              output longint unsigned second_done);
      logic [11:0] addr[2] = '{first_addr, second_addr};
      logic [31:0] data[2] = '{first_data, second_data};
      int unsigned aw_sent = 0;
      int unsigned w_sent = 0;
      int unsigned answered = 0;
      int unsigned elapsed = 0;
      first_done  = 0;
      second_done = 0;
      req.aw.prot = '0;
      req.w.strb  = 4'hF;
      req.b_ready = 1'b1;
      while (answered < 2) begin
        req.aw_valid = aw_sent < 2 && (aw_sent == 0 || elapsed >= delay);
        req.aw.addr  = addr[aw_sent%2];
        req.w_valid  = w_sent < 2 && (w_sent == 0 || elapsed >= delay);
        req.w.data   = data[w_sent%2];
        drive();
        @(vif.cb);
        elapsed++;
        if (req.aw_valid && vif.cb.rsp.aw_ready) aw_sent++;
        if (req.w_valid && vif.cb.rsp.w_ready) w_sent++;
        if (vif.cb.rsp.b_valid) begin
          if (vif.cb.rsp.b_resp != 2'b00)
            tb_error("REG_RESP", $sformatf("write %03h resp %0d", addr[answered], vif.cb.rsp.b_resp
                     ));
          if (answered == 0) first_done = cycle;
          else second_done = cycle;
          answered++;
        end
        if (elapsed > AccessLimit) tb_watchdog("register write pair not answered");
      end
      req.aw_valid = 1'b0;
      req.w_valid  = 1'b0;
      req.b_ready  = 1'b0;
      drive();
    endtask

    // rings
    function automatic logic [11:0] ring_reg(int ring, int unsigned offset);
      return (ring == 0 ? RegHringBaseLo : RegNringBaseLo) + 12'(offset);
    endfunction

    task automatic setup_ring(int ring, longint unsigned base, int unsigned log2);
      ring_base[ring] = base;
      ring_log2[ring] = log2;
      ring_tail[ring] = 0;
      env.ring_lo[ring] = base;
      env.ring_hi[ring] = base + (longint'(128) << log2);
      env.ring_valid[ring] = 1;
      write(ring_reg(ring, 'h0), base[31:0]);
      write(ring_reg(ring, 'h4), 32'(base >> 32));
      write(ring_reg(ring, 'h8), log2);
      write(ring_reg(ring, 'hC), 0);
      write(ring_reg(ring, 'h10), 0);
    endtask

    task automatic setup_cpl(longint unsigned base, int unsigned log2);
      move_cpl(base, log2, 0);
    endtask

    // SIZE written with any value while the ring is disabled, HEAD and TAIL at 0, and the ring
    // laid out with the entries that the value gives (ring 2 is the completion ring)
    task automatic resize_ring(int ring, logic [31:0] value, int unsigned log2);
      if (ring == 2) begin
        cpl_log2   = log2;
        cpl_head   = 0;
        env.cpl_hi = cpl_base + (longint'(32) << log2);
        write(RegCringSize, value);
        write(RegCringHead, 0);
        write(RegCringTail, 0);
      end else begin
        ring_log2[ring]   = log2;
        ring_tail[ring]   = 0;
        env.ring_hi[ring] = ring_base[ring] + (longint'(128) << log2);
        write(ring_reg(ring, 'h8), value);
        write(ring_reg(ring, 'hC), 0);
        write(ring_reg(ring, 'h10), 0);
      end
    endtask

    // a stopped completion ring takes new place and indexes
    task automatic move_cpl(longint unsigned base, int unsigned log2, int unsigned index);
      cpl_base = base;
      cpl_log2 = log2;
      cpl_head = index;
      env.cpl_lo = base;
      env.cpl_hi = base + (longint'(32) << log2);
      env.cpl_valid = 1;
      write(RegCringBaseLo, base[31:0]);
      write(RegCringBaseHi, 32'(base >> 32));
      write(RegCringSize, log2);
      write(RegCringHead, index);
      write(RegCringTail, index);
    endtask

    function automatic void post(int ring, logic [1023:0] desc);
      longint unsigned addr = ring_base[ring] + longint'(ring_tail[ring]) * 128;
      for (int i = 0; i < 128; i++) mem.write_byte(addr + i, desc[8*i+:8]);
      ring_tail[ring] = (ring_tail[ring] + 1) % (1 << ring_log2[ring]);
    endfunction

    task automatic doorbell(int ring);
      write(ring_reg(ring, 'h10), ring_tail[ring]);
    endtask

    // completion service
    task automatic service();
      logic [31:0] tail;
      write(RegIrqStatus, 32'h1);
      read(RegCringTail, tail);
      tail = tail % (1 << cpl_log2);
      while (cpl_head != tail) begin
        longint unsigned addr = cpl_base + longint'(cpl_head) * 32;
        logic [255:0] entry;
        for (int i = 0; i < 32; i++) entry[8*i+:8] = mem.read_byte(addr + i);
        tb_note($sformatf(
                "CPL %08h %02h %06h %08h %08h %0d %0d",
                entry[31:0],
                entry[39:32],
                entry[63:40],
                entry[95:64],
                entry[127:96],
                entry[255:128] != '0,
                cycle
                ));
        cpl_head = (cpl_head + 1) % (1 << cpl_log2);
        completions++;
      end
      write(RegCringHead, cpl_head);
    endtask

    task automatic wait_completions(int unsigned target, longint unsigned limit);
      longint unsigned start = cycle;
      while (completions < target) begin
        int unsigned waited = 0;
        while (!vif.cb.irq && waited < poll_interval) begin
          @(vif.cb);
          waited++;
        end
        if (!vif.cb.irq) irq_polls++;
        service();
        if (cycle - start > limit)
          tb_watchdog($sformatf(
                      "%0d of %0d completions after %0d cycles", completions, target, limit));
      end
    endtask

    function automatic void reset_state();
      ring_tail = '{0, 0};
      cpl_head = 0;
      completions = 0;
      req = '0;
    endfunction
  endclass

endpackage
