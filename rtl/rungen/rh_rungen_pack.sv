module rh_rungen_pack
  import rh_pkg::*;
#(
    parameter type         rec_t    = logic,
    parameter int unsigned KeyBytes = 40
) (
    input  rec_t                           rec_i,
    input  logic [                    1:0] rec_code_i,
    output logic [(KeyBytes+8)/16*128-1:0] image_o
);

  localparam int unsigned ImageBytes = KeyBytes + 8;

  // memory image of one record for a given key width, pads never reach memory
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ImageBytes*8-1:0] image(rec_t rec, int unsigned width);
    logic [ImageBytes*8-1:0] bytes;
    bytes = '0;
    for (int unsigned b = 0; b < ImageBytes; b++) begin
      if (b < width && b < KeyBytes) begin
        bytes[8*b+:8] = rec.key[8*(KeyBytes-1-b)+:8];
      end else if (b >= width && b < width + 4) begin
        bytes[8*b+:8] = rec.index[8*(b-width)+:8];
      end
    end
    return bytes;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    unique case (rec_code_i)
      Rec32:   image_o = image(rec_i, 24);
      Rec48:   image_o = image(rec_i, 40);
      default: image_o = image(rec_i, 8);
    endcase
  end

endmodule
