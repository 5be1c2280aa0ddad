module rh_ram_1p #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  if (Depth < 2) begin : gen_bad_depth
    $error("rh_ram_1p needs Depth >= 2");
  end

  // platform one-port rams
  localparam int unsigned Macros = 15;

  // The choice is made only in the macro build, so that the elaboration-time functions add no
  // lines to the coverage of simulation builds.
`ifdef RH_ASAP7_MACROS
  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0: return 64;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 256;
      6: return 256;
      7: return 2048;
      8: return 512;
      9: return 32;
      10: return 64;
      11: return 64;
      12: return 64;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0: return 256;
      1: return 256;
      2: return 128;
      3: return 64;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 39;
      8: return 8;
      9: return 46;
      10: return 28;
      11: return 25;
      12: return 22;
      13: return 21;
      default: return 20;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned size, int unsigned macro_size);
    return (size + macro_size - 1) / macro_size;
  endfunction

  function automatic longint unsigned macro_count(int unsigned index);
    return 64'(tiles(Depth, macro_depth(index))) * 64'(tiles(Width, macro_width(index)));
  endfunction

  function automatic longint unsigned macro_bits(int unsigned index);
    return macro_count(index) * 64'(macro_depth(index)) * 64'(macro_width(index));
  endfunction

  // Fewest macro bits within 1.25 times the array, then fewest macros. An array past the flow's
  // 4,096-bit limit for flop memories takes the fewest macro bits even past 1.25, because synthesis
  // would refuse it in flops.
  function automatic int unsigned pick_macro();
    int unsigned     best;
    longint unsigned best_bits;
    longint unsigned best_count;
    longint unsigned bits;
    longint unsigned count;
    best       = Macros;
    best_bits  = 0;
    best_count = 0;
    for (int unsigned index = 0; index < Macros; index++) begin
      count = macro_count(index);
      bits  = macro_bits(index);
      if (64'(4) * bits <= 64'(5) * 64'(Depth) * 64'(Width) || 64'(Depth) * 64'(Width) > 64'(4096)) begin
        if (best == Macros || bits < best_bits || (bits == best_bits && count < best_count)) begin
          best       = index;
          best_bits  = bits;
          best_count = count;
        end
      end
    end
    return best;
  endfunction

  localparam int unsigned Choice = pick_macro();

  localparam bit UseMacro = Choice < Macros;
  localparam int unsigned MacroDepth = UseMacro ? macro_depth(Choice) : 0;
  localparam int unsigned MacroWidth = UseMacro ? macro_width(Choice) : 0;
  localparam int unsigned DepthTiles = UseMacro ? tiles(Depth, macro_depth(Choice)) : 0;
  localparam int unsigned WidthTiles = UseMacro ? tiles(Width, macro_width(Choice)) : 0;
`else
  localparam int unsigned Choice = Macros;
  localparam bit UseMacro = 1'b0;
  localparam int unsigned MacroDepth = 0;
  localparam int unsigned MacroWidth = 0;
  localparam int unsigned DepthTiles = 0;
  localparam int unsigned WidthTiles = 0;
`endif

  if (UseMacro) begin : gen_macro
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned TileW = DepthTiles > 1 ? $clog2(DepthTiles) : 1;

    logic [WidthTiles*MacroWidth-1:0] write_word;
    logic [DepthTiles-1:0][WidthTiles*MacroWidth-1:0] read_words;
    logic [TileW-1:0] address_tile;
    logic [MacroAddrW-1:0] index;

    assign write_word = (WidthTiles * MacroWidth)'(wdata_i);

    // upper address bits pick the depth tile, and only a read moves the output select
    if (DepthTiles > 1) begin : gen_split
      logic [TileW-1:0] read_tile_q;

      assign address_tile = TileW'(addr_i >> MacroAddrW);
      assign index    = addr_i[MacroAddrW-1:0];

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          read_tile_q <= address_tile;
        end
      end

      assign rdata_o = Width'(read_words[read_tile_q]);
    end else begin : gen_whole
      assign address_tile = '0;
      assign index    = MacroAddrW'(addr_i);
      assign rdata_o  = Width'(read_words[0]);
    end

    for (genvar tile = 0; tile < DepthTiles; tile++) begin : gen_tile
      for (genvar slice = 0; slice < WidthTiles; slice++) begin : gen_slice
        logic                  enable;
        logic [MacroWidth-1:0] write_data;
        logic [MacroWidth-1:0] read_data;

        assign enable = en_i && address_tile == TileW'(tile);
        assign write_data = write_word[slice*MacroWidth+:MacroWidth];
        assign read_words[tile][slice*MacroWidth+:MacroWidth] = read_data;

        case (Choice)
          0: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          2: begin : gen_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          3: begin : gen_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          5: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          6: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          7: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          8: begin : gen_512x8
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          9: begin : gen_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          10: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          11: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          12: begin : gen_64x22
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          13: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          default:
          begin : gen_64x20
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(index),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
        endcase
      end
    end
  end else begin : gen_flops
    logic [Width-1:0] storage_q[Depth];

    // a write leaves the read register unchanged
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          storage_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= storage_q[addr_i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Depth)
  else $error("rh_ram_1p: address out of range");
`endif

endmodule
