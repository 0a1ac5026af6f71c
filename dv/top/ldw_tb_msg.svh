// Order message, its beats and the malformed-message variants
class ldw_msg;
  rand bit            [  7:0] msg_type;
  rand bit            [  7:0] order_type;
  rand bit            [  7:0] side;
  rand bit            [  7:0] policy;
  rand bit            [  7:0] instrument;
  rand bit            [  7:0] mc_scope;
  bit                 [ 63:0] seq_num;
  bit                 [ 63:0] order_id;
  bit                 [ 31:0] price;
  rand bit            [ 31:0] quantity;
  rand bit            [ 15:0] participant;
  rand bit            [ 15:0] firm;
  rand bit            [ 15:0] stp_key;
  rand bit            [ 15:0] mc_value;
  bit                 [ 15:0] reserved_head;
  bit                 [191:0] reserved_tail;

  rand frame_defect_e         defect         = FRAME_OK;
  rand int                    defect_beat;
  rand int                    extra_beats;
  rand int                    gap_before;
  int                         index;
  longint                     accept_cycle;

  function bit [511:0] pack();
    bit [511:0] bytes;
    bytes[7:0]     = msg_type;
    bytes[15:8]    = order_type;
    bytes[23:16]   = side;
    bytes[31:24]   = policy;
    bytes[39:32]   = instrument;
    bytes[47:40]   = mc_scope;
    bytes[63:48]   = reserved_head;
    bytes[127:64]  = seq_num;
    bytes[191:128] = order_id;
    bytes[223:192] = price;
    bytes[255:224] = quantity;
    bytes[271:256] = participant;
    bytes[287:272] = firm;
    bytes[303:288] = stp_key;
    bytes[319:304] = mc_value;
    bytes[511:320] = reserved_tail;
    return bytes;
  endfunction

  // Reserved bytes are filled with noise because the block must ignore them
  function void fill_reserved();
    reserved_head = 16'($urandom);
    for (int i = 0; i < 6; i++) reserved_tail[32*i+:32] = $urandom;
  endfunction

  function void beats(ref msg_beat_t out[$]);
    bit        [511:0] bytes;
    msg_beat_t         beat;
    int                count;

    bytes = pack();
    count = 4;
    if (defect == FRAME_EARLY_TLAST) count = defect_beat + 1;
    if (defect == FRAME_LATE_TLAST) count = 4 + extra_beats;

    for (int i = 0; i < count; i++) begin
      beat.tdata = (i < 4) ? bytes[128*i+:128] : {$urandom, $urandom, $urandom, $urandom};
      beat.tkeep = 16'hffff;
      beat.tlast = (i == count - 1);
      if (defect == FRAME_BAD_TKEEP && i == defect_beat) begin
        do beat.tkeep = 16'($urandom); while (beat.tkeep == 16'hffff);
      end
      out.push_back(beat);
    end
  endfunction

  function string describe();
    string text;
    case (msg_type)
      MSG_ADD:
      text = $sformatf(
          "add i%0d oid %0d %s type %0d px %0d qty %0d part %0d firm %0d key %0d pol %0d",
          instrument,
          order_id,
          side == 0 ? "buy" : "sell",
          order_type,
          price,
          quantity,
          participant,
          firm,
          stp_key,
          policy
      );
      MSG_CANCEL: text = $sformatf("cancel i%0d oid %0d", instrument, order_id);
      MSG_MODIFY:
      text = $sformatf(
          "modify i%0d oid %0d type %0d px %0d qty %0d part %0d pol %0d",
          instrument,
          order_id,
          order_type,
          price,
          quantity,
          participant,
          policy
      );
      MSG_MASS_CANCEL:
      text = $sformatf("mass cancel i%0d scope %0d value %0d", instrument, mc_scope, mc_value);
      default: text = $sformatf("type %0d i%0d", msg_type, instrument);
    endcase
    text = $sformatf("#%0d seq %0d %s", index, seq_num, text);
    if (defect != FRAME_OK) text = {text, $sformatf(" framing %s", defect.name())};
    return text;
  endfunction
endclass

// Builders for the usual messages, so tests read as order flow
class ldw_msg_builder;
  bit [63:0] next_sequence = 64'd1000;

  function ldw_msg make(bit [7:0] msg_type, bit [7:0] instrument);
    ldw_msg m = new();
    m.msg_type = msg_type;
    m.instrument = instrument;
    m.seq_num = next_sequence++;
    m.fill_reserved();
    return m;
  endfunction

  function ldw_msg add(bit [7:0] instrument, bit [63:0] order_id, bit [7:0] side, bit [31:0] price,
                       bit [31:0] quantity, bit [15:0] participant, bit [7:0] order_type = OT_LIMIT,
                       bit [7:0] policy = 0, bit [15:0] firm = 0, bit [15:0] stp_key = 0);
    ldw_msg m = make(MSG_ADD, instrument);
    m.order_id    = order_id;
    m.side        = side;
    m.price       = price;
    m.quantity    = quantity;
    m.participant = participant;
    m.order_type  = order_type;
    m.policy      = policy;
    m.firm        = firm;
    m.stp_key     = stp_key;
    return m;
  endfunction

  function ldw_msg cancel(bit [7:0] instrument, bit [63:0] order_id);
    ldw_msg m = make(MSG_CANCEL, instrument);
    m.order_id = order_id;
    return m;
  endfunction

  function ldw_msg modify(bit [7:0] instrument, bit [63:0] order_id, bit [31:0] price,
                          bit [31:0] quantity, bit [7:0] order_type = OT_LIMIT,
                          bit [7:0] policy = 0, bit [15:0] participant = 0);
    ldw_msg m = make(MSG_MODIFY, instrument);
    m.order_id    = order_id;
    m.price       = price;
    m.quantity    = quantity;
    m.order_type  = order_type;
    m.policy      = policy;
    m.participant = participant;
    return m;
  endfunction

  function ldw_msg mass_cancel(bit [7:0] instrument, bit [7:0] scope, bit [15:0] value);
    ldw_msg m = make(MSG_MASS_CANCEL, instrument);
    m.mc_scope = scope;
    m.mc_value = value;
    return m;
  endfunction

  // A broken message leaves its sequence number unused, as the block does
  function ldw_msg broken(bit [7:0] instrument, frame_defect_e defect);
    ldw_msg m = make(MSG_ADD, instrument);
    next_sequence--;
    m.order_id    = 64'($urandom);
    m.price       = 100;
    m.quantity    = 1;
    m.defect      = defect;
    m.defect_beat = (defect == FRAME_EARLY_TLAST) ? $urandom_range(2) : $urandom_range(3);
    m.extra_beats = 1 + $urandom_range(2);
    return m;
  endfunction
endclass
