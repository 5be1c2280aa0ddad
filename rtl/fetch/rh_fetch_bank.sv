module rh_fetch_bank
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter type word_req_t = rh_word_present_t,
    parameter type granule_req_t = rh_granule_req_t,
    parameter int unsigned Ports = RhEngineWordPorts,
    localparam int unsigned RowIdxW = $clog2(rh_buf_rows(Cfg))
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [RhRunW-1:0] leaf_idx_i,

    input logic                     write_i,
    input logic [      RowIdxW-1:0] write_row_i,
    input logic [Cfg.lanes*128-1:0] write_data_i,

    input logic         [Cfg.lanes-1:0] granule_valid_i,
    input granule_req_t [Cfg.lanes-1:0] granule_req_i,
    input logic         [Cfg.lanes-1:0] granule_gnt_i,

    input  logic      [Ports-1:0] word_valid_i,
    input  word_req_t [Ports-1:0] word_req_i,
    output logic      [Ports-1:0] word_gnt_o,

    output logic [RhLeafWordOutputs-1:0][ 63:0] leaf_word_o,
    output logic [        Cfg.lanes-1:0][127:0] granule_data_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Banks = RhLeafWordBanks;
  localparam int unsigned Pairs = Banks / 2;
  localparam int unsigned Outputs = RhLeafWordOutputs;
  localparam int unsigned ClassPorts = Ports / Outputs;
  localparam int unsigned BankIdxW = $clog2(Banks);
  localparam int unsigned PairIdxW = $clog2(Pairs);
  // at 8 lanes a bank row holds entries e and e + 1
  localparam int unsigned EntriesPerRow = Lanes == 8 ? 2 : 1;
  localparam int unsigned BankWidth = 64 * EntriesPerRow;
  localparam int unsigned BankDepth = 512 / Banks / EntriesPerRow;
  localparam int unsigned BankRowW = $clog2(BankDepth);
  localparam int unsigned WordsPerBeat = 2 * Lanes;

  function automatic logic [BankIdxW-1:0] bank_of(logic [3:0] addr);
    return rh_word_bank(addr);
  endfunction

  function automatic logic [BankRowW-1:0] row_of(logic [RhWordAddrW-1:0] addr);
    return BankRowW'(addr >> (3 + $clog2(EntriesPerRow)));
  endfunction

  // Source word of each bank and half for every phase of the beat row, formed at elaboration. The
  // bank of a word depends on the low bits of its row, so a beat reaches a bank through at most a
  // 4:1 select rather than a priority chain over every word of the beat.
  localparam int unsigned Phases = 16 / WordsPerBeat;
  localparam int unsigned SourceW = $clog2(WordsPerBeat);

  typedef struct packed {
    logic               valid;
    logic [SourceW-1:0] word;
  } source_t;

  function automatic source_t [Phases-1:0][Banks-1:0][EntriesPerRow-1:0] source_table();
    source_t [Phases-1:0][Banks-1:0][EntriesPerRow-1:0] table_out;
    table_out = '0;
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      for (int unsigned k = 0; k < WordsPerBeat; k++) begin
        logic [3:0] addr;
        addr = 4'(phase * WordsPerBeat + k);
        for (int unsigned x = 0; x < EntriesPerRow; x++) begin
          if (EntriesPerRow == 1 || 32'(addr[3]) == x) begin
            table_out[phase][bank_of(addr)][x] = '{valid: 1'b1, word: SourceW'(k)};
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam source_t [Phases-1:0][Banks-1:0][EntriesPerRow-1:0] Source = source_table();

  // beat writes
  logic [   Banks-1:0]                write_enable;
  logic [   Banks-1:0][ BankRowW-1:0] write_row;
  logic [   Banks-1:0][BankWidth-1:0] write_data;
  logic [BankRowW-1:0]                beat_row;
  logic [         3:0]                beat_low;

  assign beat_row = row_of(RhWordAddrW'(32'(write_row_i) * WordsPerBeat));
  assign beat_low = 4'(32'(write_row_i) * WordsPerBeat);

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      write_enable[b] = 1'b0;
      write_row[b]    = beat_row;
      write_data[b]   = '0;
      for (int unsigned phase = 0; phase < Phases; phase++) begin
        for (int unsigned x = 0; x < EntriesPerRow; x++) begin
          if (32'(beat_low) == phase * WordsPerBeat && Source[phase][b][x].valid) begin
            write_enable[b]         = write_i;
            write_data[b][64*x+:64] = write_data_i[64*Source[phase][b][x].word+:64];
          end
        end
      end
    end
  end

  // Write granule reads. The lowest port wins a pair, and ports on the same row share it. The grant
  // by the same rule comes from rh_fetch_granule_grant, formed once for all leaves.
  logic [Lanes-1:0]               granule_ask;
  logic [Lanes-1:0][PairIdxW-1:0] granule_pair;
  logic [Lanes-1:0][BankRowW-1:0] granule_row;
  logic [Lanes-1:0]               granule_parity;
  logic [Pairs-1:0]               pair_held;
  logic [Pairs-1:0][BankRowW-1:0] pair_row;

  always_comb begin
    for (int unsigned n = 0; n < Lanes; n++) begin
      logic [RhWordAddrW-1:0] addr;
      addr              = {granule_req_i[n].granule, 1'b0};
      granule_ask[n]    = granule_valid_i[n];
      granule_pair[n]   = granule_req_i[n].granule[PairIdxW-1:0];
      granule_row[n]    = row_of(addr);
      granule_parity[n] = addr[3];
    end
    pair_held = '0;
    pair_row  = '0;
    for (int n = Lanes - 1; n >= 0; n--) begin
      if (granule_ask[n]) begin
        pair_held[granule_pair[n]] = 1'b1;
        pair_row[granule_pair[n]]  = granule_row[n];
      end
    end
  end

  // Engine word reads. A port asks this leaf when its read is presented to it. A read presented
  // again does not ask if this leaf granted it in the cycle before, so no read is granted twice. A
  // read on a pair held by a write read is not open.
  logic [  Ports-1:0]                  word_gnt_q;
  logic [  Ports-1:0]                  word_ask;
  logic [  Ports-1:0][   BankRowW-1:0] word_row;
  logic [  Ports-1:0]                  word_open;
  logic [Outputs-1:0]                  pick_valid;
  logic [Outputs-1:0][      Banks-1:0] pick_bank;
  logic [Outputs-1:0][   BankRowW-1:0] pick_row;
  logic [Outputs-1:0][RhWordAddrW-1:0] pick_addr;

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      logic [Pairs-1:0] pair;
      for (int unsigned q = 0; q < Pairs; q++) begin
        pair[q] = word_req_i[p].bank[2*q] || word_req_i[p].bank[2*q+1];
      end
      word_ask[p]  = word_valid_i[p] && !(word_req_i[p].again && word_gnt_q[p]);
      word_row[p]  = row_of(word_req_i[p].addr);
      word_open[p] = word_ask[p] && (pair & pair_held) == '0;
    end

    // one pick per class, the root first and then the lowest port
    for (int unsigned c = 0; c < Outputs; c++) begin
      logic [ClassPorts-1:0] root_open;
      logic [ClassPorts-1:0] any_open;
      logic [ClassPorts-1:0] pick;
      for (int unsigned k = 0; k < ClassPorts; k++) begin
        any_open[k]  = word_open[c+Outputs*k];
        root_open[k] = any_open[k] && word_req_i[c+Outputs*k].root;
      end
      if (root_open != '0) begin
        pick = root_open & ~(root_open - 1'b1);
      end else begin
        pick = any_open & ~(any_open - 1'b1);
      end
      pick_valid[c] = pick != '0;
      pick_bank[c]  = '0;
      pick_row[c]   = '0;
      pick_addr[c]  = '0;
      for (int unsigned k = 0; k < ClassPorts; k++) begin
        if (pick[k]) begin
          pick_bank[c] = pick_bank[c] | word_req_i[c+Outputs*k].bank;
          pick_row[c]  = pick_row[c] | word_row[c+Outputs*k];
          pick_addr[c] = pick_addr[c] | word_req_i[c+Outputs*k].addr;
        end
      end
    end
  end

  // Class order. The lowest class whose pick lies in a bank sets that bank's row, and a higher
  // class there is refused at another row. All pairs are compared at once, so no class waits for
  // the result of another.
  logic [Outputs-1:0]               out_grant;
  logic [  Ports-1:0]               word_gnt;
  logic [  Banks-1:0]               bank_taken;
  logic [  Banks-1:0][BankRowW-1:0] bank_row;

  always_comb begin
    for (int unsigned c = 0; c < Outputs; c++) begin
      logic [Outputs-1:0] meet;
      for (int unsigned d = 0; d < Outputs; d++) begin
        meet[d] = d < c && (pick_bank[d] & pick_bank[c]) != '0;
      end
      out_grant[c] = pick_valid[c];
      for (int unsigned d = 0; d < c; d++) begin
        if (meet[d] && (meet & ((Outputs'(1) << d) - 1'b1)) == '0 && pick_row[d] != pick_row[c]) begin
          out_grant[c] = 1'b0;
        end
      end
    end

    bank_taken = '0;
    bank_row   = '0;
    for (int unsigned c = 0; c < Outputs; c++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (out_grant[c] && pick_bank[c][b]) begin
          bank_taken[b] = 1'b1;
          bank_row[b]   = bank_row[b] | pick_row[c];
        end
      end
    end

    // reads of one class at the pick's word share it
    for (int unsigned c = 0; c < Outputs; c++) begin
      for (int unsigned k = 0; k < ClassPorts; k++) begin
        word_gnt[c+Outputs*k] = out_grant[c] && word_open[c+Outputs*k]
                                && word_req_i[c+Outputs*k].addr == pick_addr[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_gnt_q <= '0;
    end else begin
      word_gnt_q <= word_gnt;
    end
  end

  assign word_gnt_o = word_gnt_q;

  // banks
  logic [Banks-1:0]                read_enable;
  logic [Banks-1:0][ BankRowW-1:0] read_row;
  logic [Banks-1:0][BankWidth-1:0] read_data;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      read_enable[b] = pair_held[b/2] || bank_taken[b];
      read_row[b]    = pair_held[b/2] ? pair_row[b/2] : bank_row[b];
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    rh_ram_1r1w #(
        .Width(BankWidth),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (write_enable[b]),
        .waddr_i(write_row[b]),
        .wdata_i(write_data[b]),
        .re_i   (read_enable[b]),
        .raddr_i(read_row[b]),
        .rdata_o(read_data[b])
    );
  end

  // column picks, registered in the grant cycle
  logic [Outputs-1:0][Banks-1:0] out_pick_q;
  // the half picks serve 8 lanes only
  // verilator lint_off UNUSEDSIGNAL
  logic [Outputs-1:0]            out_half_q;
  logic [  Lanes-1:0]            granule_parity_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [  Lanes-1:0][Pairs-1:0] granule_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pick_q       <= '0;
      out_half_q       <= '0;
      granule_pick_q   <= '0;
      granule_parity_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Outputs; c++) begin
        out_pick_q[c] <= out_grant[c] ? pick_bank[c] : '0;
        out_half_q[c] <= EntriesPerRow == 2 && pick_addr[c][3];
      end
      for (int unsigned n = 0; n < Lanes; n++) begin
        granule_pick_q[n] <= granule_ask[n] && granule_gnt_i[n] ? Pairs'(1) << granule_pair[n] : '0;
        granule_parity_q[n] <= granule_parity[n];
      end
    end
  end

  // leaf word outputs and granule halves
  always_comb begin
    for (int unsigned c = 0; c < Outputs; c++) begin
      leaf_word_o[c] = '0;
      for (int unsigned b = 0; b < Banks; b++) begin
        leaf_word_o[c] = leaf_word_o[c]
                         | {64{out_pick_q[c][b]}} & read_data[b][64*(EntriesPerRow == 2 && out_half_q[c])+:64];
      end
    end
    // the granule port swaps the halves of odd entries
    for (int unsigned n = 0; n < Lanes; n++) begin
      logic [63:0] even;
      logic [63:0] odd;
      even = '0;
      odd  = '0;
      for (int unsigned q = 0; q < Pairs; q++) begin
        even = even | {64{granule_pick_q[n][q]}}
               & read_data[2*q][64*(EntriesPerRow==2&&granule_parity_q[n])+:64];
        odd = odd | {64{granule_pick_q[n][q]}}
              & read_data[2*q+1][64*(EntriesPerRow==2&&granule_parity_q[n])+:64];
      end
      granule_data_o[n] = {odd, even};
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  for (genvar p = 0; p < Ports; p++) begin : gen_word_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) word_gnt[p] |-> word_ask[p])
    else $error("rh_fetch_bank %0d: grant to port %0d without its read", leaf_idx_i, p);

    assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_i[p] |-> $onehot(
        word_req_i[p].bank
    ) && word_req_i[p].bank == Banks'(1) << bank_of(
        word_req_i[p].addr[3:0]
    ))
    else $error("rh_fetch_bank %0d: bank of port %0d differs from its address", leaf_idx_i, p);

    // a read presented again after its grant is not granted twice
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i[p] && word_req_i[p].again && word_gnt_q[p] |-> !word_gnt[p])
    else $error("rh_fetch_bank %0d: read of port %0d granted twice", leaf_idx_i, p);

    assert property (@(posedge clk_i) disable iff (!rst_ni) word_gnt[p] |-> read_enable[bank_of(
        word_req_i[p].addr[3:0]
    )] && read_row[bank_of(
        word_req_i[p].addr[3:0]
    )] == word_row[p])
    else $error("rh_fetch_bank %0d: port %0d granted without a read of its row", leaf_idx_i, p);

    // write_first
    assert property (@(posedge clk_i) disable iff (!rst_ni) word_gnt[p] |-> !read_enable[bank_of(
        word_req_i[p].addr[3:0]
    )] || !pair_held[bank_of(
        word_req_i[p].addr[3:0]
    )/2])
    else $error("rh_fetch_bank %0d: port %0d granted against a write read", leaf_idx_i, p);
  end

  // no bank read twice in a cycle at different rows
  for (genvar c = 0; c < Outputs; c++) begin : gen_bank_check
    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_grant[c] && pick_bank[c][b] |-> read_row[b] == pick_row[c])
      else $error("rh_fetch_bank %0d: output %0d reads bank %0d at a second row", leaf_idx_i, c, b);
    end
  end

  for (genvar n = 0; n < Lanes; n++) begin : gen_granule_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      granule_ask[n] |-> granule_gnt_i[n] == (pair_row[granule_pair[n]] == granule_row[n]))
    else
      $error(
          "rh_fetch_bank %0d: write grant of port %0d differs from the bank read", leaf_idx_i, n
      );
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
