module rh_jobseq_report
  import rh_pkg::*;
#(
    parameter int unsigned Faults = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               extract_rpt_valid_i,
    input rh_extract_report_t extract_rpt_i,
    input logic               rungen_rpt_valid_i,
    input rh_report_t         rungen_rpt_i,
    input logic               fetch_rpt_valid_i,
    input rh_report_t         fetch_rpt_i,
    input logic               write_rpt_valid_i,
    input rh_report_t         write_rpt_i,
    input logic               gather_rpt_valid_i,
    input rh_report_t         gather_rpt_i,
    input logic               check_rpt_valid_i,
    input rh_extract_report_t check_rpt_i,

    input logic [Faults-1:0]              fault_valid_i,
    input logic [Faults-1:0][RhSlotW-1:0] fault_slot_i,
    input logic [Faults-1:0][        3:0] fault_unit_i,

    output logic               extract_valid_o,
    output rh_extract_report_t extract_o,
    output logic               rungen_valid_o,
    output rh_report_t         rungen_o,
    output logic               fetch_valid_o,
    output rh_report_t         fetch_o,
    output logic               write_valid_o,
    output rh_report_t         write_o,
    output logic               gather_valid_o,
    output rh_report_t         gather_o,
    output logic               check_valid_o,
    output rh_extract_report_t check_o,

    output logic [RhSlots-1:0]       error_hit_o,
    output logic [RhSlots-1:0][ 7:0] error_status_o,
    output logic [RhSlots-1:0][23:0] error_detail_o,
    output logic [RhSlots-1:0]       fault_hit_o,
    output logic [RhSlots-1:0][23:0] fault_detail_o
);

  logic extract_valid_q;
  rh_extract_report_t extract_q;
  logic rungen_valid_q;
  rh_report_t rungen_q;
  logic fetch_valid_q;
  rh_report_t fetch_q;
  logic write_valid_q;
  rh_report_t write_q;
  logic gather_valid_q;
  rh_report_t gather_q;
  logic check_valid_q;
  rh_extract_report_t check_q;
  logic [Faults-1:0] fault_valid_q;
  logic [Faults-1:0][RhSlotW-1:0] fault_slot_q;
  logic [Faults-1:0][3:0] fault_unit_q;

  // report stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extract_valid_q <= 1'b0;
      extract_q       <= '0;
      rungen_valid_q  <= 1'b0;
      rungen_q        <= '0;
      fetch_valid_q   <= 1'b0;
      fetch_q         <= '0;
      write_valid_q   <= 1'b0;
      write_q         <= '0;
      gather_valid_q  <= 1'b0;
      gather_q        <= '0;
      check_valid_q   <= 1'b0;
      check_q         <= '0;
      fault_valid_q   <= '0;
      fault_slot_q    <= '0;
      fault_unit_q    <= '0;
    end else begin
      extract_valid_q <= extract_rpt_valid_i;
      extract_q       <= extract_rpt_i;
      rungen_valid_q  <= rungen_rpt_valid_i;
      rungen_q        <= rungen_rpt_i;
      fetch_valid_q   <= fetch_rpt_valid_i;
      fetch_q         <= fetch_rpt_i;
      write_valid_q   <= write_rpt_valid_i;
      write_q         <= write_rpt_i;
      gather_valid_q  <= gather_rpt_valid_i;
      gather_q        <= gather_rpt_i;
      check_valid_q   <= check_rpt_valid_i;
      check_q         <= check_rpt_i;
      fault_valid_q   <= fault_valid_i;
      fault_slot_q    <= fault_slot_i;
      fault_unit_q    <= fault_unit_i;
    end
  end

  assign extract_valid_o = extract_valid_q;
  assign extract_o       = extract_q;
  assign rungen_valid_o  = rungen_valid_q;
  assign rungen_o        = rungen_q;
  assign fetch_valid_o   = fetch_valid_q;
  assign fetch_o         = fetch_q;
  assign write_valid_o   = write_valid_q;
  assign write_o         = write_q;
  assign gather_valid_o  = gather_valid_q;
  assign gather_o        = gather_q;
  assign check_valid_o   = check_valid_q;
  assign check_o         = check_q;

  // report errors, in rising precedence
  localparam int unsigned Reports = 6;

  typedef struct packed {
    logic               raised;
    logic [RhSlotW-1:0] slot;
    logic [7:0]         status;
    logic [23:0]        detail;
  } unit_error_t;

  function automatic unit_error_t unit_error(logic valid, logic [RhSlotW-1:0] slot,
                                             logic [7:0] status, logic [23:0] detail);
    return '{raised: valid && status != StatusOk, slot: slot, status: status, detail: detail};
  endfunction

  unit_error_t [Reports-1:0] errors;

  // a failed check is a result, not an error
  assign errors[0] = unit_error(
      check_valid_q && check_q.status != StatusCheckError,
      check_q.slot,
      check_q.status,
      check_q.detail
  );
  assign errors[1] = unit_error(gather_valid_q, gather_q.slot, gather_q.status, gather_q.detail);
  assign errors[2] = unit_error(write_valid_q, write_q.slot, write_q.status, write_q.detail);
  assign errors[3] = unit_error(fetch_valid_q, fetch_q.slot, fetch_q.status, fetch_q.detail);
  assign errors[4] = unit_error(rungen_valid_q, rungen_q.slot, rungen_q.status, rungen_q.detail);
  assign errors[5] = unit_error(
      extract_valid_q, extract_q.slot, extract_q.status, extract_q.detail
  );

  // errors by slot, a window fault above every report
  always_comb begin
    for (int unsigned s = 0; s < RhSlots; s++) begin
      logic [RhSlotW-1:0] slot;
      slot = RhSlotW'(s);
      error_hit_o[s] = 1'b0;
      error_status_o[s] = StatusBusError;
      error_detail_o[s] = '0;
      fault_hit_o[s] = 1'b0;
      fault_detail_o[s] = '0;
      for (int unsigned r = 0; r < Reports; r++) begin
        if (errors[r].raised && errors[r].slot == slot) begin
          error_hit_o[s] = 1'b1;
          error_status_o[s] = errors[r].status;
          error_detail_o[s] = errors[r].detail;
        end
      end
      for (int f = Faults - 1; f >= 0; f--) begin
        if (fault_valid_q[f] && fault_slot_q[f] == slot) begin
          fault_hit_o[s] = 1'b1;
          fault_detail_o[s] = {18'd0, fault_unit_q[f], 2'd0};
        end
      end
      if (fault_hit_o[s]) begin
        error_hit_o[s] = 1'b1;
        error_status_o[s] = StatusWindowFault;
        error_detail_o[s] = fault_detail_o[s];
      end
    end
  end

endmodule
