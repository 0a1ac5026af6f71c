// Ludlow-STP shared definitions
package ldw_pkg;

  // Sizes at full scale
  localparam int INSTR_COUNT = 256;
  localparam int PART_COUNT = 1024;
  localparam int BUCKET_COUNT = 16384;
  localparam int SLOT_COUNT = 4;
  localparam int LEVEL_COUNT = 16384;
  localparam int LEVEL_BANKS = 2;
  localparam int LEVEL_SETS = 4096;
  localparam int LEVEL_WAYS = 8;
  localparam int OID_WAYS = 2;
  localparam int OID_ROWS = 16384;
  localparam int OID_ENTRIES = 4;
  localparam int OID_STASH = 8;
  localparam int OID_KICK_LIMIT = 16;
  localparam int OID_DELETE_ROWS = 256;
  localparam int BAND_TICKS = 2048;
  localparam int BITMAP_WORDS = 32;
  localparam int BITMAP_WORD_BITS = 64;
  localparam int TAG_COUNT = 8;
  localparam int WALK_COUNT = 2;
  localparam int FILTER_COUNT = 4;
  localparam int DISPATCH_DEPTH = 16;
  localparam int PURGE_PORT_WINDOW = 4;
  localparam int STARVE_LIMIT = 16;

  // Field widths
  localparam int INSTR_W = 8;
  localparam int PART_W = 16;
  localparam int PART_INDEX_W = 10;
  localparam int FIRM_W = 16;
  localparam int STP_KEY_W = 16;
  localparam int ORDER_ID_W = 64;
  localparam int PRICE_W = 32;
  localparam int QTY_W = 32;
  localparam int SEQ_W = 64;
  localparam int EPOCH_W = 8;
  localparam int GEN_W = 32;
  localparam int TAG_W = 3;
  localparam int BUCKET_W = 14;
  localparam int SLOT_W = 2;
  localparam int LEVEL_W = 14;
  localparam int LEVEL_COUNT_W = 17;
  localparam int LEVEL_TOTAL_W = 48;
  localparam int CHAIN_COUNT_W = 15;
  localparam int BAND_W = 11;
  localparam int WORD_INDEX_W = 5;
  localparam int BIT_INDEX_W = 6;
  localparam int OID_ROW_W = 14;
  localparam int FILTER_W = 2;
  localparam int CODE_W = 8;
  localparam int RAM_ID_W = 8;
  localparam int RAM_ADDR_W = 16;

  // Stream widths
  localparam int MSG_BEAT_W = 128;
  localparam int MSG_BEATS = 4;
  localparam int MSG_W = 512;
  localparam int RECORD_W = 256;
  localparam int RPT_BEAT_W = 512;
  localparam int RECORDS_PER_BEAT = 2;
  localparam int DELTA_W = 128;

  // AXI4-Lite
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;

  typedef logic [INSTR_W-1:0] instr_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [FIRM_W-1:0] firm_t;
  typedef logic [STP_KEY_W-1:0] stp_key_t;
  typedef logic [ORDER_ID_W-1:0] order_id_t;
  typedef logic [PRICE_W-1:0] price_t;
  typedef logic [QTY_W-1:0] qty_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [CODE_W-1:0] code_t;

  // Message and order enums
  typedef enum logic [7:0] {
    MSG_ADD         = 8'd1,
    MSG_CANCEL      = 8'd2,
    MSG_MODIFY      = 8'd3,
    MSG_MASS_CANCEL = 8'd4
  } msg_type_e;

  typedef enum logic [7:0] {
    ORD_LIMIT     = 8'd0,
    ORD_MARKET    = 8'd1,
    ORD_IOC       = 8'd2,
    ORD_FOK       = 8'd3,
    ORD_POST_ONLY = 8'd4
  } order_type_e;

  typedef enum logic {
    SIDE_BUY  = 1'b0,
    SIDE_SELL = 1'b1
  } side_e;

  typedef enum logic [2:0] {
    POL_DEFAULT       = 3'd0,
    POL_CANCEL_NEWEST = 3'd1,
    POL_CANCEL_OLDEST = 3'd2,
    POL_CANCEL_BOTH   = 3'd3,
    POL_DECREMENT     = 3'd4,
    POL_SKIP          = 3'd5
  } policy_e;

  typedef enum logic [1:0] {
    SCOPE_PARTICIPANT = 2'd0,
    SCOPE_FIRM        = 2'd1,
    SCOPE_STP_GROUP   = 2'd2
  } scope_e;

  typedef enum logic [2:0] {
    MC_PARTICIPANT = 3'd0,
    MC_FIRM        = 3'd1,
    MC_STP_KEY     = 3'd2,
    MC_INSTRUMENT  = 3'd3,
    MC_FAULTED     = 3'd4
  } mc_scope_e;

  typedef enum logic [1:0] {
    INST_OPEN   = 2'd0,
    INST_HALTED = 2'd1,
    INST_CLOSED = 2'd2
  } inst_state_e;

  typedef enum logic [7:0] {
    RJ_NONE           = 8'd0,
    RJ_FRAMING        = 8'd1,
    RJ_MSG_TYPE       = 8'd2,
    RJ_ORDER_TYPE     = 8'd3,
    RJ_SIDE           = 8'd4,
    RJ_POLICY         = 8'd5,
    RJ_SEQUENCE       = 8'd6,
    RJ_INSTRUMENT     = 8'd7,
    RJ_PARTICIPANT    = 8'd8,
    RJ_QUANTITY       = 8'd9,
    RJ_PRICE_BAND     = 8'd10,
    RJ_CLOSED         = 8'd11,
    RJ_HALTED         = 8'd12,
    RJ_POST_ONLY      = 8'd13,
    RJ_DUPLICATE_ID   = 8'd14,
    RJ_UNKNOWN_ID     = 8'd15,
    RJ_OID_FULL       = 8'd16,
    RJ_LEVEL_FULL     = 8'd17,
    RJ_BUCKET_FULL    = 8'd18,
    RJ_FOK_UNFILLABLE = 8'd19,
    RJ_SCOPE          = 8'd20,
    RJ_ENGINE_FAULT   = 8'd21
  } reject_e;

  typedef enum logic [7:0] {
    REC_ACK_ADD     = 8'd1,
    REC_ACK_MODIFY  = 8'd2,
    REC_CANCEL      = 8'd3,
    REC_REJECT      = 8'd4,
    REC_TRADE       = 8'd5,
    REC_EXPIRE      = 8'd6,
    REC_STP         = 8'd7,
    REC_MASS_CANCEL = 8'd8,
    REC_MASS_ACK    = 8'd9,
    REC_MASS_DONE   = 8'd10,
    REC_FAULT       = 8'd11
  } rec_type_e;

  // Modify acknowledgment codes
  localparam code_t MOD_IN_PLACE = 8'd0;
  localparam code_t MOD_REQUEUED = 8'd1;

  // Record flag bits
  localparam int FLAG_TERMINAL = 0;
  localparam int FLAG_TERMINAL_OTHER = 1;
  localparam int FLAG_SIDE = 2;

  // Ingress message, byte 0 in bits 7:0, every field little-endian
  typedef struct packed {
    logic [191:0] reserved_tail;
    logic [15:0]  mc_value;
    stp_key_t     stp_key;
    firm_t        firm;
    part_t        participant;
    qty_t         quantity;
    price_t       price;
    order_id_t    order_id;
    seq_t         seq_num;
    logic [15:0]  reserved_head;
    logic [7:0]   mc_scope;
    instr_t       instrument;
    logic [7:0]   policy;
    logic [7:0]   side;
    logic [7:0]   order_type;
    logic [7:0]   msg_type;
  } msg_t;

  // Report record, 32 bytes, byte 0 in bits 7:0
  typedef struct packed {
    logic [31:0] quantity;
    logic [31:0] price;
    logic [63:0] other;
    order_id_t   order_id;
    logic [15:0] aux;
    logic [7:0]  detail;
    instr_t      instrument;
    epoch_t      epoch;
    code_t       code;
    logic [7:0]  flags;
    logic [7:0]  rec_type;
  } record_t;

  // Level delta, 16 bytes, byte 0 in bits 7:0
  typedef struct packed {
    logic [15:0] order_count;
    logic [47:0] total_quantity;
    price_t      price;
    logic [7:0]  reserved;
    epoch_t      epoch;
    instr_t      instrument;
    logic [7:0]  side;
  } delta_t;

  // Parsed message as it leaves ingress
  typedef struct packed {
    msg_type_e   msg_type;
    order_type_e order_type;
    side_e       side;
    policy_e     policy;
    instr_t      instrument;
    mc_scope_e   mc_scope;
    seq_t        seq_num;
    order_id_t   order_id;
    price_t      price;
    qty_t        quantity;
    part_t       participant;
    firm_t       firm;
    stp_key_t    stp_key;
    logic [15:0] mc_value;
    reject_e     reject;
    logic        unordered;
  } parsed_msg_t;

  // Configuration table entries
  typedef struct packed {
    logic    valid;
    policy_e policy;
  } part_entry_t;

  typedef struct packed {
    inst_state_e state;
    scope_e      scope;
  } inst_entry_t;

  // Snapshot taken at dispatch entry
  typedef struct packed {
    epoch_t      epoch;
    gen_t        generation;
    inst_state_e state;
    scope_e      scope;
    policy_e     part_policy;
  } snapshot_t;

  typedef enum logic [1:0] {
    TOKEN_MESSAGE  = 2'd0,
    TOKEN_REANCHOR = 2'd1
  } token_kind_e;

  typedef struct packed {
    side_e  side;
    price_t anchor;
  } reanchor_cmd_t;

  // A token with payload_fault set lost its payload in dispatch. Only its
  // kind and message type are good for certain, and its order ID, sequence
  // number and snapshot epoch while one of the slot's two words decoded.
  typedef struct packed {
    tag_t          tag;
    token_kind_e   kind;
    parsed_msg_t   msg;
    snapshot_t     snapshot;
    reanchor_cmd_t reanchor;
    logic          payload_fault;
  } token_t;

  typedef enum logic [2:0] {
    REANCHOR_APPLIED     = 3'd1,
    REANCHOR_NOT_HALTED  = 3'd2,
    REANCHOR_OUT_OF_BAND = 3'd3,
    REANCHOR_FAULT       = 3'd4
  } reanchor_result_e;

  // Mass-cancel filter
  typedef struct packed {
    logic        valid;
    logic        recovery;
    mc_scope_e   scope;
    logic [15:0] value;
    instr_t      instrument;
    gen_t        generation;
    seq_t        seq_num;
    epoch_t      epoch;
  } filter_t;

  // Order handle in the bucket store
  typedef struct packed {
    logic    valid;
    bucket_t bucket;
    slot_t   slot;
  } handle_t;

  // Bucket store words
  typedef struct packed {
    logic                              has_next;
    bucket_t                           next;
    level_t                            level;
    logic [SLOT_COUNT-1:0][SLOT_W-1:0] order;
  } bucket_link_t;

  typedef struct packed {
    order_id_t order_id;
    part_t     participant;
    firm_t     firm;
    stp_key_t  stp_key;
    gen_t      stamp;
  } slot_attr_t;

  typedef struct packed {
    logic valid;
    qty_t quantity;
  } slot_status_t;

  typedef struct packed {
    bucket_link_t                  link;
    slot_attr_t [SLOT_COUNT-1:0]   attr;
    slot_status_t [SLOT_COUNT-1:0] status;
  } bucket_word_t;

  // Level record
  typedef struct packed {
    logic                     valid;
    instr_t                   instrument;
    side_e                    side;
    price_t                   price;
    bucket_t                  head;
    bucket_t                  tail;
    logic [SLOT_COUNT-1:0]    tail_free;
    logic [CHAIN_COUNT_W-1:0] bucket_count;
    logic [LEVEL_COUNT_W-1:0] order_count;
    logic [LEVEL_TOTAL_W-1:0] total_quantity;
  } level_rec_t;

  // Bucket chain of a level, freed once the level's delete is answered OK
  typedef struct packed {
    bucket_t                  head;
    bucket_t                  tail;
    logic [CHAIN_COUNT_W-1:0] count;
  } chain_t;


  // RAM identifiers in ECC events and the error log
  typedef enum logic [RAM_ID_W-1:0] {
    RAM_OID_ENTRY    = 8'd1,
    RAM_OID_DELETE   = 8'd2,
    RAM_LEVEL_HASH   = 8'd3,
    RAM_LEVEL_POOL   = 8'd4,
    RAM_LEVEL_BITMAP = 8'd5,
    RAM_LEVEL_FREE   = 8'd6,
    RAM_BUCKET_LINK  = 8'd7,
    RAM_BUCKET_ATTR  = 8'd8,
    RAM_BUCKET_STAT  = 8'd9,
    RAM_REPORT_FIFO  = 8'd10,
    RAM_LEVEL_SIDE   = 8'd11,
    RAM_DISPATCH_PAYLOAD = 8'd12,
    RAM_LEVEL_IDENTITY   = 8'd13
  } ram_id_e;

  // Order-ID server operations
  typedef enum logic [1:0] {
    OID_INSERT     = 2'd0,
    OID_LOOKUP     = 2'd1,
    OID_SET_HANDLE = 2'd2,
    OID_DELETE     = 2'd3
  } oid_op_e;

  typedef enum logic [2:0] {
    OID_OK        = 3'd0,
    OID_DUPLICATE = 3'd1,
    OID_FULL      = 3'd2,
    OID_NOT_FOUND = 3'd3,
    OID_FAULT     = 3'd4
  } oid_status_e;

  typedef struct packed {
    oid_op_e   op;
    tag_t      tag;
    instr_t    instrument;
    order_id_t order_id;
    handle_t   handle;
  } oid_req_t;

  typedef struct packed {
    tag_t        tag;
    oid_status_e status;
    handle_t     handle;
  } oid_rsp_t;

  typedef struct packed {
    logic      valid;
    instr_t    instrument;
    order_id_t order_id;
    handle_t   handle;
  } oid_delete_t;

  typedef oid_delete_t [SLOT_COUNT-1:0] oid_delete_row_t;

  // Level server operations
  typedef enum logic [3:0] {
    LVL_LOOKUP     = 4'd0,
    LVL_CREATE     = 4'd1,
    LVL_DELETE     = 4'd2,
    LVL_READ       = 4'd3,
    LVL_WRITE      = 4'd4,
    LVL_BEST       = 4'd5,
    LVL_NEXT       = 4'd6,
    LVL_RANGE      = 4'd7,
    LVL_SET_ANCHOR = 4'd8,
    LVL_HOLD       = 4'd9,
    LVL_RELEASE    = 4'd10
  } level_op_e;

  typedef enum logic [1:0] {
    LVL_OK        = 2'd0,
    LVL_NOT_FOUND = 2'd1,
    LVL_FULL      = 2'd2,
    LVL_FAULT     = 2'd3
  } level_status_e;

  typedef struct packed {
    level_op_e  op;
    tag_t       tag;
    instr_t     instrument;
    side_e      side;
    price_t     price;
    level_t     level;
    level_rec_t record;
    logic       hold;
  } level_req_t;

  typedef struct packed {
    tag_t          tag;
    level_status_e status;
    level_t        level;
    level_rec_t    record;
    price_t        price;
    price_t        anchor;
    price_t        low;
    price_t        high;
    logic          held;
  } level_rsp_t;

  // Bucket server operations
  typedef enum logic [2:0] {
    BKT_READ       = 3'd0,
    BKT_WRITE      = 3'd1,
    BKT_INSERT     = 3'd2,
    BKT_ALLOC      = 3'd3,
    BKT_FREE_CHAIN = 3'd4
  } bucket_op_e;

  typedef enum logic [1:0] {
    BKT_OK    = 2'd0,
    BKT_FULL  = 2'd1,
    BKT_FAULT = 2'd2
  } bucket_status_e;

  typedef struct packed {
    logic                  link;
    logic [SLOT_COUNT-1:0] attr;
    logic [SLOT_COUNT-1:0] status;
  } bucket_enable_t;

  typedef struct packed {
    bucket_op_e               op;
    tag_t                     tag;
    instr_t                   instrument;
    bucket_t                  bucket;
    slot_t                    slot;
    bucket_enable_t           enable;
    bucket_word_t             word;
    level_t                   level;
    logic                     prev_valid;
    bucket_t                  prev;
    bucket_t                  tail;
    logic [CHAIN_COUNT_W-1:0] count;
  } bucket_req_t;

  typedef struct packed {
    tag_t           tag;
    bucket_status_e status;
    bucket_t        bucket;
    slot_t          slot;
    bucket_word_t   word;
    bucket_enable_t corrected;
    bucket_enable_t uncorrectable;
  } bucket_rsp_t;

  typedef enum logic [1:0] {
    BW_READ       = 2'd0,
    BW_WRITE      = 2'd1,
    BW_FREE_CHAIN = 2'd2
  } bucket_walk_op_e;

  typedef struct packed {
    bucket_walk_op_e          op;
    instr_t                   instrument;
    bucket_t                  bucket;
    bucket_enable_t           enable;
    bucket_word_t             word;
    bucket_t                  tail;
    logic [CHAIN_COUNT_W-1:0] count;
  } bucket_walk_req_t;

  typedef struct packed {
    bucket_word_t   word;
    bucket_enable_t corrected;
    bucket_enable_t uncorrectable;
  } bucket_walk_rsp_t;

  // Walk hand-off and return
  typedef struct packed {
    tag_t        tag;
    logic        dry;
    seq_t        seq_num;
    epoch_t      epoch;
    gen_t        generation;
    instr_t      instrument;
    side_e       side;
    order_type_e order_type;
    order_id_t   order_id;
    part_t       participant;
    firm_t       firm;
    stp_key_t    stp_key;
    policy_e     policy;
    scope_e      scope;
    price_t      limit_price;
    qty_t        quantity;
    level_t      level;
    price_t      level_price;
  } walk_cmd_t;

  typedef struct packed {
    tag_t tag;
    qty_t remaining;
    logic traded;
    logic aggressor_ended;
    logic fillable;
    logic fault;
  } walk_rsp_t;

  // Report producer beat, records[0] goes first
  typedef struct packed {
    logic [1:0]                     count;
    record_t [RECORDS_PER_BEAT-1:0] records;
  } rec_beat_t;

  // ECC event to the error log
  typedef struct packed {
    logic                  uncorrectable;
    logic [RAM_ID_W-1:0]   ram_id;
    logic [RAM_ADDR_W-1:0] address;
    logic                  instrument_valid;
    instr_t                instrument;
  } ecc_event_t;

  // Storage that no book reaches any more, counted by the loss registers
  typedef struct packed {
    logic                     level;
    logic [BUCKET_W:0]        buckets;
    logic [LEVEL_COUNT_W-1:0] orders;
  } loss_t;

  // Words that can hold state of several instruments
  function automatic logic shared_ram(logic [RAM_ID_W-1:0] ram_id);
    return ram_id inside {RAM_OID_ENTRY, RAM_OID_DELETE, RAM_LEVEL_HASH, RAM_LEVEL_IDENTITY};
  endfunction

  // Serial-number generation compare, a older than b
  function automatic logic gen_older(gen_t a, gen_t b);
    gen_t diff;
    diff = a - b;
    return diff[GEN_W-1];
  endfunction

  // Effective instrument state
  function automatic inst_state_e effective_state(inst_state_e table_state, logic fault_halt);
    if (table_state == INST_CLOSED) return INST_CLOSED;
    if (table_state == INST_HALTED || fault_halt) return INST_HALTED;
    return INST_OPEN;
  endfunction

endpackage
