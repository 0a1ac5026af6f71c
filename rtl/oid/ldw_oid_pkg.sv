// Order-ID server internal types and the way hashes
package ldw_oid_pkg;
  import ldw_pkg::*;

  localparam int OID_KEY_W = INSTR_W + ORDER_ID_W;
  localparam int ENTRY_INDEX_W = $clog2(OID_ENTRIES);
  localparam int STASH_INDEX_W = $clog2(OID_STASH);
  localparam int KICK_COUNT_W = $clog2(OID_KICK_LIMIT + 1);

  typedef logic [OID_ROW_W-1:0] oid_row_t;
  typedef oid_row_t [OID_WAYS-1:0] oid_rows_t;

  typedef struct packed {
    instr_t    instrument;
    order_id_t order_id;
  } oid_key_t;

  // Stored entry, the same layout as {valid, instrument, order_id, handle}
  typedef struct packed {
    logic     valid;
    oid_key_t key;
    handle_t  handle;
  } oid_entry_t;

  localparam int OID_ENTRY_W = $bits(oid_entry_t);

  typedef enum logic [2:0] {
    WORK_UPD   = 3'd0,
    WORK_PRG   = 3'd1,
    WORK_DELQ  = 3'd2,
    WORK_KICK  = 3'd3,
    WORK_MOVE  = 3'd4,
    WORK_SWEEP = 3'd5
  } oid_work_source_e;

  // One operation in the table pipeline
  typedef struct packed {
    oid_work_source_e         source;
    oid_op_e                  op;
    tag_t                     tag;
    oid_key_t                 key;
    handle_t                  handle;
    oid_rows_t                rows;
    logic [STASH_INDEX_W-1:0] stash_index;
    logic                     from_way;
    logic [KICK_COUNT_W-1:0]  kicks;
  } oid_work_t;

  // Damaged words of one table operation. A sweep row has no instrument.
  typedef struct packed {
    logic                                 instrument_valid;
    instr_t                               instrument;
    oid_rows_t                            rows;
    logic [OID_WAYS-1:0][OID_ENTRIES-1:0] corrected;
    logic [OID_WAYS-1:0][OID_ENTRIES-1:0] uncorrectable;
  } oid_table_damage_t;

  // Damaged deletes of one queued row
  typedef struct packed {
    logic [RAM_ADDR_W-1:0]   address;
    instr_t [SLOT_COUNT-1:0] instrument;
    logic [SLOT_COUNT-1:0]   corrected;
    logic [SLOT_COUNT-1:0]   uncorrectable;
  } oid_queue_damage_t;

  // Recovery sweep
  typedef enum logic [2:0] {
    SWEEP_IDLE  = 3'd0,
    SWEEP_WAIT  = 3'd1,
    SWEEP_DRAIN = 3'd2,
    SWEEP_ROWS  = 3'd3,
    SWEEP_FLUSH = 3'd4,
    SWEEP_DONE  = 3'd5
  } oid_sweep_state_e;

  // Mask of key bits folded into one row bit of one way. The masks are a fixed
  // pseudo-random matrix, so each row bit is a single XOR tree over about half
  // of the key and the two ways are independent.
  function automatic logic [OID_KEY_W-1:0] oid_hash_mask(int way, int row_bit);
    logic [OID_KEY_W-1:0] mask;
    int unsigned mix;
    for (int i = 0; i < OID_KEY_W; i++) begin
      mix = 32'h5bd1_e995 ^ (32'(way) * 32'h9e37_79b9) ^ (32'(row_bit) * 32'h85eb_ca6b) ^
          (32'(i) * 32'hc2b2_ae35);
      mix = mix ^ (mix >> 16);
      mix = mix * 32'h7feb_352d;
      mix = mix ^ (mix >> 15);
      mix = mix * 32'h846c_a68b;
      mix = mix ^ (mix >> 16);
      mask[i] = mix[7];
    end
    return mask;
  endfunction

  // Row of a key in one way, for models and tests
  function automatic oid_row_t oid_hash_row(oid_key_t key, int way, int rows);
    oid_row_t row;
    for (int b = 0; b < OID_ROW_W; b++) begin
      row[b] = ^(key & oid_hash_mask(way, b));
    end
    return row & oid_row_t'(rows - 1);
  endfunction

endpackage
