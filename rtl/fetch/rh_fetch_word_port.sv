module rh_fetch_word_port
  import rh_pkg::*;
#(
    parameter int unsigned Leaves = 32,
    parameter type word_req_t = rh_word_req_t,
    parameter type word_rsp_t = rh_word_rsp_t,
    parameter type word_present_t = rh_word_present_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            req_valid_i,
    input  word_req_t       req_i,
    output rh_word_credit_t credit_o,

    output logic                       present_o,
    output logic          [Leaves-1:0] present_leaf_o,
    output word_present_t              present_req_o,
    input  logic                       gnt_i,

    input  logic      [Leaves-1:0][63:0] leaf_word_i,
    output logic                         rsp_valid_o,
    output word_rsp_t                    rsp_o
);

  localparam int unsigned Roots = RhWordRootEntries;
  localparam int unsigned Others = RhWordPortEntries;
  localparam int unsigned Entries = Roots + Others;
  localparam int unsigned LeafW = $clog2(Leaves);
  localparam int unsigned TagW = $bits(req_i.tag);

  // entries 0 and 1 hold the root's reads, the others the reads of other nodes
  logic            [Entries-1:0]              valid_q;
  word_req_t       [Entries-1:0]              entry_q;
  logic            [Entries-1:0][Entries-1:0] older_q;
  rh_word_credit_t                            credit_q;

  // present and in-flight registers
  logic                                       present_valid_q;
  logic            [Entries-1:0]              present_entry_q;
  word_present_t                              present_q;
  logic            [ Leaves-1:0]              present_leaf_q;
  logic            [  LeafW-1:0]              present_leaf_idx_q;
  logic            [   TagW-1:0]              present_tag_q;
  logic                                       flight_valid_q;
  logic            [Entries-1:0]              flight_entry_q;
  logic            [  LeafW-1:0]              flight_leaf_q;
  logic            [   TagW-1:0]              flight_tag_q;

  assign present_o      = present_valid_q;
  assign present_leaf_o = present_leaf_q;
  assign present_req_o  = present_q;
  assign credit_o       = credit_q;

  // grant of the read in flight, and the write of this cycle
  logic                            granted;
  logic [Entries-1:0]              freed;
  logic [Entries-1:0]              written;
  logic [Entries-1:0]              valid_next;
  logic [Entries-1:0][Entries-1:0] older_next;

  assign granted = flight_valid_q && gnt_i;
  assign freed   = granted ? flight_entry_q : '0;

  always_comb begin
    logic taken;
    written = '0;
    taken   = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (req_valid_i && (req_i.root == (e < Roots)) && !valid_q[e] && !taken) begin
        written[e] = 1'b1;
        taken      = 1'b1;
      end
    end
    valid_next = valid_q & ~freed | written;

    // a written entry is younger than every other
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        older_next[i][j] = written[j] ? i != j : !written[i] && older_q[i][j];
      end
    end
  end

  // Next read to present: root entries before the others, and within each kind a read that is not
  // in the present register before the one that is, then the oldest. The read in the present
  // register is presented again only when nothing else of its kind waits, marked again, so that the
  // leaf that granted it does not grant it twice.
  logic      [Entries-1:0] current;
  logic      [Entries-1:0] choice;
  logic                    choice_valid;
  word_req_t               choice_req;

  assign current = present_valid_q ? present_entry_q : '0;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned j = 0; j < Entries; j++) begin
        if (j != i && valid_next[j]) begin
          if ((j < Roots) != (i < Roots)) begin
            beaten = beaten || j < Roots;
          end else if (current[j] != current[i]) begin
            beaten = beaten || current[i];
          end else begin
            beaten = beaten || older_next[j][i];
          end
        end
      end
      choice[i] = valid_next[i] && !beaten;
    end
    choice_valid = choice != '0;
    choice_req   = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (choice[e]) begin
        choice_req = choice_req | (written[e] ? req_i : entry_q[e]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q            <= '0;
      entry_q            <= '0;
      older_q            <= '0;
      credit_q           <= '{root: 1'b1, other: RhWordCreditW'(Others)};
      present_valid_q    <= 1'b0;
      present_entry_q    <= '0;
      present_q          <= '0;
      present_leaf_q     <= '0;
      present_leaf_idx_q <= '0;
      present_tag_q      <= '0;
      flight_valid_q     <= 1'b0;
      flight_entry_q     <= '0;
      flight_leaf_q      <= '0;
      flight_tag_q       <= '0;
    end else begin
      logic [RhWordCreditW-1:0] others_free;
      valid_q <= valid_next;
      older_q <= older_next;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (written[e]) begin
          entry_q[e] <= req_i;
        end
      end
      others_free = '0;
      for (int unsigned e = Roots; e < Entries; e++) begin
        others_free = others_free + RhWordCreditW'(!valid_next[e]);
      end
      credit_q           <= '{root: valid_next[Roots-1:0] != '1, other: others_free};

      present_valid_q    <= choice_valid;
      present_entry_q    <= choice;
      present_q.again    <= (choice & current) != '0;
      present_q.bank     <= RhLeafWordBanks'(1) << rh_word_bank(choice_req.addr[3:0]);
      present_q.addr     <= choice_req.addr;
      present_q.root     <= choice_req.root;
      present_leaf_q     <= choice_valid ? Leaves'(1) << choice_req.leaf[LeafW-1:0] : '0;
      present_leaf_idx_q <= choice_req.leaf[LeafW-1:0];
      present_tag_q      <= choice_req.tag;

      flight_valid_q     <= present_valid_q && (present_entry_q & freed) == '0;
      flight_entry_q     <= present_entry_q;
      flight_leaf_q      <= present_leaf_idx_q;
      flight_tag_q       <= present_tag_q;
    end
  end

  // word of the read in flight, on the port in the cycle after its grant is seen
  logic      [63:0] word;
  logic             rsp_valid_q;
  word_rsp_t        rsp_q;

  always_comb begin
    word = '0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      word = word | {64{flight_leaf_q == LeafW'(i)}} & leaf_word_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= granted;
      if (granted) begin
        // byte 0 of the word goes to the most significant byte, so that words compare as keys
        rsp_q.word <= {<<8{word}};
        rsp_q.tag  <= flight_tag_q;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  logic [RhWordCreditW-1:0] others_held;

  always_comb begin
    others_held = '0;
    for (int unsigned e = Roots; e < Entries; e++) begin
      others_held = others_held + RhWordCreditW'(valid_q[e]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> (req_i.root ? credit_q.root : credit_q.other != '0))
  else $error("rh_fetch_word_port: read written without a free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> written != '0)
  else $error("rh_fetch_word_port: no entry for a written read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q.root == (valid_q[Roots-1:0] != '1) && 32'(credit_q.other) == Others - 32'(others_held))
  else $error("rh_fetch_word_port: credit differs from the entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> flight_valid_q)
  else $error("rh_fetch_word_port: grant without a read in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_valid_q |-> $onehot(
      flight_entry_q
  ) && (flight_entry_q & valid_q) != '0)
  else $error("rh_fetch_word_port: read in flight without its entry");

  // a port with a waiting read presents one, so a refused read is presented again
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q != '0 |-> present_valid_q)
  else $error("rh_fetch_word_port: reads wait and none is presented");

  assert property (@(posedge clk_i) disable iff (!rst_ni) present_valid_q |-> $onehot(
      present_entry_q
  ) && (present_entry_q & valid_q) != '0 && $onehot(
      present_leaf_q
  ))
  else $error("rh_fetch_word_port: presented read without its entry");

  // again marks the read of the cycle before, and the root's reads go first
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    present_valid_q |-> present_q.again == ($past(
      present_valid_q
  ) && present_entry_q == $past(
      present_entry_q
  )))
  else $error("rh_fetch_word_port: again flag differs from the read presented before");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    present_valid_q && !present_q.root |-> (valid_q[Roots-1:0] & ~present_entry_q[Roots-1:0]) == '0)
  else $error("rh_fetch_word_port: read of another node presented while a root read waits");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
