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
    bucket_t        bucket;
    bucket_word_t   word;
    bucket_enable_t uncorrectable;
    logic           first;
    logic           last;
    logic           tail;
  } walk_token_t;

  // Level entered by the front end
  typedef struct packed {
    level_t     level;
    level_rec_t record;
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
    bucket_walk_op_e               op;
    bucket_t                       bucket;
    bucket_enable_t                enable;
    bucket_link_t                  link;
    slot_status_t [SLOT_COUNT-1:0] status;
    bucket_t                       tail;
    logic [CHAIN_COUNT_W-1:0]      count;
  } walk_bucket_op_t;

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
