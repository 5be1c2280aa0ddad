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

`ifdef RH_ASAP7_MACROS
  localparam rh_pkg::rh_ram_plan_t Plan = rh_pkg::rh_ram_plan(1'b0, Depth, Width);
`else
  localparam rh_pkg::rh_ram_plan_t Plan = '0;
`endif

  localparam bit UseMacro = Plan.macro;
  localparam int unsigned Choice = Plan.choice;
  localparam int unsigned MacroDepth = Plan.depth;
  localparam int unsigned MacroWidth = Plan.width;
  localparam int unsigned DepthTiles = Plan.depth_tiles;
  localparam int unsigned WidthTiles = Plan.width_tiles;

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
