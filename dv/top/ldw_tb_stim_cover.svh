// Stimulus coverage of the messages taken by the block

typedef enum int {
  SEQ_NEXT,
  SEQ_GAP,
  SEQ_STALE
} sequence_kind_e;

typedef enum int {
  PART_VALID,
  PART_NOT_VALID,
  PART_OUT_OF_RANGE
} participant_kind_e;

typedef enum int {
  QTY_ZERO,
  QTY_ONE,
  QTY_LOT,
  QTY_SMALL,
  QTY_LARGE
} quantity_kind_e;

typedef enum int {
  TARGET_UNKNOWN,
  TARGET_IN_PLACE,
  TARGET_UNCHANGED,
  TARGET_REPRICED,
  TARGET_INCREASED
} target_kind_e;

typedef enum int {
  AGGRESSOR_LIMIT,
  AGGRESSOR_MARKET,
  AGGRESSOR_IOC,
  AGGRESSOR_FOK,
  AGGRESSOR_MODIFY
} aggressor_kind_e;

// Each group is sampled only for the messages it describes, which stands in
// for coverpoint guards, and crosses use coverpoints without the invalid
// values, because Verilator ignores binsof
class ldw_stim_cover;
  int     defect;
  int     msg_type;
  int     sequence_kind;
  bit     known_instrument;
  int     state;
  int     order_type;
  int     side;
  int     policy;
  int     price_kind;
  int     quantity_kind;
  int     participant_kind;
  int     duplicate;
  int     target_kind;
  int     mc_scope;
  int     applied_policy;
  int     scope;
  int     aggressor_kind;
  int     equal_lots;

  longint samples;
  longint stp_samples;

  covergroup message_cg;
    cp_framing: coverpoint defect {
      bins ok = {FRAME_OK};
      bins bad_tkeep = {FRAME_BAD_TKEEP};
      bins early_tlast = {FRAME_EARLY_TLAST};
      bins late_tlast = {FRAME_LATE_TLAST};
    }
  endgroup

  covergroup framed_cg;
    cp_msg_type: coverpoint msg_type {
      bins add = {MSG_ADD};
      bins cancel = {MSG_CANCEL};
      bins modify = {MSG_MODIFY};
      bins mass_cancel = {MSG_MASS_CANCEL};
      bins unknown = {0, [5 : 255]};
    }
    cp_sequence: coverpoint sequence_kind {
      bins next = {SEQ_NEXT}; bins gap = {SEQ_GAP}; bins stale = {SEQ_STALE};
    }
    cp_instrument: coverpoint known_instrument {bins known = {1}; bins unknown = {0};}
  endgroup

  covergroup state_cg;
    cp_msg_type: coverpoint msg_type {
      bins add = {MSG_ADD};
      bins cancel = {MSG_CANCEL};
      bins modify = {MSG_MODIFY};
      bins mass_cancel = {MSG_MASS_CANCEL};
    }
    cp_state: coverpoint state {
      bins open = {STATE_OPEN}; bins halted = {STATE_HALTED}; bins closed = {STATE_CLOSED};
    }
    x_type_state: cross cp_msg_type, cp_state;
  endgroup

  covergroup add_cg;
    cp_order_type: coverpoint order_type {
      bins limit = {OT_LIMIT};
      bins market = {OT_MARKET};
      bins ioc = {OT_IOC};
      bins fok = {OT_FOK};
      bins post_only = {OT_POST_ONLY};
      bins invalid = {[5 : 255]};
    }
    cp_side: coverpoint side {
      bins buy = {SIDE_BUY}; bins sell = {SIDE_SELL}; bins invalid = {[2 : 255]};
    }
    cp_policy: coverpoint policy {
      bins none = {POL_NONE};
      bins cancel_newest = {POL_CANCEL_NEWEST};
      bins cancel_oldest = {POL_CANCEL_OLDEST};
      bins cancel_both = {POL_CANCEL_BOTH};
      bins decrement = {POL_DECREMENT};
      bins skip = {POL_SKIP};
      bins invalid = {[6 : 255]};
    }
    cp_quantity: coverpoint quantity_kind {
      bins zero = {QTY_ZERO};
      bins one = {QTY_ONE};
      bins lot = {QTY_LOT};
      bins up_to_twenty = {QTY_SMALL};
      bins above_twenty = {QTY_LARGE};
    }
    cp_participant: coverpoint participant_kind {
      bins valid = {PART_VALID};
      bins not_valid = {PART_NOT_VALID};
      bins out_of_range = {PART_OUT_OF_RANGE};
    }
    cp_duplicate: coverpoint duplicate {bins fresh = {0}; bins duplicate = {1};}
    cp_limit_type: coverpoint order_type {
      bins limit = {OT_LIMIT};
      bins ioc = {OT_IOC};
      bins fok = {OT_FOK};
      bins post_only = {OT_POST_ONLY};
    }
    cp_price: coverpoint price_kind {
      bins passive = {PRICE_PASSIVE};
      bins crossing = {PRICE_CROSSING};
      bins low_edge = {PRICE_LOW_EDGE};
      bins high_edge = {PRICE_HIGH_EDGE};
      bins below_band = {PRICE_BELOW_BAND};
      bins above_band = {PRICE_ABOVE_BAND};
    }
    x_type_price: cross cp_limit_type, cp_price;
  endgroup

  covergroup modify_cg;
    cp_order_type: coverpoint order_type {
      bins limit = {OT_LIMIT}; bins post_only = {OT_POST_ONLY}; bins invalid = {[1 : 3], [5 : 255]};
    }
    cp_target: coverpoint target_kind {
      bins unknown = {TARGET_UNKNOWN};
      bins in_place = {TARGET_IN_PLACE};
      bins unchanged = {TARGET_UNCHANGED};
      bins repriced = {TARGET_REPRICED};
      bins increased = {TARGET_INCREASED};
    }
    cp_policy: coverpoint policy {
      bins none = {POL_NONE};
      bins cancel_newest = {POL_CANCEL_NEWEST};
      bins cancel_oldest = {POL_CANCEL_OLDEST};
      bins cancel_both = {POL_CANCEL_BOTH};
      bins decrement = {POL_DECREMENT};
      bins skip = {POL_SKIP};
      bins invalid = {[6 : 255]};
    }
    cp_participant: coverpoint participant_kind {
      bins valid = {PART_VALID};
      bins not_valid = {PART_NOT_VALID};
      bins out_of_range = {PART_OUT_OF_RANGE};
    }
  endgroup

  covergroup cancel_cg;
    cp_target: coverpoint target_kind {
      bins unknown = {TARGET_UNKNOWN}; bins live = {TARGET_UNCHANGED};
    }
  endgroup

  covergroup mass_cg;
    cp_scope: coverpoint mc_scope {
      bins participant = {SCOPE_PARTICIPANT};
      bins firm = {SCOPE_FIRM};
      bins stp_group = {SCOPE_STP_GROUP};
      bins instrument = {SCOPE_INSTRUMENT};
      bins invalid = {[4 : 255]};
    }
    cp_valid_scope: coverpoint mc_scope {
      bins participant = {SCOPE_PARTICIPANT};
      bins firm = {SCOPE_FIRM};
      bins stp_group = {SCOPE_STP_GROUP};
      bins instrument = {SCOPE_INSTRUMENT};
    }
    cp_state: coverpoint state {
      bins open = {STATE_OPEN}; bins halted = {STATE_HALTED}; bins closed = {STATE_CLOSED};
    }
    x_scope_state: cross cp_valid_scope, cp_state;
  endgroup

  covergroup stp_cg;
    cp_policy: coverpoint applied_policy {
      bins cancel_newest = {POL_CANCEL_NEWEST};
      bins cancel_oldest = {POL_CANCEL_OLDEST};
      bins cancel_both = {POL_CANCEL_BOTH};
      bins decrement = {POL_DECREMENT};
      bins skip = {POL_SKIP};
    }
    cp_scope: coverpoint scope {
      bins participant = {SCOPE_PARTICIPANT};
      bins firm = {SCOPE_FIRM};
      bins stp_group = {SCOPE_STP_GROUP};
    }
    cp_aggressor: coverpoint aggressor_kind {
      bins limit = {AGGRESSOR_LIMIT};
      bins market = {AGGRESSOR_MARKET};
      bins ioc = {AGGRESSOR_IOC};
      bins fok = {AGGRESSOR_FOK};
      bins modify = {AGGRESSOR_MODIFY};
    }
    cp_decrement_lots: coverpoint equal_lots {bins equal = {1}; bins unequal = {0};}
    x_policy_scope: cross cp_policy, cp_scope;
    x_aggressor_policy: cross cp_aggressor, cp_policy;
  endgroup

  function new();
    message_cg = new();
    framed_cg  = new();
    state_cg   = new();
    add_cg     = new();
    modify_cg  = new();
    cancel_cg  = new();
    mass_cg    = new();
    stp_cg     = new();
  endfunction

  // Sampled against the model's book and active tables just before the
  // model applies the message, which is the state the block sees
  function void sample (ldw_msg m, ldw_model model);
    ldw_order resting;
    bit       fields_valid;
    samples++;
    defect = int'(m.defect);
    message_cg.sample();
    if (m.defect != FRAME_OK) return;

    msg_type = int'(m.msg_type);
    known_instrument = int'(m.instrument) < int'(model.instr_count);
    if (!model.seq_valid || m.seq_num == model.last_seq + 1) sequence_kind = SEQ_NEXT;
    else if (m.seq_num > model.last_seq) sequence_kind = SEQ_GAP;
    else sequence_kind = SEQ_STALE;
    framed_cg.sample();
    if (sequence_kind == SEQ_STALE || !known_instrument) return;
    if (!(m.msg_type inside {[MSG_ADD : MSG_MASS_CANCEL]})) return;

    state = int'(model.effective_state(m.instrument));
    state_cg.sample();

    order_type = int'(m.order_type);
    side = int'(m.side);
    policy = int'(m.policy);
    scope = int'(model.inst_scope[0][m.instrument]);
    if (int'(m.participant) >= int'(model.part_count)) participant_kind = PART_OUT_OF_RANGE;
    else if (!model.part_valid[0][m.participant]) participant_kind = PART_NOT_VALID;
    else participant_kind = PART_VALID;
    if (m.quantity == 0) quantity_kind = QTY_ZERO;
    else if (m.quantity == 1) quantity_kind = QTY_ONE;
    else if (m.quantity == 5 || m.quantity == 10) quantity_kind = QTY_LOT;
    else if (m.quantity <= 20) quantity_kind = QTY_SMALL;
    else quantity_kind = QTY_LARGE;
    resting = null;
    if (model.orders.exists(order_key(m.instrument, m.order_id)))
      resting = model.orders[order_key(m.instrument, m.order_id)];

    case (m.msg_type)
      MSG_ADD: begin
        duplicate  = resting != null;
        price_kind = int'(classify_price(model, m.instrument, m.side[0], m.price));
        add_cg.sample();
        fields_valid = participant_kind == PART_VALID && m.side <= SIDE_SELL &&
            m.order_type <= OT_POST_ONLY && m.policy <= POL_SKIP && m.quantity != 0;
        if (fields_valid && resting == null && m.order_type != OT_POST_ONLY)
          sample_stp(model, m, m.side[0], m.order_type == OT_MARKET, null);
      end
      MSG_MODIFY: begin
        if (resting == null) target_kind = TARGET_UNKNOWN;
        else if (m.price != resting.price) target_kind = TARGET_REPRICED;
        else if (m.quantity > resting.remaining) target_kind = TARGET_INCREASED;
        else if (m.quantity == resting.remaining) target_kind = TARGET_UNCHANGED;
        else target_kind = TARGET_IN_PLACE;
        modify_cg.sample();
        fields_valid = participant_kind == PART_VALID && m.order_type == OT_LIMIT &&
            m.policy <= POL_SKIP && m.quantity != 0;
        if (fields_valid && (target_kind == TARGET_REPRICED || target_kind == TARGET_INCREASED))
          sample_stp(model, m, resting.side, 1'b0, resting);
      end
      MSG_CANCEL: begin
        target_kind = resting == null ? TARGET_UNKNOWN : TARGET_UNCHANGED;
        cancel_cg.sample();
      end
      default: begin
        mc_scope = int'(m.mc_scope);
        mass_cg.sample();
      end
    endcase
  endfunction

  function price_kind_e classify_price(ldw_model model, bit [7:0] instrument, bit side,
                                       bit [31:0] price);
    bit [32:0] low = 33'(model.anchor[instrument][side]);
    bit [32:0] high = low + 33'(BAND_TICKS - 1);
    if (33'(price) < low) return PRICE_BELOW_BAND;
    if (33'(price) > high) return PRICE_ABOVE_BAND;
    if (33'(price) == low) return PRICE_LOW_EDGE;
    if (33'(price) == high) return PRICE_HIGH_EDGE;
    if (model.crosses(instrument, side, price, 1'b0)) return PRICE_CROSSING;
    return PRICE_PASSIVE;
  endfunction

  // An aggressor on an open instrument whose price reaches an own resting
  // order. The first own order met is compared with what is left of the
  // aggressor at that point, for decrement and cancel with equal lots.
  function void sample_stp(ldw_model model, ldw_msg m, bit side, bit market, ldw_order modified);
    ldw_order        aggressor = new();
    ldw_level        lvl;
    ldw_order        o;
    bit       [31:0] remaining = m.quantity;
    if (model.effective_state(m.instrument) != STATE_OPEN) return;
    if (!market && !model.band_holds(model.anchor[m.instrument][side], m.price)) return;
    aggressor.instrument = m.instrument;
    aggressor.side = side;
    aggressor.participant = modified != null ? modified.participant : m.participant;
    aggressor.firm = modified != null ? modified.firm : m.firm;
    aggressor.stp_key = modified != null ? modified.stp_key : m.stp_key;
    applied_policy = m.policy != POL_NONE ? int'(m.policy) :
        int'(model.part_policy[0][m.participant]);
    if (modified != null) aggressor_kind = AGGRESSOR_MODIFY;
    else if (m.order_type == OT_MARKET) aggressor_kind = AGGRESSOR_MARKET;
    else if (m.order_type == OT_IOC) aggressor_kind = AGGRESSOR_IOC;
    else if (m.order_type == OT_FOK) aggressor_kind = AGGRESSOR_FOK;
    else aggressor_kind = AGGRESSOR_LIMIT;

    lvl = model.best_level(m.instrument, !side);
    while (lvl != null) begin
      if (!market && !model.price_crosses(side, m.price, lvl.price)) return;
      for (int i = 0; i < lvl.orders.size(); i++) begin
        o = lvl.orders[i];
        if (model.is_own(aggressor, o, scope[1:0])) begin
          equal_lots = applied_policy == POL_DECREMENT ? int'(remaining == o.remaining) : -1;
          stp_samples++;
          stp_cg.sample();
          return;
        end
        remaining -= remaining < o.remaining ? remaining : o.remaining;
        if (remaining == 0) return;
      end
      lvl = model.next_level(m.instrument, !side, lvl.price);
    end
  endfunction
endclass
