module rh_fetch_bank
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned NPorts = 16,
    localparam int unsigned RowIdxW = $clog2(rh_buf_rows(Cfg))
) (
    input logic clk_i,

    input logic [RhRunW-1:0] leaf_idx_i,

    input logic                     write_i,
    input logic [      RowIdxW-1:0] write_row_i,
    input logic [Cfg.lanes*128-1:0] write_data_i,

    input  logic        [NPorts-1:0]                    row_req_valid_i,
    input  rh_row_req_t [NPorts-1:0]                    row_req_i,
    output logic        [NPorts-1:0]                    row_gnt_o,
    output logic        [       1:0][Cfg.lanes*128-1:0] row_data_o
);

  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned SubRows = rh_buf_rows(Cfg) / 2;

  // per sub-bank the lowest requesting port wins, and every port on the same row shares it
  logic [       1:0][ NPorts-1:0] sub_req;
  logic [       1:0][ NPorts-1:0] sub_first;
  logic [       1:0][ NPorts-1:0] sub_gnt;
  logic [       1:0][RowIdxW-1:0] sub_row;
  logic [       1:0]              sub_read;

  // the grant compares port against port rather than against the winning row, which keeps the
  // row select and its macro pins off the path from the request inputs to the grant outputs
  logic [NPorts-1:0][ NPorts-1:0] same_row;

  always_comb begin
    for (int unsigned p = 0; p < NPorts; p++) begin
      for (int unsigned r = 0; r < NPorts; r++) begin
        same_row[p][r] = row_req_i[p].row[RowIdxW-1:1] == row_req_i[r].row[RowIdxW-1:1];
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned p = 0; p < NPorts; p++) begin
        sub_req[q][p] = row_req_valid_i[p] && row_req_i[p].bank == leaf_idx_i
                        && row_req_i[p].row[0] == q[0];
      end
      sub_row[q] = '0;
      for (int unsigned p = 0; p < NPorts; p++) begin
        sub_first[q][p] = sub_req[q][p] && (sub_req[q] & ((NPorts'(1) << p) - 1'b1)) == '0;
        if (sub_first[q][p]) begin
          sub_row[q] = sub_row[q] | row_req_i[p].row[RowIdxW-1:0];
        end
      end
      sub_read[q] = sub_req[q] != '0;
      for (int unsigned p = 0; p < NPorts; p++) begin
        sub_gnt[q][p] = sub_req[q][p] && (sub_first[q] & same_row[p]) != '0;
      end
    end
  end

  assign row_gnt_o = sub_gnt[0] | sub_gnt[1];

  for (genvar q = 0; q < 2; q++) begin : gen_bank
    rh_ram_1r1w #(
        .Width(BeatBits),
        .Depth(SubRows)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (write_i && write_row_i[0] == q[0]),
        .waddr_i(write_row_i[RowIdxW-1:1]),
        .wdata_i(write_data_i),
        .re_i   (sub_read[q]),
        .raddr_i(sub_row[q][RowIdxW-1:1]),
        .rdata_o(row_data_o[q])
    );
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NPorts; p++) begin : gen_check
    assert property (@(posedge clk_i) row_gnt_o[p] |-> row_req_valid_i[p]
                     && row_req_i[p].bank == leaf_idx_i)
    else $error("rh_fetch_bank %0d: grant to port %0d without its request", leaf_idx_i, p);
  end
`endif

endmodule
