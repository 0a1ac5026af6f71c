// Report records and level deltas, with their byte layouts

typedef class ldw_order;

class ldw_record;
  bit       [ 7:0] rec_type;
  bit       [ 7:0] flags;
  bit       [ 7:0] code;
  bit       [ 7:0] epoch;
  bit       [ 7:0] instrument;
  bit       [ 7:0] detail;
  bit       [15:0] aux;
  bit       [63:0] order_id;
  bit       [63:0] other;
  bit       [31:0] price;
  bit       [31:0] quantity;

  // Checking attributes, never part of the layout
  ldw_msg          source;
  int              msg_index;

  // Place among the records of its message on the instrument's stream
  int              position;
  bit              epoch_either;
  bit       [ 7:0] epoch_max;
  bit              skip_aux;

  // The order in order_id or other is the older of two resting orders with
  // that ID, whose order-ID entry was lost
  bit              lost_order;
  bit              lost_other;

  // Set on the ACK_ADD of an add that may meet a capacity reject instead
  bit              capacity_optional;
  ldw_order        optional_order;
  longint          seen_cycle;

  function void unpack(bit [255:0] bytes);
    rec_type   = bytes[7:0];
    flags      = bytes[15:8];
    code       = bytes[23:16];
    epoch      = bytes[31:24];
    instrument = bytes[39:32];
    detail     = bytes[47:40];
    aux        = bytes[63:48];
    order_id   = bytes[127:64];
    other      = bytes[191:128];
    price      = bytes[223:192];
    quantity   = bytes[255:224];
  endfunction

  function string describe();
    return $sformatf(
        "%s i%0d ep %0d flags %02h code %0d det %0d aux %0d oid %0d other %0d px %0d qty %0d",
        rec_type_name(
            rec_type
        ),
        instrument,
        epoch,
        flags,
        code,
        detail,
        aux,
        order_id,
        other,
        price,
        quantity
    );
  endfunction

  // Field differences against a record from the block, epoch left to the caller
  function string diff(ldw_record seen);
    string text = "";
    if (seen.rec_type != rec_type) text = {text, " rec_type"};
    if (seen.flags != flags) text = {text, " flags"};
    if (seen.code != code) text = {text, " code"};
    if (seen.instrument != instrument) text = {text, " instrument"};
    if (seen.detail != detail) text = {text, " detail"};
    if (!skip_aux && seen.aux != aux) text = {text, " aux"};
    if (seen.order_id != order_id) text = {text, " order_id"};
    if (seen.other != other) text = {text, " other"};
    if (seen.price != price) text = {text, " price"};
    if (seen.quantity != quantity) text = {text, " quantity"};
    return text;
  endfunction
endclass

class ldw_delta;
  bit            side;
  bit     [ 7:0] instrument;
  bit     [ 7:0] epoch;
  bit     [ 7:0] reserved;
  bit     [31:0] price;
  bit     [47:0] total;
  bit     [15:0] count;

  int            msg_index;
  bit            epoch_either;
  longint        seen_cycle;
  bit            side_invalid;

  // Reported once for an epoch that no reading allows, then read without it
  bit            epoch_waived;

  function void unpack(bit [127:0] bytes);
    side         = bytes[0];
    side_invalid = (bytes[7:1] != 0);
    instrument   = bytes[15:8];
    epoch        = bytes[23:16];
    reserved     = bytes[31:24];
    price        = bytes[63:32];
    total        = bytes[111:64];
    count        = bytes[127:112];
  endfunction

  function bit [40:0] key();
    return level_key(instrument, side, price);
  endfunction

  function string describe();
    return $sformatf(
        "delta i%0d %s px %0d total %0d count %0d ep %0d",
        instrument,
        side ? "ask" : "bid",
        price,
        total,
        count,
        epoch
    );
  endfunction
endclass
