module rh_jobseq_dispatch
  import rh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [RhSlots-1:0]              front_req_i,
    input logic [RhSlots-1:0]              gather_req_i,
    input logic [RhSlots-1:0]              dead_i,
    input logic [RhSlots-1:0][RhSlots-1:0] older_i,

    input rh_extract_cmd_t [RhSlots-1:0] extract_cmd_i,
    input rh_rungen_cmd_t  [RhSlots-1:0] rungen_cmd_i,
    input rh_gather_cmd_t  [RhSlots-1:0] gather_cmd_i,

    output logic [RhSlots-1:0] front_take_o,
    output logic [RhSlots-1:0] gather_take_o,

    output logic            extract_cmd_valid_o,
    input  logic            extract_cmd_ready_i,
    output rh_extract_cmd_t extract_cmd_o,

    output logic           rungen_cmd_valid_o,
    input  logic           rungen_cmd_ready_i,
    output rh_rungen_cmd_t rungen_cmd_o,

    output logic           gather_cmd_valid_o,
    input  logic           gather_cmd_ready_i,
    output rh_gather_cmd_t gather_cmd_o
);

  logic extract_valid_q;
  logic rungen_valid_q;
  logic gather_valid_q;
  rh_extract_cmd_t extract_cmd_q;
  rh_rungen_cmd_t rungen_cmd_q;
  rh_gather_cmd_t gather_cmd_q;

  logic [RhSlots-1:0] front_oldest;
  logic [RhSlots-1:0] gather_oldest;
  logic [RhSlotW-1:0] front_pick;
  logic [RhSlotW-1:0] gather_pick;
  logic front_load;
  logic gather_load;

  function automatic logic [RhSlots-1:0] oldest_of(logic [RhSlots-1:0] requests,
                                                   logic [RhSlots-1:0][RhSlots-1:0] older);
    logic [RhSlots-1:0] result;
    for (int unsigned s = 0; s < RhSlots; s++) begin
      logic has_older;
      has_older = 1'b0;
      for (int unsigned j = 0; j < RhSlots; j++) begin
        if (requests[j] && older[j][s]) begin
          has_older = 1'b1;
        end
      end
      result[s] = requests[s] && !has_older;
    end
    return result;
  endfunction

  function automatic logic [RhSlotW-1:0] index_of(logic [RhSlots-1:0] one_hot);
    logic [RhSlotW-1:0] index;
    index = '0;
    for (int unsigned s = 0; s < RhSlots; s++) begin
      if (one_hot[s]) begin
        index = RhSlotW'(s);
      end
    end
    return index;
  endfunction

  // front phase in acceptance order
  assign front_oldest = oldest_of(front_req_i & ~dead_i, older_i);
  assign front_pick = index_of(front_oldest);
  assign front_load = |front_oldest && !extract_valid_q && !rungen_valid_q;
  assign front_take_o = front_load ? front_oldest : '0;

  // gather, oldest first
  assign gather_oldest = oldest_of(gather_req_i & ~dead_i, older_i);
  assign gather_pick = index_of(gather_oldest);
  assign gather_load = |gather_oldest && !gather_valid_q;
  assign gather_take_o = gather_load ? gather_oldest : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extract_valid_q <= 1'b0;
      rungen_valid_q  <= 1'b0;
      gather_valid_q  <= 1'b0;
      extract_cmd_q   <= '0;
      rungen_cmd_q    <= '0;
      gather_cmd_q    <= '0;
    end else begin
      if (extract_cmd_ready_i || dead_i[extract_cmd_q.slot]) begin
        extract_valid_q <= 1'b0;
      end
      if (rungen_cmd_ready_i || dead_i[rungen_cmd_q.slot]) begin
        rungen_valid_q <= 1'b0;
      end
      if (gather_cmd_ready_i || dead_i[gather_cmd_q.slot]) begin
        gather_valid_q <= 1'b0;
      end
      if (front_load) begin
        extract_valid_q <= 1'b1;
        rungen_valid_q  <= 1'b1;
        extract_cmd_q   <= extract_cmd_i[front_pick];
        rungen_cmd_q    <= rungen_cmd_i[front_pick];
      end
      if (gather_load) begin
        gather_valid_q <= 1'b1;
        gather_cmd_q   <= gather_cmd_i[gather_pick];
      end
    end
  end

  // a killed slot withdraws its waiting command
  assign extract_cmd_valid_o = extract_valid_q && !dead_i[extract_cmd_q.slot];
  assign rungen_cmd_valid_o = rungen_valid_q && !dead_i[rungen_cmd_q.slot];
  assign gather_cmd_valid_o = gather_valid_q && !dead_i[gather_cmd_q.slot];
  assign extract_cmd_o = extract_cmd_q;
  assign rungen_cmd_o = rungen_cmd_q;
  assign gather_cmd_o = gather_cmd_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(front_take_o))
  else $error("rh_jobseq_dispatch: two jobs enter the front");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gather_take_o))
  else $error("rh_jobseq_dispatch: two gather commands at once");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    extract_cmd_valid_o && !extract_cmd_ready_i |=> extract_valid_q && $stable(
      extract_cmd_q
  ))
  else $error("rh_jobseq_dispatch: extract command changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rungen_cmd_valid_o && !rungen_cmd_ready_i |=> rungen_valid_q && $stable(
      rungen_cmd_q
  ))
  else $error("rh_jobseq_dispatch: run generation command changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_cmd_valid_o && !gather_cmd_ready_i |=> gather_valid_q && $stable(
      gather_cmd_q
  ))
  else $error("rh_jobseq_dispatch: gather command changed while stalled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
