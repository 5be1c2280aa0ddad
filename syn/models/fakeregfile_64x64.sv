module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int Words = 64;

  logic [63:0] storage[Words];

  // An unknown enable or address makes the words it could reach unknown, so that a four-state
  // simulator never reads a known value that the macro would not hold.
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && !$isunknown(waddr_in)) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < Words; word++) begin
        storage[word] <= (storage[word] & ~wmask_in) | ({64{1'bx}} & wmask_in);
      end
    end
  end

  // The read port keeps its last word until the next read. The platform's own model loses it
  // instead, and RH_MACRO_READ_LOST inverts it in every cycle without a read, so that a test
  // catches a unit that uses read data later than the cycle after the read.
`ifdef RH_MACRO_READ_LOST
  localparam bit ReadLost = 1'b1;
`else
  localparam bit ReadLost = 1'b0;
`endif

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= storage[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end else if (ReadLost) begin
      rdata_out <= ~rdata_out;
    end
  end

endmodule
