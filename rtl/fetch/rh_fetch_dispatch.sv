module rh_fetch_dispatch
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned GroupW = 2,
    parameter type desc_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  rh_group_cmd_t cmd_i,

    input logic               group_full_i,
    input logic [ GroupW-1:0] alloc_group_i,
    input logic [RhSlots-1:0] killed_i,

    output logic               busy_o,
    output logic [RhSlotW-1:0] busy_slot_o,
    output logic [ GroupW-1:0] busy_group_o,

    output logic  [Cfg.fan_in-1:0] desc_valid_o,
    input  logic  [Cfg.fan_in-1:0] desc_ready_i,
    output desc_t                  desc_o
);

  localparam int unsigned FanIn = Cfg.fan_in;
  localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
  localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
  localparam int unsigned LeafW = $clog2(FanIn);
  localparam int unsigned BytesW = RhCountW + 6;
  localparam int unsigned BeatsW = BytesW - BeatLog2 + 1;

  // one leaf descriptor per cycle
  typedef enum logic [1:0] {
    DispIdle,
    DispSize,
    DispBeats,
    DispEmit
  } disp_state_e;

  disp_state_e                   disp_state_q;
  // the command is held whole; total, key_len, final_pass and dst_base are rh_write's
  // verilator lint_off UNUSEDSIGNAL
  rh_group_cmd_t                 disp_cmd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic          [   GroupW-1:0] disp_group_q;
  logic          [    LeafW-1:0] disp_leaf_q;
  logic          [BeatAddrW-1:0] disp_addr_q;
  logic          [   BytesW-1:0] run_bytes_q;
  logic          [   BytesW-1:0] last_bytes_q;
  logic          [   BeatsW-1:0] run_beats_q;
  logic          [   BeatsW-1:0] last_beats_q;
  logic                          disp_killed;
  logic                          disp_emit;
  logic                          disp_fire;

  assign cmd_ready_o  = disp_state_q == DispIdle && !group_full_i;
  assign disp_killed  = killed_i[disp_cmd_q.slot];

  assign busy_o       = disp_state_q != DispIdle;
  assign busy_slot_o  = disp_cmd_q.slot;
  assign busy_group_o = disp_group_q;

  function automatic logic [BytesW-1:0] record_bytes(logic [RhCountW-1:0] count, logic [1:0] code);
    case (code)
      2'd1: return BytesW'(count) << 5;
      2'd2: return (BytesW'(count) << 5) + (BytesW'(count) << 4);
      default: return BytesW'(count) << 4;
    endcase
  endfunction

  always_comb begin
    logic [RhRunW:0] leaf;
    leaf            = (RhRunW + 1)'(disp_leaf_q);
    desc_o          = '0;
    desc_o.slot     = disp_cmd_q.slot;
    desc_o.group    = disp_group_q;
    desc_o.addr     = disp_addr_q;
    desc_o.rec_code = disp_cmd_q.rec_code;
    if (leaf + 1'b1 < disp_cmd_q.runs) begin
      desc_o.count = RhCountW'(1) << disp_cmd_q.run_log2;
      desc_o.beats = run_beats_q;
    end else if (leaf + 1'b1 == disp_cmd_q.runs) begin
      desc_o.count = disp_cmd_q.last_count;
      desc_o.beats = last_beats_q;
    end
  end

  assign disp_emit = disp_state_q == DispEmit && !disp_killed;
  assign disp_fire = disp_emit && desc_ready_i[disp_leaf_q];

  always_comb begin
    for (int unsigned i = 0; i < FanIn; i++) begin
      desc_valid_o[i] = disp_emit && disp_leaf_q == LeafW'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_state_q <= DispIdle;
      disp_cmd_q   <= '0;
      disp_group_q <= '0;
      disp_leaf_q  <= '0;
      disp_addr_q  <= '0;
      run_bytes_q  <= '0;
      last_bytes_q <= '0;
      run_beats_q  <= '0;
      last_beats_q <= '0;
    end else begin
      case (disp_state_q)
        DispIdle: begin
          if (cmd_valid_i && cmd_ready_o) begin
            disp_state_q <= DispSize;
            disp_cmd_q   <= cmd_i;
            disp_group_q <= alloc_group_i;
            disp_leaf_q  <= '0;
            disp_addr_q  <= cmd_i.src_base[RhAddrW-1:BeatLog2];
          end
        end
        DispSize: begin
          run_bytes_q  <= record_bytes(RhCountW'(1), disp_cmd_q.rec_code) << disp_cmd_q.run_log2;
          last_bytes_q <= record_bytes(disp_cmd_q.last_count, disp_cmd_q.rec_code);
          disp_state_q <= DispBeats;
        end
        DispBeats: begin
          run_beats_q  <= BeatsW'(run_bytes_q >> BeatLog2);
          last_beats_q <= BeatsW'((last_bytes_q + BytesW'((1 << BeatLog2) - 1)) >> BeatLog2);
          disp_state_q <= DispEmit;
        end
        default: begin
          if (disp_killed) begin
            disp_state_q <= DispIdle;
          end else if (disp_fire) begin
            disp_leaf_q <= disp_leaf_q + 1'b1;
            disp_addr_q <= disp_addr_q + BeatAddrW'(run_beats_q);
            if (disp_leaf_q == LeafW'(FanIn - 1)) begin
              disp_state_q <= DispIdle;
            end
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(desc_valid_o))
  else $error("rh_fetch_dispatch: descriptor offered to two leaves");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
