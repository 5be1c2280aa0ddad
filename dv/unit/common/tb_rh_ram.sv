module tb_rh_ram;

  typedef enum int unsigned {
    KindTwoPort,
    KindOnePort
  } kind_e;

  typedef struct packed {
    kind_e       kind;
    int unsigned width;
    int unsigned depth;
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned depth_tiles;
    int unsigned width_tiles;
  } shape_t;

  localparam int unsigned Cases = 32;
  localparam int unsigned MaxWidth = 512;
  localparam int unsigned MinRandomCycles = 2000;
  localparam int unsigned WatchdogCycles = 40000;

  // Expected picks, worked out by hand from the macro sizes. A zero macro depth means flops. Cases
  // 28 and the default sit just outside and just inside the 1.25 rule (1.26 and 1.23). Cases 9 and
  // 28 are past 4,096 bits, so they take the fewest macro bits although no macro fits within 1.25
  // (1.78 and 1.26), and cases 29 and 30 stay in flops below that size (1.28 and 1.51).
  function automatic shape_t case_shape(int unsigned index);
    case (index)
      0: return '{KindTwoPort, 64, 128, 128, 64, 1, 1};
      1: return '{KindTwoPort, 128, 256, 128, 64, 2, 2};
      2: return '{KindTwoPort, 512, 512, 128, 64, 4, 8};
      3: return '{KindTwoPort, 64, 64, 64, 64, 1, 1};
      4: return '{KindTwoPort, 64, 192, 64, 64, 3, 1};
      5: return '{KindTwoPort, 46, 32, 32, 46, 1, 1};
      6: return '{KindTwoPort, 130, 200, 32, 46, 7, 3};
      7: return '{KindTwoPort, 128, 32, 32, 46, 1, 3};
      8: return '{KindTwoPort, 100, 20, 0, 0, 0, 0};
      9: return '{KindTwoPort, 73, 68, 32, 46, 3, 2};
      10: return '{KindOnePort, 256, 64, 64, 256, 1, 1};
      11: return '{KindOnePort, 512, 64, 64, 256, 1, 2};
      12: return '{KindOnePort, 256, 256, 256, 256, 1, 1};
      13: return '{KindOnePort, 128, 1024, 256, 128, 4, 1};
      14: return '{KindOnePort, 64, 256, 256, 64, 1, 1};
      15: return '{KindOnePort, 64, 128, 128, 64, 1, 1};
      16: return '{KindOnePort, 32, 256, 256, 32, 1, 1};
      17: return '{KindOnePort, 34, 256, 256, 34, 1, 1};
      18: return '{KindOnePort, 39, 2048, 2048, 39, 1, 1};
      19: return '{KindOnePort, 8, 1000, 512, 8, 2, 1};
      20: return '{KindOnePort, 46, 64, 32, 46, 2, 1};
      21: return '{KindOnePort, 28, 64, 64, 28, 1, 1};
      22: return '{KindOnePort, 25, 64, 64, 25, 1, 1};
      23: return '{KindOnePort, 22, 64, 64, 22, 1, 1};
      24: return '{KindOnePort, 21, 64, 64, 21, 1, 1};
      25: return '{KindOnePort, 20, 64, 64, 20, 1, 1};
      26: return '{KindOnePort, 60, 300, 64, 20, 5, 3};
      27: return '{KindOnePort, 10, 16, 0, 0, 0, 0};
      28: return '{KindTwoPort, 73, 64, 32, 46, 2, 2};
      29: return '{KindTwoPort, 46, 25, 0, 0, 0, 0};
      30: return '{KindOnePort, 34, 100, 0, 0, 0, 0};
      default: return '{KindOnePort, 8, 830, 512, 8, 2, 1};
    endcase
  endfunction

  function automatic logic [MaxWidth-1:0] random_word();
    logic [MaxWidth-1:0] word;
    for (int unsigned part = 0; part < MaxWidth / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
    return word;
  endfunction

  logic clk = 1'b0;
  int unsigned cycle = 0;
  logic [Cases-1:0] case_done;
  logic [Cases-1:0][31:0] case_errors;
  logic [Cases-1:0][31:0] case_reads;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle == WatchdogCycles) begin
      $fatal(1, "tb_rh_ram: watchdog expired at cycle %0d", cycle);
    end
  end

  for (genvar index = 0; index < Cases; index++) begin : gen_case
    localparam shape_t Shape = case_shape(index);
    localparam int unsigned Width = Shape.width;
    localparam int unsigned Depth = Shape.depth;
    localparam int unsigned AddrW = $clog2(Depth);
    localparam int unsigned FillEnd = Depth;
    localparam int unsigned RandomEnd =
        FillEnd + (4 * Depth > MinRandomCycles ? 4 * Depth : MinRandomCycles);
    localparam int unsigned ReadEnd = RandomEnd + Depth;

    logic        [Width-1:0] model                 [Depth];
    logic        [Width-1:0] expected;
    logic                    expected_valid = 1'b0;
    logic                    we = 1'b0;
    logic                    re = 1'b0;
    logic        [AddrW-1:0] waddr = '0;
    logic        [AddrW-1:0] raddr = '0;
    logic        [Width-1:0] wdata = '0;
    logic        [Width-1:0] rdata;
    int unsigned             step = 0;
    int unsigned             pick_errors = 0;
    int unsigned             data_errors = 0;
    int unsigned             reads = 0;
    logic                    done = 1'b0;

    assign case_done[index]   = done;
    assign case_errors[index] = pick_errors + data_errors;
    assign case_reads[index]  = reads;

    function automatic logic [AddrW-1:0] random_address();
      return AddrW'($urandom_range(Depth - 1));
    endfunction

    // wrapper and its pick
    if (Shape.kind == KindTwoPort) begin : gen_two_port
      rh_ram_1r1w #(
          .Width(Width),
          .Depth(Depth)
      ) u_ram (
          .clk_i  (clk),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata),
          .re_i   (re),
          .raddr_i(raddr),
          .rdata_o(rdata)
      );

      if (Shape.macro_depth != 0) begin : gen_check_macro
        initial begin
          if (!u_ram.UseMacro || u_ram.MacroDepth != Shape.macro_depth ||
              u_ram.MacroWidth != Shape.macro_width ||
              u_ram.DepthTiles != Shape.depth_tiles ||
              u_ram.WidthTiles != Shape.width_tiles) begin
            $display(
                "tb_rh_ram: ERROR case %0d: %0d x %0d picked %0d x %0d macros, %0d x %0d tiles",
                index, Width, Depth, u_ram.MacroDepth, u_ram.MacroWidth, u_ram.DepthTiles,
                u_ram.WidthTiles);
            pick_errors++;
          end
        end
      end else begin : gen_check_flops
        initial begin
          if (u_ram.UseMacro) begin
            $display("tb_rh_ram: ERROR case %0d: %0d x %0d should stay in flops", index, Width,
                     Depth);
            pick_errors++;
          end
        end
      end
    end else begin : gen_one_port
      rh_ram_1p #(
          .Width(Width),
          .Depth(Depth)
      ) u_ram (
          .clk_i  (clk),
          .en_i   (we || re),
          .we_i   (we),
          .addr_i (we ? waddr : raddr),
          .wdata_i(wdata),
          .rdata_o(rdata)
      );

      if (Shape.macro_depth != 0) begin : gen_check_macro
        initial begin
          if (!u_ram.UseMacro || u_ram.MacroDepth != Shape.macro_depth ||
              u_ram.MacroWidth != Shape.macro_width ||
              u_ram.DepthTiles != Shape.depth_tiles ||
              u_ram.WidthTiles != Shape.width_tiles) begin
            $display(
                "tb_rh_ram: ERROR case %0d: %0d x %0d picked %0d x %0d macros, %0d x %0d tiles",
                index, Width, Depth, u_ram.MacroDepth, u_ram.MacroWidth, u_ram.DepthTiles,
                u_ram.WidthTiles);
            pick_errors++;
          end
        end
      end else begin : gen_check_flops
        initial begin
          if (u_ram.UseMacro) begin
            $display("tb_rh_ram: ERROR case %0d: %0d x %0d should stay in flops", index, Width,
                     Depth);
            pick_errors++;
          end
        end
      end
    end

    // Traffic changes on the falling edge. Every address is written first, then random reads
    // and writes (a read and write of one address in a cycle included on the two-port form),
    // then every address is read back. The one-port form never reads and writes in one cycle.
    always @(negedge clk) begin
      if (expected_valid && rdata !== expected) begin
        if (data_errors < 5) begin
          $display("tb_rh_ram: ERROR case %0d: read data %h, expected %h at cycle %0d", index,
                   rdata, expected, cycle);
        end
        data_errors++;
      end

      we    = 1'b0;
      re    = 1'b0;
      wdata = Width'(random_word());
      if (step < FillEnd) begin
        we    = 1'b1;
        waddr = AddrW'(step);
      end else if (step < RandomEnd) begin
        we    = $urandom_range(99) < 50;
        re    = $urandom_range(99) < 60;
        waddr = random_address();
        raddr = $urandom_range(99) < 20 ? waddr : random_address();
        if (Shape.kind == KindOnePort && we && re) begin
          if ($urandom_range(1) == 0) begin
            we = 1'b0;
          end else begin
            re = 1'b0;
          end
        end
      end else if (step < ReadEnd) begin
        re    = 1'b1;
        raddr = AddrW'(step - RandomEnd);
      end

      if (step == ReadEnd) begin
        done = 1'b1;
      end else begin
        step++;
      end
    end

    // reference array, read before write
    always @(posedge clk) begin
      if (re) begin
        expected       <= model[raddr];
        expected_valid <= 1'b1;
        reads++;
      end
      if (we) begin
        model[waddr] <= wdata;
      end
    end
  end

  initial begin
    int unsigned errors;
    wait (case_done == '1);
    @(negedge clk);
    errors = 0;
    for (int unsigned index = 0; index < Cases; index++) begin
      shape_t shape;
      shape = case_shape(index);
      $display("tb_rh_ram: case %0d %s %0d x %0d, %0d reads, %0d errors", index,
               shape.kind == KindTwoPort ? "1r1w" : "1p  ", shape.width, shape.depth,
               case_reads[index], case_errors[index]);
      if (case_reads[index] < case_shape(index).depth) begin
        $display("tb_rh_ram: ERROR case %0d: too few reads", index);
        errors++;
      end
      errors += case_errors[index];
    end
    if (errors != 0) begin
      $fatal(1, "tb_rh_ram: FAIL with %0d errors", errors);
    end
    $display("tb_rh_ram: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
