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

  typedef struct packed {
    logic                     last;
    logic [RhSlotW-1:0]       slot;
    rh_tree_rec_t [Lanes-1:0] recs;
  } token_t;

  token_t                                   in_token;
  token_t                                   head;
  logic                                     head_valid;
  logic                                     head_pop;
  logic         [FifoCountW-1:0]            fifo_count;
  logic                                     head_dead;
  logic                                     group_dead;
  logic                                     take_end;
  logic                                     append;

  rh_tree_rec_t [   Staging-1:0]            staging_q;
  rh_tree_rec_t [   Staging-1:0]            extended;
  rh_tree_rec_t [   Staging-1:0]            staging_d;
  logic         [   Staging-1:0][RankW-1:0] rank_q;
  logic         [   Staging-1:0][RankW-1:0] rank_set;
  logic         [   Staging-1:0][RankW-1:0] rank_d;
  logic         [    CountW-1:0]            count_q;
  logic         [    CountW-1:0]            count_d;
  logic         [    CountW-1:0]            settled_q;
  logic         [    CountW-1:0]            settled_sum;
  logic         [    CountW-1:0]            settled_d;
  logic                                     ended_q;
  logic         [   RhSlotW-1:0]            slot_q;
  logic                                     long_key_q;

  // input queue
  assign in_token = '{last: in_end_i, slot: in_slot_i, recs: in_recs_i};

  rh_fifo #(
      .T    (token_t),
      .Depth(Depth)
  ) u_fifo (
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

  // tokens of killed slots are dropped at the head; nothing past an end marker enters the staging
  assign head_dead = head_valid && dead_i[head.slot];
  assign group_dead = (count_q != '0 || ended_q) && dead_i[slot_q];
  assign take_end = head_valid && !head_dead && head.last && !ended_q;
  assign append     = head_valid && !head_dead && !head.last && !ended_q &&
                      count_q <= CountW'(Staging - Lanes);
  assign head_pop = head_dead || take_end || append;

  // staging with the head block placed behind the held records
  // the shifts below move whole records in log2 steps, because a shift by a record count times
  // the record width would be built as a bit-level barrel shifter over the whole staging
  rh_tree_rec_t [   CountW:0][Staging-1:0]            placed;
  logic         [   CountW:0][Staging-1:0][RankW-1:0] settle_placed;
  rh_tree_rec_t [    TakeW:0][Staging-1:0]            shifted;
  logic         [    TakeW:0][Staging-1:0][RankW-1:0] rank_shifted;
  logic         [Staging-1:0]                         settle_mask;

  for (genvar p = 0; p < Staging; p++) begin : gen_place_in
    if (p < Lanes) begin : gen_block
      assign placed[0][p] = head.recs[p];
    end else begin : gen_empty
      assign placed[0][p] = '0;
    end
    if (p < Window) begin : gen_ranks
      assign settle_placed[0][p] = settle_ranks_i[p];
    end else begin : gen_no_ranks
      assign settle_placed[0][p] = '0;
    end
  end

  for (genvar k = 0; k < CountW; k++) begin : gen_place
    for (genvar p = 0; p < Staging; p++) begin : gen_position
      if (p >= 2 ** k) begin : gen_from
        assign placed[k+1][p] = count_q[k] ? placed[k][p-2**k] : placed[k][p];
        assign settle_placed[k+1][p] = settled_q[k] ? settle_placed[k][p-2**k] : settle_placed[k][p];
      end else begin : gen_fill
        assign placed[k+1][p] = count_q[k] ? '0 : placed[k][p];
        assign settle_placed[k+1][p] = settled_q[k] ? '0 : settle_placed[k][p];
      end
    end
  end

  // settled records are the head of the staging, and the ranks of newly settled items land
  // behind them
  assign settle_mask = settle_i ? ~({Staging{1'b1}} << settle_count_i) << settled_q : '0;

  for (genvar p = 0; p < Staging; p++) begin : gen_extend
    assign extended[p] = append && CountW'(p) >= count_q ? placed[CountW][p] : staging_q[p];
    assign rank_set[p] = settle_mask[p] ? settle_placed[CountW][p] : rank_q[p];
  end

  // window shift
  assign shifted[0]      = extended;
  assign rank_shifted[0] = rank_set;

  for (genvar k = 0; k < TakeW; k++) begin : gen_take
    logic shift;

    assign shift = take_i && take_count_i[k];

    for (genvar p = 0; p < Staging; p++) begin : gen_position
      if (p + 2 ** k < Staging) begin : gen_from
        assign shifted[k+1][p]      = shift ? shifted[k][p+2**k] : shifted[k][p];
        assign rank_shifted[k+1][p] = shift ? rank_shifted[k][p+2**k] : rank_shifted[k][p];
      end else begin : gen_fill
        assign shifted[k+1][p]      = shift ? '0 : shifted[k][p];
        assign rank_shifted[k+1][p] = shift ? '0 : rank_shifted[k][p];
      end
    end
  end

  assign staging_d = shifted[TakeW];
  assign rank_d    = rank_shifted[TakeW];

  always_comb begin
    count_d = count_q;
    if (append) begin
      count_d = count_d + CountW'(Lanes);
    end
    if (take_i) begin
      count_d = count_d - CountW'(take_count_i);
    end
  end

  // settled records stay a head of the staging; the clamp only matters for runs out of order
  assign settled_sum = settled_q + (settle_i ? settle_count_i : '0);

  always_comb begin
    taken_settled_o = '0;
    settled_d = settled_sum;
    if (take_i) begin
      if (settled_sum > CountW'(take_count_i)) begin
        taken_settled_o = take_count_i;
        settled_d = settled_sum - CountW'(take_count_i);
      end else begin
        taken_settled_o = TakeW'(settled_sum);
        settled_d = '0;
      end
    end
    if (settled_d > count_d) begin
      settled_d = count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    staging_q <= staging_d;
    rank_q    <= rank_d;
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

  // queued slots
  for (genvar s = 0; s < RhSlots; s++) begin : gen_holds
    logic [FifoCountW-1:0] queued_q;
    logic                  push_slot;
    logic                  pop_slot;

    assign push_slot = in_valid_i && in_ready_o && in_slot_i == RhSlotW'(s);
    assign pop_slot  = head_pop && head.slot == RhSlotW'(s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queued_q <= '0;
      end else if (push_slot != pop_slot) begin
        queued_q <= push_slot ? queued_q + 1'b1 : queued_q - 1'b1;
      end
    end

    assign holds_o[s] = queued_q != '0 || ((count_q != '0 || ended_q) && slot_q == RhSlotW'(s));
  end

  // handles from the first unsettled record, for a request
  rh_tie_item_t [CountW:0][Staging-1:0] ahead;

  for (genvar p = 0; p < Staging; p++) begin : gen_ahead_in
    assign ahead[0][p] = '{
            valid: !staging_q[p].pad,
            run: staging_q[p].run,
            seq: staging_q[p].seq
        };
  end

  // past the staging the shift reads a zero record, which is not a pad
  for (genvar k = 0; k < CountW; k++) begin : gen_ahead
    for (genvar p = 0; p < Staging; p++) begin : gen_position
      if (p + 2 ** k < Staging) begin : gen_from
        assign ahead[k+1][p] = settled_q[k] ? ahead[k][p+2**k] : ahead[k][p];
      end else begin : gen_fill
        assign ahead[k+1][p] = settled_q[k] ? '{valid: 1'b1, default: '0} : ahead[k][p];
      end
    end
  end

  assign ahead_o = ahead[CountW][Window-1:0];

  assign recs_o  = staging_q[Lanes-1:0];
  for (genvar i = 0; i < Lanes; i++) begin : gen_ranked
    assign ranked_o[i] = CountW'(i) < settled_q;
  end
  assign rank_o        = rank_q[Lanes-1:0];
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
