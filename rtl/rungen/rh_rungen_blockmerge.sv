module rh_rungen_blockmerge
  import rh_pkg::*;
#(
    parameter type         rec_t     = logic,
    parameter type         info_t    = logic,
    parameter int unsigned BlockLog2 = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  rec_t  in_rec_i,
    input  info_t in_info_i,
    input  logic  in_first_i,
    input  logic  in_last_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output rec_t  out_rec_o,
    output info_t out_info_o,
    output logic  out_first_o,
    output logic  out_last_o,

    input  logic [RhSlots-1:0] killed_i,
    output logic [RhSlots-1:0] holds_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Block = 1 << BlockLog2;
  localparam int unsigned PtrW = BlockLog2 + 1;
  localparam int unsigned TotalW = BlockLog2 + WayW + 1;
  localparam int unsigned AddrW = BlockLog2 + 1;

  typedef enum logic [1:0] {
    BankEmpty,
    BankFilling,
    BankFull,
    BankMerging
  } bank_state_e;

  // four blocks of one run per bank, one ram per way
  logic        [ Banks-1:0][  Ways-1:0][PtrW-1:0] bank_count_q;
  info_t       [ Banks-1:0]                       bank_info_q;
  logic        [ Banks-1:0]                       bank_run_first_q;
  logic        [ Banks-1:0]                       bank_run_last_q;
  logic        [ Banks-1:0][TotalW-1:0]           bank_total_q;
  bank_state_e [ Banks-1:0]                       bank_state_q;

  logic                                           fill_bank_q;
  logic        [  WayW-1:0]                       fill_way_q;
  logic        [  PtrW-1:0]                       fill_pos_q;
  logic                                           in_drop;
  logic                                           in_take;
  logic                                           block_close;
  logic                                           set_close;

  logic                                           source_active_q;
  logic                                           source_bank_q;
  logic        [  Ways-1:0][  PtrW-1:0]           source_ptr_q;
  logic        [  Ways-1:0]                       source_done_q;
  logic        [  Ways-1:0]                       staged_q;
  logic                                           source_killed;
  logic        [  Ways-1:0]                       source_at_end;
  logic        [  Ways-1:0]                       source_read;
  logic                                           sink_bank_q;
  logic        [TotalW-1:0]                       emitted_q;

  rec_t        [  Ways-1:0]                       ram_rdata;
  logic        [  Ways-1:0]                       leaf_valid;
  logic        [  Ways-1:0]                       leaf_ready;
  logic        [  Ways-1:0]                       leaf_marker;
  logic        [  Ways-1:0]                       leaf_push;
  logic                                           root_valid;
  logic                                           root_ready;
  logic                                           root_marker;
  rec_t                                           root_rec;
  logic                                           sink_killed;
  logic                                           sink_ready;
  logic                                           set_done;
  logic                                           emit;

  logic                                           out_valid_q;
  rec_t                                           out_rec_q;
  info_t                                          out_info_q;
  logic                                           out_first_q;
  logic                                           out_last_q;

  // collect blocks, a run's last record closes its set early
  assign in_drop = in_valid_i && killed_i[in_info_i.slot];
  assign in_take = in_valid_i && !in_drop &&
      (bank_state_q[fill_bank_q] == BankEmpty || bank_state_q[fill_bank_q] == BankFilling);
  assign in_ready_o = in_drop || in_take;
  assign block_close = in_last_i || 32'(fill_pos_q) == Block - 1;
  assign set_close = in_last_i || (block_close && fill_way_q == WayW'(Ways - 1));

  // sources, each closed by an end marker
  assign source_killed = killed_i[bank_info_q[source_bank_q].slot];

  for (genvar way = 0; way < Ways; way++) begin : gen_way
    assign source_at_end[way] = source_ptr_q[way] >= bank_count_q[source_bank_q][way];
    assign leaf_valid[way] = source_active_q && !source_done_q[way] &&
        (staged_q[way] || source_at_end[way] || source_killed);
    assign leaf_marker[way] = !staged_q[way];
    assign leaf_push[way] = leaf_valid[way] && leaf_ready[way];
    assign source_read[way] = source_active_q && !source_done_q[way] && !source_at_end[way] &&
        !source_killed && (!staged_q[way] || leaf_push[way]);

    rh_ram_1r1w #(
        .Width($bits(rec_t)),
        .Depth(Banks * Block)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (in_take && fill_way_q == WayW'(way)),
        .waddr_i({fill_bank_q, fill_pos_q[BlockLog2-1:0]}),
        .wdata_i(in_rec_i),
        .re_i   (source_read[way]),
        .raddr_i(AddrW'({source_bank_q, source_ptr_q[way][BlockLog2-1:0]})),
        .rdata_o(ram_rdata[way])
    );
  end

  rh_rungen_tree4 #(
      .rec_t(rec_t)
  ) u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (leaf_valid),
      .in_ready_o  (leaf_ready),
      .in_marker_i (leaf_marker),
      .in_rec_i    (ram_rdata),
      .out_valid_o (root_valid),
      .out_ready_i (root_ready),
      .out_marker_o(root_marker),
      .out_rec_o   (root_rec)
  );

  // sink, dropping a killed set
  assign sink_killed = killed_i[bank_info_q[sink_bank_q].slot];
  assign sink_ready  = !out_valid_q || out_ready_i;
  assign root_ready  = root_marker || sink_killed || sink_ready;
  assign set_done    = root_valid && root_marker;
  assign emit        = root_valid && !root_marker && !sink_killed && sink_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_count_q     <= '0;
      bank_info_q      <= '0;
      bank_run_first_q <= '0;
      bank_run_last_q  <= '0;
      bank_total_q     <= '0;
      bank_state_q     <= {BankEmpty, BankEmpty};
      fill_bank_q      <= 1'b0;
      fill_way_q       <= '0;
      fill_pos_q       <= '0;
      source_active_q  <= 1'b0;
      source_bank_q    <= 1'b0;
      source_ptr_q     <= '0;
      source_done_q    <= '0;
      staged_q         <= '0;
      sink_bank_q      <= 1'b0;
      emitted_q        <= '0;
    end else begin
      // fill
      if (in_take) begin
        if (fill_way_q == '0 && fill_pos_q == '0) begin
          bank_count_q[fill_bank_q]     <= '0;
          bank_info_q[fill_bank_q]      <= in_info_i;
          bank_run_first_q[fill_bank_q] <= in_first_i;
          bank_total_q[fill_bank_q]     <= TotalW'(1);
        end else begin
          bank_total_q[fill_bank_q] <= bank_total_q[fill_bank_q] + 1'b1;
        end
        bank_count_q[fill_bank_q][fill_way_q] <= fill_pos_q + 1'b1;
        bank_state_q[fill_bank_q] <= BankFilling;
        fill_pos_q <= block_close ? '0 : fill_pos_q + 1'b1;
        if (set_close) begin
          bank_state_q[fill_bank_q]         <= BankFull;
          bank_run_last_q[fill_bank_q]      <= in_last_i;
          bank_info_q[fill_bank_q].job_last <= in_info_i.job_last;
          fill_bank_q                       <= !fill_bank_q;
          fill_way_q                        <= '0;
        end else if (block_close) begin
          fill_way_q <= fill_way_q + 1'b1;
        end
      end

      // sources
      if (!source_active_q && bank_state_q[source_bank_q] == BankFull) begin
        source_active_q             <= 1'b1;
        source_ptr_q                <= '0;
        source_done_q               <= '0;
        staged_q                    <= '0;
        bank_state_q[source_bank_q] <= BankMerging;
      end else begin
        for (int unsigned way = 0; way < Ways; way++) begin
          if (source_read[way]) begin
            source_ptr_q[way] <= source_ptr_q[way] + 1'b1;
            staged_q[way]     <= 1'b1;
          end else if (leaf_push[way]) begin
            staged_q[way] <= 1'b0;
          end
          if (leaf_push[way] && leaf_marker[way]) begin
            source_done_q[way] <= 1'b1;
          end
        end
        if (source_active_q && source_done_q == '1) begin
          source_active_q <= 1'b0;
          source_bank_q   <= !source_bank_q;
        end
      end

      // sink
      if (emit) begin
        emitted_q <= emitted_q + 1'b1;
      end
      if (set_done) begin
        bank_state_q[sink_bank_q] <= BankEmpty;
        sink_bank_q               <= !sink_bank_q;
        emitted_q                 <= '0;
      end

      // a killed set still filling is released here, a full one drains through the tree
      if (bank_state_q[fill_bank_q] == BankFilling && killed_i[bank_info_q[fill_bank_q].slot]) begin
        bank_state_q[fill_bank_q] <= BankEmpty;
        fill_way_q                <= '0;
        fill_pos_q                <= '0;
      end
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_rec_q   <= '0;
      out_info_q  <= '0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (emit) begin
        out_valid_q <= 1'b1;
        out_rec_q <= root_rec;
        out_info_q <= bank_info_q[sink_bank_q];
        out_first_q <= bank_run_first_q[sink_bank_q] && emitted_q == '0;
        out_last_q <= bank_run_last_q[sink_bank_q] && emitted_q + 1'b1 == bank_total_q[sink_bank_q];
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_rec_o   = out_rec_q;
  assign out_info_o  = out_info_q;
  assign out_first_o = out_first_q;
  assign out_last_o  = out_last_q;

  always_comb begin
    holds_o = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (bank_state_q[bank] != BankEmpty) begin
        holds_o[bank_info_q[bank].slot] = 1'b1;
      end
    end
    if (out_valid_q) begin
      holds_o[out_info_q.slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  rec_t check_last_q;

  always_ff @(posedge clk_i) begin
    if (emit) begin
      check_last_q <= root_rec;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit && emitted_q != '0 |-> check_last_q < root_rec)
  else $error("rh_rungen_blockmerge: set output out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && out_valid_q |-> out_ready_i)
  else $error("rh_rungen_blockmerge: output overwritten");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_valid |-> bank_state_q[sink_bank_q] == BankMerging)
  else $error("rh_rungen_blockmerge: tree output without a merging bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take && (fill_way_q != '0 || fill_pos_q != '0) |-> !in_first_i &&
        in_info_i.slot == bank_info_q[fill_bank_q].slot)
  else $error("rh_rungen_blockmerge: set mixes runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take && fill_way_q == '0 && fill_pos_q == '0 |-> bank_state_q[fill_bank_q] == BankEmpty)
  else $error("rh_rungen_blockmerge: set starts in a busy bank");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
