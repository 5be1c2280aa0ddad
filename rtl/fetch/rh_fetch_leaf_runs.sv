module rh_fetch_leaf_runs
  import rh_pkg::*;
#(
    parameter rh_cfg_t Cfg = RhCfgDefault,
    parameter int unsigned GroupW = 2,
    parameter int unsigned RunDepth = 4,
    parameter type run_t = logic,
    parameter type run_close_t = logic,
    parameter type dq_entry_t = logic,
    localparam int unsigned RunIdxW = $clog2(RunDepth),
    localparam int unsigned RowPtrW = $clog2(rh_buf_rows(Cfg)) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [RhSlots-1:0] killed_i,

    // new run from the head of the descriptor queue
    input  logic                    start_i,
    // the burst address of the descriptor is the request side's
    // verilator lint_off UNUSEDSIGNAL
    input  dq_entry_t               start_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [RowPtrW-1:0] start_row_i,
    output logic                    full_o,
    output logic      [RunIdxW-1:0] wr_idx_o,

    // request side
    input logic               iss_active_i,
    input logic [RunIdxW-1:0] iss_entry_i,
    input logic               issue_i,
    input logic               iss_end_i,
    input logic [RowPtrW-1:0] iss_end_row_i,

    // receive side
    input  logic                     beat_valid_i,
    input  logic                     beat_last_i,
    input  logic                     close_i,
    input  run_close_t               close_data_i,
    output logic                     rx_valid_o,
    output logic       [RunIdxW-1:0] rx_entry_o,

    // output and free sides
    input  logic               out_next_i,
    output logic               out_valid_o,
    output logic [RunIdxW-1:0] out_idx_o,
    input  logic               free_last_i,
    output logic               head_valid_o,
    output logic [RunIdxW-1:0] head_idx_o,
    output logic               head_advance_o,

    output run_t [RunDepth-1:0] runs_o,
    output logic [RunDepth-1:0] killed_o,
    output logic [RunDepth-1:0] dead_o,
    output logic [ RhSlots-1:0] holds_slot_o
);

  localparam int unsigned LaneLog2 = $clog2(Cfg.lanes);
  localparam int unsigned RunPtrW = RunIdxW + 1;
  localparam int unsigned InflightW = $clog2(RhRdBursts + 1);

  // fields written once per run, when it starts
  typedef struct packed {
    logic [RhSlotW-1:0]  slot;
    logic [GroupW-1:0]   group;
    logic [1:0]          rec_code;
    logic [LaneLog2-1:0] tail;
    logic                empty;
  } run_fixed_t;

  typedef struct packed {
    logic                 issued_all;
    logic                 closed;
    logic                 free_done;
    logic [InflightW-1:0] bursts;
    logic [RowPtrW-1:0]   end_row;
  } run_state_t;

  run_t       [RunDepth-1:0] ri_q;
  run_fixed_t [RunDepth-1:0] run_fixed_q;
  run_close_t [RunDepth-1:0] run_close_q;
  run_state_t [RunDepth-1:0] run_state_q;
  logic       [RunDepth-1:0] fixed_write;
  logic       [RunDepth-1:0] close_write;

  always_comb begin
    for (int unsigned e = 0; e < RunDepth; e++) begin
      ri_q[e] = '{
          slot: run_fixed_q[e].slot,
          group: run_fixed_q[e].group,
          rec_code: run_fixed_q[e].rec_code,
          tail: run_fixed_q[e].tail,
          empty: run_fixed_q[e].empty,
          issued_all: run_state_q[e].issued_all,
          closed: run_state_q[e].closed,
          free_done: run_state_q[e].free_done,
          bursts: run_state_q[e].bursts,
          end_seq: run_close_q[e].end_seq,
          end_lane: run_close_q[e].end_lane,
          rq_end: run_close_q[e].rq_end,
          end_row: run_state_q[e].end_row
      };
    end
  end

  assign runs_o = ri_q;

  // ring pointers
  logic [RunPtrW-1:0] ri_wr_q;
  logic [RunPtrW-1:0] ri_rx_q;
  logic [RunPtrW-1:0] ri_out_q;
  logic [RunPtrW-1:0] ri_free_q;

  assign full_o       = (ri_wr_q - ri_free_q) == RunPtrW'(RunDepth);
  assign wr_idx_o     = ri_wr_q[RunIdxW-1:0];
  assign out_valid_o  = ri_out_q != ri_wr_q;
  assign out_idx_o    = ri_out_q[RunIdxW-1:0];
  assign head_valid_o = ri_free_q != ri_wr_q;
  assign head_idx_o   = ri_free_q[RunIdxW-1:0];

  function automatic logic ri_live(logic [RunPtrW-1:0] ptr, logic [RunPtrW-1:0] wr,
                                   logic [RunPtrW-1:0] free);
    return (ptr - free) < (wr - free);
  endfunction

  // A run of a killed slot is marked dead and keeps the mark after the slot is reused, because it
  // leaves the ring only behind older runs of this leaf, which may belong to another job.
  logic [RunDepth-1:0] dead_q;
  logic [RunDepth-1:0] entry_killed;

  always_comb begin
    for (int unsigned e = 0; e < RunDepth; e++) begin
      entry_killed[e] = dead_q[e] || killed_i[ri_q[e].slot];
    end
  end

  assign killed_o = entry_killed;
  assign dead_o   = dead_q;

  // the oldest live run not yet closed takes the beats
  logic               rx_valid;
  logic [RunPtrW-1:0] rx_ptr;
  logic [RunIdxW-1:0] rx_entry;

  always_comb begin
    rx_valid = 1'b0;
    rx_ptr   = ri_rx_q;
    for (int k = RunDepth - 1; k >= 0; k--) begin
      logic [RunPtrW-1:0] ptr;
      ptr = ri_rx_q + RunPtrW'(k);
      if (ri_live(ptr, ri_wr_q, ri_free_q) && !ri_q[ptr[RunIdxW-1:0]].closed) begin
        rx_valid = 1'b1;
        rx_ptr   = ptr;
      end
    end
    rx_entry = rx_ptr[RunIdxW-1:0];
  end

  assign rx_valid_o = rx_valid;
  assign rx_entry_o = rx_entry;

  // head of the ring
  // verilator lint_off UNUSEDSIGNAL
  run_t head_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic head_killed;

  assign head_entry = ri_q[ri_free_q[RunIdxW-1:0]];
  assign head_killed = entry_killed[ri_free_q[RunIdxW-1:0]];
  assign head_advance_o = head_valid_o && ri_free_q != ri_out_q
                          && (head_entry.empty || head_entry.free_done
                              || head_killed && head_entry.closed);

  // fixed and closing fields, written in place
  for (genvar e = 0; e < RunDepth; e++) begin : gen_run
    assign fixed_write[e] = start_i && ri_wr_q[RunIdxW-1:0] == RunIdxW'(e);
    assign close_write[e] = close_i && rx_entry == RunIdxW'(e);

    rh_gated_reg #(
        .T(run_fixed_t)
    ) u_fixed (
        .clk_i(clk_i),
        .enable_i(fixed_write[e]),
        .data_i(
        '{
            slot: start_desc_i.slot,
            group: start_desc_i.group,
            rec_code: start_desc_i.rec_code,
            tail: start_desc_i.tail,
            empty: start_desc_i.beats == '0
        }
        ),
        .data_o(run_fixed_q[e])
    );

    rh_gated_reg #(
        .T(run_close_t)
    ) u_close (
        .clk_i   (clk_i),
        .enable_i(close_write[e]),
        .data_i  (close_data_i),
        .data_o  (run_close_q[e])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_state_q <= '0;
      ri_wr_q     <= '0;
      ri_rx_q     <= '0;
      ri_out_q    <= '0;
      ri_free_q   <= '0;
      dead_q      <= '0;
    end else begin
      // burst counts per run
      for (int unsigned e = 0; e < RunDepth; e++) begin
        run_state_q[e].bursts <= run_state_q[e].bursts
                          + InflightW'(issue_i && iss_entry_i == RunIdxW'(e))
                          - InflightW'(beat_valid_i && beat_last_i && rx_entry == RunIdxW'(e));
      end

      dead_q <= dead_q | entry_killed;

      // new run
      if (start_i) begin
        dead_q[ri_wr_q[RunIdxW-1:0]] <= 1'b0;
        run_state_q[ri_wr_q[RunIdxW-1:0]] <= '{
            issued_all: start_desc_i.beats == '0,
            closed: start_desc_i.beats == '0,
            free_done: 1'b0,
            bursts: '0,
            end_row: start_row_i
        };
        ri_wr_q <= ri_wr_q + 1'b1;
      end

      // last burst issued, or the run stopped by a kill
      if (iss_end_i) begin
        run_state_q[iss_entry_i].issued_all <= 1'b1;
        run_state_q[iss_entry_i].end_row    <= iss_end_row_i;
      end

      // receive side
      if (close_i) begin
        run_state_q[rx_entry].closed <= 1'b1;
      end
      if (!rx_valid) begin
        ri_rx_q <= ri_wr_q;
      end else if (close_i) begin
        ri_rx_q <= rx_ptr + 1'b1;
      end else begin
        ri_rx_q <= rx_ptr;
      end

      // output side
      if (out_next_i) begin
        ri_out_q <= ri_out_q + 1'b1;
      end

      // free side
      if (free_last_i) begin
        run_state_q[ri_free_q[RunIdxW-1:0]].free_done <= 1'b1;
      end
      if (head_advance_o) begin
        ri_free_q <= ri_free_q + 1'b1;
      end
    end
  end

  // Slots held. A dead run stops holding its slot once it issues nothing more, wherever it sits in
  // the ring. Its bursts still in flight keep the run open, not the slot.
  logic [RunDepth-1:0] entry_live;
  logic [RunDepth-1:0] entry_released;

  always_comb begin
    for (int unsigned e = 0; e < RunDepth; e++) begin
      entry_live[e] = RunPtrW'(RunIdxW'(e) - ri_free_q[RunIdxW-1:0]) < ri_wr_q - ri_free_q;
      entry_released[e] = dead_q[e] && !(iss_active_i && iss_entry_i == RunIdxW'(e));
    end
  end

  always_comb begin
    holds_slot_o = '0;
    for (int unsigned e = 0; e < RunDepth; e++) begin
      if (entry_live[e] && !entry_released[e]) begin
        holds_slot_o[ri_q[e].slot] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // reset in the assertions reads as a synchronous use of an asynchronous net
  // verilator lint_off SYNCASYNCNET

  // a run that released its slot keeps it released until it leaves the ring
  for (genvar e = 0; e < RunDepth; e++) begin : gen_released
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_live[e] && entry_released[e] |=> !entry_live[e] || entry_released[e])
    else $error("rh_fetch_leaf_runs: run %0d holds its slot again", e);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
