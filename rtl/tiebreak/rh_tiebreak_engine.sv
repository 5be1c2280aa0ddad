module rh_tiebreak_engine
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned Items = 2 * Lanes,
    localparam int unsigned BeatBits = Cfg.lanes * 128
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     req_valid_i,
    output logic                     req_ready_o,
    input  rh_tie_hdr_t              req_hdr_i,
    input  rh_tie_item_t [Items-1:0] req_items_i,

    output logic        [RhEnginePorts-1:0]               row_req_valid_o,
    output rh_row_req_t [RhEnginePorts-1:0]               row_req_o,
    input  logic        [RhEnginePorts-1:0]               row_gnt_i,
    input  logic        [RhEnginePorts-1:0][BeatBits-1:0] row_data_i,

    output logic                            rsp_valid_o,
    output logic [RhNodeW-1:0]              rsp_node_o,
    output logic [  Items-1:0][RhRankW-1:0] rsp_rank_o,

    input  logic               kill_valid_i,
    input  logic [RhSlotW-1:0] kill_slot_i,
    output logic               busy_o,
    output logic [RhSlotW-1:0] busy_slot_o
);

  localparam int unsigned RowBytes = Lanes * 16;
  localparam int unsigned RowLog2 = $clog2(RowBytes);
  localparam int unsigned RowWords = RowBytes / 8;
  localparam int unsigned SuffixWords = Cfg.max_key > 16 ? (Cfg.max_key - 1) / 8 : 1;
  localparam int unsigned SuffixBytes = 8 * SuffixWords;
  localparam int unsigned Chunks = SuffixWords + 2;
  localparam int unsigned ItemW = $clog2(Items);
  localparam int unsigned OffsetW = $clog2(RhBufBytes);

  typedef enum logic [2:0] {
    Idle,
    Read,
    Drain,
    Chunk,
    Order,
    Count,
    Reply
  } state_e;

  typedef struct packed {
    logic             valid;
    logic [ItemW-1:0] item;
  } arrival_t;

  state_e                                                          state_q;
  // the record size code in the header is not needed to find a suffix
  // verilator lint_off UNUSEDSIGNAL
  rh_tie_hdr_t                                                     hdr_q;
  // verilator lint_on UNUSEDSIGNAL
  rh_tie_item_t [        Items-1:0]                                items_q;
  logic         [        Items-1:0]                                pending_q;
  logic         [        Items-1:0][RhEnginePorts-1:0]             got_q;
  logic         [        Items-1:0][  SuffixBytes-1:0][       7:0] suffix_q;
  arrival_t     [RhEnginePorts-1:0][ RhRowLatency-1:0]             arrival_q;

  logic         [        Items-1:0][      OffsetW-1:0]             start_byte;
  logic         [        Items-1:0][RhEnginePorts-1:0][RhRowW-1:0] item_row;
  logic         [        Items-1:0][RhEnginePorts-1:0]             item_needs;

  logic                                                            kill_hit;
  logic                                                            any_pending;
  logic         [        ItemW-1:0]                                current;
  logic                                                            arrivals_pending;

  logic         [        Items-1:0][        Items-1:0][Chunks-1:0] less_q;
  logic         [        Items-1:0][        Items-1:0][Chunks-1:0] equal_q;
  logic         [        Items-1:0][        Items-1:0]             before_q;
  logic         [        Items-1:0][      RhRankW-1:0]             rank_q;

  assign kill_hit    = kill_valid_i && state_q != Idle && kill_slot_i == hdr_q.slot;
  assign req_ready_o = state_q == Idle;
  assign busy_o      = state_q != Idle;
  assign busy_slot_o = hdr_q.slot;

  // suffix position of each item in the circular buffer
  for (genvar i = 0; i < Items; i++) begin : gen_place
    logic [OffsetW-1:0] end_byte;

    assign start_byte[i]    = {items_q[i].seq[7:0], 4'h0} + OffsetW'(8);
    assign end_byte         = start_byte[i] + OffsetW'(hdr_q.key_len) - OffsetW'(9);

    assign item_row[i][0]   = RhRowW'(start_byte[i] >> RowLog2);
    assign item_row[i][1]   = RhRowW'(end_byte >> RowLog2);
    assign item_needs[i][0] = 1'b1;
    assign item_needs[i][1] = item_row[i][1] != item_row[i][0];
  end

  // lowest item still to read
  always_comb begin
    any_pending = |pending_q;
    current     = '0;
    for (int i = Items - 1; i >= 0; i--) begin
      if (pending_q[i]) begin
        current = ItemW'(i);
      end
    end
  end

  // row requests, both rows of one item together
  for (genvar p = 0; p < RhEnginePorts; p++) begin : gen_port
    assign row_req_valid_o[p] = state_q == Read && any_pending &&
                                item_needs[current][p] && !got_q[current][p];
    assign row_req_o[p] = '{bank: items_q[current].run, row: item_row[current][p]};
  end

  always_comb begin
    arrivals_pending = 1'b0;
    for (int p = 0; p < RhEnginePorts; p++) begin
      for (int d = 0; d < RhRowLatency; d++) begin
        arrivals_pending = arrivals_pending || arrival_q[p][d].valid;
      end
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= Idle;
      hdr_q     <= '0;
      pending_q <= '0;
      got_q     <= '0;
      arrival_q <= '0;
    end else if (kill_hit) begin
      state_q   <= Idle;
      pending_q <= '0;
      got_q     <= '0;
      arrival_q <= '0;
    end else begin
      for (int p = 0; p < RhEnginePorts; p++) begin
        arrival_q[p][0] <= '{valid: row_req_valid_o[p] && row_gnt_i[p], item: current};
        for (int d = 1; d < RhRowLatency; d++) begin
          arrival_q[p][d] <= arrival_q[p][d-1];
        end
      end

      unique case (state_q)
        Idle: begin
          if (req_valid_i) begin
            state_q <= Read;
            hdr_q   <= req_hdr_i;
            got_q   <= '0;
            for (int i = 0; i < Items; i++) begin
              pending_q[i] <= req_items_i[i].valid && req_hdr_i.key_len > 6'd8;
            end
          end
        end
        Read: begin
          if (any_pending) begin
            logic done;
            done = 1'b1;
            for (int p = 0; p < RhEnginePorts; p++) begin
              if (row_req_valid_o[p] && row_gnt_i[p]) begin
                got_q[current][p] <= 1'b1;
              end else if (row_req_valid_o[p]) begin
                done = 1'b0;
              end
            end
            if (done) begin
              pending_q[current] <= 1'b0;
            end
          end else begin
            state_q <= Drain;
          end
        end
        Drain: begin
          if (!arrivals_pending) begin
            state_q <= Chunk;
          end
        end
        Chunk:   state_q <= Order;
        Order:   state_q <= Count;
        Count:   state_q <= Reply;
        Reply:   state_q <= Idle;
        default: state_q <= Idle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == Idle && req_valid_i) begin
      items_q <= req_items_i;
    end
  end

  // rows land in the suffix bytes they cover
  always_ff @(posedge clk_i) begin
    if (state_q == Idle && req_valid_i) begin
      suffix_q <= '0;
    end
    for (int p = 0; p < RhEnginePorts; p++) begin
      arrival_t arrival;
      arrival = arrival_q[p][RhRowLatency-1];
      if (arrival.valid) begin
        int unsigned offset;
        offset = 32'(start_byte[arrival.item][RowLog2-1:0]);
        for (int q = 0; q < SuffixBytes; q++) begin
          for (int w = 0; w < RowWords; w++) begin
            if (offset == 8 * w) begin
              if (p == 0 && q + 8 * w < RowBytes) begin
                suffix_q[arrival.item][q] <= row_data_i[p][8*(q+8*w)+:8];
              end
              if (p == 1 && q + 8 * w >= RowBytes && q + 8 * w < 2 * RowBytes) begin
                suffix_q[arrival.item][q] <= row_data_i[p][8*(q+8*w-RowBytes)+:8];
              end
            end
          end
        end
      end
    end
  end

  // chunk compares over every ordered pair
  logic [Items-1:0][Chunks-1:1][63:0] chunk_value;

  for (genvar i = 0; i < Items; i++) begin : gen_chunks
    assign chunk_value[i][Chunks-1] = items_q[i].prefix;
    for (genvar w = 0; w < SuffixWords; w++) begin : gen_word
      for (genvar b = 0; b < 8; b++) begin : gen_byte
        assign chunk_value[i][Chunks-2-w][63-8*b-:8] =
            32'(8 + 8 * w + b) < 32'(hdr_q.key_len) ? suffix_q[i][8*w+b] : 8'h00;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == Chunk) begin
      for (int i = 0; i < Items; i++) begin
        for (int j = 0; j < Items; j++) begin
          for (int c = 1; c < Chunks; c++) begin
            less_q[i][j][c]  <= chunk_value[i][c] < chunk_value[j][c];
            equal_q[i][j][c] <= chunk_value[i][c] == chunk_value[j][c];
          end
          less_q[i][j][0] <= items_q[i].run < items_q[j].run ||
              (items_q[i].run == items_q[j].run && seq_before(
              items_q[i].seq, items_q[j].seq
          ));
          equal_q[i][j][0] <= 1'b0;
        end
      end
    end
  end

  function automatic logic seq_before(logic [RhSeqW-1:0] a, logic [RhSeqW-1:0] b);
    logic [RhSeqW-1:0] diff;
    diff = b - a;
    return diff != '0 && !diff[RhSeqW-1];
  endfunction

  // lexicographic order
  always_ff @(posedge clk_i) begin
    if (state_q == Order) begin
      for (int i = 0; i < Items; i++) begin
        for (int j = 0; j < Items; j++) begin
          logic decided;
          logic result;
          decided = 1'b0;
          result  = 1'b0;
          for (int c = Chunks - 1; c >= 0; c--) begin
            if (!decided && !equal_q[i][j][c]) begin
              decided = 1'b1;
              result  = less_q[i][j][c];
            end
          end
          before_q[i][j] <= result;
        end
      end
    end
  end

  // rank is the count of valid items before
  always_ff @(posedge clk_i) begin
    if (state_q == Count) begin
      for (int i = 0; i < Items; i++) begin
        logic [RhRankW-1:0] rank;
        rank = '0;
        for (int j = 0; j < Items; j++) begin
          if (j != i && items_q[j].valid && before_q[j][i]) begin
            rank = rank + 1'b1;
          end
        end
        rank_q[i] <= rank;
      end
    end
  end

  assign rsp_valid_o = state_q == Reply && !kill_hit;
  assign rsp_node_o  = hdr_q.node;
  assign rsp_rank_o  = rank_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_ready_o)
  else $error("rh_tiebreak_engine: request while busy");

  for (genvar i = 0; i < Items; i++) begin : gen_distinct
    for (genvar j = 0; j < Items; j++) begin : gen_pair
      if (i != j) begin : gen_other
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          state_q == Count && items_q[i].valid && items_q[j].valid |->
            before_q[i][j] != before_q[j][i])
        else $error("rh_tiebreak_engine: items %0d and %0d not strictly ordered", i, j);
      end
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
