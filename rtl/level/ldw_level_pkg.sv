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

  // Level record row, two codewords. The identity names the owner and keeps
  // copies of the counts, so either codeword alone gives what a loss counts.
  // A held row is off the free stack until a recovery releases it, also when
  // it is not valid (its level has left the book).
  localparam int CODE_IDENTITY = 0;
  localparam int CODE_BODY = 1;

  // The held bit goes on top so that every other field keeps its position
  typedef struct packed {
    logic                     held;
    logic                     valid;
    logic                     lost;
    instr_t                   instrument;
    side_e                    side;
    price_t                   price;
    logic [LEVEL_COUNT_W-1:0] order_count;
    logic [CHAIN_COUNT_W-1:0] bucket_count;
  } level_identity_t;

  typedef struct packed {
    logic                     held;
    logic                     valid;
    logic                     lost;
    bucket_t                  head;
    bucket_t                  tail;
    logic [SLOT_COUNT-1:0]    tail_free;
    logic [CHAIN_COUNT_W-1:0] bucket_count;
    logic [LEVEL_COUNT_W-1:0] order_count;
    logic [LEVEL_TOTAL_W-1:0] total_quantity;
  } level_body_t;

  typedef struct packed {
    level_body_t     body;
    level_identity_t identity;
  } level_row_t;

  function automatic level_row_t record_row(level_rec_t record, logic held);
    level_row_t row;
    row.identity = '{
        held: held,
        valid: record.valid,
        lost: 1'b0,
        instrument: record.instrument,
        side: record.side,
        price: record.price,
        order_count: record.order_count,
        bucket_count: record.bucket_count
    };
    row.body = '{
        held: held,
        valid: record.valid,
        lost: 1'b0,
        head: record.head,
        tail: record.tail,
        tail_free: record.tail_free,
        bucket_count: record.bucket_count,
        order_count: record.order_count,
        total_quantity: record.total_quantity
    };
    return row;
  endfunction

  // Request as queued at a port. No operation uses both a price and a level,
  // so they share one field.
  typedef struct packed {
    level_op_e  op;
    tag_t       tag;
    instr_t     instrument;
    side_e      side;
    price_t     value;
    level_rec_t record;
    logic       hold;
  } level_in_t;

  // Request after the issue stage has picked its key fields. The record
  // travels apart from it, because only stage 3 reads it.
  typedef struct packed {
    level_op_e         op;
    logic [PORT_W-1:0] port;
    tag_t              tag;
    instr_t            instrument;
    side_e             side;
    price_t            price;
    level_t            level;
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

  // Work carried from stage 4 to the end
  typedef struct packed {
    level_status_e status;
    logic          fault;
    logic          hit;
    level_t        level;
    side_row_t     row;
    logic          pool_read;
    logic          mark;
    logic          search;
    logic          search_best;
    logic          search_up;
    logic          near_found;
    bit_index_t    near_index;
    logic          wrap_found;
    bit_index_t    wrap_index;
    logic          second_valid;
    word_index_t   second_word;
    logic          second_anchor;
    logic          second_read;
    logic          found;
    band_bit_t     found_bit;
    band_bit_t     offset;
    price_t        found_price;
    logic          lookup_read;
    set_index_t    lookup_set0;
    set_index_t    lookup_set1;
    logic          lookup_hit;
    level_t        lookup_level;
  } track_t;

  // Response as queued. Only one of record, price and low/high is ever
  // non-zero in a response, so they share one payload field.
  typedef enum logic [1:0] {
    PAYLOAD_NONE,
    PAYLOAD_RECORD,
    PAYLOAD_PRICE,
    PAYLOAD_RANGE
  } payload_e;

  typedef struct packed {
    tag_t          tag;
    level_status_e status;
    level_t        level;
    price_t        anchor;
    payload_e      kind;
    level_rec_t    payload;
    logic          held;
  } rsp_entry_t;

  // Cleanup operations of the recovery sweep, which never leave the server.
  // One clears the entries of masked instruments from a set index in both
  // banks, the other writes a side row empty.
  localparam level_op_e LVL_SWEEP_SET = level_op_e'(4'd14);
  localparam level_op_e LVL_SWEEP_SIDE = level_op_e'(4'd15);

  // Operation classes
  function automatic logic uses_side(level_op_e op);
    return !(op inside {LVL_READ, LVL_WRITE, LVL_HOLD, LVL_RELEASE, LVL_SWEEP_SET});
  endfunction

  function automatic logic writes_side(level_op_e op);
    return op inside {LVL_CREATE, LVL_DELETE, LVL_SET_ANCHOR, LVL_SWEEP_SIDE};
  endfunction

  function automatic logic uses_hash_key(level_op_e op);
    return op inside {LVL_LOOKUP, LVL_CREATE, LVL_DELETE, LVL_SWEEP_SET};
  endfunction

  // Operations that write the hash sets they read at stage 1, at stage 4
  function automatic logic writes_set(level_op_e op);
    return op inside {LVL_CREATE, LVL_DELETE, LVL_SWEEP_SET};
  endfunction

  function automatic logic names_level(level_op_e op);
    return op inside {LVL_DELETE, LVL_READ, LVL_WRITE, LVL_HOLD, LVL_RELEASE};
  endfunction

  function automatic logic uses_pool(level_op_e op);
    return op inside {
      LVL_LOOKUP, LVL_CREATE, LVL_DELETE, LVL_READ, LVL_WRITE, LVL_HOLD, LVL_RELEASE
    };
  endfunction

  function automatic level_in_t queue_request(level_req_t req);
    level_in_t queued;
    queued.op = req.op;
    queued.tag = req.tag;
    queued.instrument = req.instrument;
    queued.side = req.side;
    queued.value = names_level(req.op) ? price_t'(req.level) : req.price;
    queued.record = req.record;
    queued.hold = req.hold;
    return queued;
  endfunction

  function automatic logic is_long(level_op_e op);
    return op inside {LVL_NEXT, LVL_DELETE};
  endfunction

  // Last stage at which a side or bitmap write of this operation happens
  function automatic int side_write_stage(level_op_e op);
    case (op)
      LVL_CREATE, LVL_SET_ANCHOR, LVL_SWEEP_SIDE: return 4;
      LVL_DELETE: return 9;
      default: return 0;
    endcase
  endfunction

  // Which response field an operation fills
  function automatic payload_e payload_kind(level_op_e op);
    case (op)
      LVL_LOOKUP, LVL_READ: return PAYLOAD_RECORD;
      LVL_BEST, LVL_NEXT: return PAYLOAD_PRICE;
      LVL_RANGE: return PAYLOAD_RANGE;
      default: return PAYLOAD_NONE;
    endcase
  endfunction

  function automatic rsp_entry_t pack_response(level_rsp_t rsp, level_op_e op);
    rsp_entry_t entry;
    entry.tag = rsp.tag;
    entry.status = rsp.status;
    entry.level = rsp.level;
    entry.anchor = rsp.anchor;
    entry.kind = payload_kind(op);
    entry.held = rsp.held;
    case (entry.kind)
      PAYLOAD_RECORD: entry.payload = rsp.record;
      PAYLOAD_PRICE: entry.payload = $bits(level_rec_t)'(rsp.price);
      PAYLOAD_RANGE: entry.payload = $bits(level_rec_t)'({rsp.low, rsp.high});
      default: entry.payload = '0;
    endcase
    return entry;
  endfunction

  // Walk and purge answers. Their clients read no level next to a record, so
  // the level goes into the unused top of the payload and only a record
  // answer leaves without one.
  localparam int PAYLOAD_LEVEL_LSB = $bits(level_rec_t) - LEVEL_W;

  typedef struct packed {
    tag_t          tag;
    level_status_e status;
    payload_e      kind;
    level_rec_t    payload;
    logic          held;
  } rsp_compact_t;

  // The anchor is left behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rsp_compact_t compact_response(rsp_entry_t entry);
    rsp_compact_t compact;
    compact.tag = entry.tag;
    compact.status = entry.status;
    compact.kind = entry.kind;
    compact.payload = entry.payload;
    compact.held = entry.held;
    if (entry.kind != PAYLOAD_RECORD) begin
      compact.payload[PAYLOAD_LEVEL_LSB+:LEVEL_W] = entry.level;
    end
    return compact;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic rsp_entry_t expand_response(rsp_compact_t compact);
    rsp_entry_t entry;
    entry.tag = compact.tag;
    entry.status = compact.status;
    entry.level = '0;
    entry.anchor = '0;
    entry.kind = compact.kind;
    entry.payload = compact.payload;
    entry.held = compact.held;
    if (compact.kind != PAYLOAD_RECORD) begin
      entry.level = compact.payload[PAYLOAD_LEVEL_LSB+:LEVEL_W];
      entry.payload[PAYLOAD_LEVEL_LSB+:LEVEL_W] = '0;
    end
    return entry;
  endfunction

  function automatic level_rsp_t unpack_response(rsp_entry_t entry);
    level_rsp_t rsp;
    rsp = '0;
    rsp.tag = entry.tag;
    rsp.status = entry.status;
    rsp.level = entry.level;
    rsp.anchor = entry.anchor;
    rsp.held = entry.held;
    case (entry.kind)
      PAYLOAD_RECORD: rsp.record = entry.payload;
      PAYLOAD_PRICE: rsp.price = entry.payload[PRICE_W-1:0];
      PAYLOAD_RANGE: {rsp.low, rsp.high} = entry.payload[2*PRICE_W-1:0];
      default: ;
    endcase
    return rsp;
  endfunction

endpackage
