package rh_extract_pkg;

  import rh_pkg::*;

  // byte positions in the beat buffer, biased so that they never go negative
  localparam int unsigned RhxPosW = 21;

  // distance in beats from one read beat to the next of the same job
  localparam int unsigned RhxDeltaW = 13;

  // bytes of the header array kept in the read data buffer
  localparam int unsigned RhxBufferBytes = 8192;

  // window of a lane above 0, which only holds headers with a stride below beat / lane
  function automatic int unsigned rh_extract_narrow_bytes(int unsigned beat_bytes,
                                                          int unsigned lane);
    int unsigned need;
    int unsigned bytes;
    need  = (beat_bytes - 1 + lane - 1) / lane;
    bytes = 1;
    while (bytes < need) bytes = bytes * 2;
    return bytes;
  endfunction

  // one key byte of the schema
  typedef struct packed {
    logic [7:0] offset;
    logic [2:0] field;
    logic       used;
    logic       first;
    logic       signed_int;
    logic       float_num;
    logic       descending;
  } rh_extract_key_byte_t;

  // job as handed from the request generator to the span assembler
  typedef struct packed {
    logic [RhSlotW-1:0]                    slot;
    logic [RhCountW-1:0]                   count;
    logic [RhxPosW-1:0]                    limit;
    logic [RhMaxLanes:0][RhxPosW-1:0]      start;
    logic [RhMaxLanes:0][RhxPosW-1:0]      step;
    logic [RhMaxFields-1:0][5:0]           field_start;
    rh_extract_key_byte_t [RhKeyBytes-1:0] key;
  } rh_extract_job_t;

  // issued burst, in request order
  typedef struct packed {
    logic [RhSlotW-1:0]   slot;
    logic [7:0]           len;
    logic [RhxDeltaW-1:0] delta;
    logic                 job_end;
    logic                 marker;
  } rh_extract_burst_t;

  // read data entry, without its data
  typedef struct packed {
    logic                 has_beat;
    logic                 job_end;
    logic                 error;
    logic [1:0]           resp;
    logic [RhxDeltaW-1:0] delta;
  } rh_extract_beat_t;

endpackage
