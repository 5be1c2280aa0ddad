module tb_rh_fifo;

  typedef struct packed {
    logic [3:0]  lane;
    logic [23:0] tag;
  } item_t;

  typedef enum int unsigned {
    PhaseMixed,
    PhaseFill,
    PhaseDrain,
    PhaseStream,
    PhaseBurstIn,
    PhaseBurstOut,
    PhaseCount
  } phase_e;

  localparam int unsigned Cases = 8;
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned Rounds = 6;
  localparam int unsigned StreamWarmup = 16;
  localparam int unsigned RamLatency = 2;
  localparam int unsigned WatchdogCycles = 40000;
  localparam logic [31:0] SeedBase = 32'h5eed_f1f0;

  function automatic int unsigned case_depth(int unsigned index);
    case (index)
      0: return 1;
      1: return 2;
      2: return 3;
      3: return 5;
      4: return 8;
      5: return 4;
      6: return 16;
      default: return 64;
    endcase
  endfunction

  function automatic bit case_ram(int unsigned index);
    return index >= 5;
  endfunction

  function automatic logic [31:0] xorshift(logic [31:0] state);
    logic [31:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic int unsigned push_percent(phase_e phase);
    case (phase)
      PhaseMixed: return 50;
      PhaseFill: return 90;
      PhaseDrain: return 30;
      PhaseStream: return 100;
      PhaseBurstIn: return 100;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned pop_percent(phase_e phase);
    case (phase)
      PhaseMixed: return 50;
      PhaseFill: return 30;
      PhaseDrain: return 90;
      PhaseStream: return 100;
      PhaseBurstIn: return 0;
      default: return 100;
    endcase
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  phase_e phase = PhaseMixed;
  int unsigned phase_cycle = 0;
  int unsigned since_reset = 0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  bit finished = 1'b0;
  logic [Cases-1:0] case_ok;

  always #5 clk = !clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase_cycle <= phase_cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_rh_fifo: watchdog expired at cycle %0d", cycle);
    end
  end

  for (genvar c = 0; c < Cases; c++) begin : gen_case
    localparam int unsigned Depth = case_depth(c);
    localparam bit Ram = case_ram(c);
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic               in_valid;
    logic               in_ready;
    item_t              in_data;
    logic               out_valid;
    logic               out_ready;
    item_t              out_data;
    logic  [CountW-1:0] count;

    if (Ram) begin : gen_dut
      rh_fifo_ram #(
          .T    (item_t),
          .Depth(Depth)
      ) u_dut (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .in_valid_i (in_valid),
          .in_ready_o (in_ready),
          .in_data_i  (in_data),
          .out_valid_o(out_valid),
          .out_ready_i(out_ready),
          .out_data_o (out_data),
          .count_o    (count)
      );
    end else begin : gen_dut
      rh_fifo #(
          .T    (item_t),
          .Depth(Depth)
      ) u_dut (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .in_valid_i (in_valid),
          .in_ready_o (in_ready),
          .in_data_i  (in_data),
          .out_valid_o(out_valid),
          .out_ready_i(out_ready),
          .out_data_o (out_data),
          .count_o    (count)
      );
    end

    // reference queue
    item_t model[$];
    logic [31:0] rng = SeedBase ^ (32'(c) * 32'h9e37_79b9);
    bit armed = 1'b0;
    int unsigned stall = 0;
    int unsigned pushes = 0;
    int unsigned pops = 0;
    int unsigned full_seen = 0;
    int unsigned empty_seen = 0;
    int unsigned stream_cycles = 0;
    int unsigned stream_pops = 0;

    task automatic fail(string what);
      errors++;
      $error("tb_rh_fifo case %0d (depth %0d, ram %0d) cycle %0d: %s", c, Depth, Ram, cycle, what);
    endtask

    always @(posedge clk) begin
      bit streaming;
      streaming = phase == PhaseStream && phase_cycle >= StreamWarmup;
      streaming = streaming && since_reset >= StreamWarmup;
      if (!rst_n) begin
        if (in_ready || out_valid || count != '0) begin
          fail("port active in reset");
        end
        model.delete();
        armed = 1'b0;
        stall = 0;
      end else begin
        // outputs against the queue
        if (32'(count) != model.size()) begin
          fail($sformatf("count %0d, expected %0d", count, model.size()));
        end
        if (in_ready != (armed && model.size() < Depth)) begin
          fail($sformatf("in_ready %0d with %0d entries", in_ready, model.size()));
        end
        if (Ram) begin
          if (out_valid && model.size() == 0) begin
            fail("out_valid while empty");
          end
          stall = (!out_valid && model.size() != 0) ? stall + 1 : 0;
          if (stall > RamLatency) begin
            fail("stored entry not presented");
          end
        end else if (out_valid != (model.size() != 0)) begin
          fail($sformatf("out_valid %0d with %0d entries", out_valid, model.size()));
        end
        if (out_valid && model.size() != 0 && out_data != model[0]) begin
          fail($sformatf("data %h, expected %h", out_data, model[0]));
        end

        // transfers at this edge
        if (out_valid && out_ready) begin
          if (model.size() != 0) begin
            void'(model.pop_front());
          end
          pops++;
          if (streaming) begin
            stream_pops++;
          end
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
        end
        if (streaming) begin
          stream_cycles++;
        end
        if (model.size() == Depth) full_seen++;
        if (model.size() == 0) empty_seen++;
        armed = 1'b1;
      end

      // next stimulus, also driven in reset
      rng = xorshift(rng);
      in_valid <= (rng % 100) < push_percent(phase);
      rng = xorshift(rng);
      out_ready <= (rng % 100) < pop_percent(phase);
      rng = xorshift(rng);
      in_data <= item_t'(rng);
    end

    // a depth-1 fifo takes a push only when empty, so it streams at half rate
    function automatic bit passed();
      bit rate_ok;
      rate_ok = Depth == 1 ? stream_pops * 2 >= stream_cycles - 1 : stream_pops == stream_cycles;
      if (!rate_ok) begin
        $error("tb_rh_fifo case %0d: %0d pops in %0d streaming cycles", c, stream_pops,
               stream_cycles);
      end
      $display(
          "tb_rh_fifo case %0d depth %0d ram %0d: in %0d out %0d full %0d empty %0d stream %0d/%0d",
          c, Depth, Ram, pushes, pops, full_seen, empty_seen, stream_pops, stream_cycles);
      if (full_seen == 0 || empty_seen == 0 || pops < 1000) begin
        $error("tb_rh_fifo case %0d: weak stimulus, full %0d empty %0d pops %0d", c, full_seen,
               empty_seen, pops);
        return 1'b0;
      end
      return rate_ok;
    endfunction

    bit ok = 1'b0;

    initial begin
      wait (finished);
      ok = passed();
    end

    assign case_ok[c] = ok;
  end

  // phase schedule with resets under traffic
  initial begin
    bit all_ok;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned round = 0; round < Rounds; round++) begin
      for (int unsigned p = 0; p < PhaseCount; p++) begin
        @(negedge clk);
        phase = phase_e'(p);
        phase_cycle = 0;
        repeat (PhaseCycles / 2) @(negedge clk);
        if (round % 2 == 1 && p == (round % PhaseCount)) begin
          rst_n = 1'b0;
          repeat (1 + round % 3) @(negedge clk);
          rst_n = 1'b1;
        end
        repeat (PhaseCycles / 2) @(negedge clk);
      end
    end
    finished = 1'b1;
    @(negedge clk);
    all_ok = errors == 0 && case_ok == '1;
    if (!all_ok) begin
      $fatal(1, "tb_rh_fifo: FAIL with %0d errors", errors);
    end
    $display("tb_rh_fifo: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
