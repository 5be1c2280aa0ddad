module rh_rungen_cut #(
    parameter type         rec_t  = logic,
    parameter type         info_t = logic,
    parameter type         item_t = logic,
    parameter int unsigned WordW  = 64,
    parameter int unsigned Slots  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    word_valid_i,
    input logic                    word_last_i,
    input logic  [15:0][WordW-1:0] words_i,
    input info_t                   info_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output item_t out_item_o,

    output logic release_o
);

  localparam int unsigned Records = 16;
  localparam int unsigned RecordW = $clog2(Records);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned CountW = $clog2(Slots + 1);

  typedef struct packed {
    info_t              info;
    rec_t [Records-1:0] recs;
  } group_t;

  group_t [  Slots-1:0] group_q;
  logic   [  SlotW-1:0] write_q;
  logic   [  SlotW-1:0] read_q;
  logic   [ CountW-1:0] count_q;
  logic   [RecordW-1:0] index_q;
  logic                 out_valid_q;
  item_t                out_item_q;
  logic                 take;
  logic                 group_end;
  group_t               group;

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return slot == SlotW'(Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  // the network sends each group word by word, most significant first, so every record of the
  // group register shifts its words in
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_group
    rec_t [Records-1:0] shifted;
    logic               shift;

    assign shift = word_valid_i && write_q == SlotW'(slot);

    for (genvar position = 0; position < Records; position++) begin : gen_position
      assign shifted[position] = rec_t'({
        group_q[slot].recs[position][$bits(rec_t)-WordW-1:0], words_i[position]
      });
    end

    rh_gated_reg #(
        .T(rec_t[Records-1:0])
    ) u_recs (
        .clk_i   (clk_i),
        .enable_i(shift),
        .data_i  (shifted),
        .data_o  (group_q[slot].recs)
    );

    rh_gated_reg #(
        .T(info_t)
    ) u_info (
        .clk_i   (clk_i),
        .enable_i(shift && word_last_i),
        .data_i  (info_i),
        .data_o  (group_q[slot].info)
    );
  end

  // oldest group, one record per cycle
  assign group     = group_q[read_q];
  assign take      = count_q != '0 && (!out_valid_q || out_ready_i);
  assign group_end = take && 32'(index_q) + 1 == 32'(group.info.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q     <= '0;
      read_q      <= '0;
      count_q     <= '0;
      index_q     <= '0;
      out_valid_q <= 1'b0;
      out_item_q  <= '0;
    end else begin
      count_q <= count_q + CountW'(word_valid_i && word_last_i) - CountW'(group_end);
      if (word_valid_i && word_last_i) begin
        write_q <= next_slot(write_q);
      end
      if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (take) begin
        out_valid_q         <= 1'b1;
        out_item_q.tag      <= group.info.tag;
        out_item_q.rec      <= group.recs[index_q];
        out_item_q.last     <= group_end;
        out_item_q.run_last <= group_end && group.info.run_last;
        index_q             <= group_end ? '0 : index_q + 1'b1;
        if (group_end) begin
          read_q <= next_slot(read_q);
        end
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_item_o  = out_item_q;
  assign release_o   = group_end;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_i && word_last_i |-> 32'(count_q) < Slots)
  else $error("rh_rungen_cut: sorted group without a register");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_q
  ))
  else $error("rh_rungen_cut: output changed while stalled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
