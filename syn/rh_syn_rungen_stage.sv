// one merge cascade stage of rh_rungen at the default key length, with the record and item types
// of rh_rungen
module rh_syn_rungen_stage
  import rh_pkg::*;
  import rh_rungen_pkg::*;
#(
    parameter int unsigned Stage = 0,
    localparam rh_cfg_t Cfg = RhCfgDefault,
    localparam int unsigned KeyBytes = rh_rungen_key_bytes(Cfg.max_key),
    localparam int unsigned Tags = RhRungenTags,

    localparam type rec_t  = rh_rungen_types#(Cfg)::rec_t,
    localparam type item_t = rh_rungen_types#(Cfg)::item_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  item_t in_item_i,

    input logic [Tags-1:0][1:0] tag_code_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output item_t out_item_o
);

  rh_rungen_stage #(
      .rec_t   (rec_t),
      .item_t  (item_t),
      .KeyBytes(KeyBytes),
      .Tags    (Tags),
      .Stage   (Stage)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_item_i  (in_item_i),
      .tag_code_i (tag_code_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o (out_item_o)
  );

endmodule
