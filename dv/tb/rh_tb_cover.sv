module rh_tb_cover;

  import rh_pkg::*;
  import rh_tb_pkg::*;

  logic clk;
  assign clk = tb_top.clk;

  // completions
  covergroup cg_status with function sample (logic [7:0] status);
    cp_status: coverpoint status {
      bins ok = {StatusOk};
      bins bad_field_count = {StatusBadFieldCount};
      bins bad_field = {StatusBadField};
      bins field_outside = {StatusFieldOutside};
      bins key_too_long = {StatusKeyTooLong};
      bins bad_trace_len = {StatusBadTraceLen};
      bins bad_run_len = {StatusBadRunLen};
      bins scratch_small = {StatusScratchSmall};
      bins address_wrap = {StatusAddressWrap};
      bins window_overlap = {StatusWindowOverlap};
      bins bad_align = {StatusBadAlign};
      bins bus_error = {StatusBusError};
      bins window_fault = {StatusWindowFault};
      bins check_error = {StatusCheckError};
      bins aborted = {StatusAborted};
    }
  endgroup

  // key fields of jobs that reach extraction
  covergroup cg_field with function sample (logic [3:0] kind, logic descending);
    cp_kind: coverpoint kind {
      bins u8 = {4'h0};
      bins u16 = {4'h1};
      bins u32 = {4'h2};
      bins u64 = {4'h3};
      bins s8 = {4'h4};
      bins s16 = {4'h5};
      bins s32 = {4'h6};
      bins s64 = {4'h7};
      bins f32 = {4'hA};
      bins f64 = {4'hB};
    }
    cp_direction: coverpoint descending {bins ascending = {1'b0}; bins descending = {1'b1};}
    kind_direction: cross cp_kind, cp_direction;
  endgroup

  // byte order has no effect on one-byte fields, so they are left out here
  covergroup cg_field_order with function sample (logic [3:0] kind, logic big_endian);
    cp_kind: coverpoint kind {
      bins u16 = {4'h1};
      bins u32 = {4'h2};
      bins u64 = {4'h3};
      bins s16 = {4'h5};
      bins s32 = {4'h6};
      bins s64 = {4'h7};
      bins f32 = {4'hA};
      bins f64 = {4'hB};
    }
    cp_order: coverpoint big_endian {bins little = {1'b0}; bins big = {1'b1};}
    kind_order: cross cp_kind, cp_order;
  endgroup

  covergroup cg_job with function sample (logic [3:0] field_count);
    cp_field_count: coverpoint field_count {
      bins one = {1}; bins several = {[2 : 7]}; bins eight = {8};
    }
  endgroup

  covergroup cg_record with function sample (logic [1:0] rec_code);
    cp_record: coverpoint rec_code {bins bytes16 = {Rec16}; bins bytes32 = {Rec32};}
  endgroup

  covergroup cg_record_long with function sample (logic [1:0] rec_code);
    cp_record: coverpoint rec_code {bins bytes48 = {Rec48};}
  endgroup

  covergroup cg_pass with function sample (int unsigned passes);
    cp_passes: coverpoint passes {bins one = {1}; bins two = {2}; bins three = {3};}
  endgroup

  // error responses at the ports
  covergroup cg_bus_error with function sample (logic is_write, logic [1:0] resp);
    cp_channel: coverpoint is_write {bins read = {1'b0}; bins write = {1'b1};}
    cp_resp: coverpoint resp {bins slverr = {AxiRespSlverr}; bins decerr = {AxiRespDecerr};}
    channel_resp: cross cp_channel, cp_resp;
  endgroup

  // aborts and resets
  covergroup cg_event with function sample (logic [2:0] kind);
    cp_event: coverpoint kind {
      bins abort_write = {3'd0};
      bins abort_miss = {3'd1};
      bins abort_with_gather_open = {3'd2};
      bins gather_command = {3'd3};
      bins reset_idle = {3'd4};
      bins reset_in_traffic = {3'd5};
    }
  endgroup

  cg_status status_cov = new();
  cg_field field_cov = new();
  cg_field_order field_order_cov = new();
  cg_job job_cov = new();
  cg_record record_cov = new();
  cg_record_long record_long_cov;
  cg_pass pass_cov = new();
  cg_bus_error bus_error_cov = new();
  cg_event event_cov = new();

  // Records of 48 bytes need keys over 28 bytes, so their bin only exists where MAX_KEY allows them.
  initial if (tb_top.Cfg.max_key > 28) record_long_cov = new();

  // merge passes per slot, counted as distinct run lengths of the fetch commands
  int unsigned passes[RhSlots];
  logic [RhRunLog2W-1:0] last_log2[RhSlots];
  int gathers_open;

  always @(posedge clk) begin
    if (!tb_top.tbif.rst_n) begin
      gathers_open <= 0;
    end else begin
      if (tb_top.u_dut.cpl_valid && tb_top.u_dut.cpl_ready)
        status_cov.sample(tb_top.u_dut.cpl.status);

      if (tb_top.u_dut.extract_cmd_valid && tb_top.u_dut.extract_cmd_ready) begin
        automatic rh_extract_cmd_t cmd = tb_top.u_dut.extract_cmd;
        job_cov.sample(cmd.field_count);
        for (int f = 0; f < RhMaxFields; f++) begin
          if (f < int'(cmd.field_count)) begin
            field_cov.sample({cmd.fields[f].ftype, cmd.fields[f].size_log2},
                             cmd.fields[f].descending);
            if (cmd.fields[f].size_log2 != 2'd0)
              field_order_cov.sample({cmd.fields[f].ftype, cmd.fields[f].size_log2},
                                     cmd.fields[f].big_endian);
          end
        end
        passes[cmd.slot] <= 0;
      end

      if (tb_top.u_dut.rungen_cmd_valid && tb_top.u_dut.rungen_cmd_ready) begin
        record_cov.sample(tb_top.u_dut.rungen_cmd.rec_code);
        if (record_long_cov != null) record_long_cov.sample(tb_top.u_dut.rungen_cmd.rec_code);
      end

      if (tb_top.u_dut.fetch_cmd_valid && tb_top.u_dut.fetch_cmd_ready) begin
        automatic rh_group_cmd_t cmd = tb_top.u_dut.fetch_cmd;
        automatic int unsigned   count = passes[cmd.slot];
        if (count == 0 || cmd.run_log2 != last_log2[cmd.slot]) count++;
        passes[cmd.slot] <= count;
        last_log2[cmd.slot] <= cmd.run_log2;
        if (cmd.final_pass) pass_cov.sample(count);
      end

      if (tb_top.axi_rsp.r_valid && tb_top.axi_req.r_ready && tb_top.axi_rsp.r.resp[1])
        bus_error_cov.sample(1'b0, tb_top.axi_rsp.r.resp);
      if (tb_top.axi_rsp.b_valid && tb_top.axi_req.b_ready && tb_top.axi_rsp.b.resp[1])
        bus_error_cov.sample(1'b1, tb_top.axi_rsp.b.resp);

      if (tb_top.u_dut.abort_valid) begin
        event_cov.sample(3'd0);
        if (gathers_open > 0) event_cov.sample(3'd2);
      end
      if (tb_top.u_dut.abort_miss) event_cov.sample(3'd1);

      if (tb_top.u_dut.gather_cmd_valid && tb_top.u_dut.gather_cmd_ready) begin
        event_cov.sample(3'd3);
        gathers_open <= gathers_open + 1 - int'(tb_top.u_dut.gather_rpt_valid);
      end else if (tb_top.u_dut.gather_rpt_valid && gathers_open > 0) begin
        gathers_open <= gathers_open - 1;
      end
    end
  end

  always @(negedge tb_top.tbif.rst_n) begin
    automatic bit busy = 0;
    foreach (env.jobs[j]) if (env.jobs[j].active) busy = 1;
    event_cov.sample(busy ? 3'd5 : 3'd4);
  end

endmodule

bind tb_top rh_tb_cover u_cover ();
