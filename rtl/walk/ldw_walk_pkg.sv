// Types shared by the walk contexts and ldw_stp
package ldw_walk_pkg;
  import ldw_pkg::*;

  // Sum of four slot quantities
  localparam int SUM_W = QTY_W + 2;
  localparam int COUNT_SAT_W = 16;

  typedef logic [SUM_W-1:0] sum_t;

  // What the sweep does with one slot
  typedef enum logic [2:0] {
    ACT_HOLE          = 3'd0,
    ACT_COVERED       = 3'd1,
    ACT_TRADE         = 3'd2,
    ACT_CANCEL_NEWEST = 3'd3,
    ACT_CANCEL_OLDEST = 3'd4,
    ACT_CANCEL_BOTH   = 3'd5,
    ACT_DECREMENT     = 3'd6,
    ACT_SKIP          = 3'd7
  } slot_action_e;

  // Bucket read as it leaves the front end
  typedef struct packed {
    bucket_t      bucket;
    bucket_word_t word;
    logic         fault;
    logic         first;
    logic         last;
    logic         tail;
  } walk_token_t;

  // Level entered by the front end, without the fields the command fixes
  typedef struct packed {
    level_t                   level;
    price_t                   price;
    bucket_t                  head;
    bucket_t                  tail;
    logic [SLOT_COUNT-1:0]    tail_free;
    logic [CHAIN_COUNT_W-1:0] bucket_count;
    logic [LEVEL_COUNT_W-1:0] order_count;
    logic [LEVEL_TOTAL_W-1:0] total_quantity;
  } walk_level_t;

  // One slot in time order after classification
  typedef struct packed {
    slot_action_e action;
    slot_t        slot;
    qty_t         quantity;
    order_id_t    order_id;
    gen_t         generation;
  } walk_slot_t;

  // Classified bucket, position 0 is the oldest slot
  typedef struct packed {
    bucket_t                     bucket;
    bucket_link_t                link;
    logic                        first;
    logic                        last;
    logic                        tail;
    logic                        fault;
    walk_slot_t [SLOT_COUNT-1:0] slots;
  } walk_bucket_t;

  // Stage A output
  typedef struct packed {
    walk_bucket_t          bucket;
    sum_t [SLOT_COUNT-1:0] prefix;
    logic [SLOT_COUNT-1:0] consume;
    logic [SLOT_COUNT-1:0] stopper;
    logic [SLOT_COUNT-1:0] blocked;
  } walk_sums_t;

  // Stage B output per slot
  typedef struct packed {
    logic met;
    qty_t resting_take;
    qty_t aggressor_take;
    logic resting_end;
    logic aggressor_end;
  } walk_fill_t;

  typedef struct packed {
    walk_bucket_t                bucket;
    walk_fill_t [SLOT_COUNT-1:0] fills;
    logic                        level_done;
  } walk_result_t;

  // Bucket-port write or free, without the attribute words
  typedef struct packed {
    logic                          free;
    bucket_t                       bucket;
    logic                          link_enable;
    logic [SLOT_COUNT-1:0]         status_enable;
    bucket_link_t                  link;
    slot_status_t [SLOT_COUNT-1:0] status;
    bucket_t                       tail;
    logic [CHAIN_COUNT_W-1:0]      count;
  } walk_bucket_op_t;

  // Level write or delete, expanded with the command's fields at the port
  typedef struct packed {
    logic        remove;
    walk_level_t entry;
  } walk_level_write_t;

  // Record of one slot, expanded with the command's fields at the port
  typedef enum logic [1:0] {
    OUT_TRADE   = 2'd0,
    OUT_COVERED = 2'd1,
    OUT_STP     = 2'd2
  } walk_outcome_e;

  typedef struct packed {
    walk_outcome_e outcome;
    logic          aggressor_end;
    logic          resting_end;
    order_id_t     order_id;
    logic [31:0]   value;
    qty_t          quantity;
  } walk_record_t;

  // Up to two records of one bucket, with the level price
  typedef struct packed {
    logic [1:0]                          count;
    price_t                              price;
    walk_record_t [RECORDS_PER_BEAT-1:0] records;
  } walk_beat_t;

  // Deletes of one bucket in time order
  typedef struct packed {
    bucket_t                    bucket;
    logic [SLOT_COUNT-1:0]      valid;
    slot_t [SLOT_COUNT-1:0]     slot;
    order_id_t [SLOT_COUNT-1:0] order_id;
  } walk_delete_t;

  typedef struct packed {
    price_t                   price;
    logic [LEVEL_TOTAL_W-1:0] total_quantity;
    logic [COUNT_SAT_W-1:0]   order_count;
  } walk_delta_t;

  function automatic side_e opposite(side_e side);
    return (side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
  endfunction

  // A buy stops above its limit, a sell below, a market order nowhere
  function automatic logic crosses(order_type_e order_type, side_e side, price_t limit,
                                   price_t price);
    if (order_type == ORD_MARKET) return 1'b1;
    if (side == SIDE_BUY) return price <= limit;
    return price >= limit;
  endfunction

endpackage
