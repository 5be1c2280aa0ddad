module rh_extract_beat
  import rh_pkg::*;
  import rh_extract_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              burst_valid_i,
    output logic              burst_ready_o,
    input  rh_extract_burst_t burst_i,
    output logic              burst_idle_o,

    input logic                               rd_rsp_valid_i,
    input rh_rd_rsp_t                         rd_rsp_i,
    input logic       [rh_beat_bits(Cfg)-1:0] rd_data_i,

    output logic               fail_valid_o,
    output logic [RhSlotW-1:0] fail_slot_o,
    output logic [        1:0] fail_resp_o,

    output logic               done_valid_o,
    output logic [RhSlotW-1:0] done_slot_o,

    output logic                                     beat_valid_o,
    input  logic                                     beat_ready_i,
    output rh_extract_beat_t                         beat_o,
    output logic             [rh_beat_bits(Cfg)-1:0] beat_data_o
);

  localparam int unsigned BeatBits = rh_beat_bits(Cfg);
  localparam int unsigned BeatBytes = rh_beat_bytes(Cfg);
  localparam int unsigned BufferBeats = RhxBufferBytes / BeatBytes;
  localparam int unsigned BurstDepth = BufferBeats;

  typedef struct packed {
    rh_extract_beat_t    flags;
    logic [BeatBits-1:0] data;
  } entry_t;

  logic                                          rsp_valid_q;
  rh_rd_rsp_t                                    rsp_q;
  logic              [             BeatBits-1:0] data_q;
  logic                                          inside_q;
  logic                                          head_valid;
  rh_extract_burst_t                             head;
  logic                                          head_pop;
  logic              [ $clog2(BurstDepth+1)-1:0] bursts;
  logic                                          last_beat;
  logic                                          marker;
  logic                                          push;
  logic                                          push_ready;
  entry_t                                        push_entry;
  entry_t                                        out_entry;
  logic              [$clog2(BufferBeats+1)-1:0] buffered;

  // bursts in request order, as many as the read data buffer can hold
  rh_fifo_ram #(
      .T    (rh_extract_burst_t),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_valid_i),
      .in_ready_o (burst_ready_o),
      .in_data_i  (burst_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (bursts)
  );

  assign burst_idle_o = bursts == '0;

  // response register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      inside_q    <= 1'b0;
    end else begin
      rsp_valid_q <= rd_rsp_valid_i;
      if (rsp_valid_q) begin
        inside_q <= !last_beat;
      end
    end
  end

  // read only behind rsp_valid_q, so they load without an enable
  always_ff @(posedge clk_i) begin
    rsp_q  <= rd_rsp_i;
    data_q <= rd_data_i;
  end

  // tag each beat with its burst
  assign last_beat = rsp_q.last;
  assign marker = !rsp_valid_q && head_valid && head.marker;
  assign push = rsp_valid_q || marker;
  assign head_pop = (rsp_valid_q && last_beat) || marker;

  always_comb begin
    push_entry                = '0;
    push_entry.data           = data_q;
    push_entry.flags.has_beat = rsp_valid_q;
    push_entry.flags.job_end  = head.job_end && (marker || last_beat);
    push_entry.flags.error    = rsp_valid_q && rsp_q.resp != AxiRespOkay;
    push_entry.flags.resp     = rsp_valid_q ? rsp_q.resp : AxiRespOkay;
    push_entry.flags.step     = inside_q ? RhxStepNext : head.step;
  end

  assign fail_valid_o = rsp_valid_q && rsp_q.resp != AxiRespOkay;
  assign fail_slot_o  = head.slot;
  assign fail_resp_o  = rsp_q.resp;

  assign done_valid_o = rsp_valid_q && last_beat;
  assign done_slot_o  = head.slot;

  // read data buffer, room reserved by the request generator
  rh_fifo_ram #(
      .T    (entry_t),
      .Depth(BufferBeats)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_entry),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (out_entry),
      .count_o    (buffered)
  );

  assign beat_o      = out_entry.flags;
  assign beat_data_o = out_entry.data;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready && 32'(buffered) < BufferBeats)
  else $error("rh_extract_beat: read data without room");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_q |-> head_valid && !head.marker)
  else $error("rh_extract_beat: read data without a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_q |-> rsp_q.tag == '0)
  else $error("rh_extract_beat: unknown read tag");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
