module rh_mtree_network_harness
  import rh_pkg::*;
#(
    localparam int unsigned Lanes = 2,
    localparam int unsigned Width = 2 * Lanes,
    localparam int unsigned KeyW  = 3 + RhPrefixW + RhRunW + 1 + $clog2(Lanes)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                 in_valid_i,
    input logic                                 in_last_i,
    input logic         [RhSlotW-1:0]           in_slot_i,
    input logic         [  Width-1:0][KeyW-1:0] in_keys_i,
    input rh_tree_rec_t [  Width-1:0]           in_recs_i
);

  localparam int unsigned Stages = $clog2(Width);
  localparam int unsigned RankW = $clog2(Width);

  // side data as the node passes it
  typedef struct packed {
    logic               last;
    logic               disordered;
    logic [RhSlotW-1:0] slot;
  } side_t;

  side_t                    in_side;
  logic                     out_valid;
  side_t                    out_side;
  rh_tree_rec_t [Lanes-1:0] out_recs;
  logic         [ Stages:0] busy;
  side_t        [ Stages:0] busy_side;

  assign in_side = '{last: in_last_i, disordered: 1'b0, slot: in_slot_i};

  rh_mtree_network #(
      .Lanes (Lanes),
      .KeyW  (KeyW),
      .rec_t (rh_tree_rec_t),
      .side_t(side_t)
  ) u_network (
      .clk_i,
      .rst_ni,
      .in_valid_i (in_valid_i),
      .in_side_i  (in_side),
      .in_keys_i  (in_keys_i),
      .in_recs_i  (in_recs_i),
      .out_valid_o(out_valid),
      .out_side_o (out_side),
      .out_recs_o (out_recs),
      .busy_o     (busy),
      .busy_side_o(busy_side)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // the node presents two windows, each sorted, with distinct keys
  always_comb begin
    if (in_valid_i) begin
      for (int i = 0; i + 1 < Lanes; i++) begin
        assume (in_keys_i[i] < in_keys_i[i+1]);
        assume (in_keys_i[Lanes+i] < in_keys_i[Lanes+i+1]);
      end
      for (int i = 0; i < Width; i++) begin
        for (int j = 0; j < Width; j++) begin
          if (i != j) assume (in_keys_i[i] != in_keys_i[j]);
        end
      end
    end
  end

  // expected output: the records of the lowest keys, in key order
  rh_tree_rec_t [Lanes-1:0] expected;

  always_comb begin
    expected = '0;
    for (int j = 0; j < Width; j++) begin
      logic [RankW:0] rank;
      rank = '0;
      for (int i = 0; i < Width; i++) begin
        if (in_keys_i[i] < in_keys_i[j]) rank = rank + 1'b1;
      end
      for (int r = 0; r < Lanes; r++) begin
        if (rank == (RankW + 1)'(r)) expected[r] = in_recs_i[j];
      end
    end
  end

  logic         [Stages:0]            valid_q;
  side_t        [Stages:0]            side_q;
  rh_tree_rec_t [Stages:0][Lanes-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q     <= {side_q[Stages-1:0], in_side};
    expected_q <= {expected_q[Stages-1:0], expected};
  end

  always_comb begin
    if (rst_ni) begin
      assert (out_valid == valid_q[Stages]);
      if (out_valid) begin
        assert (out_side == side_q[Stages]);
        assert (out_recs == expected_q[Stages]);
      end
    end
  end

endmodule
