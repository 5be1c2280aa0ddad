module rh_fetch_granule_grant
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned Leaves = 32,
    parameter type granule_req_t = rh_granule_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [Cfg.lanes-1:0] present_i,
    input  granule_req_t [Cfg.lanes-1:0] present_req_i,
    output logic         [Cfg.lanes-1:0] gnt_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Pairs = RhLeafWordBanks / 2;
  localparam int unsigned PairIdxW = $clog2(Pairs);
  localparam int unsigned EntriesPerRow = Lanes == 8 ? 2 : 1;
  localparam int unsigned BankRowW = $clog2(512 / RhLeafWordBanks / EntriesPerRow);

  logic [Lanes-1:0]               known_leaf;
  logic [Lanes-1:0][PairIdxW-1:0] pair;
  logic [Lanes-1:0][BankRowW-1:0] row;
  logic [Lanes-1:0][BankRowW-1:0] owner_row;

  // bank pair and row of each read, as the leaf's banks map them
  always_comb begin
    for (int unsigned n = 0; n < Lanes; n++) begin
      logic [RhWordAddrW-1:0] addr;
      addr          = {present_req_i[n].granule, 1'b0};
      known_leaf[n] = 32'(present_req_i[n].leaf) < Leaves;
      pair[n]       = present_req_i[n].granule[PairIdxW-1:0];
      row[n]        = BankRowW'(addr >> (3 + $clog2(EntriesPerRow)));
    end
  end

  // the lowest port at the same leaf and pair sets the row that the pair reads
  always_comb begin
    for (int unsigned n = 0; n < Lanes; n++) begin
      owner_row[n] = row[n];
      for (int m = int'(n) - 1; m >= 0; m--) begin
        if (present_i[m] && present_req_i[m].leaf == present_req_i[n].leaf && pair[m] == pair[n])
        begin
          owner_row[n] = row[m];
        end
      end
      gnt_o[n] = present_i[n] && known_leaf[n] && owner_row[n] == row[n];
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  for (genvar n = 0; n < Lanes; n++) begin : gen_check
    // write_bound at 2 and 4 lanes, where four consecutive granules lie in four pairs
    if (Lanes <= 4) begin : gen_bound
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        present_i[n] && known_leaf[n] |-> gnt_o[n])
      else $error("rh_fetch_granule_grant: write read of port %0d refused", n);
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
