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

  logic [RhMaxFields-1:0][7:0][7:0] mapped;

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
  // Neighbouring fields are joined in pairs, pairs in fours and the fours into the key. The
  // right part of a join goes to the left part's length, which is one field size in a pair and
  // at most 16 and 32 bytes above, so each join shifts only by those few bits.
  logic [3:0][15:0][7:0] pairs;
  logic [1:0][31:0][7:0] fours;

  for (genvar i = 0; i < 4; i++) begin : gen_pair
    always_comb begin
      logic [15:0][7:0] right;
      right = 128'(mapped[2*i+1]);
      for (int b = 0; b < 4; b++) begin
        if (fields_i[2*i].size_log2 == 2'(b)) begin
          right = right << (8 << b);
        end
      end
      pairs[i] = 128'(mapped[2*i]) | right;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : gen_four
    logic [4:0] offset;

    assign offset = 5'(fields_i[4*i+2].start - fields_i[4*i].start);

    always_comb begin
      logic [31:0][7:0] right;
      right = 256'(pairs[2*i+1]);
      for (int b = 0; b < 5; b++) begin
        if (offset[b]) begin
          right = right << (8 << b);
        end
      end
      fours[i] = 256'(pairs[2*i]) | right;
    end
  end

  always_comb begin
    logic [MaxKey+31:0][7:0] right;
    right = (8 * (MaxKey + 32))'(fours[1]);
    for (int b = 0; b < 6; b++) begin
      if (fields_i[4].start[b]) begin
        right = right << (8 << b);
      end
    end
    key_o = (8 * MaxKey)'(fours[0]) | right[MaxKey-1:0];
  end

endmodule
