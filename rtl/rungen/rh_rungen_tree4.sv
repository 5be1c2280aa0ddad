module rh_rungen_tree4 #(
    parameter type rec_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [3:0] in_valid_i,
    output logic [3:0] in_ready_o,
    input  logic [3:0] in_marker_i,
    input  rec_t [3:0] in_rec_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output logic out_marker_o,
    output rec_t out_rec_o
);

  logic [1:0] pair_valid;
  logic [1:0] pair_ready;
  logic [1:0] pair_marker;
  rec_t [1:0] pair_rec;

  // ways 0 and 1, then 2 and 3, so ties keep way order
  for (genvar pair = 0; pair < 2; pair++) begin : gen_pair
    rh_rungen_node #(
        .rec_t(rec_t)
    ) u_node (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (in_valid_i[2*pair+:2]),
        .in_ready_o  (in_ready_o[2*pair+:2]),
        .in_marker_i (in_marker_i[2*pair+:2]),
        .in_rec_i    (in_rec_i[2*pair+:2]),
        .out_valid_o (pair_valid[pair]),
        .out_ready_i (pair_ready[pair]),
        .out_marker_o(pair_marker[pair]),
        .out_rec_o   (pair_rec[pair])
    );
  end

  rh_rungen_node #(
      .rec_t(rec_t)
  ) u_root (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (pair_valid),
      .in_ready_o  (pair_ready),
      .in_marker_i (pair_marker),
      .in_rec_i    (pair_rec),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_marker_o(out_marker_o),
      .out_rec_o   (out_rec_o)
  );

endmodule
