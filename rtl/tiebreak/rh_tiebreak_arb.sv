module rh_tiebreak_arb #(
    parameter  int unsigned Nodes = 31,
    parameter  int unsigned First = 1,
    localparam int unsigned IdxW  = $clog2(Nodes > 1 ? Nodes : 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Nodes-1:0] req_i,
    input  logic             take_i,
    output logic [Nodes-1:0] gnt_o,
    output logic [ IdxW-1:0] idx_o,
    output logic             valid_o
);

  localparam int unsigned Levels = $clog2(Nodes + First);

  logic [Nodes-1:0] level_req;

  // keep only the requests of the highest tree level; node j is heap j + First
  always_comb begin
    logic found;
    level_req = '0;
    found     = 1'b0;
    for (int l = 0; l < Levels; l++) begin
      logic [Nodes-1:0] in_level;
      in_level = '0;
      for (int j = 0; j < Nodes; j++) begin
        if (j + First >= (1 << l) && j + First < (2 << l)) begin
          in_level[j] = req_i[j];
        end
      end
      if (!found && |in_level) begin
        level_req = in_level;
        found     = 1'b1;
      end
    end
  end

  // round robin inside the level
  rh_rr_arb #(
      .N(Nodes)
  ) u_rr (
      .clk_i,
      .rst_ni,
      .req_i  (level_req),
      .take_i (take_i),
      .gnt_o  (gnt_o),
      .idx_o  (idx_o),
      .valid_o(valid_o)
  );

endmodule
