module rh_rungen_store
  import rh_pkg::*;
#(
    parameter type         rec_t        = logic,
    parameter int unsigned KeyBytes     = 40,
    parameter int unsigned Bytes        = RhHalfBytes,
    parameter bit          OnePort      = 1'b0,
    parameter int unsigned GranuleAddrW = $clog2(Bytes / RhGranuleBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    write_i,
    input logic [GranuleAddrW-1:0] write_granule_i,
    input logic [             1:0] write_code_i,
    input rec_t                    write_rec_i,

    input  logic                    read_i,
    input  logic [GranuleAddrW-1:0] read_granule_i,
    input  logic [             1:0] read_code_i,
    output rec_t                    read_rec_o
);

  localparam int unsigned GranuleW = 128;
  localparam int unsigned Banks = 4;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned Granules = Bytes / RhGranuleBytes;
  localparam int unsigned Rows = Granules / Banks;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned RecGranules = (KeyBytes + 8) / 16;
  // a bank below this size fits no register file within 1.25 times its bits
  localparam int unsigned MacroMinBits = 4096;

  if (Granules != 1 << GranuleAddrW || Rows < 2) begin : gen_bad_size
    $error("rh_rungen_store needs a power-of-two size of at least 128 bytes");
  end

  logic [RecGranules*GranuleW-1:0]               write_image;
  logic [               BankW-1:0]               read_rotate_q;
  logic [                     1:0]               read_code_q;
  logic [               Banks-1:0][GranuleW-1:0] bank_rdata;
  logic [RecGranules*GranuleW-1:0]               read_image;

  rh_rungen_pack #(
      .rec_t   (rec_t),
      .KeyBytes(KeyBytes)
  ) u_pack (
      .rec_i     (write_rec_i),
      .rec_code_i(write_code_i),
      .image_o   (write_image)
  );

  // granule j of a record sits in bank (first + j) mod 4, and addresses wrap at the end
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    logic [   BankW-1:0] write_part;
    logic [   BankW-1:0] read_part;
    logic [    RowW-1:0] write_row;
    logic [    RowW-1:0] read_row;
    logic                bank_write;
    logic [GranuleW-1:0] bank_wdata;

    assign write_part = BankW'(bank) - write_granule_i[BankW-1:0];
    assign read_part  = BankW'(bank) - read_granule_i[BankW-1:0];
    assign write_row  = RowW'((write_granule_i + GranuleAddrW'(write_part)) >> BankW);
    assign read_row   = RowW'((read_granule_i + GranuleAddrW'(read_part)) >> BankW);

    always_comb begin
      bank_write = 1'b0;
      bank_wdata = '0;
      for (int unsigned part = 0; part < RecGranules; part++) begin
        if (write_part == BankW'(part) && part <= 32'(write_code_i)) begin
          bank_write = write_i;
          bank_wdata = write_image[part*GranuleW+:GranuleW];
        end
      end
    end

    // a store that is only filled or only drained at a time uses one port
    if (OnePort) begin : gen_one_port
      rh_ram_1p #(
          .Width(GranuleW),
          .Depth(Rows)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (bank_write || read_i),
          .we_i   (bank_write),
          .addr_i (bank_write ? write_row : read_row),
          .wdata_i(bank_wdata),
          .rdata_o(bank_rdata[bank])
      );
    end else if (Rows * GranuleW < MacroMinBits) begin : gen_rows
      rh_rungen_bank #(
          .Width(GranuleW),
          .Depth(Rows)
      ) u_bank (
          .clk_i  (clk_i),
          .we_i   (bank_write),
          .waddr_i(write_row),
          .wdata_i(bank_wdata),
          .re_i   (read_i),
          .raddr_i(read_row),
          .rdata_o(bank_rdata[bank])
      );
    end else begin : gen_two_port
      rh_ram_1r1w #(
          .Width(GranuleW),
          .Depth(Rows)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (bank_write),
          .waddr_i(write_row),
          .wdata_i(bank_wdata),
          .re_i   (read_i),
          .raddr_i(read_row),
          .rdata_o(bank_rdata[bank])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_rotate_q <= '0;
      read_code_q   <= '0;
    end else if (read_i) begin
      read_rotate_q <= read_granule_i[BankW-1:0];
      read_code_q   <= read_code_i;
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < RecGranules; part++) begin
      read_image[part*GranuleW+:GranuleW] = bank_rdata[BankW'(read_rotate_q+BankW'(part))];
    end
  end

  rh_rungen_unpack #(
      .rec_t   (rec_t),
      .KeyBytes(KeyBytes)
  ) u_unpack (
      .image_i   (read_image),
      .rec_code_i(read_code_q),
      .rec_o     (read_rec_o)
  );

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  if (OnePort) begin : gen_port_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_i && read_i))
    else $error("rh_rungen_store: write and read in one cycle on a one-port store");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
