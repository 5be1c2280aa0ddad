module rh_tiebreak_context
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned Items = rh_tie_items(Cfg),
    localparam int unsigned Pairs = Items / 2,
    localparam int unsigned GranuleW = Cfg.lanes > 1 ? $clog2(Cfg.lanes) : 1,
    localparam int unsigned KeyWords = (Cfg.max_key + 7) / 8,
    localparam int unsigned KeyBytes = 8 * KeyWords,
    localparam int unsigned WordW = KeyWords > 1 ? $clog2(KeyWords) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     accept_i,
    input rh_tie_hdr_t              hdr_i,
    input rh_tie_item_t [Items-1:0] items_i,

    input logic               kill_valid_i,
    input logic [RhSlotW-1:0] kill_slot_i,

    output logic                     busy_o,
    output logic                     dead_o,
    output logic                     loaded_o,
    output rh_tie_hdr_t              hdr_o,
    output rh_tie_item_t [Items-1:0] items_o,

    output logic        [Pairs-1:0]                         read_valid_o,
    output rh_row_req_t [Pairs-1:0]                         read_o,
    output logic        [Pairs-1:0][1:0][GranuleW-1:0]      read_granule_o,
    input  logic        [Pairs-1:0]                         read_gnt_i,
    input  logic        [Pairs-1:0]                         arrive_i,
    input  rh_row_req_t [Pairs-1:0]                         arrive_row_i,
    input  logic        [Pairs-1:0][1:0][KeyBytes-1:0][7:0] arrive_key_i,

    input  logic [WordW-1:0]       word_index_i,
    output logic [Items-1:0][63:0] word_o,
    input  logic                   release_i
);

  localparam int unsigned ByteW = $clog2(RhBufBytes);
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned OffsetW = $clog2(Lanes * 16);
  localparam int unsigned Chunks = (KeyBytes + 15) / 16;

  logic                                        busy_q;
  logic                                        killed_q;
  logic                                        kill_hit;
  rh_tie_hdr_t                                 hdr_q;
  rh_tie_item_t [Items-1:0]                    items_q;
  logic         [Items-1:0][         1:0]      pending_q;
  logic         [Items-1:0][         1:0]      waiting_q;
  logic         [Items-1:0][KeyBytes-1:0][7:0] key;

  logic         [Items-1:0][         1:0]      needed;
  rh_row_req_t  [Items-1:0][         1:0]      item_row;
  logic         [Items-1:0][GranuleW-1:0]      item_granule;

  assign kill_hit = busy_q && kill_valid_i && kill_slot_i == hdr_q.slot;

  // rows that hold key bytes 0 to key_len - 1 of each item
  for (genvar i = 0; i < Items; i++) begin : gen_place
    logic [ByteW-1:0] start_byte;
    logic [ByteW-1:0] end_byte;

    assign start_byte      = {items_q[i].seq[7:0], 4'h0};
    assign end_byte        = start_byte + ByteW'(hdr_q.key_len) - 1'b1;
    assign item_granule[i] = GranuleW'(items_q[i].seq);
    assign item_row[i][0]  = '{bank: items_q[i].run, row: RhRowW'(start_byte >> OffsetW)};
    assign item_row[i][1]  = '{bank: items_q[i].run, row: RhRowW'(end_byte >> OffsetW)};
    assign needed[i][0]    = pending_q[i][0];
    assign needed[i][1]    = pending_q[i][1] && item_row[i][1] != item_row[i][0];
  end

  // one read per pair and cycle, the first row still needed
  for (genvar j = 0; j < Pairs; j++) begin : gen_pair
    always_comb begin
      read_valid_o[j] = 1'b0;
      read_o[j]       = item_row[2*j][0];
      for (int part = 3; part >= 0; part--) begin
        if (needed[2*j+part/2][part%2]) begin
          read_valid_o[j] = busy_q && !killed_q && !kill_hit;
          read_o[j]       = item_row[2*j+part/2][part%2];
        end
      end
    end

    assign read_granule_o[j][0] = item_granule[2*j];
    assign read_granule_o[j][1] = item_granule[2*j+1];
  end

  // read state and key store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      killed_q  <= 1'b0;
      pending_q <= '0;
      waiting_q <= '0;
    end else begin
      if (accept_i) begin
        busy_q   <= 1'b1;
        killed_q <= 1'b0;
        for (int i = 0; i < Items; i++) begin
          pending_q[i] <= {2{items_i[i].valid}};
        end
        waiting_q <= '0;
      end else begin
        for (int j = 0; j < Pairs; j++) begin
          for (int part = 0; part < 4; part++) begin
            if (read_gnt_i[j] && needed[2*j+part/2][part%2] &&
                item_row[2*j+part/2][part%2] == read_o[j]) begin
              pending_q[2*j+part/2][part%2] <= 1'b0;
              waiting_q[2*j+part/2][part%2] <= 1'b1;
            end
            if (arrive_i[j] && waiting_q[2*j+part/2][part%2] &&
                item_row[2*j+part/2][part%2] == arrive_row_i[j]) begin
              waiting_q[2*j+part/2][part%2] <= 1'b0;
            end
          end
        end
        for (int i = 0; i < Items; i++) begin
          if (!needed[i][1]) begin
            pending_q[i][1] <= 1'b0;
          end
        end
        if (kill_hit) begin
          killed_q  <= 1'b1;
          pending_q <= '0;
        end
        // a killed context waits for its granted rows, so no late row lands in a new request
        if (release_i || (killed_q && waiting_q == '0)) begin
          busy_q   <= 1'b0;
          killed_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      hdr_q   <= hdr_i;
      items_q <= items_i;
    end
  end

  // key store, written by 16-byte chunks of the aligned rows
  for (genvar i = 0; i < Items; i++) begin : gen_store
    localparam int unsigned Pair = i / 2;
    localparam int unsigned Member = i % 2;

    for (genvar k = 0; k < Chunks; k++) begin : gen_chunk
      localparam int unsigned First = 16 * k;
      localparam int unsigned Bytes = KeyBytes - First < 16 ? KeyBytes - First : 16;
      logic                  in_second;
      logic                  write;
      logic [Bytes-1:0][7:0] chunk_q;

      assign in_second = 32'(item_granule[i]) + k >= Lanes;
      assign write = arrive_i[Pair] && (in_second ?
          waiting_q[i][1] && item_row[i][1] == arrive_row_i[Pair] :
          waiting_q[i][0] && item_row[i][0] == arrive_row_i[Pair]);

      always_ff @(posedge clk_i) begin
        if (write) begin
          chunk_q <= arrive_key_i[Pair][Member][First+:Bytes];
        end
      end

      assign key[i][First+:Bytes] = chunk_q;
    end
  end

  // bytes past key_len are stale and are masked by the engine
  for (genvar i = 0; i < Items; i++) begin : gen_word
    always_comb begin
      word_o[i] = '0;
      for (int w = 0; w < KeyWords; w++) begin
        if (word_index_i == WordW'(w)) begin
          for (int b = 0; b < 8; b++) begin
            word_o[i][63-8*b-:8] = key[i][8*w+b];
          end
        end
      end
    end
  end

  assign busy_o   = busy_q;
  assign dead_o   = killed_q || kill_hit;
  assign loaded_o = busy_q && !killed_q && pending_q == '0 && waiting_q == '0;
  assign hdr_o    = hdr_q;
  assign items_o  = items_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !busy_q)
  else $error("rh_tiebreak_context: request into a busy context");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (arrive_i & ~{Pairs{busy_q}}) == '0)
  else $error("rh_tiebreak_context: row for an idle context");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
