module rh_gather_index
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                start_i,
    input logic                stop_i,
    input logic [ RhAddrW-1:0] index_base_i,
    input logic [RhCountW-1:0] count_i,

    output logic               req_valid_o,
    input  logic               req_ready_i,
    output logic [RhAddrW-1:0] req_addr_o,
    output logic [        7:0] req_len_o,

    input logic                rsp_valid_i,
    input logic [BeatBits-1:0] rsp_data_i,

    output logic                idx_valid_o,
    input  logic                idx_ready_i,
    output logic [RhIndexW-1:0] idx_o,
    output logic                idx_last_o,

    output logic idle_o
);

  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned BlockBeats = RhMaxBurstBytes / BeatBytes;
  localparam int unsigned BlockLog2 = $clog2(BlockBeats);
  localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
  localparam int unsigned PerBeat = BeatBytes / 4;
  localparam int unsigned PosW = $clog2(PerBeat);
  localparam int unsigned FifoDepth = 2 * BlockBeats;
  localparam int unsigned CreditW = $clog2(FifoDepth + 1);
  localparam int unsigned RemainW = RhCountW + 2 - BeatLog2 + 1;
  localparam int unsigned BurstW = BlockLog2 + 1;

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseEnd,
    PhaseSize,
    PhaseRead
  } phase_e;

  phase_e                           phase_q;
  // the low bits of the last byte address only select a lane
  // verilator lint_off UNUSEDSIGNAL
  logic   [            RhAddrW-1:0] last_byte;
  // verilator lint_on UNUSEDSIGNAL
  logic   [          BeatAddrW-1:0] last_beat_q;
  logic   [          BeatAddrW-1:0] next_beat_q;
  logic   [            RemainW-1:0] remain_q;
  logic   [            CreditW-1:0] credit_q;
  logic   [            CreditW-1:0] credit_d;
  logic   [             BurstW-1:0] to_block;
  logic   [             BurstW-1:0] burst_beats;
  logic                             req_fire;

  logic                             fifo_ready;
  logic                             fifo_valid;
  logic                             fifo_pop;
  logic   [           BeatBits-1:0] fifo_data;
  logic   [$clog2(FifoDepth+1)-1:0] fifo_count;

  logic   [               PosW-1:0] pos_q;
  logic   [           RhCountW-1:0] left_q;
  logic                             idx_fire;
  logic                             beat_done;

  // burst sizing
  assign to_block = BurstW'(BlockBeats) - BurstW'(next_beat_q[BlockLog2-1:0]);

  always_comb begin
    if (remain_q < RemainW'(to_block)) begin
      burst_beats = BurstW'(remain_q);
    end else begin
      burst_beats = to_block;
    end
  end

  // room for a whole block is asked, so the sizing logic stays out of the valid path
  assign req_valid_o = phase_q == PhaseRead && remain_q != '0 && !stop_i &&
                       credit_q >= CreditW'(BlockBeats);
  assign req_addr_o = {next_beat_q, BeatLog2'(0)};
  assign req_len_o = 8'(burst_beats - 1'b1);
  assign req_fire = req_valid_o && req_ready_i;

  // list extent
  assign last_byte = index_base_i + RhAddrW'({count_i, 2'b00}) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PhaseIdle;
      last_beat_q <= '0;
      next_beat_q <= '0;
      remain_q    <= '0;
    end else begin
      unique case (phase_q)
        PhaseIdle: begin
          if (start_i) begin
            phase_q <= PhaseEnd;
          end
        end
        PhaseEnd: begin
          last_beat_q <= last_byte[RhAddrW-1:BeatLog2];
          next_beat_q <= index_base_i[RhAddrW-1:BeatLog2];
          phase_q     <= PhaseSize;
        end
        PhaseSize: begin
          remain_q <= RemainW'(last_beat_q - next_beat_q) + 1'b1;
          phase_q  <= PhaseRead;
        end
        PhaseRead: begin
          if (stop_i || start_i) begin
            phase_q  <= start_i ? PhaseEnd : PhaseIdle;
            remain_q <= '0;
          end else if (req_fire) begin
            next_beat_q <= next_beat_q + BeatAddrW'(burst_beats);
            remain_q    <= remain_q - RemainW'(burst_beats);
          end
        end
        default: phase_q <= PhaseIdle;
      endcase
    end
  end

  // room is reserved for every beat of a burst before it is issued
  always_comb begin
    credit_d = credit_q;
    if (req_fire) begin
      credit_d = credit_d - CreditW'(burst_beats);
    end
    if (fifo_pop) begin
      credit_d = credit_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(FifoDepth);
    end else begin
      credit_q <= credit_d;
    end
  end

  rh_fifo_ram #(
      .T    (logic [BeatBits-1:0]),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_valid_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (rsp_data_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  // unpack one index per cycle
  assign idx_valid_o = fifo_valid && left_q != '0 && !stop_i;
  assign idx_o       = fifo_data[pos_q*RhIndexW+:RhIndexW];
  assign idx_last_o  = left_q == RhCountW'(1);
  assign idx_fire    = idx_valid_o && idx_ready_i;
  assign beat_done   = pos_q == PosW'(PerBeat - 1) || idx_last_o;

  // a stopped command leaves its beats behind, so they are dropped here
  assign fifo_pop    = fifo_valid && (stop_i || left_q == '0 || (idx_fire && beat_done));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q  <= '0;
      left_q <= '0;
    end else if (start_i) begin
      pos_q  <= index_base_i[BeatLog2-1:2];
      left_q <= count_i;
    end else if (stop_i) begin
      left_q <= '0;
    end else if (idx_fire) begin
      pos_q  <= pos_q + 1'b1;
      left_q <= left_q - 1'b1;
    end
  end

  assign idle_o = !fifo_valid && fifo_count == '0 && phase_q != PhaseEnd && phase_q != PhaseSize;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> fifo_ready)
  else $error("rh_gather_index: index beat without reserved room");

  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(FifoDepth))
  else $error("rh_gather_index: credit above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_fire |-> req_addr_o[9:0] + (10'(req_len_o) + 1'b1) * 10'(BeatBytes) <= 11'd1024)
  else $error("rh_gather_index: burst crosses 1 KiB");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> stop_i || (req_valid_o && $stable(
      req_addr_o
  ) && $stable(
      req_len_o
  )))
  else $error("rh_gather_index: request changed while waiting");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
