module rh_extract_key
  import rh_pkg::*;
  import rh_extract_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic              [RhMaxFields-1:0][7:0][7:0] bytes_i,
    input rh_extract_field_t [RhMaxFields-1:0]           fields_i,

    output logic [Cfg.max_key-1:0][7:0] key_o
);

  localparam int unsigned MaxKey = Cfg.max_key;

  logic [RhMaxFields-1:0][       7:0][7:0] mapped;
  logic [RhMaxFields-1:0][MaxKey-1:0][7:0] field_keys;

  // byte order, order-preserving map and size mask per field
  always_comb begin
    for (int unsigned f = 0; f < RhMaxFields; f++) begin
      logic [7:0][7:0] ordered;
      logic [3:0] size;
      logic negative;
      logic [7:0] flip;
      size = 4'(1) << fields_i[f].size_log2;
      for (int unsigned i = 0; i < 8; i++) begin
        ordered[i] = bytes_i[f][i];
        if (!fields_i[f].big_endian) begin
          ordered[i] = bytes_i[f][3'(size-4'd1-4'(i))];
        end
      end
      negative = fields_i[f].float_num && ordered[0][7];
      flip = {8{negative ^ fields_i[f].descending}};
      for (int unsigned i = 0; i < 8; i++) begin
        mapped[f][i] = ordered[i] ^ flip;
        if (i == 0 && (fields_i[f].signed_int || fields_i[f].float_num && !negative)) begin
          mapped[f][i][7] = !mapped[f][i][7];
        end
        if (!fields_i[f].used || 4'(i) >= size) begin
          mapped[f][i] = '0;
        end
      end
    end
  end

  // field placement
  // Field f starts at key byte f or later, and at most 7 bytes later per field before it, so
  // only that range of start positions gets a shifter stage.
  for (genvar f = 0; f < RhMaxFields; f++) begin : gen_place
    localparam int unsigned Reach = 7 * f < MaxKey - 1 - f ? 7 * f : MaxKey - 1 - f;
    localparam int ShiftW = $clog2(Reach + 1);

    logic [MaxKey+7:0][7:0] field_bytes;
    logic [       5:0]      shift;

    assign shift = fields_i[f].start - 6'(f);

    always_comb begin
      field_bytes = (8 * (MaxKey + 8))'(mapped[f]) << (8 * f);
      for (int b = 0; b < 6; b++) begin
        if (b < ShiftW && shift[b]) begin
          field_bytes = field_bytes << (8 << b);
        end
      end
    end

    assign field_keys[f] = field_bytes[MaxKey-1:0];
  end

  always_comb begin
    key_o = '0;
    for (int unsigned f = 0; f < RhMaxFields; f++) begin
      key_o = key_o | field_keys[f];
    end
  end

endmodule
