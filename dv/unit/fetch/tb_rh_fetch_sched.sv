module tb_rh_fetch_sched;

  parameter int unsigned Leaves = 8;
  parameter int unsigned Seed = 5;

  localparam int unsigned IdxW = $clog2(Leaves);
  localparam int unsigned KeyW = 64;
  localparam int unsigned Latency = 1 + (IdxW + 1) / 2;
  localparam int unsigned Cycles = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  logic [Leaves-1:0]           elig_i;
  logic [Leaves-1:0]           urgent_i;
  logic [Leaves-1:0][KeyW-1:0] key_i;
  logic                        take_enable;
  logic                        take_i;
  logic [  IdxW-1:0]           take_idx_i;
  logic                        pick_valid_o;
  logic [  IdxW-1:0]           pick_idx_o;

  rh_fetch_sched #(
      .Leaves(Leaves),
      .KeyW  (KeyW)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .elig_i      (elig_i),
      .urgent_i    (urgent_i),
      .key_i       (key_i),
      .take_i      (take_i),
      .take_idx_i  (take_idx_i),
      .pick_valid_o(pick_valid_o),
      .pick_idx_o  (pick_idx_o)
  );

  assign take_i     = pick_valid_o && take_enable;
  assign take_idx_i = pick_idx_o;

  // inputs and the round-robin pointer of every cycle since reset
  typedef struct {
    logic [Leaves-1:0]           elig;
    logic [Leaves-1:0]           urgent;
    logic [Leaves-1:0][KeyW-1:0] key;
    int unsigned                 last;
  } snapshot_t;

  snapshot_t history[$];
  int unsigned last = Leaves - 1;
  int unsigned errors = 0;
  int unsigned picks = 0;
  int unsigned urgent_wins = 0;
  int unsigned tie_wins = 0;

  // earliest deadline first: urgent leaves, then the smallest key, then the next after the last winner
  function automatic int expected_pick(snapshot_t s);
    int                   best;
    logic        [KeyW:0] best_key;
    int unsigned          best_rank;
    best = -1;
    for (int unsigned i = 0; i < Leaves; i++) begin
      if (s.elig[i]) begin
        logic [KeyW:0] k;
        int unsigned rank;
        k    = s.urgent[i] ? '0 : {1'b1, s.key[i]};
        rank = (i + Leaves - s.last - 1) % Leaves;
        if (best < 0 || k < best_key || k == best_key && rank < best_rank) begin
          best      = int'(i);
          best_key  = k;
          best_rank = rank;
        end
      end
    end
    return best;
  endfunction

  initial begin
    void'($urandom(Seed));
    elig_i      = '0;
    urgent_i    = '0;
    key_i       = '0;
    take_enable = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      snapshot_t s;
      @(posedge clk_i);

      // check the pick of the cycle that just ended
      if (history.size() > Latency) begin
        int want;
        want = expected_pick(history[history.size()-1-Latency]);
        if ((want >= 0) != pick_valid_o || want >= 0 && pick_idx_o != IdxW'(want)) begin
          $display("FAIL cycle %0d: pick %0d/%0d, expected %0d", c, pick_valid_o, pick_idx_o, want);
          errors++;
        end
        if (want >= 0) begin
          picks++;
          if (history[history.size()-1-Latency].urgent[want]) urgent_wins++;
        end
      end
      if (take_i) last = int'(take_idx_i);

      // inputs of the next cycle, with few distinct keys so that ties are common
      for (int unsigned i = 0; i < Leaves; i++) begin
        s.elig[i]   = $urandom_range(0, 3) != 0;
        s.urgent[i] = $urandom_range(0, 2 * Leaves - 1) == 0;
        s.key[i]    = c % 1000 < 500 ? KeyW'($urandom_range(0, 3)) : {$urandom, $urandom};
      end
      s.last = last;
      elig_i      <= s.elig;
      urgent_i    <= s.urgent;
      key_i       <= s.key;
      take_enable <= $urandom_range(0, 1);
      history.push_back(s);
      if (errors > 10) break;
    end
    if (errors != 0) $fatal(1, "FAIL tb_rh_fetch_sched: %0d errors", errors);
    if (picks < Cycles / 2 || urgent_wins == 0 || urgent_wins > picks * 3 / 4)
      $fatal(1, "FAIL tb_rh_fetch_sched: the checked picks miss urgent or key-ordered choices");
    $display("PASS tb_rh_fetch_sched leaves %0d: %0d picks checked, %0d by urgent leaves", Leaves,
             picks, urgent_wins);
    $finish;
  end

endmodule
