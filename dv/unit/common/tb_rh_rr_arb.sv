module tb_rh_rr_arb;

  localparam int unsigned Cases = 6;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned Phases = 5;
  localparam int unsigned Rounds = 4;
  localparam int unsigned WatchdogCycles = 20000;
  localparam logic [31:0] SeedBase = 32'h5eed_a4b1;

  function automatic int unsigned case_size(int unsigned index);
    case (index)
      0: return 1;
      1: return 2;
      2: return 3;
      3: return 4;
      4: return 7;
      default: return 32;
    endcase
  endfunction

  function automatic logic [31:0] xorshift(logic [31:0] state);
    logic [31:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  // request density and take rate per phase, in percent
  function automatic int unsigned request_percent(int unsigned phase);
    case (phase)
      0: return 50;
      1: return 100;
      2: return 10;
      3: return 90;
      default: return 30;
    endcase
  endfunction

  function automatic int unsigned take_percent(int unsigned phase);
    case (phase)
      0: return 70;
      1: return 100;
      2: return 100;
      3: return 40;
      default: return 90;
    endcase
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned phase = 0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  bit finished = 1'b0;
  logic [Cases-1:0] case_ok;

  always #5 clk = !clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_rh_rr_arb: watchdog expired at cycle %0d", cycle);
    end
  end

  for (genvar c = 0; c < Cases; c++) begin : gen_case
    localparam int unsigned N = case_size(c);
    localparam int unsigned IdxW = $clog2(N > 1 ? N : 2);

    logic [   N-1:0] req;
    logic            take;
    logic            take_wanted;
    logic [   N-1:0] gnt;
    logic [IdxW-1:0] idx;
    logic            valid;

    // take_i is legal only while a request is present
    assign take = take_wanted && valid;

    rh_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (req),
        .take_i (take),
        .gnt_o  (gnt),
        .idx_o  (idx),
        .valid_o(valid)
    );

    // reference pointer: the first requester searched
    int unsigned pointer = 0;
    logic [31:0] rng = SeedBase ^ (32'(c) * 32'h9e37_79b9);
    int unsigned takes = 0;
    int unsigned passed_over[N];
    int unsigned max_passed = 0;
    bit ok = 1'b0;

    task automatic fail(string what);
      errors++;
      $error("tb_rh_rr_arb case %0d (n %0d) cycle %0d: %s", c, N, cycle, what);
    endtask

    always @(posedge clk) begin
      int winner;
      if (!rst_n) begin
        pointer = 0;
        foreach (passed_over[i]) passed_over[i] = 0;
      end else begin
        winner = -1;
        for (int unsigned step = 0; step < N; step++) begin
          if (winner < 0 && req[(pointer+step)%N]) begin
            winner = int'((pointer + step) % N);
          end
        end
        if (valid != (winner >= 0)) begin
          fail($sformatf("valid %0d for requests %b", valid, req));
        end
        if (winner < 0) begin
          if (gnt != '0) fail($sformatf("grant %b without request", gnt));
        end else begin
          if (gnt != (N'(1) << winner)) begin
            fail($sformatf("grant %b, expected requester %0d of %b", gnt, winner, req));
          end
          if (32'(idx) != winner) begin
            fail($sformatf("index %0d, expected %0d", idx, winner));
          end
        end

        // a held request sees at most N - 1 other winners
        for (int unsigned i = 0; i < N; i++) begin
          if (!req[i] || (take && winner == int'(i))) begin
            passed_over[i] = 0;
          end else if (take) begin
            passed_over[i]++;
          end
          if (passed_over[i] > max_passed) max_passed = passed_over[i];
          if (passed_over[i] > N - 1) begin
            fail($sformatf("requester %0d passed over %0d times", i, passed_over[i]));
          end
        end

        if (take && winner >= 0) begin
          pointer = (32'(winner) + 1) % N;
          takes++;
        end
      end

      // next stimulus, also driven in reset
      for (int unsigned i = 0; i < N; i++) begin
        rng = xorshift(rng);
        req[i] <= (rng % 100) < request_percent(phase);
      end
      rng = xorshift(rng);
      take_wanted <= (rng % 100) < take_percent(phase);
    end

    initial begin
      wait (finished);
      $display("tb_rh_rr_arb case %0d n %0d: takes %0d most passes %0d", c, N, takes, max_passed);
      ok = takes > 1000;
      if (!ok) $error("tb_rh_rr_arb case %0d: weak stimulus, %0d takes", c, takes);
    end

    assign case_ok[c] = ok;
  end

  // phase schedule with resets under traffic
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned round = 0; round < Rounds; round++) begin
      for (int unsigned p = 0; p < Phases; p++) begin
        @(negedge clk);
        phase = p;
        repeat (PhaseCycles / 2) @(negedge clk);
        if (p == round) begin
          rst_n = 1'b0;
          repeat (1 + round % 2) @(negedge clk);
          rst_n = 1'b1;
        end
        repeat (PhaseCycles / 2) @(negedge clk);
      end
    end
    finished = 1'b1;
    @(negedge clk);
    if (errors != 0 || case_ok != '1) begin
      $fatal(1, "tb_rh_rr_arb: FAIL with %0d errors", errors);
    end
    $display("tb_rh_rr_arb: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
