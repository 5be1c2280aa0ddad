module rh_gather_align
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned BeatBits = rh_beat_bits(Cfg),
    localparam int unsigned BeatBytes = rh_beat_bytes(Cfg),
    localparam int unsigned BeatLog2 = rh_beat_log2(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                start_i,
    input logic                stop_i,
    input logic [BeatLog2-1:0] start_lane_i,

    input logic                beat_valid_i,
    input logic [BeatBits-1:0] beat_data_i,
    input logic [  BeatLog2:0] beat_bytes_i,
    input logic [BeatLog2-1:0] beat_rot_i,
    input logic                beat_last_i,

    output logic                 out_valid_o,
    output logic [ BeatBits-1:0] out_data_o,
    output logic [BeatBytes-1:0] out_strb_o,
    output logic                 out_last_o,

    output logic idle_o
);

  localparam int unsigned LowBits = BeatLog2 / 2;

  function automatic logic [BeatBits-1:0] rotate_up(logic [BeatBits-1:0] data,
                                                    logic [BeatLog2-1:0] amount);
    logic [BeatBits-1:0] rotated;
    for (int lane = 0; lane < BeatBytes; lane++) begin
      rotated[lane*8+:8] = data[BeatLog2'(lane-int'(amount))*8+:8];
    end
    return rotated;
  endfunction

  function automatic logic [BeatBytes-1:0] lanes_below(logic [BeatLog2-1:0] lane);
    return ~({BeatBytes{1'b1}} << lane);
  endfunction

  // rotation, low then high amount bits
  logic                 rot_a_valid_q;
  logic [ BeatBits-1:0] rot_a_data_q;
  logic [   BeatLog2:0] rot_a_bytes_q;
  logic [ BeatLog2-1:0] rot_a_amount_q;
  logic                 rot_a_last_q;
  logic                 rot_b_valid_q;
  logic [ BeatBits-1:0] rot_b_data_q;
  logic [   BeatLog2:0] rot_b_bytes_q;
  logic                 rot_b_last_q;

  // merge state
  logic [ BeatLog2-1:0] fill_q;
  logic [ BeatBits-1:0] acc_q;
  logic                 first_q;
  logic                 flush_q;
  logic [BeatBytes-1:0] first_strb;
  logic [BeatBytes-1:0] from_input;
  logic [ BeatBits-1:0] merged;
  logic [   BeatLog2:0] total;
  logic                 full;
  logic [ BeatLog2-1:0] rest;
  logic                 emit;
  logic [ BeatBits-1:0] emit_data;
  logic [BeatBytes-1:0] emit_strb;
  logic                 emit_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_a_valid_q <= 1'b0;
      rot_b_valid_q <= 1'b0;
    end else begin
      rot_a_valid_q <= beat_valid_i && !stop_i;
      rot_b_valid_q <= rot_a_valid_q && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      rot_a_data_q   <= rotate_up(beat_data_i, beat_rot_i & BeatLog2'((1 << LowBits) - 1));
      rot_a_bytes_q  <= beat_bytes_i;
      rot_a_amount_q <= beat_rot_i & ~BeatLog2'((1 << LowBits) - 1);
      rot_a_last_q   <= beat_last_i;
    end
    if (rot_a_valid_q) begin
      rot_b_data_q  <= rotate_up(rot_a_data_q, rot_a_amount_q);
      rot_b_bytes_q <= rot_a_bytes_q;
      rot_b_last_q  <= rot_a_last_q;
    end
  end

  // lanes at and above the fill point take the new beat
  assign from_input = ~lanes_below(fill_q);
  assign first_strb = first_q ? ~lanes_below(start_lane_i) : '1;

  always_comb begin
    for (int lane = 0; lane < BeatBytes; lane++) begin
      merged[lane*8+:8] = from_input[lane] ? rot_b_data_q[lane*8+:8] : acc_q[lane*8+:8];
    end
  end

  assign total = (BeatLog2 + 1)'(fill_q) + rot_b_bytes_q;
  assign full  = total[BeatLog2];
  assign rest  = total[BeatLog2-1:0];

  always_comb begin
    emit      = 1'b0;
    emit_data = merged;
    emit_strb = first_strb;
    emit_last = 1'b0;
    if (flush_q) begin
      emit      = 1'b1;
      emit_data = acc_q;
      emit_strb = lanes_below(fill_q);
      emit_last = 1'b1;
    end else if (rot_b_valid_q) begin
      if (full) begin
        emit      = 1'b1;
        emit_last = rot_b_last_q && rest == '0;
      end else if (rot_b_last_q) begin
        emit      = 1'b1;
        emit_strb = first_strb & lanes_below(rest);
        emit_last = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      first_q <= 1'b1;
      flush_q <= 1'b0;
    end else if (start_i) begin
      fill_q  <= start_lane_i;
      first_q <= 1'b1;
      flush_q <= 1'b0;
    end else if (stop_i) begin
      flush_q <= 1'b0;
    end else begin
      if (emit) begin
        first_q <= 1'b0;
      end
      if (flush_q) begin
        flush_q <= 1'b0;
      end else if (rot_b_valid_q) begin
        fill_q  <= rest;
        flush_q <= rot_b_last_q && full && rest != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!flush_q && rot_b_valid_q) begin
      acc_q <= full ? rot_b_data_q : merged;
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= emit && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_data_o <= emit_data;
      out_strb_o <= emit_strb;
      out_last_o <= emit_last;
    end
  end

  assign idle_o = !rot_a_valid_q && !rot_b_valid_q && !flush_q && !out_valid_o;

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q |-> !rot_b_valid_q)
  else $error("rh_gather_align: beat arrived during the final flush");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> beat_bytes_i != '0 && beat_bytes_i <= (BeatLog2 + 1)'(BeatBytes))
  else $error("rh_gather_align: beat byte count out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_strb_o != '0)
  else $error("rh_gather_align: beat without strobes");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
