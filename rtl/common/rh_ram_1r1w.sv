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
  localparam bit UseMacro = Width * Depth > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
    // arrays past 4,096 bits are tiled from the PDK's 128 x 64 register file
    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrW = 7;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned AddrW = $clog2(Depth);

    logic [Cols*MacroWidth-1:0] write_word;
    logic [Rows-1:0][Cols*MacroWidth-1:0] read_words;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] read_row_q;
    logic [MacroAddrW-1:0] write_index;
    logic [MacroAddrW-1:0] read_index;

    assign write_word = (Cols * MacroWidth)'(wdata_i);

    if (Rows > 1) begin : gen_rows
      assign write_row   = waddr_i[AddrW-1:MacroAddrW];
      assign read_row    = raddr_i[AddrW-1:MacroAddrW];
      assign write_index = waddr_i[MacroAddrW-1:0];
      assign read_index  = raddr_i[MacroAddrW-1:0];
    end else begin : gen_one_row
      assign write_row   = '0;
      assign read_row    = '0;
      assign write_index = MacroAddrW'(waddr_i);
      assign read_index  = MacroAddrW'(raddr_i);
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar col = 0; col < Cols; col++) begin : gen_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i && read_row == RowW'(row)),
            .raddr_in (read_index),
            .rdata_out(read_words[row][col*MacroWidth+:MacroWidth]),
            .wen_in   (we_i && write_row == RowW'(row)),
            .waddr_in (write_index),
            .wdata_in (write_word[col*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end

    assign rdata_o = Width'(read_words[read_row_q]);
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
