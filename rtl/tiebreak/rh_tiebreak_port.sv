module rh_tiebreak_port
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned Cands = 8,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned BeatBits = Cfg.lanes * 128,
    localparam int unsigned GranuleW = Cfg.lanes > 1 ? $clog2(Cfg.lanes) : 1,
    localparam int unsigned KeyBytes = 8 * ((Cfg.max_key + 7) / 8)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [Cands-1:0]                            cand_valid_i,
    input logic        [Cands-1:0][RhNodeW-1:0]               cand_node_i,
    input rh_row_req_t [Cands-1:0]                            cand_row_i,
    input logic        [Cands-1:0][        1:0][GranuleW-1:0] cand_granule_i,

    output logic                       row_req_valid_o,
    output rh_row_req_t                row_req_o,
    input  logic                       row_gnt_i,
    input  logic        [BeatBits-1:0] row_data_i,

    output logic        [Cands-1:0]                    gnt_o,
    output logic        [Cands-1:0]                    arrive_o,
    output rh_row_req_t                                arrive_row_o,
    output logic        [      1:0][KeyBytes-1:0][7:0] arrive_key_o
);

  localparam int unsigned Chunks = (KeyBytes + 15) / 16;

  // the read of the highest tree level, the first candidate among equals
  logic [Cands-1:0] pick;

  always_comb begin
    for (int k = 0; k < Cands; k++) begin
      pick[k] = cand_valid_i[k];
      for (int l = 0; l < Cands; l++) begin
        if (l < k && cand_valid_i[l] && cand_node_i[l] <= cand_node_i[k]) begin
          pick[k] = 1'b0;
        end
        if (l > k && cand_valid_i[l] && cand_node_i[l] < cand_node_i[k]) begin
          pick[k] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    row_req_o = '0;
    for (int k = 0; k < Cands; k++) begin
      row_req_o = row_req_o | ({$bits(rh_row_req_t) {pick[k]}} & cand_row_i[k]);
    end
  end

  assign row_req_valid_o = |cand_valid_i;
  assign gnt_o           = row_gnt_i ? pick : '0;

  // reads in flight
  typedef struct packed {
    logic [Cands-1:0]         arrive;
    rh_row_req_t              row;
    logic [1:0][GranuleW-1:0] granule;
  } flight_t;

  flight_t [RhRowLatency-1:0] flight_q;
  flight_t                    launch;

  always_comb begin
    launch.arrive  = gnt_o;
    launch.row     = row_req_o;
    launch.granule = '0;
    for (int k = 0; k < Cands; k++) begin
      launch.granule = launch.granule | ({2 * GranuleW{pick[k]}} & cand_granule_i[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q[0] <= launch;
      for (int d = 1; d < RhRowLatency; d++) begin
        flight_q[d] <= flight_q[d-1];
      end
    end
  end

  assign arrive_o     = flight_q[RhRowLatency-1].arrive;
  assign arrive_row_o = flight_q[RhRowLatency-1].row;

  // records start on 16-byte granules, so the row turns by whole granules
  logic [Lanes-1:0][127:0] granules;

  assign granules = row_data_i;

  for (genvar m = 0; m < 2; m++) begin : gen_member
    logic [GranuleW-1:0] first;

    assign first = flight_q[RhRowLatency-1].granule[m];

    for (genvar k = 0; k < Chunks; k++) begin : gen_chunk
      localparam int unsigned Bytes = KeyBytes - 16 * k < 16 ? KeyBytes - 16 * k : 16;
      logic [GranuleW+1:0] sum;
      logic [GranuleW-1:0] source;
      logic [ 8*Bytes-1:0] chunk;

      // a key spans at most two rows, so the granule index wraps at most once
      assign sum = (GranuleW + 2)'(first) + (GranuleW + 2)'(k);
      assign source = GranuleW'(sum >= (GranuleW + 2)'(Lanes) ? sum - (GranuleW + 2)'(Lanes) : sum);
      assign chunk = granules[source][8*Bytes-1:0];

      for (genvar b = 0; b < Bytes; b++) begin : gen_byte
        assign arrive_key_o[m][16*k+b] = chunk[8*b+:8];
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      pick
  ) && (|pick == |cand_valid_i))
  else $error("rh_tiebreak_port: pick is not one candidate");

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_gnt_i |-> row_req_valid_o)
  else $error("rh_tiebreak_port: grant without a request");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
