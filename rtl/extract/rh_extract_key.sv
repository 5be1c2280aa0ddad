module rh_extract_key
  import rh_pkg::*;
  import rh_extract_pkg::*;
#(
    parameter rh_cfg_t     Cfg         = RhCfgDefault,
    parameter int unsigned WindowBytes = RhHeaderSpan
) (
    input logic clk_i,

    input logic                                     select_i,
    input logic                 [8*WindowBytes-1:0] window_i,
    input rh_extract_key_byte_t [   RhKeyBytes-1:0] select_key_i,

    input logic                                        map_i,
    input rh_extract_key_byte_t [ RhKeyBytes-1:0]      map_key_i,
    input logic                 [RhMaxFields-1:0][5:0] map_field_start_i,

    output logic [Cfg.max_key-1:0][7:0] key_o
);

  localparam int unsigned MaxKey = Cfg.max_key;
  localparam int unsigned OffsetW = WindowBytes > 1 ? $clog2(WindowBytes) : 1;

  logic [WindowBytes-1:0][7:0] window_bytes;
  logic [     MaxKey-1:0][7:0] raw_q;
  logic [     MaxKey-1:0][7:0] mapped;
  logic [RhMaxFields-1:0]      sign;

  assign window_bytes = window_i;

  // byte select
  always_ff @(posedge clk_i) begin
    if (select_i) begin
      for (int unsigned k = 0; k < MaxKey; k++) begin
        raw_q[k] <= window_bytes[select_key_i[k].offset[OffsetW-1:0]];
      end
    end
  end

  // order-preserving map
  always_comb begin
    for (int unsigned f = 0; f < RhMaxFields; f++) begin
      sign[f] = 1'b0;
      for (int unsigned k = 0; k < MaxKey; k++) begin
        if (map_field_start_i[f] == 6'(k)) begin
          sign[f] = raw_q[k][7];
        end
      end
    end
    for (int unsigned k = 0; k < MaxKey; k++) begin
      logic negative;
      logic [7:0] flip;
      negative = map_key_i[k].float_num && sign[map_key_i[k].field];
      flip = {8{negative ^ map_key_i[k].descending}};
      if (map_key_i[k].first && (map_key_i[k].signed_int || (map_key_i[k].float_num && !negative)))
      begin
        flip[7] = !flip[7];
      end
      mapped[k] = map_key_i[k].used ? raw_q[k] ^ flip : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_i) begin
      key_o <= mapped;
    end
  end

endmodule
