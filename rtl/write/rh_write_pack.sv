module rh_write_pack
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned GroupW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // word steps from the join stage
    input  logic                                   step_valid_i,
    output logic                                   step_ready_o,
    input  logic                                   step_first_i,
    input  logic                                   step_flush_i,
    // the base is 4-byte aligned
    // verilator lint_off UNUSEDSIGNAL
    input  logic [              RhAddrW-1:0]       step_base_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [              RhSlotW-1:0]       step_slot_i,
    input  logic [               GroupW-1:0]       step_group_i,
    input  logic [$clog2(4*Cfg.lanes+1)-1:0]       step_count_i,
    input  logic [          4*Cfg.lanes-1:0][31:0] step_words_i,

    // killed and final-pass flags per group entry, kept until the entry retires
    input logic [(1<<GroupW)-1:0] group_killed_i,
    input logic [(1<<GroupW)-1:0] group_final_i,

    // write client
    output logic                            wr_req_valid_o,
    input  logic                            wr_req_ready_i,
    output rh_mem_req_t                     wr_req_o,
    output logic                            wr_data_valid_o,
    input  logic                            wr_data_ready_i,
    output logic        [Cfg.lanes*128-1:0] wr_data_o,
    output logic        [ Cfg.lanes*16-1:0] wr_strb_o,
    output logic                            wr_data_last_o,
    input  logic                            wr_rsp_valid_i,
    // the tag holds only the group
    // verilator lint_off UNUSEDSIGNAL
    input  rh_wr_rsp_t                      wr_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // burst events per group
    output logic              cut_valid_o,
    output logic [GroupW-1:0] cut_group_o,
    output logic              done_valid_o,
    output logic [GroupW-1:0] done_group_o,
    output logic [       1:0] done_resp_o,
    output logic              skip_valid_o,
    output logic [GroupW-1:0] skip_group_o,
    output logic              sent_valid_o,
    output logic [GroupW-1:0] sent_group_o,

    output logic [(1<<GroupW)-1:0] holds_group_o,

    // index entries of the final-pass beats sent in the previous cycle
    output logic [$clog2(4*Cfg.lanes+1)-1:0] index_words_o
);

  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned Words = BeatBytes / 4;
  localparam int unsigned WordIdxW = $clog2(Words);
  localparam int unsigned WordCountW = $clog2(Words + 1);
  localparam int unsigned MaxBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned BeatCountW = $clog2(MaxBeats + 1);
  localparam int unsigned OpenBeats = 1;
  localparam int unsigned DataDepth = 2 * MaxBeats;
  localparam int unsigned QueueDepth = RhWrBursts;
  localparam int unsigned OutstandingW = $clog2(RhWrBursts + 1);
  localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
  localparam int unsigned PageW = 12 - BeatLog2;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic [Words-1:0]    word_valid;
  } beat_t;

  typedef struct packed {
    logic [RhAddrW-1:0] addr;
    logic [7:0]         len;
    logic [RhSlotW-1:0] slot;
    logic [GroupW-1:0]  group;
  } burst_t;

  typedef struct packed {
    logic [7:0] len;
    logic       skip;
    logic       index;
  } wdesc_t;

  // packer state
  logic [     Words-1:0][31:0] acc_q;
  logic [     Words-1:0]       acc_valid_q;
  logic [  WordIdxW-1:0]       fill_q;
  logic [ BeatAddrW-1:0]       beat_addr_q;

  // open burst
  logic                        open_q;
  logic [ BeatAddrW-1:0]       open_addr_q;
  logic [BeatCountW-1:0]       open_beats_q;
  logic [   RhSlotW-1:0]       open_slot_q;
  logic [    GroupW-1:0]       open_group_q;
  logic                        first_burst_q;

  logic                        beat_in_ready;
  logic                        aw_in_ready;
  logic                        step_fire;
  logic                        kill_cut;

  // a new group waits for a killed group's open burst to be cut first
  assign kill_cut = open_q && group_killed_i[open_group_q];
  assign step_ready_o = beat_in_ready && aw_in_ready && !kill_cut && !(step_first_i && open_q);
  assign step_fire = step_valid_i && step_ready_o;

  // insert the step's words at the fill position; the words rotate by the fill, and those that
  // pass the end of the beat go to the next one
  logic [    Words-1:0][31:0] rotated;
  logic [    Words-1:0][31:0] rotate_prev;
  logic [    Words-1:0][31:0] low_words;
  logic [    Words-1:0]       low_valid;
  logic [    Words-1:0][31:0] high_words;
  logic [    Words-1:0]       high_valid;
  logic [ WordIdxW-1:0]       start_fill;
  logic [ WordCountW:0]       total;
  logic                       emit_full;
  logic                       emit_flush;
  logic                       emit;
  logic [BeatAddrW-1:0]       start_addr;

  always_comb begin
    start_fill = step_first_i ? step_base_i[BeatLog2-1:2] : fill_q;
    start_addr = step_first_i ? step_base_i[RhAddrW-1:BeatLog2] : beat_addr_q;
    rotated    = step_words_i;
    for (int unsigned b = 0; b < WordIdxW; b++) begin
      rotate_prev = rotated;
      if (start_fill[b]) begin
        for (int unsigned w = 0; w < Words; w++) begin
          rotated[w] = rotate_prev[(w+Words-(1<<b))%Words];
        end
      end
    end
    for (int unsigned w = 0; w < Words; w++) begin
      low_words[w]  = step_first_i ? 32'h0 : acc_q[w];
      low_valid[w]  = step_first_i ? 1'b0 : acc_valid_q[w];
      high_words[w] = '0;
      high_valid[w] = 1'b0;
      if (WordIdxW'(w) >= start_fill
          && (WordCountW + 1)'(w) - (WordCountW + 1)'(start_fill)
          < (WordCountW + 1)'(step_count_i)) begin
        low_words[w] = rotated[w];
        low_valid[w] = 1'b1;
      end
      if (WordIdxW'(w) < start_fill
          && (WordCountW + 1)'(w + Words) - (WordCountW + 1)'(start_fill)
          < (WordCountW + 1)'(step_count_i)) begin
        high_words[w] = rotated[w];
        high_valid[w] = 1'b1;
      end
    end
    total      = (WordCountW + 1)'(start_fill) + (WordCountW + 1)'(step_count_i);
    emit_full  = total >= (WordCountW + 1)'(Words);
    emit_flush = step_flush_i && low_valid != '0;
    emit       = step_fire && (emit_full || emit_flush);
  end

  // beat out of the packer
  beat_t beat_in;

  always_comb begin
    for (int unsigned w = 0; w < Words; w++) begin
      beat_in.data[32*w+:32] = low_words[w];
      beat_in.word_valid[w]  = low_valid[w];
    end
  end

  // burst cut after this beat
  logic                  cut_step;
  logic [BeatCountW-1:0] beats_after;
  logic [ BeatAddrW-1:0] burst_addr;
  logic [     PageW-1:0] next_beat_addr;
  logic                  at_page_end;
  logic                  first_after;

  always_comb begin
    beats_after = (open_q ? open_beats_q : '0) + BeatCountW'(emit);
    burst_addr = open_q ? open_addr_q : start_addr;
    next_beat_addr = start_addr[PageW-1:0] + 1'b1;
    at_page_end = next_beat_addr == '0;
    first_after = step_first_i || first_burst_q;
    cut_step       = step_fire && beats_after != '0
                     && (step_flush_i || (emit && (beats_after == BeatCountW'(MaxBeats) || at_page_end
                         || first_after && beats_after == BeatCountW'(OpenBeats))));
  end

  burst_t cut_burst;

  always_comb begin
    cut_burst       = '0;
    cut_burst.addr  = {open_q && kill_cut ? open_addr_q : burst_addr, BeatLog2'(0)};
    cut_burst.len   = 8'(open_q && kill_cut ? open_beats_q : beats_after) - 8'd1;
    cut_burst.slot  = kill_cut ? open_slot_q : step_slot_i;
    cut_burst.group = kill_cut ? open_group_q : step_group_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q         <= '0;
      acc_valid_q   <= '0;
      fill_q        <= '0;
      beat_addr_q   <= '0;
      open_q        <= 1'b0;
      open_addr_q   <= '0;
      open_beats_q  <= '0;
      open_slot_q   <= '0;
      open_group_q  <= '0;
      first_burst_q <= 1'b0;
    end else if (kill_cut) begin
      open_q       <= 1'b0;
      open_beats_q <= '0;
    end else if (step_fire) begin
      if (emit) begin
        acc_q       <= high_words;
        acc_valid_q <= high_valid;
        fill_q      <= emit_full ? WordIdxW'(total - (WordCountW + 1)'(Words)) : '0;
        beat_addr_q <= start_addr + 1'b1;
      end else begin
        acc_q       <= low_words;
        acc_valid_q <= low_valid;
        fill_q      <= WordIdxW'(total);
        beat_addr_q <= start_addr;
      end
      if (step_first_i) begin
        first_burst_q <= 1'b1;
      end
      if (cut_step) begin
        open_q        <= 1'b0;
        open_beats_q  <= '0;
        first_burst_q <= 1'b0;
      end else if (emit) begin
        open_q       <= 1'b1;
        open_beats_q <= beats_after;
        open_addr_q  <= burst_addr;
        open_slot_q  <= step_slot_i;
        open_group_q <= step_group_i;
      end
    end
  end

  // beat buffer
  logic  beat_out_valid;
  logic  beat_out_ready;
  beat_t beat_out;

  rh_fifo_ram #(
      .T    (beat_t),
      .Depth(DataDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_out_valid),
      .out_ready_i(beat_out_ready),
      .out_data_o (beat_out),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // bursts waiting for the address channel
  logic   aw_push;
  logic   aw_head_valid;
  logic   aw_head_pop;
  burst_t aw_head;

  assign aw_push = cut_step || kill_cut;

  rh_fifo #(
      .T    (burst_t),
      .Depth(4)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .in_data_i  (cut_burst),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_head_pop),
      .out_data_o (aw_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // address channel; a burst of a killed group is never sent and its beats are skipped, except
  // that a request already presented stays up until it is taken
  logic   [OutstandingW-1:0] outstanding_q;
  logic                      aw_head_dead;
  logic                      aw_skip;
  logic                      aw_fire;
  logic                      aw_waiting_q;
  logic                      w_in_ready;
  wdesc_t                    w_push_desc;

  assign aw_head_dead = group_killed_i[aw_head.group] && !aw_waiting_q;
  assign aw_skip = aw_head_valid && aw_head_dead && w_in_ready;
  assign wr_req_valid_o = aw_head_valid && !aw_head_dead && w_in_ready
                          && outstanding_q != OutstandingW'(RhWrBursts);
  assign aw_fire = wr_req_valid_o && wr_req_ready_i;
  assign aw_head_pop = aw_fire || aw_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
    end else begin
      aw_waiting_q <= wr_req_valid_o && !wr_req_ready_i;
    end
  end

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.slot = aw_head.slot;
    wr_req_o.addr = aw_head.addr;
    wr_req_o.len  = aw_head.len;
    wr_req_o.tag  = RhTagW'(aw_head.group);
  end

  assign w_push_desc  = '{len: aw_head.len, skip: aw_skip, index: group_final_i[aw_head.group]};

  assign skip_valid_o = aw_skip;
  assign skip_group_o = aw_head.group;
  assign cut_valid_o  = aw_push;
  assign cut_group_o  = cut_burst.group;
  assign sent_valid_o = aw_fire;
  assign sent_group_o = aw_head.group;

  // data channel
  logic w_head_valid;
  logic w_head_pop;
  wdesc_t w_head;
  logic [7:0] w_count_q;
  logic w_beat;

  rh_fifo #(
      .T    (wdesc_t),
      .Depth(QueueDepth)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_head_pop),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_push_desc),
      .out_valid_o(w_head_valid),
      .out_ready_i(w_head_pop),
      .out_data_o (w_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign wr_data_valid_o = w_head_valid && !w_head.skip && beat_out_valid;
  assign wr_data_o       = beat_out.data;
  always_comb begin
    for (int unsigned w = 0; w < Words; w++) begin
      wr_strb_o[4*w+:4] = {4{beat_out.word_valid[w]}};
    end
  end

  assign wr_data_last_o = w_count_q == w_head.len;
  assign w_beat         = w_head_valid && beat_out_valid && (w_head.skip || wr_data_ready_i);
  assign beat_out_ready = w_beat;
  assign w_head_pop     = w_beat && w_count_q == w_head.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (w_beat) begin
      w_count_q <= w_head_pop ? '0 : w_count_q + 1'b1;
    end
  end

  // index entries sent
  logic [WordCountW-1:0] beat_words;
  logic [WordCountW-1:0] index_words_q;

  always_comb begin
    beat_words = '0;
    for (int unsigned w = 0; w < Words; w++) begin
      beat_words = beat_words + WordCountW'(beat_out.word_valid[w]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_words_q <= '0;
    end else begin
      index_words_q <= wr_data_valid_o && wr_data_ready_i && w_head.index ? beat_words : '0;
    end
  end

  assign index_words_o = index_words_q;

  // each burst carries its group in the tag, so responses of different groups may return in any
  // order
  assign done_valid_o  = wr_rsp_valid_i;
  assign done_group_o  = wr_rsp_i.tag[GroupW-1:0];
  assign done_resp_o   = wr_rsp_i.resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (aw_fire && !wr_rsp_valid_i) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!aw_fire && wr_rsp_valid_i) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // state held per group for the kill logic; skipped beats and queued bursts of a killed group
  // need nothing of the slot, so they do not hold it
  always_comb begin
    holds_group_o = '0;
    if (open_q) begin
      holds_group_o[open_group_q] = 1'b1;
    end
    if (wr_req_valid_o) begin
      holds_group_o[aw_head.group] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= OutstandingW'(RhWrBursts))
  else $error("rh_write_pack: too many bursts outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> outstanding_q != '0)
  else $error("rh_write_pack: response without a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("rh_write_pack: request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ))
  else $error("rh_write_pack: data changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) step_fire && !emit |-> high_valid == '0)
  else $error("rh_write_pack: words past the beat without an emitted beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> beat_in_ready)
  else $error("rh_write_pack: beat buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_push |-> aw_in_ready)
  else $error("rh_write_pack: burst queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && group_killed_i[aw_head.group] |-> aw_waiting_q)
  else $error("rh_write_pack: new request of a killed group");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i |-> !group_killed_i[step_group_i])
  else $error("rh_write_pack: step of a killed group");

  // a burst stays within one 4 KiB page and 1 KiB
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_valid_o |->
    (32'(wr_req_o.addr[11:0]) + (32'(wr_req_o.len) + 1) * BeatBytes <= 4096)
    && (32'(wr_req_o.len) + 1) * BeatBytes <= RhMaxBurstBytes)
  else $error("rh_write_pack: burst crosses a page or exceeds 1 KiB");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
