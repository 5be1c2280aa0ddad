module rh_host_ring
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned IndexW = 16,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [1:0]              ring_enable_i,
    input  logic [1:0][RhAddrW-1:0] ring_base_i,
    input  logic [1:0][ IndexW-1:0] ring_head_i,
    input  logic [1:0][ IndexW-1:0] ring_tail_i,
    output logic [1:0]              ring_advance_o,
    output logic [1:0]              ring_stop_o,
    output logic [1:0]              ring_reading_o,

    input logic slot_free_i,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output rh_mem_req_t rd_req_o,

    input logic                      rd_rsp_valid_i,
    input rh_rd_rsp_t                rd_rsp_i,
    input logic       [BeatBits-1:0] rd_data_i,

    output logic     desc_valid_o,
    input  logic     desc_ready_i,
    output rh_desc_t desc_o,

    output logic busy_o
);

  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned DescBits = 8 * RhDescBytes;
  localparam int unsigned DescBeats = RhDescBytes / BeatBytes;
  localparam int unsigned BeatIdxW = DescBeats > 1 ? $clog2(DescBeats) : 1;
  localparam int unsigned DescLog2 = $clog2(RhDescBytes);
  localparam int unsigned Rings = 2;

  typedef enum logic [1:0] {
    StIdle,
    StRequest,
    StData,
    StOffer
  } state_e;

  state_e                               state_q;
  logic                                 ring_q;
  logic   [  RhAddrW-1:0]               addr_q;
  logic   [ BeatIdxW-1:0]               beat_q;
  logic                                 error_q;
  logic   [DescBeats-1:0][BeatBits-1:0] buffer_q;
  logic   [ DescBits-1:0]               bytes;

  logic   [    Rings-1:0]               ring_ready;
  logic                                 start;
  logic                                 pick;
  logic   [    Rings-1:0][ RhAddrW-1:0] ring_addr;
  logic                                 beat_error;

  // the high ring goes first
  for (genvar r = 0; r < Rings; r++) begin : gen_ring_ready
    assign ring_ready[r] = ring_enable_i[r] && ring_head_i[r] != ring_tail_i[r];
    assign ring_addr[r]  = ring_base_i[r] + (RhAddrW'(ring_head_i[r]) << DescLog2);
  end

  assign start      = state_q == StIdle && slot_free_i && |ring_ready;
  assign pick       = !ring_ready[0];
  assign beat_error = rd_rsp_i.resp != AxiRespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      ring_q  <= 1'b0;
      addr_q  <= '0;
      beat_q  <= '0;
      error_q <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          if (start) begin
            state_q <= StRequest;
            ring_q  <= pick;
            addr_q  <= ring_addr[pick];
          end
        end
        StRequest: begin
          if (rd_req_ready_i) begin
            state_q <= StData;
            beat_q  <= '0;
            error_q <= 1'b0;
          end
        end
        StData: begin
          if (rd_rsp_valid_i) begin
            beat_q  <= beat_q + 1'b1;
            error_q <= error_q || beat_error;
            if (rd_rsp_i.last) begin
              state_q <= error_q || beat_error ? StIdle : StOffer;
            end
          end
        end
        StOffer: begin
          if (desc_ready_i) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StData && rd_rsp_valid_i) begin
      buffer_q[beat_q] <= rd_data_i;
    end
  end

  // head and stop updates land with the idle state, so a stopped ring is not fetched again
  always_comb begin
    ring_advance_o = '0;
    ring_stop_o    = '0;
    if (state_q == StData && rd_rsp_valid_i && rd_rsp_i.last) begin
      ring_stop_o[ring_q] = error_q || beat_error;
    end

    // head moves with the acceptance, so software never sees a job that is not in a slot
    if (state_q == StOffer && desc_ready_i) begin
      ring_advance_o[ring_q] = 1'b1;
    end
  end

  // read request
  assign rd_req_valid_o = state_q == StRequest;
  assign rd_req_o = '{slot: '0, addr: addr_q, len: 8'(DescBeats - 1), tag: RhTagW'(ring_q)};

  // little-endian fields at their descriptor offsets
  assign bytes = buffer_q;

  always_comb begin
    desc_o                = '0;
    desc_o.tag            = bytes[8*DescOffTag+:32];
    desc_o.flags          = bytes[8*DescOffFlags+:32];
    desc_o.count          = bytes[8*DescOffCount+:RhCountW];
    desc_o.field_count    = bytes[8*DescOffFieldCount+:8];
    desc_o.run_log2       = bytes[8*DescOffRunLog2+:8];
    desc_o.hdr_base       = bytes[8*DescOffHdrBase+:RhAddrW];
    desc_o.hdr_stride     = bytes[8*DescOffHdrStride+:32];
    desc_o.trace_len      = bytes[8*DescOffTraceLen+:32];
    desc_o.trace_base     = bytes[8*DescOffTraceBase+:RhAddrW];
    desc_o.scratch_base   = bytes[8*DescOffScratchBase+:RhAddrW];
    desc_o.scratch_size   = bytes[8*DescOffScratchSize+:RhAddrW];
    desc_o.index_base     = bytes[8*DescOffIndexBase+:RhAddrW];
    desc_o.trace_out_base = bytes[8*DescOffTraceOutBase+:RhAddrW];
    for (int f = 0; f < RhMaxFields; f++) begin
      desc_o.fields[f] = bytes[8*(DescOffFields+4*f)+:32];
    end
  end

  assign desc_valid_o = state_q == StOffer;

  // from the read request to the acceptance or the failed read
  for (genvar r = 0; r < Rings; r++) begin : gen_reading
    assign ring_reading_o[r] = state_q != StIdle && ring_q == 1'(r);
  end
  assign busy_o = state_q != StIdle;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("rh_host_ring: read request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(
      desc_o
  ))
  else $error("rh_host_ring: descriptor changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> state_q == StData)
  else $error("rh_host_ring: read beat without a descriptor read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StData && rd_rsp_valid_i |-> rd_rsp_i.last == (beat_q == BeatIdxW'(DescBeats - 1)))
  else $error("rh_host_ring: descriptor read with the wrong beat count");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> rd_rsp_i.tag == RhTagW'(ring_q))
  else $error("rh_host_ring: read beat with a foreign tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(ring_advance_o & ring_stop_o)))
  else $error("rh_host_ring: ring advanced and stopped at once");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |ring_advance_o |-> desc_valid_o && desc_ready_i && $onehot(
      ring_advance_o
  ))
  else $error("rh_host_ring: head moved without an accepted descriptor");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
