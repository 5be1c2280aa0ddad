module rh_mtree_window
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned Depth = 6,
    parameter int unsigned Reserve = 5,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned Window = rh_tie_window(Cfg),
    localparam int unsigned Staging = 2 * Window + Lanes - 1,
    localparam int unsigned CountW = $clog2(Staging + 1),
    localparam int unsigned RankW = $clog2(2 * Staging),
    localparam int unsigned TakeW = $clog2(Lanes + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic                       in_end_i,
    input  logic         [RhSlotW-1:0] in_slot_i,
    input  rh_tree_rec_t [  Lanes-1:0] in_recs_i,
    output logic                       room_o,

    input logic [RhSlots-1:0]      dead_i,
    input logic [RhSlots-1:0][5:0] slot_key_len_i,

    output rh_tree_rec_t [  Lanes-1:0]            recs_o,
    output logic         [  Lanes-1:0]            ranked_o,
    output logic         [  Lanes-1:0][RankW-1:0] rank_o,
    output rh_tie_item_t [ Window-1:0]            ahead_o,
    output logic         [ CountW-1:0]            count_o,
    output logic         [ CountW-1:0]            settled_o,
    output logic                                  ended_o,
    output logic                                  started_o,
    output logic         [RhSlotW-1:0]            slot_o,
    output logic                                  long_key_o,
    output logic                                  append_o,
    output logic         [RhSlotW-1:0]            append_slot_o,
    output logic                                  disordered_o,

    input  logic                         take_i,
    input  logic [ TakeW-1:0]            take_count_i,
    output logic [ TakeW-1:0]            taken_settled_o,
    input  logic                         close_i,
    input  logic                         settle_i,
    input  logic [CountW-1:0]            settle_count_i,
    input  logic [Window-1:0][RankW-1:0] settle_ranks_i,

    output logic [RhSlots-1:0] holds_o
);

  localparam int unsigned FifoCountW = $clog2(Depth + 1);
  localparam int unsigned Rows = (Staging + 1) / Lanes;
  localparam int unsigned Spans = Window / Lanes;

  if (Lanes < 2 || (Lanes & (Lanes - 1)) != 0 || Rows * Lanes != Staging + 1) begin : gen_bad_lanes
    $error("rh_mtree_window needs a power-of-two lane count");
  end

  typedef logic [Rows-1:0] row_t;
  typedef logic [Lanes-1:0] lane_t;

  // one-hot place of a record and, per bank, the row of the first record at or after it
  typedef struct packed {
    row_t             row;
    lane_t            lane;
    row_t [Lanes-1:0] select;
  } pointer_t;

  typedef struct packed {
    logic                     last;
    logic [RhSlotW-1:0]       slot;
    rh_tree_rec_t [Lanes-1:0] recs;
  } token_t;

  function automatic row_t rotate_row(row_t row, int unsigned by);
    row_t result;
    for (int r = 0; r < Rows; r++) begin
      result[(r+by)%Rows] = row[r];
    end
    return result;
  endfunction

  function automatic pointer_t point(row_t row, lane_t lane);
    pointer_t result;
    logic     reached;
    result.row  = row;
    result.lane = lane;
    reached     = 1'b0;
    for (int b = 0; b < Lanes; b++) begin
      reached = reached || lane[b];
      result.select[b] = reached ? row : rotate_row(row, 1);
    end
    return result;
  endfunction

  function automatic pointer_t advance_by(row_t row, lane_t from, int unsigned by);
    lane_t lane;
    logic  carry;
    carry = 1'b0;
    for (int b = 0; b < Lanes; b++) begin
      lane[(b+by)%Lanes] = from[b];
      if (b + by % Lanes >= Lanes) begin
        carry = carry || from[b];
      end
    end
    return point(carry ? rotate_row(row, by / Lanes + 1) : rotate_row(row, by / Lanes), lane);
  endfunction

  function automatic pointer_t advance(row_t row, lane_t lane, logic [CountW-1:0] by,
                                       int unsigned most);
    pointer_t result;
    result = '0;
    for (int n = 0; n <= most; n++) begin
      if (by == CountW'(n)) begin
        result = result | advance_by(row, lane, n);
      end
    end
    return result;
  endfunction

  function automatic pointer_t row_start(row_t row);
    return point(row, lane_t'(1));
  endfunction

  token_t                                              in_token;
  token_t                                              head;
  logic                                                head_valid;
  logic                                                head_pop;
  logic         [FifoCountW-1:0]                       fifo_count;
  logic                                                head_dead;
  logic                                                group_dead;
  logic                                                take_end;
  logic                                                append;

  rh_tree_rec_t [      Rows-1:0][Lanes-1:0]            store_q;
  logic         [      Rows-1:0][Lanes-1:0][RankW-1:0] rank_q;
  logic         [      Rows-1:0][Lanes-1:0]            rank_write;
  logic         [      Rows-1:0][Lanes-1:0][RankW-1:0] rank_value;
  pointer_t                                            head_q;
  pointer_t                                            head_d;
  pointer_t                                            settle_q;
  pointer_t                                            settle_d;
  row_t                                                tail_q;
  row_t                                                tail_d;
  logic         [    CountW-1:0]                       count_q;
  logic         [    CountW-1:0]                       count_d;
  logic         [    CountW-1:0]                       settled_q;
  logic         [    CountW-1:0]                       settled_sum;
  logic         [    CountW-1:0]                       settled_d;
  logic                                                settle_at_head;
  logic                                                settle_at_tail;
  logic                                                ended_q;
  logic         [   RhSlotW-1:0]                       slot_q;
  logic                                                long_key_q;

  // input queue
  assign in_token = '{last: in_end_i, slot: in_slot_i, recs: in_recs_i};

  rh_fifo_gated #(
      .T    (token_t),
      .Depth(Depth)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_token),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  assign room_o = fifo_count <= FifoCountW'(Depth - Reserve);

  logic [RhSlots-1:0]                 stale;
  logic [RhSlots-1:0][FifoCountW-1:0] queued_live;
  logic [RhSlots-1:0][FifoCountW-1:0] queued_stale;

  // tokens of killed slots are dropped at the head; nothing past an end marker enters the store
  assign head_dead = head_valid && (dead_i[head.slot] || stale[head.slot]);
  assign group_dead = (count_q != '0 || ended_q) && dead_i[slot_q];
  assign take_end = head_valid && !head_dead && head.last && !ended_q;
  assign append     = head_valid && !head_dead && !head.last && !ended_q &&
                      count_q <= CountW'(Staging - Lanes);
  assign head_pop = head_dead || take_end || append;

  // blocks written in place at the tail row, one clock gate per row
  for (genvar r = 0; r < Rows; r++) begin : gen_row
    rh_gated_reg #(
        .T(rh_tree_rec_t[Lanes-1:0])
    ) u_row (
        .clk_i,
        .enable_i(append && tail_q[r]),
        .data_i  (head.recs),
        .data_o  (store_q[r])
    );
  end

  // ranks of newly settled items, written from the settle pointer on
  for (genvar b = 0; b < Lanes; b++) begin : gen_rank_bank
    logic [Spans-1:0][RankW-1:0] value;
    logic [Spans-1:0]            enable;

    for (genvar q = 0; q < Spans; q++) begin : gen_span
      always_comb begin
        value[q]  = '0;
        enable[q] = 1'b0;
        for (int h = 0; h < Lanes; h++) begin
          if (settle_q.lane[h]) begin
            value[q]  = value[q] | settle_ranks_i[q*Lanes+(b-h+Lanes)%Lanes];
            enable[q] = enable[q] || CountW'(q * Lanes + (b - h + Lanes) % Lanes) < settle_count_i;
          end
        end
        enable[q] = enable[q] && settle_i;
      end
    end

    always_comb begin
      for (int r = 0; r < Rows; r++) begin
        rank_write[r][b] = 1'b0;
        rank_value[r][b] = '0;
        for (int q = 0; q < Spans; q++) begin
          if (settle_q.select[b][(r+Rows-q)%Rows]) begin
            rank_write[r][b] = rank_write[r][b] || enable[q];
            rank_value[r][b] = rank_value[r][b] | value[q];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < Rows; r++) begin
      for (int b = 0; b < Lanes; b++) begin
        if (rank_write[r][b]) begin
          rank_q[r][b] <= rank_value[r][b];
        end
      end
    end
  end

  // counts
  always_comb begin
    count_d = count_q;
    if (append) begin
      count_d = count_d + CountW'(Lanes);
    end
    if (take_i) begin
      count_d = count_d - CountW'(take_count_i);
    end
  end

  // settled records stay a head of the store; the clamp only matters for runs out of order
  assign settled_sum = settled_q + (settle_i ? settle_count_i : '0);

  always_comb begin
    taken_settled_o = '0;
    settled_d = settled_sum;
    settle_at_head = 1'b0;
    settle_at_tail = 1'b0;
    if (take_i) begin
      if (settled_sum > CountW'(take_count_i)) begin
        taken_settled_o = take_count_i;
        settled_d = settled_sum - CountW'(take_count_i);
      end else begin
        taken_settled_o = TakeW'(settled_sum);
        settled_d = '0;
        settle_at_head = 1'b1;
      end
    end
    if (settled_d > count_d) begin
      settled_d = count_d;
      settle_at_tail = 1'b1;
    end
  end

  // pointers; a step moves the head by k, and a wrap is a rotate of the one-hot row
  assign tail_d = append ? rotate_row(tail_q, 1) : tail_q;

  always_comb begin
    head_d = head_q;
    if (take_i) begin
      head_d = advance(head_q.row, head_q.lane, CountW'(take_count_i), Lanes);
    end
  end

  always_comb begin
    settle_d = settle_q;
    if (settle_at_tail) begin
      settle_d = row_start(tail_d);
    end else if (settle_at_head) begin
      settle_d = head_d;
    end else if (settle_i) begin
      settle_d = advance(settle_q.row, settle_q.lane, settle_count_i, Window);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= row_start(row_t'(1));
      settle_q <= row_start(row_t'(1));
      tail_q   <= row_t'(1);
    end else if (group_dead) begin
      head_q   <= row_start(tail_q);
      settle_q <= row_start(tail_q);
    end else begin
      head_q   <= head_d;
      settle_q <= settle_d;
      tail_q   <= tail_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      settled_q  <= '0;
      ended_q    <= 1'b0;
      slot_q     <= '0;
      long_key_q <= 1'b0;
    end else if (group_dead) begin
      count_q   <= '0;
      settled_q <= '0;
      ended_q   <= 1'b0;
    end else begin
      count_q   <= count_d;
      settled_q <= settled_d;
      if (take_end) begin
        ended_q <= 1'b1;
      end else if (close_i) begin
        ended_q <= 1'b0;
      end
      if (take_end || append) begin
        slot_q     <= head.slot;
        long_key_q <= slot_key_len_i[head.slot] > 6'd8;
      end
    end
  end

  // Queued tokens of a killed slot stop holding it at once, so its drain report waits for no
  // older group ahead of them in the queue. They stay dead until they leave at the head, also
  // when the slot is reused meanwhile, because every one of them is queued ahead of the new job.
  for (genvar s = 0; s < RhSlots; s++) begin : gen_holds
    logic [FifoCountW-1:0] live_q;
    logic [FifoCountW-1:0] stale_q;
    logic                  push_slot;
    logic                  pop_slot;
    logic                  pop_stale;

    assign push_slot = in_valid_i && in_ready_o && in_slot_i == RhSlotW'(s);
    assign pop_slot  = head_pop && head.slot == RhSlotW'(s);
    assign pop_stale = pop_slot && stale[s];
    assign stale[s]  = stale_q != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q  <= '0;
        stale_q <= '0;
      end else if (dead_i[s]) begin
        live_q  <= '0;
        stale_q <= stale_q + live_q + FifoCountW'(push_slot) - FifoCountW'(pop_slot);
      end else begin
        live_q  <= live_q + FifoCountW'(push_slot) - FifoCountW'(pop_slot && !pop_stale);
        stale_q <= stale_q - FifoCountW'(pop_stale);
      end
    end

    assign queued_live[s] = live_q;
    assign queued_stale[s] = stale_q;
    assign holds_o[s] = live_q != '0 || ((count_q != '0 || ended_q) && slot_q == RhSlotW'(s));
  end

  // window read: each bank gives the record of its head row select, and lane i takes bank
  // head lane + i
  rh_tree_rec_t [Lanes-1:0]            bank_rec;
  logic         [Lanes-1:0][RankW-1:0] bank_rank;

  always_comb begin
    for (int b = 0; b < Lanes; b++) begin
      bank_rec[b]  = '0;
      bank_rank[b] = '0;
      for (int r = 0; r < Rows; r++) begin
        if (head_q.select[b][r]) begin
          bank_rec[b]  = bank_rec[b] | store_q[r][b];
          bank_rank[b] = bank_rank[b] | rank_q[r][b];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      recs_o[i] = '0;
      rank_o[i] = '0;
      for (int h = 0; h < Lanes; h++) begin
        if (head_q.lane[h]) begin
          recs_o[i] = recs_o[i] | bank_rec[(h+i)%Lanes];
          rank_o[i] = rank_o[i] | bank_rank[(h+i)%Lanes];
        end
      end
    end
  end

  for (genvar i = 0; i < Lanes; i++) begin : gen_ranked
    assign ranked_o[i] = CountW'(i) < settled_q;
  end

  // handles from the first unsettled record, for a request; each bank reads the rows of its
  // settle row select and the two after it
  rh_tie_item_t [Lanes-1:0][Spans-1:0] bank_item;

  always_comb begin
    rh_tie_item_t entry;
    for (int b = 0; b < Lanes; b++) begin
      for (int q = 0; q < Spans; q++) begin
        bank_item[b][q] = '0;
        for (int r = 0; r < Rows; r++) begin
          entry = '{
              valid: !store_q[(r+q)%Rows][b].pad,
              run: store_q[(r+q)%Rows][b].run,
              seq: store_q[(r+q)%Rows][b].seq
          };
          if (settle_q.select[b][r]) begin
            bank_item[b][q] = bank_item[b][q] | entry;
          end
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < Window; j++) begin
      ahead_o[j] = '0;
      for (int h = 0; h < Lanes; h++) begin
        if (settle_q.lane[h]) begin
          ahead_o[j] = ahead_o[j] | bank_item[(h+j%Lanes)%Lanes][j/Lanes];
        end
      end
    end
  end

  assign count_o       = count_q;
  assign settled_o     = settled_q;
  assign ended_o       = ended_q;
  assign started_o     = count_q != '0 || ended_q;
  assign slot_o        = slot_q;
  assign long_key_o    = long_key_q;
  assign append_o      = append && !group_dead;
  assign append_slot_o = head.slot;

`ifndef SYNTHESIS
  // a group whose records came in out of prefix order, as from corrupt runs in memory
  // verilator lint_off SYNCASYNCNET
  logic                 disorder_q;
  logic                 last_valid_q;
  logic [RhPrefixW-1:0] last_prefix_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disorder_q   <= 1'b0;
      last_valid_q <= 1'b0;
    end else if (group_dead || close_i) begin
      disorder_q   <= 1'b0;
      last_valid_q <= 1'b0;
    end else if (append) begin
      logic                 disorder;
      logic                 last_valid;
      logic [RhPrefixW-1:0] last_prefix;
      disorder    = disorder_q;
      last_valid  = last_valid_q;
      last_prefix = last_prefix_q;
      for (int i = 0; i < Lanes; i++) begin
        if (!head.recs[i].pad) begin
          if (last_valid && head.recs[i].prefix < last_prefix) begin
            disorder = 1'b1;
          end
          last_valid  = 1'b1;
          last_prefix = head.recs[i].prefix;
        end
      end
      disorder_q    <= disorder;
      last_valid_q  <= last_valid;
      last_prefix_q <= last_prefix;
    end
  end

  assign disordered_o = disorder_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> 32'(take_count_i) <= 32'(count_q))
  else $error("rh_mtree_window: took past the held records");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> count_q >= CountW'(Lanes) || ended_q)
  else $error("rh_mtree_window: step on a partial window");

  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i |-> ended_q && count_q == '0)
  else $error("rh_mtree_window: close with records held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    append && started_o |-> head.slot == slot_q)
  else $error("rh_mtree_window: block of another slot inside a group");

  // pointer invariants: the head is count records before the tail and settled records before
  // the settle pointer, and every per-bank select follows its row and lane
  function automatic int unsigned place(row_t row, lane_t lane);
    int unsigned result;
    result = 0;
    for (int r = 0; r < Rows; r++) begin
      if (row[r]) result += r * Lanes;
    end
    for (int b = 0; b < Lanes; b++) begin
      if (lane[b]) result += b;
    end
    return result;
  endfunction

  int unsigned       head_place;
  int unsigned       settle_place;
  int unsigned       tail_place;
  pointer_t          head_expect;
  pointer_t          settle_expect;
  logic        [4:0] one_hot;

  assign head_place = place(head_q.row, head_q.lane);
  assign settle_place = place(settle_q.row, settle_q.lane);
  assign tail_place = place(tail_q, lane_t'(1));
  assign head_expect = point(head_q.row, head_q.lane);
  assign settle_expect = point(settle_q.row, settle_q.lane);
  assign one_hot[0] = $onehot(head_q.row);
  assign one_hot[1] = $onehot(head_q.lane);
  assign one_hot[2] = $onehot(settle_q.row);
  assign one_hot[3] = $onehot(settle_q.lane);
  assign one_hot[4] = $onehot(tail_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) &one_hot)
  else $error("rh_mtree_window: pointer not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_q == head_expect && settle_q == settle_expect)
  else $error("rh_mtree_window: bank row selects out of step with their pointer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_place + 32'(count_q)) % (Rows * Lanes) == tail_place)
  else $error("rh_mtree_window: head and tail do not span the held records");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_place + 32'(settled_q)) % (Rows * Lanes) == settle_place)
  else $error("rh_mtree_window: settle pointer apart from the settled count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Staging)
  else $error("rh_mtree_window: store overrun");

  // every queued token counts once under its slot, live or stale
  int unsigned queued_sum;

  always_comb begin
    queued_sum = 0;
    for (int s = 0; s < RhSlots; s++) begin
      queued_sum += 32'(queued_live[s]) + 32'(queued_stale[s]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) queued_sum == 32'(fifo_count))
  else $error("rh_mtree_window: queued slot counts disagree with the queue fill");

  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q <= count_q)
  else $error("rh_mtree_window: more settled records than held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settle_i |-> 32'(settled_q) + 32'(settle_count_i) <= 32'(count_q))
  else $error("rh_mtree_window: ranks for records not held");

  // verilator lint_on SYNCASYNCNET
`else
  assign disordered_o = 1'b0;
`endif

endmodule
