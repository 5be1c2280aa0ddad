module tb_rh_fetch_granule_port;
  import rh_pkg::*;

  parameter int unsigned Leaves = 8;
  localparam int unsigned Lanes = 8;
  parameter int unsigned Seed = 1;

  localparam int unsigned Entries = 2;
  localparam int unsigned Cycles = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  logic                                       req_valid_i;
  rh_granule_req_t                            req_i;
  logic            [RhWordCreditW-1:0]        credit_o;
  logic                                       present_o;
  rh_granule_req_t                            present_req_o;
  logic                                       gnt_i;
  logic            [       Leaves-1:0][127:0] leaf_granule_i;
  logic                                       rsp_valid_o;
  logic            [            127:0]        rsp_o;

  rh_fetch_granule_port #(
      .Leaves(Leaves),
      .Lanes (Lanes)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .credit_o      (credit_o),
      .present_o     (present_o),
      .present_req_o (present_req_o),
      .gnt_i         (gnt_i),
      .leaf_granule_i(leaf_granule_i),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o)
  );

  // model of the ordered buffer
  rh_granule_req_t waiting[$];

  // grants of the last two cycles, oldest first
  bit grant_seen[2];
  rh_granule_req_t grant_req[2];
  logic [127:0] grant_data;

  int unsigned errors = 0;
  longint unsigned grants = 0;
  longint unsigned direct_grants = 0;
  longint unsigned buffered_refusals = 0;
  longint unsigned repeated_refusals = 0;
  longint unsigned responses = 0;
  longint unsigned resets = 0;
  bit refused_before;

  function automatic logic [127:0] random_granule();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0t: %s", $time / 10, text);
  endtask

  task automatic model_reset();
    waiting.delete();
    grant_seen     = '{default: 1'b0};
    refused_before = 1'b0;
  endtask

  // halves of a granule in an odd entry (granule / 4) come swapped from the banks
  function automatic logic [127:0] port_order(logic [127:0] data, rh_granule_req_t req);
    return req.granule[2] ? {data[63:0], data[127:64]} : data;
  endfunction

  initial begin
    void'($urandom(Seed));
    req_valid_i    = 1'b0;
    req_i          = '0;
    gnt_i          = 1'b0;
    leaf_granule_i = '0;
    model_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      bit presented;
      bit granted;
      bit idle_phase;
      rh_granule_req_t head;

      @(negedge clk_i);

      // reset under traffic, now and then
      if (cycle % 2500 == 1700) begin
        rst_ni = 1'b0;
        model_reset();
        resets++;
        @(negedge clk_i);
        rst_ni = 1'b1;
      end

      // a read only while the credit shows a free entry
      idle_phase = (cycle / 200) % 4 == 3;
      req_valid_i = !idle_phase && waiting.size() < Entries && $urandom_range(0, 3) != 0;
      req_i.leaf = RhRunW'($urandom_range(0, Leaves - 1));
      req_i.granule = RhGranuleAddrW'($urandom());
      for (int unsigned i = 0; i < Leaves; i++) leaf_granule_i[i] = random_granule();
      #2;

      // outputs against the model
      presented = waiting.size() != 0 || req_valid_i;
      head = waiting.size() != 0 ? waiting[0] : req_i;
      if (int'(credit_o) != Entries - waiting.size())
        fail($sformatf("credit %0d, expected %0d", credit_o, Entries - waiting.size()));
      if (present_o != presented)
        fail($sformatf("present %0d, expected %0d", present_o, presented));
      if (presented && present_req_o != head)
        fail($sformatf(
             "presented leaf %0d granule %0d, expected leaf %0d granule %0d",
             present_req_o.leaf,
             present_req_o.granule,
             head.leaf,
             head.granule
             ));
      if (rsp_valid_o != grant_seen[0])
        fail($sformatf("response valid %0d, expected %0d", rsp_valid_o, grant_seen[0]));
      if (rsp_valid_o && grant_seen[0]) begin
        responses++;
        if (rsp_o != port_order(grant_data, grant_req[0])) fail("wrong granule in the response");
      end

      // leaf data of the read granted in the cycle before
      if (grant_seen[1]) grant_data = leaf_granule_i[grant_req[1].leaf[$clog2(Leaves)-1:0]];

      // grant, sometimes refused for several cycles in a row
      granted = presented && $urandom_range(0, 4) < 2;
      gnt_i   = granted;
      if (granted) begin
        grants++;
        if (waiting.size() == 0) direct_grants++;
      end else if (waiting.size() != 0) begin
        buffered_refusals++;
        if (refused_before) repeated_refusals++;
      end
      refused_before = waiting.size() != 0 && !granted;

      // the buffer after the clock edge
      grant_seen[0]  = grant_seen[1];
      grant_req[0]   = grant_req[1];
      grant_seen[1]  = granted;
      grant_req[1]   = head;
      if (waiting.size() != 0) begin
        if (granted) void'(waiting.pop_front());
        if (req_valid_i) waiting.push_back(req_i);
      end else if (req_valid_i && !granted) begin
        waiting.push_back(req_i);
      end
    end

    @(negedge clk_i);
    req_valid_i = 1'b0;
    gnt_i = 1'b0;
    if (buffered_refusals == 0 || repeated_refusals == 0 || direct_grants == 0)
      fail($sformatf(
           "no buffered read refused (%0d), refused twice (%0d) or granted directly (%0d)",
           buffered_refusals,
           repeated_refusals,
           direct_grants
           ));
    if (errors != 0) $fatal(1, "FAIL tb_rh_fetch_granule_port: %0d errors", errors);
    $display(
        "PASS tb_rh_fetch_granule_port lanes %0d: %0d grants (%0d direct), %0d responses checked, %0d refusals of a buffered read (%0d repeated), %0d resets",
        Lanes, grants, direct_grants, responses, buffered_refusals, repeated_refusals, resets);
    $finish;
  end

endmodule
