module rh_mtree_window
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned Depth = 8,
    parameter int unsigned Reserve = 5,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned CountW = $clog2(3 * Lanes + 1),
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

    output rh_tree_rec_t [  Lanes-1:0] recs_o,
    output logic         [ CountW-1:0] count_o,
    output logic                       ended_o,
    output logic                       started_o,
    output logic         [RhSlotW-1:0] slot_o,
    output logic                       long_key_o,
    output logic                       append_o,

    input logic             take_i,
    input logic [TakeW-1:0] take_count_i,
    input logic             close_i,

    output logic [RhSlots-1:0] holds_o
);

  localparam int unsigned Staging = 3 * Lanes;
  localparam int unsigned FifoCountW = $clog2(Depth + 1);

  typedef struct packed {
    logic                     last;
    logic [RhSlotW-1:0]       slot;
    rh_tree_rec_t [Lanes-1:0] recs;
  } token_t;

  token_t                        in_token;
  token_t                        head;
  logic                          head_valid;
  logic                          head_pop;
  logic         [FifoCountW-1:0] fifo_count;
  logic                          head_dead;
  logic                          group_dead;
  logic                          take_end;
  logic                          append;

  rh_tree_rec_t [   Staging-1:0] staging_q;
  rh_tree_rec_t [   Staging-1:0] extended;
  rh_tree_rec_t [   Staging-1:0] staging_d;
  logic         [    CountW-1:0] count_q;
  logic         [    CountW-1:0] count_d;
  logic                          ended_q;
  logic         [   RhSlotW-1:0] slot_q;
  logic                          long_key_q;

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

  // tokens of killed slots are dropped at the head
  assign head_dead = head_valid && dead_i[head.slot];
  assign group_dead = (count_q != '0 || ended_q) && dead_i[slot_q];
  assign take_end = head_valid && !head_dead && head.last && !ended_q;
  assign append     = head_valid && !head_dead && !head.last && !ended_q &&
                      count_q <= CountW'(2 * Lanes);
  assign head_pop = head_dead || take_end || append;

  // staging with the head block placed behind the held records
  localparam int unsigned RecW = $bits(rh_tree_rec_t);

  logic [Staging*RecW-1:0] placed;
  logic [Staging*RecW-1:0] held_mask;

  assign held_mask = ~({(Staging * RecW) {1'b1}} << (count_q * RecW));
  assign placed    = (Staging * RecW)'(head.recs) << (count_q * RecW);
  assign extended  = append ? (staging_q & held_mask) | (placed & ~held_mask) : staging_q;

  // window shift
  assign staging_d = take_i ? extended >> (take_count_i * RecW) : extended;

  always_comb begin
    count_d = count_q;
    if (append) begin
      count_d = count_d + CountW'(Lanes);
    end
    if (take_i) begin
      count_d = count_d - CountW'(take_count_i);
    end
  end

  always_ff @(posedge clk_i) begin
    staging_q <= staging_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      ended_q    <= 1'b0;
      slot_q     <= '0;
      long_key_q <= 1'b0;
    end else if (group_dead) begin
      count_q <= '0;
      ended_q <= 1'b0;
    end else begin
      count_q <= count_d;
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

  assign recs_o     = staging_q[Lanes-1:0];
  assign count_o    = count_q;
  assign ended_o    = ended_q;
  assign started_o  = count_q != '0 || ended_q;
  assign slot_o     = slot_q;
  assign long_key_o = long_key_q;
  assign append_o   = append && !group_dead;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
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
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
