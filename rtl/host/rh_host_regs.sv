module rh_host_regs
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned IndexW = 16,
    parameter type axil_req_t = logic,
    parameter type axil_rsp_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  axil_req_t reg_req_i,
    output axil_rsp_t reg_rsp_o,
    output logic      irq_o,

    output logic [1:0]              ring_enable_o,
    output logic [1:0][RhAddrW-1:0] ring_base_o,
    output logic [1:0][ IndexW-1:0] ring_head_o,
    output logic [1:0][ IndexW-1:0] ring_tail_o,
    input  logic [1:0]              ring_advance_i,
    input  logic [1:0]              ring_stop_i,
    input  logic [1:0]              ring_reading_i,

    output logic                                cring_enable_o,
    output logic [RhAddrW-1:$clog2(RhCplBytes)] cring_base_o,
    output logic [                  IndexW-1:0] cring_tail_o,
    output logic                                cring_full_o,
    input  logic                                cring_advance_i,
    input  logic                                cring_stop_i,
    input  logic                                cring_attempt_i,

    output logic        abort_valid_o,
    output logic [31:0] abort_tag_o,
    input  logic        abort_miss_i,

    output rh_global_t global_o,

    input logic [RhSlots-1:0] slots_busy_i,
    input logic               mem_idle_i,
    input logic               engine_busy_i,
    input logic [        7:0] perf_records_i,
    input logic               perf_wr_idle_i
);

  localparam int unsigned Rings = 2;
  localparam int unsigned SizeW = 32;
  localparam int unsigned IrqBits = 4;
  localparam int unsigned DescAlign = $clog2(RhDescBytes);
  localparam int unsigned CplAlign = $clog2(RhCplBytes);

  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqRingError = 1;
  localparam int unsigned IrqAbortMiss = 2;
  localparam int unsigned IrqCringStop = 3;

  localparam int unsigned CtrlCring = 2;

  localparam logic [31:0] ConfigValue = {
    8'd0, 8'(Cfg.max_key), 4'd0, 4'(Cfg.lanes), 8'(Cfg.fan_in)
  };

  // register offsets of the two descriptor rings
  localparam logic [Rings-1:0][11:0] RingBaseLo = {RegNringBaseLo, RegHringBaseLo};
  localparam logic [Rings-1:0][11:0] RingBaseHi = {RegNringBaseHi, RegHringBaseHi};
  localparam logic [Rings-1:0][11:0] RingSize = {RegNringSize, RegHringSize};
  localparam logic [Rings-1:0][11:0] RingHead = {RegNringHead, RegHringHead};
  localparam logic [Rings-1:0][11:0] RingTail = {RegNringTail, RegHringTail};

  // SIZE keeps the whole word written, and a value outside 1 to 16 acts as 1
  function automatic logic [IndexW-1:0] size_mask(logic [SizeW-1:0] size);
    logic [IndexW:0] entries;
    if (size == '0 || size > SizeW'(IndexW)) begin
      return IndexW'(1);
    end
    entries = (IndexW + 1)'(1) << size;
    return IndexW'(entries - 1'b1);
  endfunction

  logic                                           active_q;

  logic                                           aw_held_q;
  logic [              11:2]                      aw_addr_q;
  logic                                           w_held_q;
  logic [              31:0]                      w_data_q;
  logic                                           b_valid_q;
  logic                                           ar_held_q;
  logic [              11:2]                      ar_addr_q;
  logic                                           r_valid_q;
  logic [              31:0]                      r_data_q;
  logic [              31:0]                      read_value;

  logic                                           write_en;
  logic [              11:0]                      write_addr;
  logic [              31:0]                      write_data;

  logic [               2:0]                      ctrl_q;
  logic [         Rings-1:0]                      stopped_q;
  logic                                           cring_stopped_q;
  logic [       IrqBits-1:0]                      irq_status_q;
  logic [       IrqBits-1:0]                      irq_enable_q;
  logic [       IrqBits-1:0]                      irq_set;
  logic [       IrqBits-1:0]                      irq_clear;
  logic                                           global_check_q;
  logic [               4:0]                      global_cap_q;

  logic [         Rings-1:0][RhAddrW-1:DescAlign] ring_base_q;
  logic [         Rings-1:0][          SizeW-1:0] ring_size_q;
  logic [         Rings-1:0][         IndexW-1:0] ring_mask_q;
  logic [         Rings-1:0][         IndexW-1:0] ring_head_q;
  logic [         Rings-1:0][         IndexW-1:0] ring_tail_q;

  logic [RhAddrW-1:CplAlign]                      cring_base_q;
  logic [         SizeW-1:0]                      cring_size_q;
  logic [        IndexW-1:0]                      cring_mask_q;
  logic [        IndexW-1:0]                      cring_head_q;
  logic [        IndexW-1:0]                      cring_tail_q;
  logic [        IndexW-1:0]                      cring_next;

  logic [              31:0]                      perf_cycles_q;
  logic [              31:0]                      perf_jobs_q;
  logic [              31:0]                      perf_records_q;
  logic [              31:0]                      perf_wr_idle_q;

  logic                                           idle;
  logic [              31:0]                      status_value;

  // axi4-lite handshakes
  assign write_en   = aw_held_q && w_held_q && !b_valid_q;
  assign write_addr = {aw_addr_q[11:2], 2'b00};
  assign write_data = w_data_q;

  always_comb begin
    reg_rsp_o          = '0;
    reg_rsp_o.aw_ready = active_q && !aw_held_q;
    reg_rsp_o.w_ready  = active_q && !w_held_q;
    reg_rsp_o.b_valid  = b_valid_q;
    reg_rsp_o.b_resp   = AxiRespOkay;
    reg_rsp_o.ar_ready = active_q && !ar_held_q && !r_valid_q;
    reg_rsp_o.r_valid  = r_valid_q;
    reg_rsp_o.r_data   = r_data_q;
    reg_rsp_o.r_resp   = AxiRespOkay;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      b_valid_q <= 1'b0;
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      active_q <= 1'b1;

      if (reg_rsp_o.aw_ready && reg_req_i.aw_valid) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= reg_req_i.aw.addr[11:2];
      end else if (write_en) begin
        aw_held_q <= 1'b0;
      end

      if (reg_rsp_o.w_ready && reg_req_i.w_valid) begin
        w_held_q <= 1'b1;
        w_data_q <= reg_req_i.w.data;
      end else if (write_en) begin
        w_held_q <= 1'b0;
      end

      if (write_en) begin
        b_valid_q <= 1'b1;
      end else if (reg_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end

      if (reg_rsp_o.ar_ready && reg_req_i.ar_valid) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= reg_req_i.ar.addr[11:2];
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= read_value;
      end else if (reg_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // control and interrupt registers
  always_comb begin
    irq_set                = '0;
    irq_set[IrqCompletion] = cring_advance_i;
    irq_set[IrqRingError]  = |ring_stop_i;
    irq_set[IrqAbortMiss]  = abort_miss_i;
    irq_set[IrqCringStop]  = cring_stop_i;
    irq_clear              = '0;
    if (write_en && write_addr == RegIrqStatus) begin
      irq_clear = write_data[IrqBits-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q          <= '0;
      stopped_q       <= '0;
      cring_stopped_q <= 1'b0;
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      global_check_q  <= 1'b1;
      global_cap_q    <= '0;
      abort_valid_o   <= 1'b0;
      abort_tag_o     <= '0;
    end else begin
      abort_valid_o <= 1'b0;

      if (write_en) begin
        case (write_addr)
          RegCtrl: begin
            ctrl_q <= write_data[2:0];
            for (int r = 0; r < Rings; r++) begin
              if (write_data[r]) begin
                stopped_q[r] <= 1'b0;
              end
            end
            if (write_data[CtrlCring]) begin
              cring_stopped_q <= 1'b0;
            end
          end
          RegIrqEnable: irq_enable_q <= write_data[IrqBits-1:0];
          RegAbort: begin
            abort_valid_o <= 1'b1;
            abort_tag_o   <= write_data;
          end
          RegGlobal: begin
            global_check_q <= write_data[0];
            global_cap_q   <= write_data[12:8];
          end
          default: ;
        endcase
      end

      // a ring stop overrides a CTRL write in the same cycle
      for (int r = 0; r < Rings; r++) begin
        if (ring_stop_i[r]) begin
          ctrl_q[r]    <= 1'b0;
          stopped_q[r] <= 1'b1;
        end
      end
      if (cring_stop_i) begin
        ctrl_q[CtrlCring] <= 1'b0;
        cring_stopped_q   <= 1'b1;
      end

      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  // descriptor ring registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_mask_q <= {Rings{IndexW'(1)}};
      ring_head_q <= '0;
      ring_tail_q <= '0;
    end else begin
      for (int r = 0; r < Rings; r++) begin
        if (ring_advance_i[r]) begin
          ring_head_q[r] <= (ring_head_o[r] + 1'b1) & ring_mask_q[r];
        end
        if (write_en && write_addr == RingTail[r]) begin
          ring_tail_q[r] <= write_data[IndexW-1:0];
        end
        // a descriptor read or waiting descriptor keeps the ring where it is
        if (write_en && !ctrl_q[r] && !ring_reading_i[r]) begin
          if (write_addr == RingBaseLo[r]) begin
            ring_base_q[r][31:DescAlign] <= write_data[31:DescAlign];
          end
          if (write_addr == RingBaseHi[r]) begin
            ring_base_q[r][RhAddrW-1:32] <= write_data[RhAddrW-33:0];
          end
          if (write_addr == RingSize[r]) begin
            ring_size_q[r] <= write_data[SizeW-1:0];
            ring_mask_q[r] <= size_mask(write_data[SizeW-1:0]);
          end
          if (write_addr == RingHead[r]) begin
            ring_head_q[r] <= write_data[IndexW-1:0];
          end
        end
      end
    end
  end

  // completion ring registers
  assign cring_next = (cring_tail_o + 1'b1) & cring_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cring_base_q <= '0;
      cring_size_q <= '0;
      cring_mask_q <= IndexW'(1);
      cring_head_q <= '0;
      cring_tail_q <= '0;
    end else begin
      if (cring_advance_i) begin
        cring_tail_q <= cring_next;
      end
      if (write_en && write_addr == RegCringHead) begin
        cring_head_q <= write_data[IndexW-1:0];
      end
      if (write_en && !ctrl_q[CtrlCring] && !cring_attempt_i) begin
        case (write_addr)
          RegCringBaseLo: cring_base_q[31:CplAlign] <= write_data[31:CplAlign];
          RegCringBaseHi: cring_base_q[RhAddrW-1:32] <= write_data[RhAddrW-33:0];
          RegCringSize: begin
            cring_size_q <= write_data[SizeW-1:0];
            cring_mask_q <= size_mask(write_data[SizeW-1:0]);
          end
          RegCringTail: cring_tail_q <= write_data[IndexW-1:0];
          default: ;
        endcase
      end
    end
  end

  // performance counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_cycles_q  <= '0;
      perf_jobs_q    <= '0;
      perf_records_q <= '0;
      perf_wr_idle_q <= '0;
    end else begin
      perf_cycles_q  <= perf_cycles_q + 1'b1;
      perf_jobs_q    <= perf_jobs_q + 32'(cring_advance_i);
      perf_records_q <= perf_records_q + 32'(perf_records_i);
      perf_wr_idle_q <= perf_wr_idle_q + 32'(perf_wr_idle_i);
    end
  end

  // outputs to the engines
  for (genvar r = 0; r < Rings; r++) begin : gen_ring_out
    assign ring_enable_o[r] = ctrl_q[r];
    assign ring_base_o[r]   = {ring_base_q[r], DescAlign'(0)};
    assign ring_head_o[r]   = ring_head_q[r] & ring_mask_q[r];
    assign ring_tail_o[r]   = ring_tail_q[r] & ring_mask_q[r];
  end

  assign cring_enable_o = ctrl_q[CtrlCring];
  assign cring_base_o = cring_base_q;
  assign cring_tail_o = cring_tail_q & cring_mask_q;
  assign cring_full_o = cring_next == (cring_head_q & cring_mask_q);

  assign global_o = '{check_enable: global_check_q, run_cap_log2: global_cap_q};
  assign irq_o = |(irq_status_q & irq_enable_q);

  // read data
  assign idle = slots_busy_i == '0 && mem_idle_i && !engine_busy_i;
  assign status_value = {
    20'd0,
    cring_attempt_i,
    ring_reading_i,
    cring_stopped_q,
    slots_busy_i,
    cring_full_o,
    stopped_q,
    idle
  };

  always_comb begin
    read_value = '0;
    case ({
      ar_addr_q[11:2], 2'b00
    })
      RegId:          read_value = RhIdValue;
      RegVersion:     read_value = RhVersionValue;
      RegConfig:      read_value = ConfigValue;
      RegCtrl:        read_value = 32'(ctrl_q);
      RegStatus:      read_value = status_value;
      RegIrqStatus:   read_value = 32'(irq_status_q);
      RegIrqEnable:   read_value = 32'(irq_enable_q);
      RegGlobal:      read_value = {19'd0, global_cap_q, 7'd0, global_check_q};
      RegHringBaseLo: read_value = {ring_base_q[0][31:DescAlign], DescAlign'(0)};
      RegHringBaseHi: read_value = 32'(ring_base_q[0][RhAddrW-1:32]);
      RegHringSize:   read_value = 32'(ring_size_q[0]);
      RegHringHead:   read_value = 32'(ring_head_q[0]);
      RegHringTail:   read_value = 32'(ring_tail_q[0]);
      RegNringBaseLo: read_value = {ring_base_q[1][31:DescAlign], DescAlign'(0)};
      RegNringBaseHi: read_value = 32'(ring_base_q[1][RhAddrW-1:32]);
      RegNringSize:   read_value = 32'(ring_size_q[1]);
      RegNringHead:   read_value = 32'(ring_head_q[1]);
      RegNringTail:   read_value = 32'(ring_tail_q[1]);
      RegCringBaseLo: read_value = {cring_base_q[31:CplAlign], CplAlign'(0)};
      RegCringBaseHi: read_value = 32'(cring_base_q[RhAddrW-1:32]);
      RegCringSize:   read_value = 32'(cring_size_q);
      RegCringHead:   read_value = 32'(cring_head_q);
      RegCringTail:   read_value = 32'(cring_tail_q);
      RegPerfCycles:  read_value = perf_cycles_q;
      RegPerfJobs:    read_value = perf_jobs_q;
      RegPerfRecords: read_value = perf_records_q;
      RegPerfWrIdle:  read_value = perf_wr_idle_q;
      default:        read_value = '0;
    endcase
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) !rst_ni |-> !reg_rsp_o.aw_ready && !reg_rsp_o.w_ready &&
                                               !reg_rsp_o.b_valid && !reg_rsp_o.ar_ready &&
                                               !reg_rsp_o.r_valid && !abort_valid_o)
  else $error("rh_host_regs: handshake output high in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_o.b_valid && !reg_req_i.b_ready |=> reg_rsp_o.b_valid)
  else $error("rh_host_regs: B dropped before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_o.r_valid && !reg_req_i.r_ready |=> reg_rsp_o.r_valid && $stable(
      reg_rsp_o.r_data
  ))
  else $error("rh_host_regs: R changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_valid_o |-> $past(
      write_en
  ) && $past(
      write_addr
  ) == RegAbort)
  else $error("rh_host_regs: abort pulse without a register write");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
