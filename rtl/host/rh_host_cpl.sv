module rh_host_cpl
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned IndexW = 16,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    localparam int unsigned BeatBytes = rh_beat_bytes(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                cring_enable_i,
    input  logic [RhAddrW-1:$clog2(RhCplBytes)] cring_base_i,
    input  logic [                  IndexW-1:0] cring_tail_i,
    input  logic                                cring_full_i,
    output logic                                cring_advance_o,
    output logic                                cring_stop_o,
    output logic                                cring_attempt_o,

    input  logic    cpl_valid_i,
    output logic    cpl_ready_o,
    input  rh_cpl_t cpl_i,

    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output rh_mem_req_t wr_req_o,

    output logic                 wr_data_valid_o,
    input  logic                 wr_data_ready_i,
    output logic [ BeatBits-1:0] wr_data_o,
    output logic [BeatBytes-1:0] wr_strb_o,
    output logic                 wr_data_last_o,

    input logic       wr_rsp_valid_i,
    input rh_wr_rsp_t wr_rsp_i,

    output logic busy_o
);

  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned CplBits = 8 * RhCplBytes;
  localparam int unsigned CplLog2 = $clog2(RhCplBytes);
  localparam int unsigned Entries = BeatBytes / RhCplBytes;
  localparam int unsigned EntryIdxW = Entries > 1 ? $clog2(Entries) : 1;
  localparam int unsigned MaxErrors = 16;
  localparam int unsigned ErrorW = $clog2(MaxErrors);

  typedef enum logic [2:0] {
    StIdle,
    StRequest,
    StData,
    StResponse,
    StHeld
  } state_e;

  state_e                     state_q;
  logic   [RhAddrW-1:CplLog2] entry_addr;
  logic   [      RhAddrW-1:0] addr_q;
  logic   [    EntryIdxW-1:0] place;
  logic   [      CplBits-1:0] entry;
  logic   [     BeatBits-1:0] data_q;
  logic   [    BeatBytes-1:0] strb_q;
  logic                       accept;
  logic   [       ErrorW-1:0] errors_q;
  logic                       write_error;

  // entry bytes, little-endian, reserved bytes zero
  assign entry = {128'd0, cpl_i.checksum, cpl_i.count, cpl_i.detail, cpl_i.status, cpl_i.tag};

  assign entry_addr = cring_base_i + (RhAddrW - CplLog2)'(cring_tail_i);
  assign cpl_ready_o = state_q == StIdle && cring_enable_i && !cring_full_i;
  assign accept = cpl_valid_i && cpl_ready_o;
  assign write_error = state_q == StResponse && wr_rsp_valid_i && wr_rsp_i.resp != AxiRespOkay;

  if (Entries > 1) begin : gen_place
    assign place = entry_addr[BeatLog2-1:CplLog2];
  end else begin : gen_place_one
    assign place = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StIdle;
      addr_q   <= '0;
      errors_q <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (accept) begin
            state_q  <= StRequest;
            addr_q   <= {entry_addr[RhAddrW-1:BeatLog2], BeatLog2'(0)};
            errors_q <= '0;
          end
        end
        StRequest: begin
          if (wr_req_ready_i) begin
            state_q <= StData;
          end
        end
        StData: begin
          if (wr_data_ready_i) begin
            state_q <= StResponse;
          end
        end
        StResponse: begin
          // an error response sends the same entry again, and the last allowed one holds it
          if (wr_rsp_valid_i && !write_error) begin
            state_q <= StIdle;
          end else if (cring_stop_o) begin
            state_q <= StHeld;
          end else if (write_error) begin
            state_q  <= StRequest;
            errors_q <= errors_q + 1'b1;
          end
        end
        // software may have moved the ring while the entry was held
        StHeld: begin
          if (cring_enable_i && !cring_full_i) begin
            state_q  <= StRequest;
            addr_q   <= {entry_addr[RhAddrW-1:BeatLog2], BeatLog2'(0)};
            errors_q <= '0;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // every entry position holds a copy, the strobes pick one
  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int e = 0; e < Entries; e++) begin
        data_q[e*CplBits+:CplBits] <= entry;
      end
    end
    if (accept || (state_q == StHeld && cring_enable_i && !cring_full_i)) begin
      for (int e = 0; e < Entries; e++) begin
        strb_q[e*RhCplBytes+:RhCplBytes] <= {RhCplBytes{place == EntryIdxW'(e)}};
      end
    end
  end

  assign cring_advance_o = state_q == StResponse && wr_rsp_valid_i && !write_error;
  assign cring_stop_o    = write_error && errors_q == ErrorW'(MaxErrors - 1);

  // write client
  assign wr_req_valid_o  = state_q == StRequest;
  assign wr_req_o        = '{slot: '0, addr: addr_q, len: 8'd0, tag: '0};
  assign wr_data_valid_o = state_q == StData;
  assign wr_data_o       = data_q;
  assign wr_strb_o       = strb_q;
  assign wr_data_last_o  = 1'b1;
  assign busy_o          = state_q != StIdle;
  assign cring_attempt_o = state_q inside {StRequest, StData, StResponse};

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("rh_host_cpl: write request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ) && $stable(
      wr_strb_o
  ))
  else $error("rh_host_cpl: write data changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> wr_rsp_i.tag == '0)
  else $error("rh_host_cpl: write response with a foreign tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> state_q == StResponse)
  else $error("rh_host_cpl: write response without a completion write");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cring_stop_o |=> state_q == StHeld && !cring_enable_i)
  else $error("rh_host_cpl: completion ring stop did not hold the entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_data_valid_o |-> $countones(
      wr_strb_o
  ) == RhCplBytes)
  else $error("rh_host_cpl: strobes do not cover exactly one entry");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
