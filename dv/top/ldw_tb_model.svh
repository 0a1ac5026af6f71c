// Transaction-level book model
//
// Messages are applied one at a time in sequence order. Each call returns the
// records the block must send, split into instrument-ordered and unordered
// ones, and the level deltas of the message.

class ldw_order;
  bit     [ 7:0] instrument;
  bit            side;
  bit     [63:0] order_id;
  bit     [31:0] price;
  bit     [31:0] remaining;
  bit     [ 7:0] order_type;
  bit     [15:0] participant;
  bit     [15:0] firm;
  bit     [15:0] stp_key;
  bit     [31:0] stamp;

  // Time priority, across every level
  longint        arrival;

  // Storage errors: a slot that does not decode, a bucket behind a cut link,
  // an order-ID entry lost
  bit            damaged;
  bit            cut_off;
  bit            id_lost;

  function bit [71:0] key();
    return order_key(instrument, order_id);
  endfunction
endclass

class ldw_level;
  bit       [ 7:0] instrument;
  bit              side;
  bit       [31:0] price;
  ldw_order        orders      [$];
  int              cut_buckets;

  function bit [47:0] total();
    bit [47:0] sum = 0;
    foreach (orders[i]) sum += 48'(orders[i].remaining);
    return sum;
  endfunction
endclass

// Occupied prices of one side of one instrument, ascending
class ldw_price_list;
  bit [31:0] prices[$];

  function void insert(bit [31:0] price);
    int position = prices.size();
    while (position > 0 && prices[position-1] > price) position--;
    prices.insert(position, price);
  endfunction

  function void remove(bit [31:0] price);
    foreach (prices[i]) begin
      if (prices[i] == price) begin
        prices.delete(i);
        return;
      end
    end
  endfunction
endclass

// A requeued order as it stood before its modify, so that a capacity reject
// by the block can put it back
class ldw_requeue;
  ldw_order        order;
  bit       [31:0] price;
  bit       [31:0] remaining;
  bit       [ 7:0] order_type;
  bit       [31:0] stamp;
  longint          arrival;
  int              position;
endclass

// A covered order that the block may still hold, with its MASS_CANCEL record
class ldw_ghost;
  ldw_order  order;
  ldw_record record;

  function bit [103:0] key();
    return {record.other[31:0], order.key()};
  endfunction
endclass

// How a message met a covered order. At: its record comes after the given
// number of the message's records. Near: next to the message's records, not
// after them. Maybe: next to them if at all, and the order may stay.
typedef enum {
  MEET_AT,
  MEET_NEAR,
  MEET_MAYBE
} ldw_meet_kind;

// Where a message expects the MASS_CANCEL record of a covered order it met.
// The scoreboard fills in the message.
class ldw_mass_place;
  bit           [103:0] key;
  ldw_meet_kind         kind;
  int                   slot;
  int                   rank;
  int                   msg_index;
  ldw_msg               source;
endclass

// Quantity removed by a mass cancel from one level, for the delta check
class ldw_covered;
  bit [40:0] level;
  bit [31:0] quantity;
  bit [71:0] order;
  bit        empty_level;
endclass

class ldw_outcome;
  ldw_msg              msg;
  int                  index;
  bit            [7:0] instrument;
  bit                  ordered;
  ldw_record           records     [$];
  ldw_record           unordered   [$];
  ldw_record           mass_cancels[$];
  ldw_record           mass_done   [$];
  ldw_covered          covered     [$];
  ldw_mass_place       places      [$];
  ldw_delta            deltas      [$];
endclass

// Tables as they stood when a commit was requested
class ldw_tables;
  bit [1:0] inst_state [256];
  bit [1:0] inst_scope [256];
  bit       part_valid [ ];
  bit [2:0] part_policy[ ];
endclass

class ldw_model;
  // Ways of a level hash set, and the offset of bank 1 in a set number
  localparam int HashWays = 8;
  localparam int HashBank = 1 << 16;

  int unsigned          instr_count;
  int unsigned          part_count;
  int unsigned          bucket_count;
  int unsigned          level_count;
  int unsigned          oid_rows;

  // Tables, index 0 active and 1 shadow
  bit            [ 1:0] inst_state             [  2]          [256];
  bit            [ 1:0] inst_scope             [  2]          [256];
  bit                   part_valid             [  2]          [ ];
  bit            [ 2:0] part_policy            [  2]          [ ];
  bit                   fault_halt             [256];
  bit            [ 1:0] scope_history          [256]          [256];

  bit            [ 7:0] epoch;
  ldw_tables            pending_commits        [  $];
  longint               commits_applied;
  bit            [31:0] anchor                 [256]          [  2];
  bit            [31:0] generation;
  bit                   seq_valid;
  bit            [63:0] last_seq;

  ldw_level             levels[bit                    [40:0]];
  ldw_price_list        prices[bit                    [ 8:0]];
  ldw_order             orders[bit                    [71:0]];
  ldw_order             attributes[bit                [71:0]];
  // Accepted adds by sequence number, for the scoreboard's lives. A reused
  // order ID overwrites attributes before the records of the order it
  // replaces have all come out.
  ldw_order             accepted_adds[bit             [63:0]];

  // Orders that left the book without a record, and cases the specification leaves open
  bit                   silent[bit                    [71:0]];
  string                open_cases             [  $];
  int                   oid_fault[int];

  // Resting orders whose order-ID entry is lost, so their ID is free again
  ldw_order             lost_ids               [  $];

  // Levels whose delete faulted, kept by the block with an empty chain until
  // a mass cancel of the instrument deletes them
  bit                   delete_fault[bit              [ 8:0]];
  bit                   stale_levels[bit              [40:0]];
  bit                   level_faulted;

  // Messages by sequence number, and re-anchors by instrument, whose
  // dispatch payload will not decode
  bit                   payload_fault[bit             [63:0]];
  bit                   reanchor_fault[int];

  // Adds whose level lookup or create will meet a word that does not decode,
  // by instrument, and whether that word is shared
  bit                   add_fault[int];

  // Levels whose identity or body word will not decode when a recovery
  // reaches them, with the buckets of their chain. Their orders leave without
  // a record and their last delta is not compared.
  int                   lost_identity[bit             [40:0]];
  int                   lost_body[bit                 [40:0]];
  bit                   forgiven_levels[bit           [40:0]];

  // Levels whose chain an ordinary pass cut, held with their remaining orders
  // until a recovery, and the cut-off orders by key with the level they left.
  // A cut-off order keeps its order-ID entry until the recovery.
  bit                   held_levels[bit               [40:0]];
  bit            [40:0] cut_ids[bit                   [71:0]];

  // Hash sets of level keys in bank 0 and bank 1, as a test found them. A
  // new level of such a key needs a way in one of its two sets. They stay
  // known across a reset.
  int                   hash_sets[bit                 [40:0]] [  2];

  // Records of held levels that have left the book, by instrument. They
  // count against LEVEL_COUNT until a recovery covers the instrument.
  int                   held_records[int];

  // Requeued modifies that the block may refuse for capacity, by sequence number
  ldw_requeue           requeues[bit                  [63:0]];

  // Covered orders by instrument and side, until a message meets them or
  // their record comes out, and the arrival count for time priority
  ldw_ghost             ghosts[bit                    [ 8:0]] [  $];
  longint               arrivals;

  // Instruments covered by the mass cancel being modelled
  bit                   mask_now               [256];
  bit                   shared_fault_seen;

  // Saturating counters of LOST_BUCKETS, LOST_ORDERS and LOST_OID_ENTRIES
  int unsigned          lost_buckets;
  int unsigned          lost_orders;
  int unsigned          lost_oid_entries;
  int unsigned          lost_levels;

  // Counters as the registers should show them
  int unsigned          cnt_msg                [  5];
  int unsigned          cnt_trades;
  int unsigned          cnt_seq_gaps;
  int unsigned          cnt_framing;
  int unsigned          cnt_mass_removed;
  int unsigned          cnt_acks;
  int unsigned          cnt_reject             [ 32];
  int unsigned          cnt_stp                [  8];

  int                   near_capacity_warnings;
  int                   peak_orders;
  int                   peak_levels;

  // Per-message state
  ldw_outcome           out;
  ldw_msg               msg;
  bit                   msg_epoch_either;
  bit            [47:0] touched_total[bit             [40:0]];
  bit            [15:0] touched_count[bit             [40:0]];
  bit            [40:0] touched_order          [  $];
  bit                   requeued_from[bit             [40:0]];

  // Covered orders on the path of the message, in sweep order, and those it met
  ldw_ghost             path                   [  $];
  int                   path_next;
  ldw_ghost             met                    [  $];

  function new(int unsigned instr_count, int unsigned part_count, int unsigned bucket_count,
               int unsigned level_count, int unsigned oid_rows);
    this.instr_count  = instr_count;
    this.part_count   = part_count;
    this.bucket_count = bucket_count;
    this.level_count  = level_count;
    this.oid_rows     = oid_rows;
    part_valid[0]     = new[part_count];
    part_valid[1]     = new[part_count];
    part_policy[0]    = new[part_count];
    part_policy[1]    = new[part_count];
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 256; i++) begin
        inst_state[c][i] = STATE_OPEN;
        inst_scope[c][i] = SCOPE_PARTICIPANT;
      end
      for (int p = 0; p < int'(part_count); p++) begin
        part_valid[c][p]  = 1'b1;
        part_policy[c][p] = POL_CANCEL_NEWEST;
      end
    end
    for (int i = 0; i < 256; i++) begin
      fault_halt[i] = 1'b0;
      anchor[i][0] = 0;
      anchor[i][1] = 0;
      scope_history[0][i] = SCOPE_PARTICIPANT;
    end
    epoch      = 0;
    generation = 0;
    seq_valid  = 1'b0;
    last_seq   = 0;
    pending_commits.delete();
    commits_applied = 0;
    levels.delete();
    prices.delete();
    orders.delete();
    attributes.delete();
    silent.delete();
    open_cases.delete();
    oid_fault.delete();
    lost_ids.delete();
    delete_fault.delete();
    stale_levels.delete();
    payload_fault.delete();
    reanchor_fault.delete();
    add_fault.delete();
    lost_identity.delete();
    lost_body.delete();
    forgiven_levels.delete();
    held_levels.delete();
    cut_ids.delete();
    held_records.delete();
    requeues.delete();
    ghosts.delete();
    arrivals          = 0;
    shared_fault_seen = 1'b0;
    lost_levels       = 0;
    level_faulted     = 1'b0;
    lost_buckets      = 0;
    lost_orders       = 0;
    lost_oid_entries  = 0;
    foreach (cnt_msg[i]) cnt_msg[i] = 0;
    foreach (cnt_reject[i]) cnt_reject[i] = 0;
    foreach (cnt_stp[i]) cnt_stp[i] = 0;
    cnt_trades       = 0;
    cnt_seq_gaps     = 0;
    cnt_framing      = 0;
    cnt_mass_removed = 0;
    cnt_acks         = 0;
  endfunction

  // Software side

  function void write_inst_shadow(int instrument, bit [1:0] state, bit [1:0] scope);
    inst_state[1][instrument] = state;
    inst_scope[1][instrument] = scope;
  endfunction

  function void write_part_shadow(int participant, bit valid, bit [2:0] policy);
    part_valid[1][participant]  = valid;
    part_policy[1][participant] = policy;
  endfunction

  // Returns the epoch before the commit. The shadow is copied
  // now, so software must not write it again until the block shows the
  // commit applied, because the block copies it when the commit lands.
  function bit [7:0] request_commit();
    ldw_tables t = copy_tables(1);
    pending_commits.push_back(t);
    for (int i = 0; i < 256; i++) scope_history[latest_epoch()][i] = t.inst_scope[i];
    return latest_epoch() - 8'd1;
  endfunction

  // Applies the oldest requested commit
  function void commit();
    ldw_tables t;
    if (pending_commits.size() == 0) void'(request_commit());
    t              = pending_commits.pop_front();
    inst_state[0]  = t.inst_state;
    inst_scope[0]  = t.inst_scope;
    part_valid[0]  = t.part_valid;
    part_policy[0] = t.part_policy;
    epoch++;
    commits_applied++;
  endfunction

  function bit [7:0] latest_epoch();
    return epoch + 8'(pending_commits.size());
  endfunction

  // Epoch as a count of commits, which does not wrap
  function longint latest_count();
    return commits_applied + longint'(pending_commits.size());
  endfunction

  function longint epoch_count(bit [7:0] value);
    return latest_count() - longint'(8'(latest_epoch() - value));
  endfunction

  // Only adds and modifies that pass the sequence and type checks read the tables
  function bit reads_tables(ldw_msg m);
    if (m.msg_type != MSG_ADD && m.msg_type != MSG_MODIFY) return 1'b0;
    if (seq_valid && m.seq_num <= last_seq) return 1'b0;
    return int'(m.instrument) < int'(instr_count);
  endfunction

  function ldw_tables active_tables();
    return copy_tables(0);
  endfunction

  // Copy of the active (0) or shadow (1) tables
  function ldw_tables copy_tables(int bank);
    ldw_tables t = new();
    t.inst_state  = inst_state[bank];
    t.inst_scope  = inst_scope[bank];
    t.part_valid  = part_valid[bank];
    t.part_policy = part_policy[bank];
    return t;
  endfunction

  // True when the message's outcome is the same under the active tables and
  // the given ones, by default those of the oldest pending commit
  function bit tables_agree(ldw_msg m, ldw_tables t = null);
    if (t == null && pending_commits.size() > 0) t = pending_commits[0];
    if (t == null || !reads_tables(m)) return 1'b1;
    if (inst_state[0][m.instrument] != t.inst_state[m.instrument]) return 1'b0;
    if (inst_scope[0][m.instrument] != t.inst_scope[m.instrument]) return 1'b0;
    if (int'(m.participant) < int'(part_count)) begin
      if (part_valid[0][m.participant] != t.part_valid[m.participant]) return 1'b0;
      if (part_policy[0][m.participant] != t.part_policy[m.participant]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit [1:0] effective_state(int instrument);
    if (inst_state[0][instrument] == STATE_CLOSED) return STATE_CLOSED;
    if (inst_state[0][instrument] == STATE_HALTED || fault_halt[instrument]) return STATE_HALTED;
    return STATE_OPEN;
  endfunction

  function bit [2:0] reanchor(int instrument, bit side, bit [31:0] price);
    ldw_level lvl;
    if (reanchor_fault.exists(instrument)) begin
      reanchor_fault.delete(instrument);
      fault_halt[instrument] = 1'b1;
      return REANCHOR_FAULT;
    end
    if (effective_state(instrument) != STATE_HALTED) return REANCHOR_NOT_HALTED;
    foreach (levels[k]) begin
      lvl = levels[k];
      if (lvl.instrument == 8'(instrument) && lvl.side == side && !band_holds(price, lvl.price))
        return REANCHOR_OUT_OF_BAND;
    end
    anchor[instrument][side] = price;
    return REANCHOR_APPLIED;
  endfunction

  // Storage errors

  function int unsigned saturate(int unsigned count, int unsigned step);
    longint sum = longint'(count) + longint'(step);
    return sum > 64'hffff_ffff ? 32'hffff_ffff : int'(sum);
  endfunction

  // Every resting order, those with a lost order-ID entry included
  function void resting_orders(ref ldw_order list[$]);
    list.delete();
    foreach (orders[k]) list.push_back(orders[k]);
    foreach (lost_ids[i]) list.push_back(lost_ids[i]);
  endfunction

  function int resting_count();
    return orders.num() + lost_ids.size();
  endfunction

  function bit holds(ldw_order o);
    if (o.id_lost) begin
      foreach (lost_ids[i]) if (lost_ids[i] == o) return 1'b1;
      return 1'b0;
    end
    return orders.exists(o.key()) && orders[o.key()] == o;
  endfunction

  // The slots of these orders no longer decode (status word, or attribute
  // word under a valid status). The next pass over their level drops them
  // without a record.
  function void damage_orders(bit [7:0] instrument);
    ldw_order list[$];
    resting_orders(list);
    foreach (list[i]) if (list[i].instrument == instrument) list[i].damaged = 1'b1;
  endfunction

  function void damage_order(bit [7:0] instrument, bit [63:0] order_id);
    bit [71:0] k = order_key(instrument, order_id);
    if (orders.exists(k)) orders[k].damaged = 1'b1;
  endfunction

  // The link word behind the first kept orders of a level no longer decodes.
  // The orders after them sit in the given number of buckets, which the next
  // pass over the level cuts off.
  function void cut_chain(bit [7:0] instrument, bit side, bit [31:0] price, int kept, int buckets);
    ldw_level lvl = levels[level_key(instrument, side, price)];
    for (int i = kept; i < lvl.orders.size(); i++) lvl.orders[i].cut_off = 1'b1;
    lvl.cut_buckets = buckets;
  endfunction

  // The order stays in the book, but a cancel or modify can no longer find
  // it, and an add may use its ID again
  function void lose_order_id(bit [7:0] instrument, bit [63:0] order_id);
    bit [71:0] k = order_key(instrument, order_id);
    if (!orders.exists(k)) return;
    orders[k].id_lost = 1'b1;
    lost_ids.push_back(orders[k]);
    orders.delete(k);
  endfunction

  // The next cancel or modify on the instrument reads order-ID words that do
  // not decode, as many as given. It ends with FAULT, the instrument is
  // fault-halted and the named order, if live, loses its entry.
  function void expect_oid_fault(int instrument, int entries = 1);
    oid_fault[instrument] = entries;
  endfunction

  function bit oid_fault_now();
    if (!oid_fault.exists(msg.instrument)) return 1'b0;
    lost_oid_entries = saturate(lost_oid_entries, oid_fault[msg.instrument]);
    oid_fault.delete(msg.instrument);
    fault(8'h00);
    lose_order_id(msg.instrument, msg.order_id);
    shared_fault();
    return 1'b1;
  endfunction

  // A word that can hold state of several instruments did not decode, so
  // every instrument is fault-halted. Tests call this only while traffic is
  // quiet, because the halt takes effect when the error is found.
  function void shared_fault();
    for (int i = 0; i < int'(instr_count); i++) fault_halt[i] = 1'b1;
    shared_fault_seen = 1'b1;
  endfunction

  // The next add on the instrument meets a hash set (shared) or a bitmap
  // word or side row (its own) that does not decode when it looks up or
  // creates its level. It is not carried out and ends with FAULT.
  function void expect_add_fault(int instrument, bit shared);
    add_fault[instrument] = shared;
  endfunction

  // A record word of this level will not decode when the next recovery
  // reaches it. A lost identity is counted in LOST_LEVELS by any recovery,
  // a lost body only by one that covers the level's instrument.
  function void lose_level(bit [7:0] instrument, bit side, bit [31:0] price, bit identity,
                           int buckets);
    bit [40:0] k = level_key(instrument, side, price);
    if (identity) lost_identity[k] = buckets;
    else lost_body[k] = buckets;
  endfunction

  // Free storage cut off a free list, counted when found
  function void lose_free_level();
    lost_levels = saturate(lost_levels, 1);
  endfunction

  function void lose_free_buckets(int buckets);
    lost_buckets = saturate(lost_buckets, buckets);
  endfunction

  // The next level delete on this side of the instrument reads a bitmap word
  // or side row that does not decode
  function void expect_delete_fault(bit [7:0] instrument, bit side);
    delete_fault[{instrument, side}] = 1'b1;
  endfunction

  function void expect_payload_fault(bit [63:0] seq_num);
    payload_fault[seq_num] = 1'b1;
  endfunction

  function void expect_reanchor_fault(int instrument);
    reanchor_fault[instrument] = 1'b1;
  endfunction

  // A held level ends its message with FAULT, but no word fails to decode,
  // so nothing sets the fault halt
  function void fault(bit [7:0] flags, bit halts = 1'b1);
    ldw_record r = record(REC_FAULT, msg.instrument);
    r.order_id = msg.order_id;
    r.other    = msg.seq_num;
    r.code     = RJ_ENGINE_FAULT;
    r.flags    = flags;
    emit(r);
    if (halts) fault_halt[msg.instrument] = 1'b1;
  endfunction

  function bit known(bit [71:0] k);
    return orders.exists(k);
  endfunction

  // A cancel or modify of a covered order removes it before its UNKNOWN_ID
  // reject, or after it
  function void meet_named(bit [71:0] k);
    ldw_ghost named = named_ghost(k);
    if (named != null) void'(meet(named, MEET_NEAR, 0));
  endfunction

  // A message that reads a damaged slot ends with FAULT, which only a check by rule follows
  function void meet_damaged(ldw_order o);
    if (o.damaged || o.cut_off)
      open_cases.push_back(
          $sformatf("message meets order %0d in a damaged bucket: %s", o.order_id, msg.describe()));
  endfunction

  // A cancel, modify or add that reaches a held level ends with FAULT and
  // changes nothing
  function bit held_by_id(bit [71:0] k);
    if (cut_ids.exists(k) && held_levels.exists(cut_ids[k])) return 1'b1;
    if (!orders.exists(k)) return 1'b0;
    return held_levels.exists(level_key(orders[k].instrument, orders[k].side, orders[k].price));
  endfunction

  function bit [40:0] order_level(ldw_order o);
    return level_key(o.instrument, o.side, o.price);
  endfunction

  function bit reaches_held(bit [7:0] instrument, bit side, bit [31:0] price, bit crossing);
    if (held_levels.exists(level_key(instrument, side, price))) return 1'b1;
    if (!crossing) return 1'b0;
    foreach (held_levels[k])
    if (k[40:33] == instrument && k[32] != side && price_crosses(side, price, k[31:0])) return 1'b1;
    return 1'b0;
  endfunction

  // A cut level stays in the book while it keeps orders. An emptied one has
  // left it, and only its record stays held.
  function void hold_level(bit [40:0] k);
    if (levels.exists(k)) held_levels[k] = 1'b1;
    else hold_record(k[40:33]);
  endfunction

  function void hold_record(int instrument);
    if (!held_records.exists(instrument)) held_records[instrument] = 0;
    held_records[instrument]++;
  endfunction

  // A compaction pass with no mass cancel reaches a level whose chain is cut.
  // The orders behind the cut leave without a record, the buckets behind it
  // are lost, and the level is held. The outcome belongs to no message and
  // gives the scoreboard the orders that the level's delta takes off.
  function ldw_outcome compaction_cut(int index, bit [7:0] instrument, bit side, bit [31:0] price);
    bit         [40:0] k = level_key(instrument, side, price);
    ldw_level          lvl = levels[k];
    ldw_order          left                                   [$];
    ldw_covered        c;
    out                    = new();
    out.index              = index;
    out.instrument         = instrument;
    msg                    = null;
    lost_buckets           = saturate(lost_buckets, lvl.cut_buckets);
    lvl.cut_buckets        = 0;
    fault_halt[instrument] = 1'b1;
    foreach (lvl.orders[i])
    if (lvl.orders[i].cut_off || lvl.orders[i].damaged) left.push_back(lvl.orders[i]);
    foreach (left[i]) begin
      ldw_order o = left[i];
      silent[o.key()] = 1'b1;
      lost_orders     = saturate(lost_orders, 1);
      if (o.cut_off) cut_ids[o.key()] = k;
      c          = new();
      c.level    = k;
      c.quantity = o.remaining;
      c.order    = o.key();
      out.covered.push_back(c);
      foreach (lvl.orders[j]) begin
        if (lvl.orders[j] == o) begin
          lvl.orders.delete(j);
          break;
        end
      end
      forget(o);
    end
    if (lvl.orders.size() == 0) drop_level(lvl);
    hold_level(k);
    return out;
  endfunction

  // Book queries

  function bit band_holds(bit [31:0] low, bit [31:0] price);
    return price >= low && 33'(price) <= 33'(low) + 33'(BAND_TICKS - 1);
  endfunction

  function ldw_price_list price_list(bit [7:0] instrument, bit side);
    if (!prices.exists({instrument, side})) prices[{instrument, side}] = new();
    return prices[{instrument, side}];
  endfunction

  function ldw_level best_level(bit [7:0] instrument, bit side);
    ldw_price_list list = price_list(instrument, side);
    if (list.prices.size() == 0) return null;
    return levels[level_key(instrument, side, side?list.prices[0] : list.prices[$])];
  endfunction

  // Next level strictly behind the given price in the side's priority order
  function ldw_level next_level(bit [7:0] instrument, bit side, bit [31:0] price);
    ldw_price_list list = price_list(instrument, side);
    if (side) begin
      foreach (list.prices[i])
      if (list.prices[i] > price) return levels[level_key(instrument, side, list.prices[i])];
    end else begin
      for (int i = list.prices.size() - 1; i >= 0; i--)
      if (list.prices[i] < price) return levels[level_key(instrument, side, list.prices[i])];
    end
    return null;
  endfunction

  function void add_level(ldw_level lvl);
    levels[level_key(lvl.instrument, lvl.side, lvl.price)] = lvl;
    price_list(lvl.instrument, lvl.side).insert(lvl.price);
  endfunction

  function void drop_level(ldw_level lvl);
    levels.delete(level_key(lvl.instrument, lvl.side, lvl.price));
    price_list(lvl.instrument, lvl.side).remove(lvl.price);
  endfunction

  function bit price_crosses(bit side, bit [31:0] limit, bit [31:0] resting);
    return side == 0 ? resting <= limit : resting >= limit;
  endfunction

  function bit crosses(bit [7:0] instrument, bit side, bit [31:0] price, bit market);
    ldw_level best = best_level(instrument, !side);
    if (best == null) return 1'b0;
    return market || price_crosses(side, price, best.price);
  endfunction

  function bit is_own(ldw_order a, ldw_order b, bit [1:0] scope);
    case (scope)
      SCOPE_PARTICIPANT: return a.participant == b.participant;
      SCOPE_FIRM: return a.firm == b.firm;
      default: return a.stp_key == b.stp_key && a.stp_key != 0;
    endcase
  endfunction

  function int level_count_now();
    int count = levels.num();
    foreach (held_records[i]) count += held_records[i];
    return count;
  endfunction

  // Whether every live level of a known key, with one more at the given key,
  // can hold a way of one of its two sets. Each level is placed along an
  // augmenting path, so the answer does not depend on where the block put
  // them, and a refusal means that both sets of the key are full however
  // they were filled.
  function bit hash_fits(bit [40:0] key);
    bit [40:0] items     [$];
    int        choices   [$]   [2];
    int        where     [$];
    int        load      [int];
    int        reached_by[int];
    int        frontier  [$];
    int        found;
    int        bin;
    int        mover;
    int        from;

    // A level that still holds covered orders takes the new order
    if (ghosts.exists(key[40:32]))
      foreach (ghosts[key[40:32]][i])
      if (order_level(ghosts[key[40:32]][i].order) == key) return 1'b1;

    foreach (levels[k]) if (hash_sets.exists(k) && k != key) items.push_back(k);
    items.push_back(key);
    foreach (items[i])
    choices.push_back('{hash_sets[items[i]][0], HashBank + hash_sets[items[i]][1]});

    foreach (items[i]) begin
      found = -1;
      reached_by.delete();
      frontier.delete();
      for (int b = 0; b < 2; b++) begin
        reached_by[choices[i][b]] = i;
        frontier.push_back(choices[i][b]);
      end
      while (frontier.size() > 0 && found < 0) begin
        bin = frontier.pop_front();
        if (!load.exists(bin)) load[bin] = 0;
        if (load[bin] < HashWays) found = bin;
        else
          foreach (where[j]) begin
            if (where[j] != bin) continue;
            from = choices[j][0] == bin ? choices[j][1] : choices[j][0];
            if (reached_by.exists(from)) continue;
            reached_by[from] = j;
            frontier.push_back(from);
          end
      end
      if (found < 0) return 1'b0;

      // Each level on the path moves into the set it was reached through
      load[found]++;
      where.push_back(-1);
      bin   = found;
      mover = reached_by[bin];
      while (mover != i) begin
        from = where[mover];
        where[mover] = bin;
        bin = from;
        mover = reached_by[bin];
      end
      where[i] = bin;
    end
    return 1'b1;
  endfunction

  // Whether both sets of a known key can be full: each has at least as many
  // levels that may sit in it as it has ways, and the two together twice as
  // many. Levels of unknown keys and levels that may still hold covered
  // orders count as well.
  function bit hash_may_fill(bit [40:0] key);
    bit [40:0] present    [bit           [40:0]];
    int        in_set     [2] = '{0, 0};
    int        either = 0;
    bit        hit        [2];
    foreach (levels[k]) present[k] = 1'b1;
    foreach (ghosts[s]) foreach (ghosts[s][i]) present[order_level(ghosts[s][i].order)] = 1'b1;
    foreach (present[k]) begin
      if (k == key) continue;
      for (int b = 0; b < 2; b++)
      hit[b] = !hash_sets.exists(k) || hash_sets[k][b] == hash_sets[key][b];
      foreach (hit[b]) in_set[b] += int'(hit[b]);
      either += int'(hit[0] || hit[1]);
    end
    return in_set[0] >= HashWays && in_set[1] >= HashWays && either >= 2 * HashWays;
  endfunction

  // Capacity by the specification's rule: definite only at the nominal sizes,
  // and a warning in the band where a reject is allowed but not required.
  // A key whose hash sets a test gave is refused when they are full.
  function bit [7:0] capacity_code(bit [7:0] instrument, bit side, bit [31:0] price);
    bit [40:0] k = level_key(instrument, side, price);
    bit new_level = !levels.exists(k);
    if (new_level && hash_sets.exists(k) && !hash_fits(k)) return RJ_LEVEL_FULL;
    if (new_level && level_count_now() >= int'(level_count)) return RJ_LEVEL_FULL;
    if (resting_count() >= 4 * int'(bucket_count)) return RJ_BUCKET_FULL;
    if ((new_level && level_count_now() * 10 >= int'(level_count) * 9) ||
        resting_count() * 10 >= int'(bucket_count) * 9)
      near_capacity_warnings++;
    return 0;
  endfunction

  // Inside the band where the specification allows a capacity reject. A
  // modify keeps its order-ID entry, so only an add can meet OID_FULL.
  function bit capacity_allowed(bit [7:0] instrument, bit side, bit [31:0] price,
                                bit needs_id = 1'b1);
    bit [40:0] k = level_key(instrument, side, price);
    bit new_level = !levels.exists(k);
    if (new_level && hash_sets.exists(k) && hash_may_fill(k)) return 1'b1;
    if (new_level && level_count_now() * 10 >= int'(level_count) * 9) return 1'b1;
    if (resting_count() * 10 >= int'(bucket_count) * 9) return 1'b1;
    return needs_id && orders.num() * 2 >= 2 * int'(oid_rows) * 4 + 8;
  endfunction

  // The block refused an add that the model rested: take it out again,
  // without a delta, and count the reject instead of the acknowledgment.
  function void undo_add(ldw_order o, bit [7:0] code);
    bit [40:0] k = level_key(o.instrument, o.side, o.price);
    ldw_level lvl = levels[k];
    foreach (lvl.orders[i]) begin
      if (lvl.orders[i] == o) begin
        lvl.orders.delete(i);
        break;
      end
    end
    forget(o);
    if (lvl.orders.size() == 0) drop_level(lvl);
    cnt_acks--;
    cnt_reject[code[4:0]]++;
  endfunction

  // The block refused a requeue that the model carried out: the order goes
  // back to its old level and place with its old price and quantity
  function void undo_requeue(bit [63:0] seq_num, bit [7:0] code);
    ldw_requeue u;
    ldw_order o;
    bit [40:0] k;
    ldw_level lvl;
    if (!requeues.exists(seq_num)) begin
      open_cases.push_back($sformatf("capacity reject of modify %0d, no longer held", seq_num));
      return;
    end
    u = requeues[seq_num];
    o = u.order;
    k = level_key(o.instrument, o.side, o.price);
    requeues.delete(seq_num);
    if (levels.exists(k)) begin
      lvl = levels[k];
      foreach (lvl.orders[i]) begin
        if (lvl.orders[i] == o) begin
          lvl.orders.delete(i);
          break;
        end
      end
      if (lvl.orders.size() == 0) drop_level(lvl);
    end

    o.price      = u.price;
    o.remaining  = u.remaining;
    o.order_type = u.order_type;
    o.stamp      = u.stamp;
    o.arrival    = u.arrival;
    k            = level_key(o.instrument, o.side, o.price);
    if (!levels.exists(k)) begin
      lvl            = new();
      lvl.instrument = o.instrument;
      lvl.side       = o.side;
      lvl.price      = o.price;
      add_level(lvl);
    end
    lvl = levels[k];
    lvl.orders.insert(u.position < lvl.orders.size() ? u.position : lvl.orders.size(), o);
    orders[o.key()] = o;
    cnt_reject[code[4:0]]++;
  endfunction

  function bit oid_full();
    int entries = 2 * int'(oid_rows) * 4 + 8;
    if (orders.num() * 2 >= entries) near_capacity_warnings++;
    return orders.num() >= entries;
  endfunction

  // Covered orders still in the block

  function void add_ghost(ldw_order o, ldw_record r);
    ldw_ghost g = new();
    g.order  = o;
    g.record = r;
    ghosts[{o.instrument, o.side}].push_back(g);
  endfunction

  // The order's record has come out, so no later message can meet it
  function void drop_ghost(bit [103:0] key);
    for (int side = 0; side < 2; side++) begin
      bit [8:0] k = {key[71:64], side[0]};
      if (!ghosts.exists(k)) continue;
      foreach (ghosts[k][i]) begin
        if (ghosts[k][i].key() == key) begin
          ghosts[k].delete(i);
          return;
        end
      end
    end
  endfunction

  function void drop_ghosts(bit [7:0] instrument);
    ghosts.delete({instrument, 1'b0});
    ghosts.delete({instrument, 1'b1});
  endfunction

  function ldw_ghost named_ghost(bit [71:0] k);
    for (int side = 0; side < 2; side++) begin
      bit [8:0] list = {k[71:64], side[0]};
      if (!ghosts.exists(list)) continue;
      foreach (ghosts[list][i])
      if (ghosts[list][i].order.key() == k && !ghosts[list][i].order.id_lost)
        return ghosts[list][i];
    end
    return null;
  endfunction

  // Whether a sweep from the given side meets the covered order before a
  // resting order at this price and arrival
  function bit ghost_ahead(ldw_ghost g, bit side, bit [31:0] price, longint arrival);
    if (g.order.price != price) return price_crosses(side, price, g.order.price);
    return g.order.arrival < arrival;
  endfunction

  // Covered orders of the opposite side within the aggressor's limit, in
  // sweep order, less the one it names
  function void find_path(bit [7:0] instrument, bit side, bit [31:0] price, bit market,
                          ldw_ghost named);
    bit [8:0] k = {instrument, !side};
    int position;
    path.delete();
    path_next = 0;
    if (!ghosts.exists(k)) return;
    foreach (ghosts[k][i]) begin
      ldw_ghost g = ghosts[k][i];
      if (g == named || (!market && !price_crosses(side, price, g.order.price))) continue;
      position = path.size();
      while (position > 0 && ghost_ahead(
          g, side, path[position-1].order.price, path[position-1].order.arrival
      ))
      position--;
      path.insert(position, g);
    end
  endfunction

  function ldw_mass_place meet(ldw_ghost g, ldw_meet_kind kind, int slot);
    ldw_mass_place p = new();
    p.key  = g.key();
    p.kind = kind;
    p.slot = slot;
    p.rank = out.places.size();
    out.places.push_back(p);
    if (kind != MEET_MAYBE) met.push_back(g);
    return p;
  endfunction

  // Meets the covered orders of the path ahead of a resting order, or all
  // that are left when there is none, after the records so far unless a
  // slot is given
  function void meet_ahead(bit side, ldw_order o, ldw_meet_kind kind = MEET_AT, int slot = -1);
    while (path_next < path.size() && (o == null || ghost_ahead(
        path[path_next], side, o.price, o.arrival
    ))) begin
      void'(meet(path[path_next], kind, slot < 0 ? out.records.size() : slot));
      path_next++;
    end
  endfunction

  // First live order that a crossing aggressor meets
  function ldw_order first_live(bit [7:0] instrument, bit side);
    ldw_level best = best_level(instrument, !side);
    return best == null ? null : best.orders[0];
  endfunction

  // A message that ends with FAULT may have stopped before it met them, so
  // its covered orders stay
  function void settle_meetings();
    bit faulted = 1'b0;
    foreach (out.records[i]) if (out.records[i].rec_type == REC_FAULT) faulted = 1'b1;
    if (faulted) begin
      foreach (out.places[i]) out.places[i].kind = MEET_MAYBE;
      met.delete();
    end
    foreach (met[m]) begin
      bit [8:0] k = {met[m].order.instrument, met[m].order.side};
      foreach (ghosts[k][i]) begin
        if (ghosts[k][i] == met[m]) begin
          ghosts[k].delete(i);
          break;
        end
      end
    end
    met.delete();
    path.delete();
    path_next = 0;
  endfunction

  // Record and delta builders

  function ldw_record record(bit [7:0] rec_type, bit [7:0] instrument);
    ldw_record r = new();
    r.rec_type     = rec_type;
    r.instrument   = instrument;
    r.epoch        = epoch;
    r.epoch_either = msg_epoch_either;
    r.source       = msg;
    r.msg_index    = (msg != null) ? msg.index : -1;
    return r;
  endfunction

  function bit [7:0] side_flag(bit side);
    return side ? FLAG_SIDE : 8'h00;
  endfunction

  function void emit(ldw_record r);
    out.records.push_back(r);
    case (r.rec_type)
      REC_TRADE: cnt_trades++;
      REC_ACK_ADD: cnt_acks++;
      REC_REJECT: cnt_reject[r.code[4:0]]++;
      REC_STP: cnt_stp[r.code[2:0]]++;
      default: ;
    endcase
  endfunction

  function void reject(bit [7:0] code);
    ldw_record r = record(REC_REJECT, msg.instrument);
    r.order_id = msg.order_id;
    r.other    = msg.seq_num;
    r.code     = code;
    r.detail   = msg.msg_type;
    r.flags    = (msg.msg_type == MSG_ADD) ? FLAG_TERMINAL : 8'h00;
    cnt_reject[code[4:0]]++;
    if (int'(msg.instrument) < int'(instr_count)) out.records.push_back(r);
    else out.unordered.push_back(r);
  endfunction

  function void touch(ldw_level lvl);
    bit [40:0] k = level_key(lvl.instrument, lvl.side, lvl.price);
    if (touched_total.exists(k)) return;
    touched_total[k] = lvl.total();
    touched_count[k] = 16'(lvl.orders.size() > 65535 ? 65535 : lvl.orders.size());
    touched_order.push_back(k);
  endfunction

  function void touch_empty(bit [40:0] k);
    if (touched_total.exists(k)) return;
    touched_total[k] = 0;
    touched_count[k] = 0;
    touched_order.push_back(k);
  endfunction

  function void close_deltas();
    ldw_delta d;
    bit [47:0] total;
    bit [15:0] count;
    foreach (touched_order[i]) begin
      bit [40:0] k = touched_order[i];
      total = 0;
      count = 0;
      if (levels.exists(k)) begin
        total = levels[k].total();
        count = 16'(levels[k].orders.size() > 65535 ? 65535 : levels[k].orders.size());
      end
      if (total == touched_total[k] && count == touched_count[k] && !requeued_from.exists(k))
        continue;
      d              = new();
      d.instrument   = k[40:33];
      d.side         = k[32];
      d.price        = k[31:0];
      d.total        = total;
      d.count        = count;
      d.epoch        = epoch;
      d.epoch_either = msg_epoch_either;
      d.msg_index    = msg.index;
      out.deltas.push_back(d);
    end
    touched_total.delete();
    touched_count.delete();
    touched_order.delete();
    requeued_from.delete();
  endfunction

  // Book updates

  function void rest(ldw_order o);
    bit [40:0] k = level_key(o.instrument, o.side, o.price);
    ldw_level lvl;
    if (!levels.exists(k)) begin
      touch_empty(k);
      lvl            = new();
      lvl.instrument = o.instrument;
      lvl.side       = o.side;
      lvl.price      = o.price;
      add_level(lvl);
    end
    lvl = levels[k];
    touch(lvl);
    o.arrival = arrivals++;
    lvl.orders.push_back(o);
    orders[o.key()] = o;
    if (orders.num() > peak_orders) peak_orders = orders.num();
    if (levels.num() > peak_levels) peak_levels = levels.num();
  endfunction

  function void take_out(ldw_level lvl, int position);
    ldw_order o = lvl.orders[position];
    touch(lvl);
    lvl.orders.delete(position);
    forget(o);
    if (lvl.orders.size() == 0) empty_level(lvl);
  endfunction

  function void forget(ldw_order o);
    if (!o.id_lost) begin
      orders.delete(o.key());
      return;
    end
    foreach (lost_ids[i]) begin
      if (lost_ids[i] == o) begin
        lost_ids.delete(i);
        return;
      end
    end
  endfunction

  // A faulted delete leaves the level with the block. The message has sent
  // its delta already, and its FAULT record follows its other records.
  function void empty_level(ldw_level lvl);
    bit [8:0] k = {lvl.instrument, lvl.side};
    drop_level(lvl);
    if (!delete_fault.exists(k)) return;
    delete_fault.delete(k);
    stale_levels[level_key(lvl.instrument, lvl.side, lvl.price)] = 1'b1;
    level_faulted = 1'b1;
    if (msg.msg_type != MSG_CANCEL)
      open_cases.push_back($sformatf("level delete faults in a sweep or modify: %s", msg.describe()
                           ));
  endfunction

  function void take_out_order(ldw_order o);
    ldw_level lvl = levels[level_key(o.instrument, o.side, o.price)];
    foreach (lvl.orders[i]) begin
      if (lvl.orders[i] == o) begin
        take_out(lvl, i);
        return;
      end
    end
  endfunction

  // Sweep

  function void stp_record(ldw_order aggressor, ldw_order resting, bit [2:0] policy,
                           bit [1:0] scope, bit [31:0] from_aggressor, bit [31:0] from_resting,
                           bit [7:0] flags);
    ldw_record r = record(REC_STP, aggressor.instrument);
    r.order_id   = aggressor.order_id;
    r.other      = resting.order_id;
    r.code       = 8'(policy);
    r.detail     = 8'(scope);
    r.price      = from_aggressor;
    r.quantity   = from_resting;
    r.flags      = flags | side_flag(aggressor.side);
    r.lost_other = resting.id_lost;
    emit(r);
  endfunction

  function void sweep(ldw_order aggressor, bit market, bit [2:0] policy, bit [1:0] scope,
                      ref bit [31:0] remaining);
    bit               opposite = !aggressor.side;
    ldw_level         lvl = best_level(aggressor.instrument, opposite);
    ldw_order         o;
    ldw_record        r;
    bit        [31:0] fill;
    bit        [31:0] lvl_price;
    int               position;
    bit               stop = 1'b0;

    while (lvl != null && remaining > 0 && !stop) begin
      if (!market && !price_crosses(aggressor.side, aggressor.price, lvl.price)) break;
      lvl_price = lvl.price;
      position  = 0;
      while (position < lvl.orders.size() && remaining > 0 && !stop) begin
        o = lvl.orders[position];
        meet_ahead(aggressor.side, o);
        meet_damaged(o);
        if (is_own(aggressor, o, scope)) begin
          case (policy)
            POL_CANCEL_NEWEST: begin
              stp_record(aggressor, o, policy, scope, remaining, 0, FLAG_TERMINAL);
              remaining = 0;
              stop = 1'b1;
            end
            POL_CANCEL_OLDEST: begin
              stp_record(aggressor, o, policy, scope, 0, o.remaining, FLAG_TERMINAL_OTHER);
              take_out(lvl, position);
            end
            POL_CANCEL_BOTH: begin
              stp_record(aggressor, o, policy, scope, remaining, o.remaining,
                         FLAG_TERMINAL | FLAG_TERMINAL_OTHER);
              take_out(lvl, position);
              remaining = 0;
              stop = 1'b1;
            end
            POL_DECREMENT: begin
              fill = remaining < o.remaining ? remaining : o.remaining;
              stp_record(aggressor, o, policy, scope, fill, fill,
                         (fill == remaining ? FLAG_TERMINAL : 8'h00) |
                             (fill == o.remaining ? FLAG_TERMINAL_OTHER : 8'h00));
              touch(lvl);
              remaining -= fill;
              o.remaining -= fill;
              if (o.remaining == 0) take_out(lvl, position);
              else position++;
            end
            default: begin
              stp_record(aggressor, o, POL_SKIP, scope, 0, 0, 8'h00);
              position++;
            end
          endcase
        end else begin
          fill = remaining < o.remaining ? remaining : o.remaining;
          r = record(REC_TRADE, aggressor.instrument);
          r.order_id = aggressor.order_id;
          r.other = o.order_id;
          r.price = o.price;
          r.quantity = fill;
          r.flags = side_flag(aggressor.side) | (fill == remaining ? FLAG_TERMINAL : 8'h00) |
              (fill == o.remaining ? FLAG_TERMINAL_OTHER : 8'h00);
          r.lost_other = o.id_lost;
          emit(r);
          touch(lvl);
          remaining -= fill;
          o.remaining -= fill;
          if (o.remaining == 0) take_out(lvl, position);
          else position++;
        end
      end
      lvl = next_level(aggressor.instrument, opposite, lvl_price);
    end
    if (remaining > 0 && !stop) meet_ahead(aggressor.side, null);
  endfunction

  // Dry run of the sweep under the aggressor's policy: own orders never count,
  // and a policy that would stop the sweep or reduce the order without a
  // trade before the fill is complete makes it unfillable.
  function bit fok_fillable(ldw_order aggressor, bit [1:0] scope, bit [2:0] policy,
                            bit [31:0] quantity);
    ldw_level lvl = best_level(aggressor.instrument, !aggressor.side);
    bit [63:0] sum = 0;
    while (lvl != null) begin
      if (!price_crosses(aggressor.side, aggressor.price, lvl.price)) break;
      foreach (lvl.orders[i]) begin
        if (is_own(aggressor, lvl.orders[i], scope)) begin
          if (policy == POL_CANCEL_NEWEST || policy == POL_CANCEL_BOTH || policy == POL_DECREMENT)
            return 1'b0;
        end else begin
          sum += 64'(lvl.orders[i].remaining);
          if (sum >= 64'(quantity)) return 1'b1;
        end
      end
      lvl = next_level(aggressor.instrument, !aggressor.side, lvl.price);
    end
    return 1'b0;
  endfunction

  function void expire(ldw_order o, bit [31:0] quantity, bit [7:0] code);
    ldw_record r = record(REC_EXPIRE, o.instrument);
    r.order_id = o.order_id;
    r.other    = msg.seq_num;
    r.quantity = quantity;
    r.code     = code;
    r.flags    = FLAG_TERMINAL | side_flag(o.side);
    emit(r);
  endfunction

  // Messages

  function bit [7:0] field_check(ldw_msg m);
    if (m.msg_type < MSG_ADD || m.msg_type > MSG_MASS_CANCEL) return RJ_MSG_TYPE;
    if (int'(m.instrument) >= int'(instr_count)) return RJ_INSTRUMENT;
    if (m.msg_type == MSG_ADD || m.msg_type == MSG_MODIFY) begin
      if (int'(m.participant) >= int'(part_count) || !part_valid[0][m.participant])
        return RJ_PARTICIPANT;
    end
    if (m.msg_type == MSG_ADD) begin
      if (m.side > 1) return RJ_SIDE;
      if (m.order_type > OT_POST_ONLY) return RJ_ORDER_TYPE;
    end
    if (m.msg_type == MSG_MODIFY && m.order_type != OT_LIMIT && m.order_type != OT_POST_ONLY)
      return RJ_ORDER_TYPE;
    if (m.msg_type == MSG_ADD || m.msg_type == MSG_MODIFY) begin
      if (m.policy > 5) return RJ_POLICY;
      if (m.quantity == 0) return RJ_QUANTITY;
    end
    if (m.msg_type == MSG_MASS_CANCEL && m.mc_scope > SCOPE_FAULT_HALTED) return RJ_SCOPE;
    return 0;
  endfunction

  function ldw_outcome start(ldw_msg m, bit epoch_either);
    out              = new();
    out.msg          = m;
    out.index        = m.index;
    out.instrument   = m.instrument;
    msg              = m;
    msg_epoch_either = epoch_either;
    path.delete();
    path_next = 0;
    met.delete();
    return out;
  endfunction

  function ldw_outcome framing(ldw_msg m, bit epoch_either);
    ldw_record r;
    void'(start(m, epoch_either));
    r      = record(REC_REJECT, 8'd0);
    r.code = RJ_FRAMING;
    out.unordered.push_back(r);
    cnt_framing++;
    cnt_reject[RJ_FRAMING]++;
    return out;
  endfunction

  function ldw_outcome process(ldw_msg m, bit epoch_either);
    bit [7:0] code;
    void'(start(m, epoch_either));

    if (m.msg_type >= MSG_ADD && m.msg_type <= MSG_MASS_CANCEL) cnt_msg[m.msg_type]++;

    if (seq_valid && m.seq_num <= last_seq) begin
      reject(RJ_SEQUENCE);
      return out;
    end
    if (seq_valid && m.seq_num != last_seq + 1) cnt_seq_gaps++;
    seq_valid = 1'b1;
    last_seq = m.seq_num;

    code = field_check(m);
    if (code != 0) begin
      reject(code);
      return out;
    end

    // A payload that does not decode ends the message at once, but a mass
    // cancel has taken effect already and only its MASS_ACK is replaced
    if (payload_fault.exists(m.seq_num) && m.msg_type != MSG_MASS_CANCEL) begin
      payload_fault.delete(m.seq_num);
      fault(m.msg_type == MSG_ADD ? FLAG_TERMINAL : 8'h00);
      return out;
    end

    if (m.msg_type == MSG_ADD && add_fault.exists(m.instrument)) begin
      bit shared = add_fault[m.instrument];
      add_fault.delete(m.instrument);
      fault(FLAG_TERMINAL);
      if (shared) shared_fault();
      return out;
    end

    level_faulted = 1'b0;
    case (m.msg_type)
      MSG_ADD: process_add();
      MSG_CANCEL: process_cancel();
      MSG_MODIFY: process_modify();
      default: process_mass_cancel();
    endcase
    if (level_faulted) fault(8'h00);
    settle_meetings();
    close_deltas();
    return out;
  endfunction

  function void process_add();
    ldw_order o;
    ldw_record r;
    bit [1:0] state = effective_state(msg.instrument);
    bit [1:0] scope = inst_scope[0][msg.instrument];
    bit [2:0] policy;
    bit market = msg.order_type == OT_MARKET;
    bit resting_type = msg.order_type == OT_LIMIT || msg.order_type == OT_POST_ONLY;
    bit crossing;
    bit [7:0] capacity;
    bit [31:0] remaining;
    ldw_ghost named;
    ldw_mass_place named_place;

    policy        = (msg.policy != 0) ? 3'(msg.policy) : part_policy[0][msg.participant];

    o             = new();
    o.instrument  = msg.instrument;
    o.side        = msg.side[0];
    o.order_id    = msg.order_id;
    o.price       = msg.price;
    o.remaining   = msg.quantity;
    o.order_type  = msg.order_type;
    o.participant = msg.participant;
    o.firm        = msg.firm;
    o.stp_key     = msg.stp_key;
    o.stamp       = generation;

    // A covered order with the add's ID is met by the duplicate check
    named         = named_ghost(o.key());
    if (state == STATE_CLOSED) begin
      if (named != null) void'(meet(named, MEET_MAYBE, 0));
      reject(RJ_CLOSED);
      return;
    end
    if (!market && !band_holds(anchor[o.instrument][o.side], o.price)) begin
      if (named != null) void'(meet(named, MEET_MAYBE, 0));
      reject(RJ_PRICE_BAND);
      return;
    end
    if (named != null) named_place = meet(named, MEET_NEAR, 0);
    if (orders.exists(o.key()) || cut_ids.exists(o.key())) begin
      reject(RJ_DUPLICATE_ID);
      return;
    end
    if (oid_full()) begin
      reject(RJ_OID_FULL);
      return;
    end

    crossing = crosses(o.instrument, o.side, o.price, market);
    find_path(o.instrument, o.side, o.price, market, named);
    if (crossing && state == STATE_HALTED) begin
      meet_ahead(o.side, first_live(o.instrument, o.side), MEET_AT, 0);
      reject(RJ_HALTED);
      return;
    end
    if (crossing && msg.order_type == OT_POST_ONLY) begin
      meet_ahead(o.side, first_live(o.instrument, o.side), MEET_AT, 0);
      reject(RJ_POST_ONLY);
      return;
    end

    // Where a FOK check meets covered orders is not specified
    if (msg.order_type == OT_FOK && (!crossing || !fok_fillable(
            o, scope, policy, msg.quantity
        ))) begin
      meet_ahead(o.side, null, MEET_MAYBE, 0);
      reject(RJ_FOK_UNFILLABLE);
      return;
    end
    if (!crossing) meet_ahead(o.side, null, MEET_AT, 0);
    if (!crossing && resting_type) begin
      capacity = capacity_code(o.instrument, o.side, o.price);
      if (capacity != 0) begin
        reject(capacity);
        return;
      end
    end
    if (!market && reaches_held(o.instrument, o.side, o.price, crossing)) begin
      if (crossing)
        open_cases.push_back($sformatf("a crossing add reaches a held level: %s", msg.describe()));
      fault(FLAG_TERMINAL, 1'b0);
      return;
    end

    r          = record(REC_ACK_ADD, o.instrument);
    r.order_id = o.order_id;
    if (!crossing && resting_type && capacity_allowed(o.instrument, o.side, o.price)) begin
      r.capacity_optional = 1'b1;
      r.optional_order    = o;
    end
    r.other    = msg.seq_num;
    r.price    = msg.price;
    r.quantity = msg.quantity;
    r.detail   = msg.order_type;
    r.flags    = side_flag(o.side);
    emit(r);
    if (named_place != null) named_place.kind = MEET_AT;
    attributes[o.key()] = o;
    accepted_adds[msg.seq_num] = o;

    remaining = msg.quantity;
    if (crossing) sweep(o, market, policy, scope, remaining);
    if (remaining == 0) return;

    if (resting_type) begin
      capacity = capacity_code(o.instrument, o.side, o.price);
      if (capacity != 0) begin
        expire(o, remaining, capacity);
      end else begin
        o.remaining = remaining;
        rest(o);
      end
    end else begin
      expire(o, remaining, 0);
    end
  endfunction

  function void process_cancel();
    bit [71:0] k = order_key(msg.instrument, msg.order_id);
    ldw_order o;
    ldw_record r;
    if (oid_fault_now()) return;
    if (held_by_id(k)) begin
      fault(8'h00, 1'b0);
      return;
    end
    if (!known(k)) begin
      meet_named(k);
      reject(RJ_UNKNOWN_ID);
      return;
    end
    o = orders[k];
    meet_damaged(o);
    r          = record(REC_CANCEL, o.instrument);
    r.order_id = o.order_id;
    r.other    = msg.seq_num;
    r.price    = o.price;
    r.quantity = o.remaining;
    r.flags    = FLAG_TERMINAL | side_flag(o.side);
    emit(r);
    take_out_order(o);
  endfunction

  function void process_modify();
    bit        [71:0] k = order_key(msg.instrument, msg.order_id);
    bit        [ 1:0] state = effective_state(msg.instrument);
    bit        [ 1:0] scope = inst_scope[0][msg.instrument];
    bit        [ 2:0] policy;
    ldw_order         o;
    ldw_record        r;
    ldw_level         lvl;
    bit               crossing;
    bit        [ 7:0] capacity;
    bit        [31:0] remaining;

    if (oid_fault_now()) return;
    if (held_by_id(k)) begin
      fault(8'h00, 1'b0);
      return;
    end
    if (!known(k)) begin
      meet_named(k);
      reject(RJ_UNKNOWN_ID);
      return;
    end
    o = orders[k];
    meet_damaged(o);
    if (state == STATE_CLOSED) begin
      reject(RJ_CLOSED);
      return;
    end

    if (msg.price == o.price && msg.quantity <= o.remaining) begin
      r          = record(REC_ACK_MODIFY, o.instrument);
      r.order_id = o.order_id;
      r.other    = msg.seq_num;
      r.price    = msg.price;
      r.quantity = msg.quantity;
      r.code     = MOD_IN_PLACE;
      r.flags    = side_flag(o.side);
      emit(r);
      lvl = levels[level_key(o.instrument, o.side, o.price)];
      touch(lvl);
      o.remaining = msg.quantity;
      return;
    end

    if (!band_holds(anchor[o.instrument][o.side], msg.price)) begin
      reject(RJ_PRICE_BAND);
      return;
    end
    crossing = crosses(o.instrument, o.side, msg.price, 1'b0);
    find_path(o.instrument, o.side, msg.price, 1'b0, null);
    if (crossing && state == STATE_HALTED) begin
      meet_ahead(o.side, first_live(o.instrument, o.side), MEET_AT, 0);
      reject(RJ_HALTED);
      return;
    end
    if (crossing && msg.order_type == OT_POST_ONLY) begin
      meet_ahead(o.side, first_live(o.instrument, o.side), MEET_AT, 0);
      reject(RJ_POST_ONLY);
      return;
    end
    if (!crossing) meet_ahead(o.side, null, MEET_AT, 0);
    if (!crossing && msg.price != o.price) begin
      capacity = capacity_code(o.instrument, o.side, msg.price);
      if (capacity != 0) begin
        reject(capacity);
        return;
      end
    end

    if (reaches_held(o.instrument, o.side, msg.price, crossing))
      open_cases.push_back($sformatf("a requeued modify reaches a held level: %s", msg.describe()));

    r          = record(REC_ACK_MODIFY, o.instrument);
    r.order_id = o.order_id;
    r.other    = msg.seq_num;
    r.price    = msg.price;
    r.quantity = msg.quantity;
    r.code     = MOD_REQUEUED;
    r.flags    = side_flag(o.side);
    if (!crossing && capacity_allowed(o.instrument, o.side, msg.price, 1'b0)) begin
      ldw_requeue u = new();
      bit [63:0] oldest;
      lvl          = levels[level_key(o.instrument, o.side, o.price)];
      u.order      = o;
      u.price      = o.price;
      u.remaining  = o.remaining;
      u.order_type = o.order_type;
      u.stamp      = o.stamp;
      u.arrival    = o.arrival;
      foreach (lvl.orders[i]) if (lvl.orders[i] == o) u.position = i;
      if (requeues.num() > 1024 && requeues.first(oldest)) requeues.delete(oldest);
      requeues[msg.seq_num] = u;
      r.capacity_optional   = 1'b1;
      r.optional_order      = o;
    end
    emit(r);

    take_out_order(o);
    requeued_from[level_key(o.instrument, o.side, o.price)] = 1'b1;

    o.price = msg.price;
    o.remaining = msg.quantity;
    o.order_type = msg.order_type;
    o.stamp = generation;
    attributes[o.key()] = o;
    policy = (msg.policy != 0) ? 3'(msg.policy) : part_policy[0][msg.participant];

    remaining = msg.quantity;
    if (crossing) sweep(o, 1'b0, policy, scope, remaining);
    if (remaining == 0) return;
    capacity = capacity_code(o.instrument, o.side, o.price);
    if (capacity != 0) begin
      expire(o, remaining, capacity);
    end else begin
      o.remaining = remaining;
      rest(o);
    end
  endfunction

  function bit covered_by(ldw_order o, bit [7:0] scope, bit [15:0] value, bit [7:0] instrument);
    case (scope)
      SCOPE_PARTICIPANT: return o.participant == value;
      SCOPE_FIRM: return o.firm == value;
      SCOPE_STP_GROUP: return o.stp_key == value;
      SCOPE_FAULT_HALTED: return mask_now[o.instrument];
      default: return o.instrument == instrument;
    endcase
  endfunction

  function void process_mass_cancel();
    ldw_record         r;
    ldw_order          list        [$];
    ldw_order          victims     [$];
    ldw_covered        c;
    bit                reached     [bit [40:0]];
    bit         [40:0] stale       [$];
    bit         [40:0] gone        [$];
    bit         [40:0] cut         [$];
    int                removed = 0;
    bit                recovery;

    // A recovery covers the instruments fault-halted when it is sequenced:
    // all of them for scope 4, or the one instrument it names
    recovery = msg.mc_scope == SCOPE_FAULT_HALTED ||
        (msg.mc_scope == SCOPE_INSTRUMENT && fault_halt[msg.instrument]);
    foreach (mask_now[i])
    mask_now[i] = recovery && i < int'(instr_count) && fault_halt[i] &&
        (msg.mc_scope == SCOPE_FAULT_HALTED || i == int'(msg.instrument));

    generation++;
    if (payload_fault.exists(msg.seq_num)) begin
      payload_fault.delete(msg.seq_num);
      fault(8'h00);
    end else begin
      r       = record(REC_MASS_ACK, msg.instrument);
      r.other = msg.seq_num;
      r.price = generation;
      r.code  = msg.mc_scope;
      r.aux   = msg.mc_value;
      emit(r);
    end

    // The removal passes over every level that holds a covered order, and
    // over no level of another instrument when the scope is one instrument
    resting_orders(list);
    foreach (list[i])
    if (covered_by(list[i], msg.mc_scope, msg.mc_value, msg.instrument))
      reached[level_key(list[i].instrument, list[i].side, list[i].price)] = 1'b1;

    // A damaged slot or a cut-off bucket counts as empty whatever the scope,
    // so its order leaves with any pass over its level
    foreach (list[i]) begin
      ldw_order o = list[i];
      if (covered_by(o, msg.mc_scope, msg.mc_value, msg.instrument)) victims.push_back(o);
      else if ((o.damaged || o.cut_off) && reached.exists(level_key(o.instrument, o.side, o.price)))
        victims.push_back(o);
      else if ((o.damaged || o.cut_off) && !recovery && msg.mc_scope != SCOPE_INSTRUMENT)
        open_cases.push_back($sformatf(
                             "damaged order %0d outside the mass cancel may leave with it: %s",
                             o.order_id,
                             msg.describe()
                             ));
    end

    // Buckets behind a cut link are lost once the pass reaches them
    foreach (reached[k]) begin
      if (levels[k].cut_buckets == 0) continue;
      lost_buckets = saturate(lost_buckets, levels[k].cut_buckets);
      levels[k].cut_buckets = 0;
      fault_halt[k[40:33]] = 1'b1;
      cut.push_back(k);
    end

    // A level whose delete faulted is deleted by the pass over its
    // instrument, which sends one more delta with total and count 0
    foreach (stale_levels[k]) begin
      if (recovery) begin
        if (mask_now[k[40:33]]) stale.push_back(k);
      end else if (msg.mc_scope != SCOPE_INSTRUMENT)
        open_cases.push_back($sformatf(
                             "a mass cancel of scope %0d may delete the level %h: %s",
                             msg.mc_scope,
                             k,
                             msg.describe()
                             ));
      else if (k[40:33] == msg.instrument) stale.push_back(k);
    end
    foreach (stale[i]) begin
      c             = new();
      c.level       = stale[i];
      c.empty_level = 1'b1;
      out.covered.push_back(c);
      stale_levels.delete(stale[i]);
    end

    // A recovery marks every record whose identity does not decode, and
    // deletes by its identity a level of its own whose body does not decode.
    // Their orders leave without a record and are counted from the word that
    // still decodes.
    if (recovery) begin
      foreach (lost_identity[k]) gone.push_back(k);
      foreach (lost_body[k]) if (mask_now[k[40:33]]) gone.push_back(k);
    end
    foreach (gone[i]) begin
      bit [40:0] k = gone[i];
      bit by_identity = 1'b0;
      ldw_order left[$];
      if (lost_identity.exists(k)) begin
        lost_levels  = saturate(lost_levels, 1);
        lost_buckets = saturate(lost_buckets, lost_identity[k]);
        lost_identity.delete(k);
      end else begin
        lost_buckets = saturate(lost_buckets, lost_body[k]);
        lost_body.delete(k);
        by_identity = 1'b1;
      end
      forgiven_levels[k] = 1'b1;
      if (!levels.exists(k)) continue;

      left = levels[k].orders;
      lost_orders = saturate(lost_orders, left.size());
      foreach (left[j]) begin
        silent[left[j].key()] = 1'b1;

        // A level deleted by its identity sends one delta of total and count
        // 0, which takes its orders off the level as last published
        if (by_identity) begin
          c          = new();
          c.level    = k;
          c.quantity = left[j].remaining;
          c.order    = left[j].key();
          out.covered.push_back(c);
        end
        for (int v = victims.size() - 1; v >= 0; v--) if (victims[v] == left[j]) victims.delete(v);
        forget(left[j]);
      end
      drop_level(levels[k]);
    end

    // Covered orders leave the model book now and the block's book later, so
    // their removal is checked by rule rather than as a delta of this message
    foreach (victims[i]) begin
      ldw_order o = victims[i];
      ldw_level lvl = levels[level_key(o.instrument, o.side, o.price)];
      if (o.damaged || o.cut_off) begin
        silent[o.key()]          = 1'b1;
        lost_orders              = saturate(lost_orders, 1);
        fault_halt[o.instrument] = 1'b1;
        if (o.cut_off && !recovery) cut_ids[o.key()] = order_level(o);
      end else begin
        r            = record(REC_MASS_CANCEL, o.instrument);
        r.order_id   = o.order_id;
        r.other      = generation;
        r.price      = o.price;
        r.quantity   = o.remaining;
        r.flags      = FLAG_TERMINAL | side_flag(o.side);
        r.lost_order = o.id_lost;
        out.mass_cancels.push_back(r);
        removed++;

        // Messages wait while a recovery of their instrument is open, so
        // only an ordinary mass cancel leaves orders for them to meet
        if (!recovery) add_ghost(o, r);
      end
      c          = new();
      c.level    = level_key(o.instrument, o.side, o.price);
      c.quantity = o.remaining;
      c.order    = o.key();
      out.covered.push_back(c);
      foreach (lvl.orders[j]) begin
        if (lvl.orders[j] == o) begin
          lvl.orders.delete(j);
          break;
        end
      end
      forget(o);
      if (lvl.orders.size() == 0) drop_level(lvl);
    end
    cnt_mass_removed += removed;

    // A level cut by an ordinary pass is held while it keeps orders. One that
    // empties leaves the book, and a recovery ends both kinds.
    if (!recovery) foreach (cut[i]) hold_level(cut[i]);
    gone.delete();
    foreach (held_levels[k])
    if (!levels.exists(k) || (recovery && mask_now[k[40:33]])) gone.push_back(k);
    foreach (gone[i]) begin
      held_levels.delete(gone[i]);
      if (!(recovery && mask_now[gone[i][40:33]])) hold_record(gone[i][40:33]);
    end
    if (recovery) begin
      bit [71:0] freed[$];
      foreach (cut_ids[k]) if (mask_now[k[71:64]]) freed.push_back(k);
      foreach (freed[i]) cut_ids.delete(freed[i]);
      foreach (mask_now[i]) if (mask_now[i]) held_records.delete(i);
    end

    r          = record(REC_MASS_DONE, msg.instrument);
    r.other    = generation;
    r.quantity = removed;
    r.code     = msg.mc_scope;
    r.aux      = msg.mc_value;
    // The value of an instrument-scope mass cancel is only defined for MASS_ACK
    r.skip_aux = msg.mc_scope == SCOPE_INSTRUMENT;
    out.mass_done.push_back(r);
  endfunction
endclass
