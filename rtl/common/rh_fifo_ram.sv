module rh_fifo_ram #(
    parameter type T = logic,
    parameter int unsigned Depth = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned AddrW = $clog2(Depth);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  // three output entries keep one read per cycle without using out_ready_i
  localparam int unsigned StageDepth = 3;
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam logic [StageCountW:0] StageFull = (StageCountW + 1)'(StageDepth);

  if (Depth < 4 || (Depth & (Depth - 1)) != 0) begin : gen_bad_depth
    $error("rh_fifo_ram needs a power-of-two Depth >= 4");
  end

  logic [     CountW-1:0] count_q;
  logic [     CountW-1:0] count_d;
  logic [     CountW-1:0] stored_q;
  logic [     CountW-1:0] stored_d;
  logic [      AddrW-1:0] write_addr_q;
  logic [      AddrW-1:0] read_addr_q;
  logic                   ready_q;
  logic                   read_pending_q;
  logic                   push;
  logic                   pop;
  logic                   bypass;
  logic                   ram_write;
  logic                   ram_read;
  logic [      Width-1:0] ram_rdata;
  logic                   stage_valid;
  logic                   stage_ready;
  T                       stage_data;
  logic [StageCountW-1:0] stage_count;
  logic [  StageCountW:0] stage_load;

  // handshakes
  assign push       = in_valid_i && ready_q;
  assign pop        = out_valid_o && out_ready_i;
  assign in_ready_o = ready_q;
  assign count_o    = count_q;

  // a push skips the ram when nothing older is stored or being read
  assign bypass     = push && stored_q == '0 && !read_pending_q && stage_ready;
  assign ram_write  = push && !bypass;

  // read ahead while the output stage has room for the word in flight
  assign stage_load = {1'b0, stage_count} + {{StageCountW{1'b0}}, read_pending_q};
  assign ram_read   = stored_q != '0 && stage_load < StageFull;

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_comb begin
    stored_d = stored_q;
    if (ram_write && !ram_read) begin
      stored_d = stored_q + 1'b1;
    end else if (ram_read && !ram_write) begin
      stored_d = stored_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      stored_q       <= '0;
      ready_q        <= 1'b0;
      read_pending_q <= 1'b0;
      write_addr_q   <= '0;
      read_addr_q    <= '0;
    end else begin
      count_q        <= count_d;
      stored_q       <= stored_d;
      ready_q        <= count_d != Full;
      read_pending_q <= ram_read;
      if (ram_write) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (ram_read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
    end
  end

  // storage
  rh_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(write_addr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(read_addr_q),
      .rdata_o(ram_rdata)
  );

  // output stage
  assign stage_valid = read_pending_q || bypass;
  assign stage_data  = read_pending_q ? T'(ram_rdata) : in_data_i;

  rh_fifo #(
      .T    (T),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage_valid),
      .in_ready_o (stage_ready),
      .in_data_i  (stage_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (stage_count)
  );

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q != Full)
  else $error("rh_fifo_ram: push when full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("rh_fifo_ram: pop when empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid |-> stage_ready)
  else $error("rh_fifo_ram: output stage overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) == 32'(stored_q) + 32'(read_pending_q) + 32'(stage_count))
  else $error("rh_fifo_ram: occupancy mismatch");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("rh_fifo_ram: output changed while stalled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
