module rh_rungen_stage
  import rh_pkg::*;
#(
    parameter  type         rec_t    = logic,
    parameter  type         item_t   = logic,
    parameter  int unsigned KeyBytes = 40,
    parameter  int unsigned Tags     = 4,
    parameter  int unsigned Stage    = 0,
    parameter  int unsigned Bytes    = 256 << Stage,
    localparam int unsigned TagW     = $clog2(Tags)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  item_t in_item_i,

    input logic [Tags-1:0][1:0] tag_code_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output item_t out_item_o
);

  localparam int unsigned Granules = Bytes / RhGranuleBytes;
  localparam int unsigned GranuleAddrW = $clog2(Granules);
  localparam int unsigned PtrW = GranuleAddrW + 1;
  localparam int unsigned Queue = 4;
  localparam int unsigned QueueW = $clog2(Queue);
  localparam int unsigned QueueCountW = $clog2(Queue + 1);
  localparam int unsigned Window = 4;
  localparam int unsigned WindowCountW = $clog2(Window + 1);

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic            ended;
    logic [PtrW-1:0] stop;
  } block_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic            alone;
    logic            run_last;
  } pair_t;

  // per side: store, pointers and block queue
  logic   [            1:0][        PtrW-1:0] write_ptr_q;
  logic   [            1:0][        PtrW-1:0] read_ptr_q;
  logic   [            1:0][        PtrW-1:0] free_q;
  block_t [            1:0][       Queue-1:0] block_q;
  logic   [            1:0][      QueueW-1:0] block_head_q;
  logic   [            1:0][      QueueW-1:0] block_tail_q;
  logic   [            1:0][ QueueCountW-1:0] block_count_q;

  pair_t  [      Queue-1:0]                   pair_q;
  logic   [     QueueW-1:0]                   pair_head_q;
  logic   [     QueueW-1:0]                   pair_tail_q;
  logic   [QueueCountW-1:0]                   pair_count_q;

  logic                                       block_open_q;
  logic                                       block_side_q;
  logic                                       pair_open_q;

  logic   [            1:0]                   read_valid_q;
  logic   [            1:0]                   read_last_q;
  rec_t   [            1:0]                   read_rec;
  logic   [            1:0][WindowCountW-1:0] window_count;

  logic                                       pair_fire;
  logic                                       pair_done;
  pair_t                                      pair_head;
  rec_t                                       merged_rec;
  logic                                       merged_last;
  logic                                       merged_valid;
  logic   [       TagW-1:0]                   out_tag_q;
  logic                                       out_run_last_q;

  // input skid register
  logic                                       skid_valid_q;
  item_t                                      skid_item_q;
  logic                                       item_valid;
  item_t                                      item;

  // writer
  logic   [            1:0]                   in_code;
  logic   [       PtrW-1:0]                   in_size;
  logic                                       merges;
  logic                                       starting;
  logic                                       side;
  logic                                       room;
  logic                                       accept;
  logic   [     QueueW-1:0]                   block_slot;
  logic   [     QueueW-1:0]                   pair_slot;
  block_t                                     block_next;
  pair_t                                      pair_next;

  // The ready toward the stage before is the empty flag of the skid register, so that neither the
  // size code nor the store room reaches the previous stage's merger within the cycle.
  assign in_ready_o = !skid_valid_q;
  assign item_valid = skid_valid_q || in_valid_i;
  assign item       = skid_valid_q ? skid_item_q : in_item_i;

  assign in_code    = tag_code_i[item.tag];
  assign in_size    = PtrW'(in_code) + 1'b1;
  assign merges     = 32'(in_code) <= Stage;
  assign starting   = !block_open_q;
  assign side       = starting ? pair_open_q : block_side_q;

  // a block start needs a queue entry, and a first block also a pair entry
  always_comb begin
    room = in_size <= free_q[side];
    if (starting && 32'(block_count_q[side]) == Queue) begin
      room = 1'b0;
    end
    if (starting && !side && 32'(pair_count_q) == Queue) begin
      room = 1'b0;
    end
  end

  assign accept     = item_valid && room;
  assign block_slot = starting ? block_tail_q[side] : block_tail_q[side] - 1'b1;
  assign pair_slot  = starting && !side ? pair_tail_q : pair_tail_q - 1'b1;

  always_comb begin
    block_next = block_q[side][block_slot];
    pair_next  = pair_q[pair_slot];
    if (starting) begin
      block_next.tag   = item.tag;
      block_next.ended = 1'b0;
      if (!side) begin
        pair_next.tag      = item.tag;
        pair_next.alone    = !merges;
        pair_next.run_last = 1'b0;
      end
    end
    if (item.last) begin
      block_next.ended = 1'b1;
      block_next.stop  = write_ptr_q[side] + in_size;
      if (!side && (!merges || item.run_last)) begin
        pair_next.alone = 1'b1;
      end
      pair_next.run_last = item.run_last;
    end
  end

  // readers
  logic   [1:0]           read_issue;
  logic   [1:0]           read_last;
  logic   [1:0][     1:0] read_code;
  logic   [1:0][PtrW-1:0] read_size;
  block_t [1:0]           block_head;

  for (genvar s = 0; s < 2; s++) begin : gen_side
    assign block_head[s] = block_q[s][block_head_q[s]];
    assign read_code[s] = tag_code_i[block_head[s].tag];
    assign read_size[s] = PtrW'(read_code[s]) + 1'b1;
    assign read_last[s] = block_head[s].ended && read_ptr_q[s] + read_size[s] == block_head[s].stop;
    assign read_issue[s] = block_count_q[s] != '0 && read_ptr_q[s] != write_ptr_q[s] &&
        32'(window_count[s]) + 32'(read_valid_q[s]) < Window;

    rh_rungen_store #(
        .rec_t   (rec_t),
        .KeyBytes(KeyBytes),
        .Bytes   (Bytes)
    ) u_store (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_i        (accept && side == s[0]),
        .write_granule_i(write_ptr_q[s][GranuleAddrW-1:0]),
        .write_code_i   (in_code),
        .write_rec_i    (item.rec),
        .read_i         (read_issue[s]),
        .read_granule_i (read_ptr_q[s][GranuleAddrW-1:0]),
        .read_code_i    (read_code[s]),
        .read_rec_o     (read_rec[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      free_q        <= {2{PtrW'(Granules)}};
      block_head_q  <= '0;
      block_tail_q  <= '0;
      block_count_q <= '0;
      pair_head_q   <= '0;
      pair_tail_q   <= '0;
      block_open_q  <= 1'b0;
      block_side_q  <= 1'b0;
      pair_open_q   <= 1'b0;
      read_valid_q  <= '0;
      read_last_q   <= '0;
    end else begin
      read_valid_q <= read_issue;
      read_last_q  <= read_last;

      for (int unsigned s = 0; s < 2; s++) begin
        if (read_issue[s]) begin
          read_ptr_q[s] <= read_ptr_q[s] + read_size[s];
          if (read_last[s]) begin
            block_head_q[s] <= block_head_q[s] + 1'b1;
          end
        end
        free_q[s] <= free_q[s] - (accept && side == s[0] ? in_size : '0) +
            (read_issue[s] ? read_size[s] : '0);
        block_count_q[s] <= block_count_q[s] +
            QueueCountW'(accept && starting && side == s[0]) -
            QueueCountW'(read_issue[s] && read_last[s]);
      end

      if (accept) begin
        write_ptr_q[side] <= write_ptr_q[side] + in_size;
        if (starting) begin
          block_tail_q[side] <= block_tail_q[side] + 1'b1;
          if (!side) begin
            pair_tail_q <= pair_tail_q + 1'b1;
          end
        end
        if (item.last) begin
          block_open_q <= 1'b0;
          pair_open_q  <= !side && merges && !item.run_last;
        end else begin
          block_open_q <= 1'b1;
          block_side_q <= side;
        end
      end

      if (pair_done) begin
        pair_head_q <= pair_head_q + 1'b1;
      end
    end
  end

  // queue entries
  always_ff @(posedge clk_i) begin
    if (accept) begin
      block_q[side][block_slot] <= block_next;
      if ((starting && !side) || item.last) begin
        pair_q[pair_slot] <= pair_next;
      end
    end
  end

  // skid register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= item_valid && !accept;
    end
  end

  rh_gated_reg #(
      .T(item_t)
  ) u_skid (
      .clk_i   (clk_i),
      .enable_i(in_valid_i && !skid_valid_q && !accept),
      .data_i  (in_item_i),
      .data_o  (skid_item_q)
  );

  // pair merge
  assign pair_head = pair_q[pair_head_q];

  rh_rungen_pair #(
      .rec_t(rec_t),
      .Depth(Window)
  ) u_pair (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (read_valid_q),
      .in_last_i   (read_last_q),
      .in_rec_i    (read_rec),
      .count_o     (window_count),
      .pair_valid_i(pair_count_q != '0),
      .pair_alone_i(pair_head.alone),
      .fire_o      (pair_fire),
      .pair_done_o (pair_done),
      .out_valid_o (merged_valid),
      .out_ready_i (out_ready_i),
      .out_rec_o   (merged_rec),
      .out_last_o  (merged_last)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_count_q <= '0;
    end else begin
      pair_count_q <= pair_count_q + QueueCountW'(accept && starting && !side) -
          QueueCountW'(pair_done);
    end
  end

  // tag and run end ride beside the merged record
  always_ff @(posedge clk_i) begin
    if (pair_fire) begin
      out_tag_q      <= pair_head.tag;
      out_run_last_q <= pair_head.run_last;
    end
  end

  always_comb begin
    out_item_o.tag      = out_tag_q;
    out_item_o.rec      = merged_rec;
    out_item_o.last     = merged_last;
    out_item_o.run_last = out_run_last_q && merged_last;
  end

  assign out_valid_o = merged_valid;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_item_i
  ))
  else $error("rh_rungen_stage: input withdrawn");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !starting |-> item.tag == block_q[side][block_slot].tag)
  else $error("rh_rungen_stage: block mixes runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) item.run_last |-> item.last)
  else $error("rh_rungen_stage: run end inside a block");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && item.last && side && !starting |-> pair_count_q != '0)
  else $error("rh_rungen_stage: second block without a pair");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q && !accept |=> skid_valid_q && $stable(
      skid_item_q
  ))
  else $error("rh_rungen_stage: parked item lost or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_ready_o && !accept |=> skid_valid_q && skid_item_q == $past(
      in_item_i
  ))
  else $error("rh_rungen_stage: refused item not parked");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_done |-> pair_count_q != '0)
  else $error("rh_rungen_stage: pair end without a pair");

  for (genvar s = 0; s < 2; s++) begin : gen_side_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(PtrW'(write_ptr_q[s] - read_ptr_q[s])) <= Granules)
    else $error("rh_rungen_stage: store overrun");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_q[s]) + 32'(PtrW'(write_ptr_q[s] - read_ptr_q[s])) == Granules)
    else $error("rh_rungen_stage: free space out of step with the pointers");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_issue[s] |-> PtrW'(write_ptr_q[s] - read_ptr_q[s]) >= read_size[s])
    else $error("rh_rungen_stage: read past the written records");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
