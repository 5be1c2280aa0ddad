package rh_fetch_pkg;

  import rh_pkg::*;

  // group table and run entries of a leaf
  localparam int unsigned RhFetchGroups = 4;
  localparam int unsigned RhFetchGroupW = $clog2(RhFetchGroups);
  localparam int unsigned RhFetchRunDepth = 4;

  // record queue entry of a leaf
  typedef struct packed {
    logic [RhPrefixW-1:0] prefix;
    logic [RhSeqW-1:0]    seq;
  } rh_fetch_rq_rec_t;

  // A package takes no parameter, so the types whose widths follow the configuration are declared
  // in this class and named as rh_fetch_types#(Cfg)::desc_t. The class is never constructed.
  virtual class rh_fetch_types #(
      parameter rh_cfg_t Cfg = RhCfgDefault
  );
    localparam int unsigned Lanes = Cfg.lanes;
    localparam int unsigned LaneLog2 = $clog2(Lanes);
    localparam int unsigned BeatLog2 = rh_beat_log2(Cfg);
    localparam int unsigned BeatAddrW = RhAddrW - BeatLog2;
    localparam int unsigned BeatsW = RhCountW + 6 - BeatLog2 + 1;
    localparam int unsigned RowPtrW = $clog2(rh_buf_rows(Cfg)) + 1;
    localparam int unsigned RqPtrW = $clog2(rh_buf_rows(Cfg)) + 1;

    // run as the dispatcher hands it to a leaf
    typedef struct packed {
      logic [RhSlotW-1:0]       slot;
      logic [RhFetchGroupW-1:0] group;
      logic [BeatAddrW-1:0]     addr;
      logic [BeatsW-1:0]        beats;
      logic [RhCountW-1:0]      count;
      logic [1:0]               rec_code;
    } desc_t;

    // receive state of the leaf that takes a read beat
    typedef struct packed {
      logic                valid;
      logic                killed;
      logic [1:0]          rec_code;
      logic                last_burst;
      logic [LaneLog2-1:0] tail;
      logic [1:0]          phase;
      logic [RowPtrW-1:0]  wr_row;
      logic [LaneLog2-1:0] rq_lane;
      logic [RqPtrW-1:0]   rq_row;
      logic [RqPtrW-1:0]   rq_row_next;
      logic [RqPtrW-1:0]   rq_row_next2;
    } rx_state_t;

    // the shared beat decode, applied by that leaf
    typedef struct packed {
      logic [Lanes-1:0]             rq_we;
      logic [Lanes-1:0][RqPtrW-1:0] rq_waddr;
      rh_fetch_rq_rec_t [Lanes-1:0] rq_wdata;
      logic                         close;
      logic                         pending;
      logic [RqPtrW-1:0]            pending_row;
      logic                         last_valid;
      logic [RhPrefixW-1:0]         last_prefix;
      logic [RhSeqW-1:0]            end_seq;
      logic [LaneLog2-1:0]          end_lane;
      logic [LaneLog2-1:0]          rq_lane;
      logic [RqPtrW-1:0]            rq_row;
      logic [1:0]                   phase;
    } rx_update_t;
  endclass

endpackage
