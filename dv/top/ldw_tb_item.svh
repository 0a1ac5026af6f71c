// Constrained-random order message

typedef enum bit [2:0] {
  PRICE_PASSIVE,
  PRICE_CROSSING,
  PRICE_LOW_EDGE,
  PRICE_HIGH_EDGE,
  PRICE_BELOW_BAND,
  PRICE_ABOVE_BAND
} price_kind_e;

typedef enum bit [3:0] {
  FAULT_NONE,
  FAULT_SEQUENCE,
  FAULT_INSTRUMENT,
  FAULT_PARTICIPANT,
  FAULT_SIDE,
  FAULT_ORDER_TYPE,
  FAULT_POLICY,
  FAULT_QUANTITY,
  FAULT_SCOPE
} field_fault_e;

typedef enum bit [1:0] {
  LOT_FIVE,
  LOT_TEN,
  LOT_SMALL,
  LOT_LARGE
} lot_e;

typedef enum bit [1:0] {
  CHANGE_IN_PLACE,
  CHANGE_PRICE,
  CHANGE_UP
} change_e;

// Book, sequence and pools that the random messages are drawn against
class ldw_stim_context;
  ldw_model              model;
  ldw_msg_builder        builder;

  int unsigned           instruments;
  int unsigned           participants        = 8;
  int unsigned           firms               = 4;
  int unsigned           stp_keys            = 4;
  int unsigned           refused_participant = 8;

  // Prices gather around the centre, and a touch further away than the
  // window is ignored so that one stray order cannot drag the book along
  bit             [31:0] center              = 1024;
  int unsigned           window              = 32;

  bit             [63:0] next_order_id       = 1;
  bit             [63:0] next_unknown_id     = 64'h8000_0000_0000_0000;

  function new(ldw_model model, ldw_msg_builder builder, int unsigned instruments);
    this.model       = model;
    this.builder     = builder;
    this.instruments = instruments;
  endfunction

  function bit [31:0] touch(bit [7:0] instrument, bit side);
    ldw_level best = model.best_level(instrument, side);
    if (best == null) return center;
    if (best.price + window < center || best.price > center + window) return center;
    return best.price;
  endfunction

  function bit [31:0] price_for(bit [7:0] instrument, bit side, price_kind_e kind,
                                int unsigned offset);
    bit [31:0] low = model.anchor[instrument][side];
    bit [31:0] high = low + BAND_TICKS - 1;
    bit [31:0] opposite = touch(instrument, !side);
    case (kind)
      PRICE_PASSIVE: return side ? opposite + 1 + offset : opposite - 1 - offset;
      PRICE_CROSSING: return side ? opposite - offset : opposite + offset;
      PRICE_LOW_EDGE: return low;
      PRICE_HIGH_EDGE: return high;
      PRICE_BELOW_BAND: return low > offset ? low - 1 - offset : high + 1 + offset;
      default: return high + 1 + offset;
    endcase
  endfunction

  // A resting order of the model's book, on the given side if it has one
  function ldw_order resting(bit [7:0] instrument, bit side, int unsigned pick);
    ldw_price_list list;
    ldw_level      lvl;
    for (int turn = 0; turn < 2; turn++) begin
      bit s = side ^ 1'(turn);
      if (!model.prices.exists({instrument, s})) continue;
      list = model.prices[{instrument, s}];
      if (list.prices.size() == 0) continue;
      lvl = model.levels[level_key(instrument, s, list.prices[pick%list.prices.size()])];
      return lvl.orders[(pick/7)%lvl.orders.size()];
    end
    return null;
  endfunction

  // An order at the touch of a side that has an own order on the other side,
  // or null. A sweep from the other side meets it before anything deeper.
  function ldw_order touch_with_partner(bit [7:0] instrument, bit side);
    ldw_level best = model.best_level(instrument, side);
    if (best == null) return null;
    foreach (best.orders[i]) if (own_partner(best.orders[i]) != null) return best.orders[i];
    return null;
  endfunction

  // A resting order on the other side that is an own order of the given one
  // in its instrument's scope
  function ldw_order own_partner(ldw_order o);
    ldw_price_list list;
    bit            s = !o.side;
    if (!model.prices.exists({o.instrument, s})) return null;
    list = model.prices[{o.instrument, s}];
    foreach (list.prices[i]) begin
      ldw_level lvl = model.levels[level_key(o.instrument, s, list.prices[i])];
      foreach (lvl.orders[j])
      if (model.is_own(o, lvl.orders[j], model.inst_scope[0][o.instrument])) return lvl.orders[j];
    end
    return null;
  endfunction
endclass

// The simulator draws the bucket of every dist first and holds it as a hard
// constraint, so a with-constraint or an implication that contradicts a dist
// makes randomize() fail. Each dist below is therefore on a selector that no
// other constraint narrows, and the fields follow the selectors. A block
// with a dist that a derived class overrides with another dist still draws
// from the base class's buckets, so a derived class changes the weights
// below, or overrides a block with a plain constraint.
class ldw_msg_item extends ldw_msg;
  ldw_stim_context          stim;

  int unsigned              instr_count;
  int unsigned              part_count;
  int unsigned              instruments;
  int unsigned              participants;
  int unsigned              firms;
  int unsigned              stp_keys;
  int unsigned              refused_participant;

  rand field_fault_e        fault;
  rand bit                  refused_in_table;
  rand price_kind_e         price_kind;
  rand bit           [ 2:0] price_offset;
  rand bit           [ 2:0] add_type;
  rand bit                  post_only_modify;
  rand bit                  override;
  rand bit           [ 2:0] override_policy;
  rand lot_e                lot;
  rand change_e             change;
  rand bit                  duplicate_id;
  rand bit                  unknown_id;
  rand bit                  sequence_gap;
  rand bit           [ 1:0] mass_scope;
  rand bit           [15:0] pick;

  // Weights
  int unsigned              weight_add           = 60;
  int unsigned              weight_cancel        = 12;
  int unsigned              weight_modify        = 15;
  int unsigned              weight_mass_cancel   = 3;
  int unsigned              weight_unknown_type  = 1;
  int unsigned              weight_limit         = 60;
  int unsigned              weight_market        = 5;
  int unsigned              weight_ioc           = 15;
  int unsigned              weight_fok           = 10;
  int unsigned              weight_post_only     = 10;
  int unsigned              weight_passive       = 65;
  int unsigned              weight_crossing      = 20;
  int unsigned              weight_low_edge      = 4;
  int unsigned              weight_high_edge     = 4;
  int unsigned              weight_below_band    = 3;
  int unsigned              weight_above_band    = 4;
  int unsigned              weight_five          = 25;
  int unsigned              weight_ten           = 25;
  int unsigned              weight_small         = 40;
  int unsigned              weight_large         = 10;
  int unsigned              weight_no_override   = 70;
  int unsigned              weight_override      = 30;
  int unsigned              weight_no_fault      = 100;
  int unsigned              weight_fault         = 1;
  int unsigned              weight_part_fault    = 3;
  int unsigned              weight_type_fault    = 2;
  int unsigned              weight_scope_fault   = 3;

  function new(ldw_stim_context stim);
    this.stim           = stim;
    instr_count         = stim.model.instr_count;
    part_count          = stim.model.part_count;
    instruments         = stim.instruments;
    participants        = stim.participants;
    firms               = stim.firms;
    stp_keys            = stim.stp_keys;
    refused_participant = stim.refused_participant;
  endfunction

  // Mix
  constraint c_msg_type {
    msg_type dist {
      MSG_ADD         := weight_add,
      MSG_CANCEL      := weight_cancel,
      MSG_MODIFY      := weight_modify,
      MSG_MASS_CANCEL := weight_mass_cancel,
      [5 : 255]       :/ weight_unknown_type
    };
  }
  constraint c_add_type {
    add_type dist {
      OT_LIMIT     := weight_limit,
      OT_MARKET    := weight_market,
      OT_IOC       := weight_ioc,
      OT_FOK       := weight_fok,
      OT_POST_ONLY := weight_post_only
    };
  }
  constraint c_post_only_modify {
    post_only_modify dist {
      0 := 80,
      1 := 20
    };
  }
  constraint c_override {
    override dist {
      0 := weight_no_override,
      1 := weight_override
    };
  }

  // A plain range would be left to the solver, which favours some values
  constraint c_override_policy {
    override_policy dist {
      POL_CANCEL_NEWEST := 1,
      POL_CANCEL_OLDEST := 1,
      POL_CANCEL_BOTH   := 1,
      POL_DECREMENT     := 1,
      POL_SKIP          := 1
    };
  }
  constraint c_lot {
    lot dist {
      LOT_FIVE  := weight_five,
      LOT_TEN   := weight_ten,
      LOT_SMALL := weight_small,
      LOT_LARGE := weight_large
    };
  }
  constraint c_price_kind {
    price_kind dist {
      PRICE_PASSIVE    := weight_passive,
      PRICE_CROSSING   := weight_crossing,
      PRICE_LOW_EDGE   := weight_low_edge,
      PRICE_HIGH_EDGE  := weight_high_edge,
      PRICE_BELOW_BAND := weight_below_band,
      PRICE_ABOVE_BAND := weight_above_band
    };
  }
  constraint c_change {
    change dist {
      CHANGE_IN_PLACE := 40,
      CHANGE_PRICE    := 45,
      CHANGE_UP       := 15
    };
  }
  constraint c_mass_scope {
    mass_scope dist {
      SCOPE_PARTICIPANT := 1,
      SCOPE_FIRM        := 1,
      SCOPE_STP_GROUP   := 1,
      SCOPE_INSTRUMENT  := 1
    };
  }
  constraint c_ids {
    duplicate_id dist {
      0 := 98,
      1 := 2
    };
    unknown_id dist {
      0 := 94,
      1 := 6
    };
  }
  constraint c_sequence_gap {
    sequence_gap dist {
      0 := 99,
      1 := 1
    };
  }
  constraint c_fault {
    fault dist {
      FAULT_NONE        := weight_no_fault,
      FAULT_SEQUENCE    := weight_fault,
      FAULT_INSTRUMENT  := weight_fault,
      FAULT_PARTICIPANT := weight_part_fault,
      FAULT_SIDE        := weight_fault,
      FAULT_ORDER_TYPE  := weight_type_fault,
      FAULT_POLICY      := weight_fault,
      FAULT_QUANTITY    := weight_fault,
      FAULT_SCOPE       := weight_scope_fault
    };
    refused_in_table dist {
      0 := 1,
      1 := 1
    };
  }
  constraint c_defect {
    defect dist {
      FRAME_OK          := 97,
      FRAME_BAD_TKEEP   := 1,
      FRAME_EARLY_TLAST := 1,
      FRAME_LATE_TLAST  := 1
    };
  }
  constraint c_gap {
    gap_before dist {
      0 := 85,
      [1 : 6] :/ 15
    };
  }

  // Fields. A fault breaks its field in every message, and a message that
  // does not use the field stays valid, so that the fault and the message
  // type are drawn apart. An unknown instrument needs fewer than 256.
  constraint c_instrument {
    fault != FAULT_INSTRUMENT || instr_count >= 256 -> instrument < instruments;
    fault == FAULT_INSTRUMENT && instr_count < 256 -> instrument >= instr_count;
  }
  constraint c_side {
    fault != FAULT_SIDE -> side <= SIDE_SELL;
    fault == FAULT_SIDE -> side > SIDE_SELL;
  }
  constraint c_order_type {
    fault != FAULT_ORDER_TYPE && msg_type == MSG_MODIFY ->
    order_type == (post_only_modify ? OT_POST_ONLY : OT_LIMIT);
    fault != FAULT_ORDER_TYPE && msg_type != MSG_MODIFY -> order_type == 8'(add_type);
    fault == FAULT_ORDER_TYPE && msg_type == MSG_MODIFY ->
    !(order_type inside {OT_LIMIT, OT_POST_ONLY});
    fault == FAULT_ORDER_TYPE && msg_type != MSG_MODIFY -> order_type > OT_POST_ONLY;
  }
  constraint c_policy {
    fault != FAULT_POLICY && !override -> policy == POL_NONE;
    fault != FAULT_POLICY && override -> policy == 8'(override_policy);
    fault == FAULT_POLICY -> policy > POL_SKIP;
  }

  // An aggressor under decrement and cancel carries a round lot, as most
  // resting orders do, so both sides often reach 0 together
  constraint c_quantity {
    fault == FAULT_QUANTITY -> quantity == 0;
    fault != FAULT_QUANTITY && policy == POL_DECREMENT -> quantity inside {5, 10};
    fault != FAULT_QUANTITY && policy != POL_DECREMENT && lot == LOT_FIVE -> quantity == 5;
    fault != FAULT_QUANTITY && policy != POL_DECREMENT && lot == LOT_TEN -> quantity == 10;
    fault != FAULT_QUANTITY && policy != POL_DECREMENT && lot == LOT_SMALL ->
    quantity inside {[1 : 20]};
    fault != FAULT_QUANTITY && policy != POL_DECREMENT && lot == LOT_LARGE ->
    quantity inside {[21 : 200]};
  }

  // Small pools, so that orders collide in every scope
  constraint c_participant {
    fault != FAULT_PARTICIPANT -> participant < participants;
    fault == FAULT_PARTICIPANT && refused_in_table -> participant == refused_participant;
    fault == FAULT_PARTICIPANT && !refused_in_table -> participant >= part_count;
  }
  constraint c_pools {
    firm < firms;
    stp_key < stp_keys;
  }
  constraint c_mass_cancel {
    fault != FAULT_SCOPE -> mc_scope == 8'(mass_scope);
    fault == FAULT_SCOPE -> mc_scope > SCOPE_FAULT_HALTED;
    mc_scope == SCOPE_PARTICIPANT -> mc_value < participants;
    mc_scope == SCOPE_FIRM -> mc_value < firms;
    mc_scope == SCOPE_STP_GROUP -> mc_value inside {[1 : stp_keys - 1]};
  }

  constraint c_framing {
    defect_beat inside {[0 : 3]};
    defect == FRAME_EARLY_TLAST -> defect_beat <= 2;
    extra_beats inside {[1 : 3]};
  }

  // The order ID, the price and the sequence number depend on the book and
  // on the messages sent before, so they are set here
  function void post_randomize();
    ldw_order target;
    bit       order_side = side[0];

    fill_reserved();

    // Sequence number, left unused by a broken message as the block does
    if (defect != FRAME_OK) begin
      seq_num = stim.builder.next_sequence;
    end else if (fault == FAULT_SEQUENCE) begin
      seq_num = stim.builder.next_sequence - 1 - 64'(pick % 3);
    end else begin
      if (sequence_gap) stim.builder.next_sequence += 1 + 64'(pick % 3);
      seq_num = stim.builder.next_sequence++;
    end

    // Order ID and price
    case (msg_type)
      MSG_ADD: begin
        target = duplicate_id ? stim.resting(instrument, order_side, pick) : null;
        if (target != null) order_id = target.order_id;
        else order_id = stim.next_order_id++;
        price = stim.price_for(instrument, order_side, price_kind, price_offset);
      end
      MSG_CANCEL, MSG_MODIFY: begin
        target = unknown_id ? null : stim.resting(instrument, order_side, pick);
        if (target != null) begin
          order_id   = target.order_id;
          order_side = target.side;
        end else begin
          order_id = stim.next_unknown_id++;
        end
        price = stim.price_for(instrument, order_side, price_kind, price_offset);
        if (msg_type == MSG_MODIFY && target != null && fault != FAULT_QUANTITY) begin
          if (change == CHANGE_IN_PLACE) begin
            price = target.price;
            quantity = target.remaining > price_offset ? target.remaining - price_offset :
                target.remaining;
          end else if (change == CHANGE_UP) begin
            price    = target.price;
            quantity = target.remaining + 1 + price_offset;
          end
        end
      end
      default: begin
        order_id = 64'(pick);
        price    = 32'(pick);
      end
    endcase
  endfunction
endclass
