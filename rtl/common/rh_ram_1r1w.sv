module rh_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64
) (
    input logic clk_i,

    input logic                     we_i,
    input logic [$clog2(Depth)-1:0] waddr_i,
    input logic [        Width-1:0] wdata_i,

    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  if (Depth < 2) begin : gen_bad_depth
    $error("rh_ram_1r1w needs Depth >= 2");
  end

`ifdef RH_ASAP7_MACROS
  localparam rh_pkg::rh_ram_plan_t Plan = rh_pkg::rh_ram_plan(1'b1, Depth, Width);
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

    logic [WidthTiles*MacroWidth-1:0]                            write_word;
    logic [           DepthTiles-1:0][WidthTiles*MacroWidth-1:0] read_words;
    logic [                TileW-1:0]                            write_tile;
    logic [                TileW-1:0]                            read_tile;
    logic [           MacroAddrW-1:0]                            write_index;
    logic [           MacroAddrW-1:0]                            read_index;

    assign write_word = (WidthTiles * MacroWidth)'(wdata_i);

    // upper address bits pick the depth tile
    if (DepthTiles > 1) begin : gen_split
      logic [TileW-1:0] read_tile_q;

      assign write_tile  = TileW'(waddr_i >> MacroAddrW);
      assign read_tile   = TileW'(raddr_i >> MacroAddrW);
      assign write_index = waddr_i[MacroAddrW-1:0];
      assign read_index  = raddr_i[MacroAddrW-1:0];

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_tile_q <= read_tile;
        end
      end

      assign rdata_o = Width'(read_words[read_tile_q]);
    end else begin : gen_whole
      assign write_tile  = '0;
      assign read_tile   = '0;
      assign write_index = MacroAddrW'(waddr_i);
      assign read_index  = MacroAddrW'(raddr_i);
      assign rdata_o     = Width'(read_words[0]);
    end

    for (genvar tile = 0; tile < DepthTiles; tile++) begin : gen_tile
      for (genvar slice = 0; slice < WidthTiles; slice++) begin : gen_slice
        logic                  read_enable;
        logic                  write_enable;
        logic [MacroWidth-1:0] write_data;
        logic [MacroWidth-1:0] read_data;

        assign read_enable = re_i && read_tile == TileW'(tile);
        assign write_enable = we_i && write_tile == TileW'(tile);
        assign write_data = write_word[slice*MacroWidth+:MacroWidth];
        assign read_words[tile][slice*MacroWidth+:MacroWidth] = read_data;

        case (Choice)
          0: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_index),
                .rdata_out(read_data),
                .wen_in   (write_enable),
                .waddr_in (write_index),
                .wdata_in (write_data),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_index),
                .rdata_out(read_data),
                .wen_in   (write_enable),
                .waddr_in (write_index),
                .wdata_in (write_data),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end
          default:
          begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_index),
                .rdata_out(read_data),
                .wen_in   (write_enable),
                .waddr_in (write_index),
                .wdata_in (write_data),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end
        endcase
      end
    end
  end else begin : gen_flops
    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
    end

    // a read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= storage_q[raddr_i];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
  else $error("rh_ram_1r1w: write address out of range");

  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
  else $error("rh_ram_1r1w: read address out of range");
`endif

endmodule
