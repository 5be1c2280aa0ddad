module rh_skid #(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic main_valid_q;
  logic skid_valid_q;
  logic ready_q;
  T     main_data_q;
  T     skid_data_q;
  logic push;
  logic pop;
  logic main_free;
  logic skid_valid_d;

  // handshakes
  assign push         = in_valid_i && ready_q;
  assign pop          = main_valid_q && out_ready_i;
  assign main_free    = !main_valid_q || pop;

  assign in_ready_o   = ready_q;
  assign out_valid_o  = main_valid_q;
  assign out_data_o   = main_data_q;

  // the skid entry fills only while the output stalls
  assign skid_valid_d = main_free ? 1'b0 : skid_valid_q || push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d;
      if (main_free) begin
        main_valid_q <= skid_valid_q || push;
      end
    end
  end

  // data
  always_ff @(posedge clk_i) begin
    if (main_free) begin
      if (skid_valid_q) begin
        main_data_q <= skid_data_q;
      end else if (push) begin
        main_data_q <= in_data_i;
      end
    end else if (push) begin
      skid_data_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !skid_valid_q)
  else $error("rh_skid: push when full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> main_valid_q)
  else $error("rh_skid: pop when empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> main_valid_q)
  else $error("rh_skid: skid entry without main entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("rh_skid: output changed while stalled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
