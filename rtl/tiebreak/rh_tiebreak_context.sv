module rh_tiebreak_context
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned Registers = 1,
    localparam int unsigned Items = rh_tie_items(Cfg),
    localparam int unsigned Window = rh_tie_window(Cfg),
    localparam int unsigned Ends = 4,
    localparam int unsigned Slots = Items + Ends,
    localparam int unsigned StepW = 3,
    localparam int unsigned LevelW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  accept_i,
    input rh_tie_hdr_t                           hdr_i,
    input rh_tie_item_t [ Items-1:0]             items_i,
    input logic         [Window-1:0][Window-1:0] run_less_i,

    input logic               kill_valid_i,
    input logic [RhSlotW-1:0] kill_slot_i,

    output logic                     busy_o,
    output logic                     dead_o,
    output rh_tie_hdr_t              hdr_o,
    output logic        [ Items-1:0] item_valid_o,
    output logic        [LevelW-1:0] level_o,

    output logic [Slots-1:0]                     slot_want_o,
    output logic [Slots-1:0][        RhRunW-1:0] slot_leaf_o,
    output logic [Slots-1:0][RhGranuleAddrW-1:0] slot_granule_o,
    output logic [Slots-1:0][         StepW-1:0] slot_word_o,
    output logic [Slots-1:0][RhTieRegisterW-1:0] slot_reg_o,
    input  logic [Slots-1:0]                     slot_take_i,
    input  logic [Slots-1:0]                     slot_arrive_i,
    input  logic [Slots-1:0][RhTieRegisterW-1:0] slot_arrive_reg_i,
    input  logic [Slots-1:0][              63:0] slot_arrive_word_i,

    output logic                                   ready_o,
    output logic                                   first_o,
    output logic [Registers-1:0][ Items-1:0][63:0] word_o,
    output logic [Registers-1:0][       7:0]       byte_enable_o,
    output logic [     Ends-1:0][      63:0]       end_word_o,
    input  logic                                   compare_i,
    input  logic                                   low_half_i,
    input  logic                                   end_equal_i,
    input  logic [   Window-1:0][Window-1:0]       differ_i,
    input  logic [   Window-1:0][Window-1:0]       less_i,
    output logic                                   finish_o,
    output logic [   Window-1:0][Window-1:0]       less_o,
    output logic                                   tied_o
);

  localparam int unsigned RegIdxW = Registers > 1 ? $clog2(Registers) : 1;

  // control state
  logic                                           busy_q;
  logic                                           killed_q;
  logic         [LevelW-1:0]                      level_q;
  logic         [ StepW-1:0]                      step_q;
  logic                                           first_q;
  logic                                           low_due_q;
  logic                                           check_q;
  logic                                           last_q;
  logic                                           zero_q;
  logic                                           tied_q;
  logic         [Window-1:0][   Window-1:0]       decided_q;
  logic         [Window-1:0][   Window-1:0]       less_q;
  logic         [ Items-1:0][    StepW-1:0]       issue_q;
  logic         [ Items-1:0][Registers-1:0]       item_busy_q;
  logic         [ Items-1:0][Registers-1:0]       item_full_q;
  logic         [ Items-1:0][Registers-1:0]       item_drop_q;
  logic         [  Ends-1:0]                      end_pending_q;
  logic         [  Ends-1:0]                      end_busy_q;
  logic         [  Ends-1:0]                      end_full_q;
  logic         [  Ends-1:0]                      end_drop_q;

  rh_tie_hdr_t                                    hdr_q;
  rh_tie_item_t [ Items-1:0]                      items_q;
  logic         [ Items-1:0][Registers-1:0][63:0] item_word_q;
  logic         [  Ends-1:0][         63:0]       end_word_q;

  logic                                           kill_hit;
  logic                                           active;
  logic         [ StepW-1:0]                      last_word;
  logic         [ Items-1:0]                      open_item;
  logic                                           any_open;
  logic                                           restart;
  logic                                           high_half;
  logic                                           low_half;
  logic                                           finish;
  logic                                           outstanding;

  assign kill_hit  = busy_q && kill_valid_i && kill_slot_i == hdr_q.slot;
  assign active    = busy_q && !killed_q && !kill_hit;
  assign last_word = StepW'((hdr_q.key_len - 6'd1) >> 3);
  assign high_half = compare_i && !low_half_i && busy_q && !killed_q;
  assign low_half  = compare_i && low_half_i && busy_q && !killed_q;
  assign restart   = high_half && first_q && !end_equal_i;

  // the register of a word alternates with the word index when there are two
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [RegIdxW-1:0] reg_of(logic [StepW-1:0] word);
    return Registers > 1 ? word[RegIdxW-1:0] : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // request register
  rh_gated_reg #(
      .T(rh_tie_hdr_t)
  ) u_hdr (
      .clk_i,
      .enable_i(accept_i),
      .data_i  (hdr_i),
      .data_o  (hdr_q)
  );

  rh_gated_reg #(
      .T(rh_tie_item_t[Items-1:0])
  ) u_items (
      .clk_i,
      .enable_i(accept_i),
      .data_i  (items_i),
      .data_o  (items_q)
  );

  // items still in a cross pair whose order is open
  always_comb begin
    for (int i = 0; i < Window; i++) begin
      logic a_open;
      logic b_open;
      a_open = 1'b0;
      b_open = 1'b0;
      for (int j = 0; j < Window; j++) begin
        a_open = a_open | (items_q[Window+j].valid && !decided_q[i][j]);
        b_open = b_open | (items_q[j].valid && !decided_q[j][i]);
      end
      open_item[i]        = items_q[i].valid && a_open;
      open_item[Window+i] = items_q[Window+i].valid && b_open;
    end
    any_open = |open_item;
  end

  // handles of the end slots: A[NA - 1], A[0], B[NB - 1], B[0]
  rh_tie_item_t [Ends-1:0] end_item;

  // the last valid item of each half by AND-OR, item 0 when no later item is valid
  always_comb begin
    logic later_a;
    logic later_b;
    end_item[0] = '0;
    end_item[2] = '0;
    later_a     = 1'b0;
    later_b     = 1'b0;
    for (int i = Window - 1; i >= 0; i--) begin
      if ((items_q[i].valid || i == 0) && !later_a) begin
        end_item[0] = end_item[0] | items_q[i];
      end
      if ((items_q[Window+i].valid || i == 0) && !later_b) begin
        end_item[2] = end_item[2] | items_q[Window+i];
      end
      later_a = later_a || items_q[i].valid;
      later_b = later_b || items_q[Window+i].valid;
    end
    end_item[1] = items_q[0];
    end_item[3] = items_q[Window];
  end

  // reads wanted by the slots
  always_comb begin
    for (int s = 0; s < Items; s++) begin
      logic [RegIdxW-1:0] target;
      target = reg_of(issue_q[s]);
      slot_want_o[s] = active && open_item[s] && issue_q[s] <= last_word &&
          !item_busy_q[s][target] && !item_full_q[s][target];
      slot_leaf_o[s] = items_q[s].run;
      slot_granule_o[s] = items_q[s].seq[RhGranuleAddrW-1:0];
      slot_word_o[s] = issue_q[s];
      slot_reg_o[s] = RhTieRegisterW'(target);
    end
    for (int e = 0; e < Ends; e++) begin
      slot_want_o[Items+e] = active && first_q && end_pending_q[e] && !end_busy_q[e] &&
          !end_full_q[e];
      slot_leaf_o[Items+e] = end_item[e].run;
      slot_granule_o[Items+e] = end_item[e].seq[RhGranuleAddrW-1:0];
      slot_word_o[Items+e] = '0;
      slot_reg_o[Items+e] = '0;
    end
  end

  // word registers, written by their own port
  for (genvar s = 0; s < Items; s++) begin : gen_item_word
    for (genvar r = 0; r < Registers; r++) begin : gen_reg
      rh_gated_reg #(
          .T(logic [63:0])
      ) u_word (
          .clk_i,
          .enable_i(slot_arrive_i[s] && RegIdxW'(slot_arrive_reg_i[s]) == RegIdxW'(r)),
          .data_i  (slot_arrive_word_i[s]),
          .data_o  (item_word_q[s][r])
      );
    end
  end

  for (genvar e = 0; e < Ends; e++) begin : gen_end_word
    rh_gated_reg #(
        .T(logic [63:0])
    ) u_word (
        .clk_i,
        .enable_i(slot_arrive_i[Items+e]),
        .data_i  (slot_arrive_word_i[Items+e]),
        .data_o  (end_word_q[e])
    );
  end

  // The engine applies the byte mask of the last word and the register of the step in its operand
  // select, so that the words leave the context unmasked and no context repeats the select.
  always_comb begin
    byte_enable_o = '0;
    for (int b = 0; b < 8; b++) begin
      byte_enable_o[reg_of(step_q)][7-b] = {1'b0, step_q, 3'(b)} < {1'b0, hdr_q.key_len};
    end
    for (int r = 0; r < Registers; r++) begin
      for (int s = 0; s < Items; s++) begin
        word_o[r][s] = item_word_q[s][r];
      end
    end
  end

  assign end_word_o = end_word_q;

  // ready once every open item holds the word of the step
  logic words_in;

  always_comb begin
    words_in = 1'b1;
    for (int s = 0; s < Items; s++) begin
      if (open_item[s] && !item_full_q[s][reg_of(step_q)]) begin
        words_in = 1'b0;
      end
    end
    if (first_q && end_full_q != '1) begin
      words_in = 1'b0;
    end
  end

  assign ready_o = active && !low_due_q && words_in && any_open && !(check_q && last_q);
  assign first_o = first_q;

  // after the low half: reply when the last word is done or no pair is open
  assign finish  = check_q && active && (last_q || !any_open);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      killed_q      <= 1'b0;
      level_q       <= '0;
      step_q        <= '0;
      first_q       <= 1'b0;
      low_due_q     <= 1'b0;
      check_q       <= 1'b0;
      last_q        <= 1'b0;
      zero_q        <= 1'b0;
      tied_q        <= 1'b0;
      decided_q     <= '0;
      less_q        <= '0;
      issue_q       <= '0;
      item_busy_q   <= '0;
      item_full_q   <= '0;
      item_drop_q   <= '0;
      end_pending_q <= '0;
      end_busy_q    <= '0;
      end_full_q    <= '0;
      end_drop_q    <= '0;
    end else begin
      // reads written and words returned
      for (int s = 0; s < Items; s++) begin
        if (slot_take_i[s]) begin
          issue_q[s] <= issue_q[s] + 1'b1;
          item_busy_q[s][reg_of(issue_q[s])] <= 1'b1;
        end
        if (slot_arrive_i[s]) begin
          item_busy_q[s][RegIdxW'(slot_arrive_reg_i[s])] <= 1'b0;
          item_drop_q[s][RegIdxW'(slot_arrive_reg_i[s])] <= 1'b0;
          if (!item_drop_q[s][RegIdxW'(slot_arrive_reg_i[s])]) begin
            item_full_q[s][RegIdxW'(slot_arrive_reg_i[s])] <= 1'b1;
          end
        end
      end
      for (int e = 0; e < Ends; e++) begin
        if (slot_take_i[Items+e]) begin
          end_pending_q[e] <= 1'b0;
          end_busy_q[e]    <= 1'b1;
        end
        if (slot_arrive_i[Items+e]) begin
          end_busy_q[e] <= 1'b0;
          end_drop_q[e] <= 1'b0;
          if (!end_drop_q[e]) begin
            end_full_q[e] <= 1'b1;
          end
        end
      end

      // compare steps; a pair that stays tied keeps the run order loaded with the request
      if (high_half || low_half) begin
        for (int i = 0; i < Window; i++) begin
          for (int j = 0; j < Window; j++) begin
            if (!decided_q[i][j]) begin
              decided_q[i][j] <= differ_i[i][j];
              if (differ_i[i][j] && !restart) begin
                less_q[i][j] <= less_i[i][j];
              end
            end
          end
        end
      end
      if (high_half) begin
        low_due_q <= 1'b1;
        first_q   <= 1'b0;
        if (first_q) begin
          tied_q <= 1'b1;
        end
        for (int s = 0; s < Items; s++) begin
          item_full_q[s][reg_of(step_q)] <= 1'b0;
        end
      end
      // the step moves on with the low half, so the next high half can follow at once
      if (low_half) begin
        low_due_q <= 1'b0;
        check_q   <= 1'b1;
        last_q    <= step_q == last_word;
        zero_q    <= step_q == '0;
        if (step_q != last_word) begin
          step_q <= step_q + 1'b1;
        end
      end
      if (check_q) begin
        check_q <= 1'b0;
        if (zero_q) begin
          tied_q <= any_open;
        end
      end

      // end prefixes differ: drop the words read so far and start again from word 0
      // A read written in this cycle is dropped too, since its word is of the old step.
      if (restart) begin
        decided_q   <= '0;
        step_q      <= '0;
        low_due_q   <= 1'b0;
        tied_q      <= 1'b0;
        issue_q     <= '0;
        item_full_q <= '0;
        for (int s = 0; s < Items; s++) begin
          item_drop_q[s] <= item_drop_q[s] | item_busy_q[s];
          if (slot_take_i[s]) begin
            item_drop_q[s][reg_of(issue_q[s])] <= 1'b1;
          end
          if (slot_arrive_i[s]) begin
            item_drop_q[s][RegIdxW'(slot_arrive_reg_i[s])] <= 1'b0;
          end
        end
      end

      // kill: no more reads or compares, freed once no read is buffered or in flight
      if (kill_hit) begin
        killed_q <= 1'b1;
      end
      if (finish) begin
        busy_q <= 1'b0;
      end
      if (killed_q && !outstanding) begin
        busy_q   <= 1'b0;
        killed_q <= 1'b0;
      end

      // a new request drops the words still due for the last one
      if (accept_i) begin
        busy_q        <= 1'b1;
        killed_q      <= 1'b0;
        level_q       <= level_of(hdr_i.node);
        step_q        <= StepW'(1);
        first_q       <= 1'b1;
        low_due_q     <= 1'b0;
        check_q       <= 1'b0;
        last_q        <= 1'b0;
        zero_q        <= 1'b0;
        tied_q        <= 1'b0;
        decided_q     <= '0;
        less_q        <= run_less_i;
        issue_q       <= {Items{StepW'(1)}};
        item_full_q   <= '0;
        end_pending_q <= '1;
        end_full_q    <= '0;
        for (int s = 0; s < Items; s++) begin
          item_drop_q[s] <= item_busy_q[s];
          if (slot_arrive_i[s]) begin
            item_drop_q[s][RegIdxW'(slot_arrive_reg_i[s])] <= 1'b0;
          end
        end
        for (int e = 0; e < Ends; e++) begin
          end_drop_q[e] <= end_busy_q[e] && !slot_arrive_i[Items+e];
        end
      end
    end
  end

  function automatic logic [LevelW-1:0] level_of(logic [RhNodeW-1:0] node);
    logic [LevelW-1:0] level;
    level = '0;
    for (int b = 1; b < RhNodeW; b++) begin
      if (node[b]) begin
        level = LevelW'(b);
      end
    end
    return level;
  endfunction

  assign outstanding = |item_busy_q || |end_busy_q;
  assign finish_o    = finish;
  assign busy_o      = busy_q;
  assign dead_o      = killed_q || kill_hit;
  assign hdr_o       = hdr_q;
  always_comb begin
    for (int s = 0; s < Items; s++) begin
      item_valid_o[s] = items_q[s].valid;
    end
  end

  assign level_o = level_q;
  assign less_o  = less_q;
  assign tied_o  = tied_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !busy_q)
  else $error("rh_tiebreak_context: request into a busy context");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_take_i & ~slot_want_o) == '0)
  else $error("rh_tiebreak_context: read written that no slot wants");

  for (genvar s = 0; s < Items; s++) begin : gen_arrive_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_arrive_i[s] |-> item_busy_q[s][RegIdxW'(slot_arrive_reg_i[s])])
    else $error("rh_tiebreak_context: word for slot %0d without a read", s);
  end

  for (genvar e = 0; e < Ends; e++) begin : gen_end_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_arrive_i[Items+e] |-> end_busy_q[e] && slot_arrive_reg_i[Items+e] == '0)
    else $error("rh_tiebreak_context: word for end slot %0d without a read", e);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_o |-> !killed_q && !kill_hit)
  else $error("rh_tiebreak_context: reply of a killed context");

  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_i |-> ready_o || low_due_q)
  else $error("rh_tiebreak_context: compare before the words are in");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> hdr_i.key_len > 6'd8)
  else $error("rh_tiebreak_context: request for a key of one word");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
