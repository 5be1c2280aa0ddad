package rh_pkg;

  // configuration
  typedef struct packed {
    int unsigned fan_in;
    int unsigned lanes;
    int unsigned max_key;
  } rh_cfg_t;

  localparam rh_cfg_t RhCfgDefault = '{fan_in: 32, lanes: 4, max_key: 40};

  // fixed sizes
  localparam int unsigned RhAddrW = 48;
  localparam int unsigned RhSlots = 4;
  localparam int unsigned RhSlotW = 2;
  localparam int unsigned RhMaxFanIn = 64;
  localparam int unsigned RhRunW = 6;
  localparam int unsigned RhNodeW = 7;
  localparam int unsigned RhMaxLanes = 8;
  localparam int unsigned RhKeyBytes = 40;
  localparam int unsigned RhKeyW = 8 * RhKeyBytes;
  localparam int unsigned RhPrefixW = 64;
  localparam int unsigned RhIndexW = 32;
  localparam int unsigned RhGranuleBytes = 16;
  localparam int unsigned RhBufBytes = 4096;
  localparam int unsigned RhBufGranules = RhBufBytes / RhGranuleBytes;
  localparam int unsigned RhSeqW = $clog2(RhBufGranules) + 1;
  localparam int unsigned RhRdBursts = 32;
  localparam int unsigned RhWrBursts = 16;
  localparam int unsigned RhEngines = 4;
  localparam int unsigned RhWindows = 5;
  localparam int unsigned RhTagW = 6;
  localparam int unsigned RhClientW = 2;
  localparam int unsigned RhAxiIdW = RhSlotW + RhClientW + RhTagW;
  localparam int unsigned RhMaxBurstBytes = 1024;
  localparam int unsigned RhDescBytes = 128;
  localparam int unsigned RhCplBytes = 32;
  localparam int unsigned RhCountW = 32;
  localparam int unsigned RhRunLog2W = 6;
  localparam int unsigned RhTraceLenW = 17;
  localparam int unsigned RhMinTraceLen = 240;
  localparam int unsigned RhMaxTraceLen = 65536;
  localparam int unsigned RhMaxFields = 8;
  localparam int unsigned RhHeaderSpan = 256;
  localparam int unsigned RhHalfBytes = 65536;

  // derived widths
  function automatic int unsigned rh_beat_bytes(rh_cfg_t cfg);
    return cfg.lanes * 16;
  endfunction

  function automatic int unsigned rh_beat_bits(rh_cfg_t cfg);
    return cfg.lanes * 128;
  endfunction

  function automatic int unsigned rh_beat_log2(rh_cfg_t cfg);
    return unsigned'($clog2(cfg.lanes * 16));
  endfunction

  function automatic int unsigned rh_nodes(rh_cfg_t cfg);
    return cfg.fan_in - 1;
  endfunction

  function automatic int unsigned rh_levels(rh_cfg_t cfg);
    return unsigned'($clog2(cfg.fan_in));
  endfunction

  function automatic int unsigned rh_buf_rows(rh_cfg_t cfg);
    return RhBufBytes / (cfg.lanes * 16);
  endfunction

  // read clients
  typedef enum logic [RhClientW-1:0] {
    RdClientHost = 2'd0,
    RdClientExtract = 2'd1,
    RdClientFetch = 2'd2,
    RdClientGather = 2'd3
  } rh_rd_client_e;

  // write clients
  typedef enum logic [RhClientW-1:0] {
    WrClientHost   = 2'd0,
    WrClientRungen = 2'd1,
    WrClientWrite  = 2'd2,
    WrClientGather = 2'd3
  } rh_wr_client_e;

  // axi id fields, slot 0 for host requests
  typedef struct packed {
    logic [RhSlotW-1:0]   slot;
    logic [RhClientW-1:0] client;
    logic [RhTagW-1:0]    tag;
  } rh_axi_id_t;

  // axi response codes
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  // record size codes
  typedef enum logic [1:0] {
    Rec16 = 2'd0,
    Rec32 = 2'd1,
    Rec48 = 2'd2
  } rh_rec_e;

  function automatic int unsigned rh_rec_bytes(rh_rec_e code);
    return 16 * (32'(code) + 1);
  endfunction

  // key field types
  typedef enum logic [1:0] {
    FieldUnsigned = 2'd0,
    FieldSigned = 2'd1,
    FieldFloat = 2'd2,
    FieldReserved = 2'd3
  } rh_ftype_e;

  // schema field as stored in the descriptor word
  typedef struct packed {
    logic [17:0] reserved;
    logic descending;
    logic [1:0] ftype;
    logic big_endian;
    logic [1:0] size_log2;
    logic [7:0] offset;
  } rh_field_t;

  // descriptor as read from a ring
  typedef struct packed {
    logic [31:0] tag;
    logic [31:0] flags;
    logic [RhCountW-1:0] count;
    logic [7:0] field_count;
    logic [7:0] run_log2;
    logic [RhAddrW-1:0] hdr_base;
    logic [31:0] hdr_stride;
    logic [31:0] trace_len;
    logic [RhAddrW-1:0] trace_base;
    logic [RhAddrW-1:0] scratch_base;
    logic [RhAddrW-1:0] scratch_size;
    logic [RhAddrW-1:0] index_base;
    logic [RhAddrW-1:0] trace_out_base;
    rh_field_t [RhMaxFields-1:0] fields;
  } rh_desc_t;

  localparam int unsigned DescFlagGather = 0;

  // descriptor byte offsets
  localparam int unsigned DescOffTag = 'h00;
  localparam int unsigned DescOffFlags = 'h04;
  localparam int unsigned DescOffCount = 'h08;
  localparam int unsigned DescOffFieldCount = 'h0C;
  localparam int unsigned DescOffRunLog2 = 'h0D;
  localparam int unsigned DescOffHdrBase = 'h10;
  localparam int unsigned DescOffHdrStride = 'h18;
  localparam int unsigned DescOffTraceLen = 'h1C;
  localparam int unsigned DescOffTraceBase = 'h20;
  localparam int unsigned DescOffScratchBase = 'h28;
  localparam int unsigned DescOffScratchSize = 'h30;
  localparam int unsigned DescOffIndexBase = 'h38;
  localparam int unsigned DescOffTraceOutBase = 'h40;
  localparam int unsigned DescOffFields = 'h48;

  // completion status codes
  typedef enum logic [7:0] {
    StatusOk = 8'h00,
    StatusBadFieldCount = 8'h01,
    StatusBadField = 8'h02,
    StatusFieldOutside = 8'h03,
    StatusKeyTooLong = 8'h04,
    StatusBadTraceLen = 8'h05,
    StatusBadRunLen = 8'h06,
    StatusScratchSmall = 8'h07,
    StatusAddressWrap = 8'h08,
    StatusWindowOverlap = 8'h09,
    StatusBadAlign = 8'h0A,
    StatusBusError = 8'h10,
    StatusWindowFault = 8'h11,
    StatusCheckError = 8'h12,
    StatusAborted = 8'h13
  } rh_status_e;

  // check error detail bits
  localparam int unsigned CheckDetailOrder = 0;
  localparam int unsigned CheckDetailCount = 1;
  localparam int unsigned CheckDetailChecksum = 2;

  // completion entry
  typedef struct packed {
    logic [31:0] tag;
    logic [7:0] status;
    logic [23:0] detail;
    logic [RhCountW-1:0] count;
    logic [31:0] checksum;
  } rh_cpl_t;

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegConfig = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h018;
  localparam logic [11:0] RegIrqEnable = 12'h01C;
  localparam logic [11:0] RegAbort = 12'h020;
  localparam logic [11:0] RegGlobal = 12'h024;
  localparam logic [11:0] RegHringBaseLo = 12'h040;
  localparam logic [11:0] RegHringBaseHi = 12'h044;
  localparam logic [11:0] RegHringSize = 12'h048;
  localparam logic [11:0] RegHringHead = 12'h04C;
  localparam logic [11:0] RegHringTail = 12'h050;
  localparam logic [11:0] RegNringBaseLo = 12'h060;
  localparam logic [11:0] RegNringBaseHi = 12'h064;
  localparam logic [11:0] RegNringSize = 12'h068;
  localparam logic [11:0] RegNringHead = 12'h06C;
  localparam logic [11:0] RegNringTail = 12'h070;
  localparam logic [11:0] RegCringBaseLo = 12'h080;
  localparam logic [11:0] RegCringBaseHi = 12'h084;
  localparam logic [11:0] RegCringSize = 12'h088;
  localparam logic [11:0] RegCringHead = 12'h08C;
  localparam logic [11:0] RegCringTail = 12'h090;
  localparam logic [11:0] RegPerfCycles = 12'h0C0;
  localparam logic [11:0] RegPerfJobs = 12'h0C4;
  localparam logic [11:0] RegPerfRecords = 12'h0C8;
  localparam logic [11:0] RegPerfWrIdle = 12'h0CC;

  localparam logic [31:0] RhIdValue = 32'h5248_4D53;
  localparam logic [31:0] RhVersionValue = 32'h0001_0000;

  // global settings, copied into a slot when its job is accepted
  typedef struct packed {
    logic check_enable;
    logic [4:0] run_cap_log2;
  } rh_global_t;

  // address window
  typedef enum logic [2:0] {
    WinHeader = 3'd0,
    WinTrace = 3'd1,
    WinScratch = 3'd2,
    WinIndex = 3'd3,
    WinTraceOut = 3'd4
  } rh_window_e;

  typedef struct packed {
    logic [RhAddrW-1:0] base;
    logic [RhAddrW:0] limit;
    logic read;
    logic write;
  } rh_window_t;

  typedef rh_window_t [RhWindows-1:0] rh_slot_windows_t;

  // client side of the read and write multiplexers
  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [RhAddrW-1:0] addr;
    logic [7:0] len;
    logic [RhTagW-1:0] tag;
  } rh_mem_req_t;

  // granted request at the head of a multiplexer queue
  typedef struct packed {
    logic [RhClientW-1:0] client;
    rh_mem_req_t          req;
    logic                 allow;
  } rh_grant_t;

  typedef struct packed {
    logic [RhTagW-1:0] tag;
    logic [1:0] resp;
    logic last;
  } rh_rd_rsp_t;

  typedef struct packed {
    logic [RhTagW-1:0] tag;
    logic [1:0] resp;
  } rh_wr_rsp_t;

  // extractor output
  typedef struct packed {
    logic [RhKeyW-1:0]   key;
    logic [RhIndexW-1:0] index;
  } rh_key_rec_t;

  // narrow record inside the merge tree
  typedef struct packed {
    logic pad;
    logic [RhPrefixW-1:0] prefix;
    logic [RhRunW-1:0] run;
    logic [RhSeqW-1:0] seq;
  } rh_tree_rec_t;

  // unit commands
  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [RhAddrW-1:0] hdr_base;
    logic [31:0] hdr_stride;
    logic [RhCountW-1:0] count;
    logic [3:0] field_count;
    rh_field_t [RhMaxFields-1:0] fields;
    logic [5:0] key_len;
  } rh_extract_cmd_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [RhCountW-1:0] count;
    logic [1:0] rec_code;
    logic [RhRunLog2W-1:0] run_log2;
    logic [RhAddrW-1:0] dst_base;
  } rh_rungen_cmd_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [RhAddrW-1:0] src_base;
    logic [RhRunLog2W-1:0] run_log2;
    logic [RhRunW:0] runs;
    logic [RhCountW-1:0] last_count;
    logic [RhCountW-1:0] total;
    logic [1:0] rec_code;
    logic [5:0] key_len;
    logic final_pass;
    logic [RhAddrW-1:0] dst_base;
  } rh_group_cmd_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic enable;
    logic [RhCountW-1:0] count;
    logic [31:0] checksum;
    logic [5:0] key_len;
  } rh_check_cmd_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [RhAddrW-1:0] index_base;
    logic [RhCountW-1:0] count;
    logic [RhAddrW-1:0] trace_base;
    logic [RhTraceLenW-1:0] trace_len;
    logic [RhAddrW-1:0] out_base;
  } rh_gather_cmd_t;

  // unit report, one per command, or a quiet report after an abort
  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [7:0] status;
    logic [23:0] detail;
  } rh_report_t;

  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [RhCountW-1:0] count;
    logic [31:0] checksum;
    logic [7:0] status;
    logic [23:0] detail;
  } rh_extract_report_t;

  // engine word ports and write granule ports
  localparam int unsigned RhEngineWordPorts = 32;
  localparam int unsigned RhLeafWordOutputs = 4;
  localparam int unsigned RhLeafWordBanks = 8;
  localparam int unsigned RhWordLatency = 2;
  localparam int unsigned RhWordAddrW = $clog2(RhBufBytes / 8);
  localparam int unsigned RhGranuleAddrW = $clog2(RhBufGranules);
  localparam int unsigned RhWordOtherEntries = 2;
  // An engine word port learns a grant one cycle after it presents the read, so it keeps two root
  // entries and three others to present one read a cycle. The root credit is set while one root
  // entry is free, and the engines write at most one read a cycle into a port.
  localparam int unsigned RhWordRootEntries = 2;
  localparam int unsigned RhWordPortEntries = 3;
  localparam int unsigned RhWordCreditW = $clog2(RhWordPortEntries + 1);
  localparam int unsigned RhTieContexts = 2 * RhEngines;
  localparam int unsigned RhTieContextW = $clog2(RhTieContexts);
  localparam int unsigned RhTieRegisters = 2;
  localparam int unsigned RhTieRegisterW = $clog2(RhTieRegisters);

  // slots of a context: one per item and four end slots
  function automatic int unsigned rh_tie_slots(rh_cfg_t cfg);
    return 6 * cfg.lanes + 4;
  endfunction

  localparam int unsigned RhTieSlotW = $clog2(6 * RhMaxLanes + 4);

  typedef struct packed {
    logic [RhTieContextW-1:0]  context_id;
    logic [RhTieSlotW-1:0]     slot;
    logic [RhTieRegisterW-1:0] word_reg;
  } rh_word_tag_t;

  typedef struct packed {
    logic [RhRunW-1:0]      leaf;
    logic [RhWordAddrW-1:0] addr;
    logic                   root;
    rh_word_tag_t           tag;
  } rh_word_req_t;

  typedef struct packed {
    logic [63:0]  word;
    rh_word_tag_t tag;
  } rh_word_rsp_t;

  // a read as a port presents it to the leaves; again marks the read presented in the cycle before
  typedef struct packed {
    logic                       again;
    logic [RhLeafWordBanks-1:0] bank;
    logic [RhWordAddrW-1:0]     addr;
    logic                       root;
  } rh_word_present_t;

  // word w of a stream buffer lies in bank 2 x (g mod 4) + (h xor (entry mod 2)), w = 2 x g + h
  function automatic logic [2:0] rh_word_bank(logic [3:0] addr);
    return {addr[2:1], addr[0] ^ addr[3]};
  endfunction

  // free entries of a port's request buffer, registered in rh_fetch
  typedef struct packed {
    logic                     root;
    logic [RhWordCreditW-1:0] other;
  } rh_word_credit_t;

  typedef struct packed {
    logic [RhRunW-1:0]         leaf;
    logic [RhGranuleAddrW-1:0] granule;
  } rh_granule_req_t;

  // entry release from rh_write, everything before seq_end in the bank
  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    logic [RhRunW-1:0]  bank;
    logic [RhSeqW-1:0]  seq_end;
  } rh_free_t;

  // tie request and reply
  localparam int unsigned RhRankW = 6;

  // records of each input in one request, and items of a request
  function automatic int unsigned rh_tie_window(rh_cfg_t cfg);
    return 3 * cfg.lanes;
  endfunction

  function automatic int unsigned rh_tie_items(rh_cfg_t cfg);
    return 6 * cfg.lanes;
  endfunction

  typedef struct packed {
    logic valid;
    logic [RhRunW-1:0] run;
    logic [RhSeqW-1:0] seq;
  } rh_tie_item_t;

  typedef struct packed {
    logic [RhNodeW-1:0] node;
    logic [RhSlotW-1:0] slot;
    logic [5:0] key_len;
    logic [1:0] rec_code;
    logic a_ended;
    logic b_ended;
    logic tag;
  } rh_tie_hdr_t;

  typedef struct packed {
    logic [RhNodeW-1:0] node;
    logic [RhSlotW-1:0] slot;
    logic tag;
    logic [RhRankW-1:0] settled_a;
    logic [RhRankW-1:0] settled_b;
    logic tied;
  } rh_tie_rsp_t;

  // joined record at the write side, to rh_check
  typedef struct packed {
    logic [RhKeyW-1:0]   key;
    logic [RhIndexW-1:0] index;
  } rh_joined_t;

  // order-independent index checksum term
  function automatic logic [31:0] rh_index_hash(logic [31:0] index);
    return index ^ (index << 11);
  endfunction

  // macro shape chosen by a ram wrapper, all zero for an array kept in flops
  typedef struct packed {
    logic        macro;
    int unsigned choice;
    int unsigned depth;
    int unsigned width;
    int unsigned depth_tiles;
    int unsigned width_tiles;
  } rh_ram_plan_t;

  // The choice is made only in the macro build, so that the elaboration-time functions add no
  // lines to the coverage of simulation builds.
`ifdef RH_ASAP7_MACROS
  // platform one-port rams and register files, by index
  localparam int unsigned RhRamMacros = 15;
  localparam int unsigned RhRegfileMacros = 3;

  function automatic int unsigned rh_macro_depth(logic register_file, int unsigned index);
    if (register_file) begin
      case (index)
        0: return 128;
        1: return 64;
        default: return 32;
      endcase
    end
    case (index)
      0: return 64;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 256;
      6: return 256;
      7: return 2048;
      8: return 512;
      9: return 32;
      10: return 64;
      11: return 64;
      12: return 64;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned rh_macro_width(logic register_file, int unsigned index);
    if (register_file) begin
      case (index)
        0: return 64;
        1: return 64;
        default: return 46;
      endcase
    end
    case (index)
      0: return 256;
      1: return 256;
      2: return 128;
      3: return 64;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 39;
      8: return 8;
      9: return 46;
      10: return 28;
      11: return 25;
      12: return 22;
      13: return 21;
      default: return 20;
    endcase
  endfunction

  function automatic int unsigned rh_ram_tiles(int unsigned size, int unsigned macro_size);
    return (size + macro_size - 1) / macro_size;
  endfunction

  // Fewest macro bits within 1.25 times the array, then fewest macros. An array past the flow's
  // 4,096-bit limit for flop memories takes the fewest macro bits even past 1.25, because synthesis
  // would refuse it in flops.
  function automatic rh_ram_plan_t rh_ram_plan(logic register_file, int unsigned depth,
                                               int unsigned width);
    rh_ram_plan_t    plan;
    int unsigned     macros;
    int unsigned     depth_tiles;
    int unsigned     width_tiles;
    longint unsigned array_bits;
    longint unsigned best_bits;
    longint unsigned best_count;
    longint unsigned bits;
    longint unsigned count;
    plan       = '0;
    macros     = register_file ? RhRegfileMacros : RhRamMacros;
    array_bits = 64'(depth) * 64'(width);
    best_bits  = 0;
    best_count = 0;
    for (int unsigned index = 0; index < macros; index++) begin
      depth_tiles = rh_ram_tiles(depth, rh_macro_depth(register_file, index));
      width_tiles = rh_ram_tiles(width, rh_macro_width(register_file, index));
      count = 64'(depth_tiles) * 64'(width_tiles);
      bits = count * 64'(rh_macro_depth(register_file, index)) *
          64'(rh_macro_width(register_file, index));
      if (64'(4) * bits <= 64'(5) * array_bits || array_bits > 64'(4096)) begin
        if (!plan.macro || bits < best_bits || (bits == best_bits && count < best_count)) begin
          plan.macro       = 1'b1;
          plan.choice      = index;
          plan.depth       = rh_macro_depth(register_file, index);
          plan.width       = rh_macro_width(register_file, index);
          plan.depth_tiles = depth_tiles;
          plan.width_tiles = width_tiles;
          best_bits        = bits;
          best_count       = count;
        end
      end
    end
    return plan;
  endfunction
`endif

endpackage
