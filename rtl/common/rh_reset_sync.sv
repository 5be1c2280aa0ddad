module rh_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("rh_reset_sync: output released during reset");

  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2))
  else $error("rh_reset_sync: release without two synchronizing edges");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
