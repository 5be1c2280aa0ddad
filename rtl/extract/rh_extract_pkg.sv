package rh_extract_pkg;

  import rh_pkg::*;

  // byte positions in the beat buffer, biased so that they never go negative
  localparam int unsigned RhxPosW = 21;

  // how a read beat stands to the one before it in the same job
  typedef enum logic [1:0] {
    RhxStepFirst,
    RhxStepNext,
    RhxStepJump
  } rh_extract_step_e;

  // bytes of the header array kept in the read data buffer
  localparam int unsigned RhxBufferBytes = 8192;

  // window of a lane above 0, which only holds headers of at most (beat - 1) / lane bytes
  function automatic int unsigned rh_extract_narrow_bytes(int unsigned beat_bytes,
                                                          int unsigned lane);
    return (beat_bytes - 1 + lane - 1) / lane;
  endfunction

  // one field of the schema, offset relative to the lowest field offset
  typedef struct packed {
    logic [7:0] offset;
    logic [1:0] size_log2;
    logic       big_endian;
    logic       signed_int;
    logic       float_num;
    logic       descending;
    logic       used;
    logic [5:0] start;
  } rh_extract_field_t;

  // job as handed from the request generator to the span assembler
  typedef struct packed {
    logic [RhSlotW-1:0]                  slot;
    logic [RhCountW-1:0]                 count;
    logic [RhxPosW-1:0]                  limit;
    logic [RhMaxLanes:0][RhxPosW-1:0]    start;
    logic [RhMaxLanes:0][RhxPosW-1:0]    step;
    rh_extract_field_t [RhMaxFields-1:0] fields;
  } rh_extract_job_t;

  // issued burst, in request order; a jump lands on the first beat of the next header
  typedef struct packed {
    logic [RhSlotW-1:0] slot;
    rh_extract_step_e   step;
    logic               job_end;
    logic               marker;
  } rh_extract_burst_t;

  // read data entry, without its data
  typedef struct packed {
    logic             has_beat;
    logic             job_end;
    logic             error;
    logic [1:0]       resp;
    rh_extract_step_e step;
  } rh_extract_beat_t;

endpackage
