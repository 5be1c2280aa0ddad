module rh_rungen_unpack
  import rh_pkg::*;
#(
    parameter type         rec_t    = logic,
    parameter int unsigned KeyBytes = 40
) (
    input  logic [(KeyBytes+8)/16*128-1:0] image_i,
    input  logic [                    1:0] rec_code_i,
    output rec_t                           rec_o
);

  localparam int unsigned ImageBytes = KeyBytes + 8;

  function automatic rec_t record(logic [ImageBytes*8-1:0] bytes, int unsigned width);
    rec_t rec;
    rec = '0;
    for (int unsigned b = 0; b < KeyBytes; b++) begin
      if (b < width) begin
        rec.key[8*(KeyBytes-1-b)+:8] = bytes[8*b+:8];
      end
    end
    for (int unsigned b = 0; b < 4; b++) begin
      if (width + b < ImageBytes) begin
        rec.index[8*b+:8] = bytes[8*(width+b)+:8];
      end
    end
    return rec;
  endfunction

  always_comb begin
    unique case (rec_code_i)
      Rec32:   rec_o = record(image_i, 24);
      Rec48:   rec_o = record(image_i, 40);
      default: rec_o = record(image_i, 8);
    endcase
  end

endmodule
