module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int Words = 256;

  logic [255:0] storage[Words];

  // An unknown enable or address makes the words it could reach unknown, so that a four-state
  // simulator never reads a known value that the macro would not hold. A write or an idle cycle
  // leaves rd_out as the last read left it.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= storage[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && !$isunknown(addr_in)) begin
      if (we_in !== 1'b0) begin
        storage[addr_in] <= {256{1'bx}};
      end
      if (we_in !== 1'b1) begin
        rd_out <= {256{1'bx}};
      end
    end else if (ce_in !== 1'b0) begin
      for (int word = 0; word < Words; word++) begin
        storage[word] <= {256{1'bx}};
      end
      rd_out <= {256{1'bx}};
    end
  end

endmodule
