// Constants and small types of the top-level testbench

// Message types and fields
localparam bit [7:0] MSG_ADD = 8'd1;
localparam bit [7:0] MSG_CANCEL = 8'd2;
localparam bit [7:0] MSG_MODIFY = 8'd3;
localparam bit [7:0] MSG_MASS_CANCEL = 8'd4;

localparam bit [7:0] OT_LIMIT = 8'd0;
localparam bit [7:0] OT_MARKET = 8'd1;
localparam bit [7:0] OT_IOC = 8'd2;
localparam bit [7:0] OT_FOK = 8'd3;
localparam bit [7:0] OT_POST_ONLY = 8'd4;

localparam bit [7:0] SIDE_BUY = 8'd0;
localparam bit [7:0] SIDE_SELL = 8'd1;

localparam bit [2:0] POL_NONE = 3'd0;
localparam bit [2:0] POL_CANCEL_NEWEST = 3'd1;
localparam bit [2:0] POL_CANCEL_OLDEST = 3'd2;
localparam bit [2:0] POL_CANCEL_BOTH = 3'd3;
localparam bit [2:0] POL_DECREMENT = 3'd4;
localparam bit [2:0] POL_SKIP = 3'd5;

localparam bit [1:0] SCOPE_PARTICIPANT = 2'd0;
localparam bit [1:0] SCOPE_FIRM = 2'd1;
localparam bit [1:0] SCOPE_STP_GROUP = 2'd2;
localparam bit [1:0] SCOPE_INSTRUMENT = 2'd3;
localparam bit [7:0] SCOPE_FAULT_HALTED = 8'd4;

localparam bit [1:0] STATE_OPEN = 2'd0;
localparam bit [1:0] STATE_HALTED = 2'd1;
localparam bit [1:0] STATE_CLOSED = 2'd2;

// Record types
localparam bit [7:0] REC_ACK_ADD = 8'd1;
localparam bit [7:0] REC_ACK_MODIFY = 8'd2;
localparam bit [7:0] REC_CANCEL = 8'd3;
localparam bit [7:0] REC_REJECT = 8'd4;
localparam bit [7:0] REC_TRADE = 8'd5;
localparam bit [7:0] REC_EXPIRE = 8'd6;
localparam bit [7:0] REC_STP = 8'd7;
localparam bit [7:0] REC_MASS_CANCEL = 8'd8;
localparam bit [7:0] REC_MASS_ACK = 8'd9;
localparam bit [7:0] REC_MASS_DONE = 8'd10;
localparam bit [7:0] REC_FAULT = 8'd11;

localparam bit [7:0] FLAG_TERMINAL = 8'h01;
localparam bit [7:0] FLAG_TERMINAL_OTHER = 8'h02;
localparam bit [7:0] FLAG_SIDE = 8'h04;

localparam bit [7:0] MOD_IN_PLACE = 8'd0;
localparam bit [7:0] MOD_REQUEUED = 8'd1;

// Reject codes
localparam bit [7:0] RJ_FRAMING = 8'd1;
localparam bit [7:0] RJ_MSG_TYPE = 8'd2;
localparam bit [7:0] RJ_ORDER_TYPE = 8'd3;
localparam bit [7:0] RJ_SIDE = 8'd4;
localparam bit [7:0] RJ_POLICY = 8'd5;
localparam bit [7:0] RJ_SEQUENCE = 8'd6;
localparam bit [7:0] RJ_INSTRUMENT = 8'd7;
localparam bit [7:0] RJ_PARTICIPANT = 8'd8;
localparam bit [7:0] RJ_QUANTITY = 8'd9;
localparam bit [7:0] RJ_PRICE_BAND = 8'd10;
localparam bit [7:0] RJ_CLOSED = 8'd11;
localparam bit [7:0] RJ_HALTED = 8'd12;
localparam bit [7:0] RJ_POST_ONLY = 8'd13;
localparam bit [7:0] RJ_DUPLICATE_ID = 8'd14;
localparam bit [7:0] RJ_UNKNOWN_ID = 8'd15;
localparam bit [7:0] RJ_OID_FULL = 8'd16;
localparam bit [7:0] RJ_LEVEL_FULL = 8'd17;
localparam bit [7:0] RJ_BUCKET_FULL = 8'd18;
localparam bit [7:0] RJ_FOK_UNFILLABLE = 8'd19;
localparam bit [7:0] RJ_SCOPE = 8'd20;
localparam bit [7:0] RJ_ENGINE_FAULT = 8'd21;

// Register map
localparam bit [15:0] REG_ID = 16'h0000;
localparam bit [15:0] REG_CTRL = 16'h0004;
localparam bit [15:0] REG_STATUS = 16'h0008;
localparam bit [15:0] REG_EPOCH = 16'h000C;
localparam bit [15:0] REG_INT_STATUS = 16'h0010;
localparam bit [15:0] REG_INT_ENABLE = 16'h0014;
localparam bit [15:0] REG_GENERATION = 16'h0018;
localparam bit [15:0] REG_LAST_SEQ_LO = 16'h001C;
localparam bit [15:0] REG_LAST_SEQ_HI = 16'h0020;
localparam bit [15:0] REG_REANCHOR_TARGET = 16'h0030;
localparam bit [15:0] REG_REANCHOR_PRICE = 16'h0034;
localparam bit [15:0] REG_REANCHOR_CTRL = 16'h0038;
localparam bit [15:0] REG_ERRLOG_COUNT = 16'h0040;
localparam bit [15:0] REG_ERRLOG_DATA0 = 16'h0044;
localparam bit [15:0] REG_ERRLOG_DATA1 = 16'h0048;
localparam bit [15:0] REG_ERRLOG_POP = 16'h004C;
localparam bit [15:0] REG_LOST_BUCKETS = 16'h0050;
localparam bit [15:0] REG_LOST_ORDERS = 16'h0054;
localparam bit [15:0] REG_LOST_OID_ENTRIES = 16'h0058;
localparam bit [15:0] REG_LOST_LEVELS = 16'h005C;
localparam bit [15:0] REG_FAULT_HALT = 16'h0100;
localparam bit [15:0] REG_CNT_MSG_ADD = 16'h0200;
localparam bit [15:0] REG_CNT_MSG_CANCEL = 16'h0204;
localparam bit [15:0] REG_CNT_MSG_MODIFY = 16'h0208;
localparam bit [15:0] REG_CNT_MSG_MASS_CANCEL = 16'h020C;
localparam bit [15:0] REG_CNT_TRADES = 16'h0210;
localparam bit [15:0] REG_CNT_SEQ_GAPS = 16'h0214;
localparam bit [15:0] REG_CNT_FRAMING = 16'h0218;
localparam bit [15:0] REG_CNT_MASS_REMOVED = 16'h021C;
localparam bit [15:0] REG_CNT_ACKS = 16'h0220;
localparam bit [15:0] REG_CNT_REJECT = 16'h0280;
localparam bit [15:0] REG_CNT_STP = 16'h0300;
localparam bit [15:0] REG_INST_SHADOW = 16'h1000;
localparam bit [15:0] REG_INST_ACTIVE = 16'h1400;
localparam bit [15:0] REG_PART_SHADOW = 16'h2000;
localparam bit [15:0] REG_PART_ACTIVE = 16'h3000;

localparam bit [31:0] ID_VALUE = 32'h4C44_5701;

// RAM identifiers of the error log and the ECC counters
localparam int RAM_OID_ENTRY = 1;
localparam int RAM_OID_DELETE = 2;
localparam int RAM_LEVEL_HASH = 3;
localparam int RAM_LEVEL_POOL = 4;
localparam int RAM_LEVEL_BITMAP = 5;
localparam int RAM_BUCKET_LINK = 7;
localparam int RAM_BUCKET_ATTR = 8;
localparam int RAM_BUCKET_STATUS = 9;
localparam int RAM_LEVEL_SIDE = 11;
localparam int RAM_DISPATCH_PAYLOAD = 12;
localparam int RAM_LEVEL_IDENTITY = 13;

// Status and interrupt bits
localparam int STATUS_OID_LOST = 2;
localparam int STATUS_SHARED_FAULT = 4;
localparam int INT_ECC_UNCORRECTABLE = 0;
localparam int INT_OID_LOST = 5;
localparam int INT_SHARED_FAULT = 6;

typedef struct {
  int ram;
  int copies;
  int words;
} backdoor_ram_t;

localparam bit [15:0] REG_CNT_ECC_CORRECTED = 16'h0380;
localparam bit [15:0] REG_CNT_ECC_UNCORRECTABLE = 16'h03C0;

localparam bit [7:0] ERRLOG_ECC_CORRECTED = 8'd1;
localparam bit [7:0] ERRLOG_ECC_UNCORRECTABLE = 8'd2;

localparam bit [1:0] RESP_OKAY = 2'b00;
localparam bit [1:0] RESP_SLVERR = 2'b10;

localparam bit [1:0] REANCHOR_APPLIED = 2'd1;
localparam bit [1:0] REANCHOR_NOT_HALTED = 2'd2;
localparam bit [1:0] REANCHOR_OUT_OF_BAND = 2'd3;
localparam bit [2:0] REANCHOR_FAULT = 3'd4;

localparam int BAND_TICKS = 2048;

// Framing defects made by the malformed-message generator
typedef enum int {
  FRAME_OK,
  FRAME_BAD_TKEEP,
  FRAME_EARLY_TLAST,
  FRAME_LATE_TLAST
} frame_defect_e;

typedef struct packed {
  logic [127:0] tdata;
  logic [15:0]  tkeep;
  logic         tlast;
} msg_beat_t;

function automatic string rec_type_name(bit [7:0] rec_type);
  case (rec_type)
    REC_ACK_ADD: return "ACK_ADD";
    REC_ACK_MODIFY: return "ACK_MODIFY";
    REC_CANCEL: return "CANCEL";
    REC_REJECT: return "REJECT";
    REC_TRADE: return "TRADE";
    REC_EXPIRE: return "EXPIRE";
    REC_STP: return "STP";
    REC_MASS_CANCEL: return "MASS_CANCEL";
    REC_MASS_ACK: return "MASS_ACK";
    REC_MASS_DONE: return "MASS_DONE";
    REC_FAULT: return "FAULT";
    default: return $sformatf("TYPE%0d", rec_type);
  endcase
endfunction

function automatic bit [40:0] level_key(bit [7:0] instrument, bit side, bit [31:0] price);
  return {instrument, side, price};
endfunction

function automatic bit [71:0] order_key(bit [7:0] instrument, bit [63:0] order_id);
  return {instrument, order_id};
endfunction
