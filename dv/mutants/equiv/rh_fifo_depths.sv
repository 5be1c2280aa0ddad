module rh_fifo_depths #(
    localparam int unsigned Builds = 8,
    localparam int unsigned DataW  = 8,
    localparam int unsigned CountW = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Builds-1:0]             in_valid_i,
    output logic [Builds-1:0]             in_ready_o,
    input  logic [Builds-1:0][ DataW-1:0] in_data_i,
    output logic [Builds-1:0]             out_valid_o,
    input  logic [Builds-1:0]             out_ready_i,
    output logic [Builds-1:0][ DataW-1:0] out_data_o,
    output logic [Builds-1:0][CountW-1:0] count_o
);

  // every counter width from one to seven bits
  localparam int unsigned Depths[Builds] = '{1, 2, 3, 4, 8, 16, 32, 64};

  for (genvar b = 0; b < Builds; b++) begin : gen_fifo
    logic [$clog2(Depths[b]+1)-1:0] count;

    rh_fifo #(
        .T    (logic [DataW-1:0]),
        .Depth(Depths[b])
    ) u_fifo (
        .clk_i,
        .rst_ni,
        .in_valid_i (in_valid_i[b]),
        .in_ready_o (in_ready_o[b]),
        .in_data_i  (in_data_i[b]),
        .out_valid_o(out_valid_o[b]),
        .out_ready_i(out_ready_i[b]),
        .out_data_o (out_data_o[b]),
        .count_o    (count)
    );

    assign count_o[b] = CountW'(count);
  end

endmodule
