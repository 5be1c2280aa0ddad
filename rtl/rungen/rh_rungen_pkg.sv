package rh_rungen_pkg;

  import rh_pkg::*;

  // merge tags of the cascade
  localparam int unsigned RhRungenTags = 8;
  localparam int unsigned RhRungenTagW = $clog2(RhRungenTags);

  // key bytes a record carries, 8, 24 or 40
  function automatic int unsigned rh_rungen_key_bytes(int unsigned max_key);
    return max_key <= 8 ? 8 : (max_key <= 24 ? 24 : 40);
  endfunction

  // A package takes no parameter, so the types whose widths follow the configuration are declared
  // in this class and named as rh_rungen_types#(Cfg)::rec_t. The class is never constructed.
  virtual class rh_rungen_types #(
      parameter rh_cfg_t Cfg = RhCfgDefault
  );
    localparam int unsigned KeyBits = 8 * rh_rungen_key_bytes(Cfg.max_key);

    typedef struct packed {
      logic                pad;
      logic [KeyBits-1:0]  key;
      logic [RhIndexW-1:0] index;
    } rec_t;

    // record in the merge cascade
    typedef struct packed {
      logic [RhRungenTagW-1:0] tag;
      logic                    run_last;
      logic                    last;
      rec_t                    rec;
    } item_t;
  endclass

endpackage
