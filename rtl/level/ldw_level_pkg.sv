// Level server internal types
package ldw_level_pkg;
  import ldw_pkg::*;

  localparam int PORT_COUNT = 3;
  localparam int PORT_W = 2;
  localparam int PORT_UPD = 0;
  localparam int PORT_WALK = 1;
  localparam int PORT_PRG = 2;

  // Pipeline depth, stage 0 being the issue cycle
  localparam int LAST_STAGE = 9;
  localparam int SHORT_DONE_STAGE = 6;
  localparam int LONG_DONE_STAGE = 9;

  localparam int SET_INDEX_W = 16;
  localparam int WAY_W = $clog2(LEVEL_WAYS);
  localparam int WAY_COUNT_W = $clog2(LEVEL_WAYS + 1);

  typedef logic [BAND_W-1:0] band_bit_t;
  typedef logic [BITMAP_WORD_BITS-1:0] bitmap_word_t;
  typedef logic [BITMAP_WORDS-1:0] summary_t;
  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  typedef logic [BIT_INDEX_W-1:0] bit_index_t;
  typedef logic [SET_INDEX_W-1:0] set_index_t;

  // Hash way
  typedef struct packed {
    instr_t    instrument;
    side_e     side;
    band_bit_t band_bit;
  } hash_tag_t;

  typedef struct packed {
    logic      valid;
    hash_tag_t tag;
    level_t    level;
  } hash_entry_t;

  typedef hash_entry_t [LEVEL_WAYS-1:0] hash_set_t;

  // Per (instrument, side) state. The worst price is kept next to the best
  // one so that a range query needs no search.
  typedef struct packed {
    summary_t summary;
    logic     best_valid;
    price_t   best_price;
    level_t   best_level;
    price_t   worst_price;
    price_t   anchor;
  } side_row_t;

  // Request after the issue stage has picked its key fields
  typedef struct packed {
    level_op_e         op;
    logic [PORT_W-1:0] port;
    tag_t              tag;
    instr_t            instrument;
    side_e             side;
    price_t            price;
    level_t            level;
    level_rec_t        record;
    set_index_t        set0;
    set_index_t        set1;
  } level_op_t;

  // Issued operation with the pool decision taken at issue
  typedef struct packed {
    logic      valid;
    level_op_t op;
    logic      alloc_valid;
    level_t    alloc_level;
    logic      pool_empty;
    logic      never_used;
  } stage_op_t;

  typedef stage_op_t [LAST_STAGE:1] stage_ops_t;

  // What the issue stage needs to know of an operation in flight
  typedef struct packed {
    logic              valid;
    level_op_e         op;
    logic [PORT_W-1:0] port;
    instr_t            instrument;
    side_e             side;
    set_index_t        set0;
    set_index_t        set1;
    logic              alloc_valid;
  } flight_t;

  typedef flight_t [LAST_STAGE:1] flights_t;

  // Operation classes
  function automatic logic uses_side(level_op_e op);
    return !(op inside {LVL_READ, LVL_WRITE});
  endfunction

  function automatic logic writes_side(level_op_e op);
    return op inside {LVL_CREATE, LVL_DELETE, LVL_SET_ANCHOR};
  endfunction

  function automatic logic uses_hash_key(level_op_e op);
    return op inside {LVL_LOOKUP, LVL_CREATE, LVL_DELETE};
  endfunction

  function automatic logic is_long(level_op_e op);
    return op inside {LVL_NEXT, LVL_DELETE};
  endfunction

  // Last stage at which a side or bitmap write of this operation happens
  function automatic int side_write_stage(level_op_e op);
    case (op)
      LVL_CREATE, LVL_SET_ANCHOR: return 4;
      LVL_DELETE: return 9;
      default: return 0;
    endcase
  endfunction

endpackage
