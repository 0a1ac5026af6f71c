// Scoreboard and invariant checkers

class ldw_record_queue;
  ldw_record items[$];
endclass

class ldw_delta_group;
  int       msg_index;
  ldw_delta by_level[bit [40:0]];
endclass

class ldw_group_queue;
  ldw_delta_group items[$];
endclass

// Orders covered at one level, with the index of the mass cancel that covered them
class ldw_quantity_list;
  bit [31:0] items         [$];
  int        covered_by    [$];

  // Mass cancels that delete the level with total and count 0 and remove no order
  int        empty_by      [$];

  // Classes of equal index and quantity, by index, each mass cancel's empty
  // level last. Orders of a new mass cancel only add classes at the end.
  int        class_index   [$];
  bit [31:0] class_quantity[$];
  int        class_orders  [$];
  bit        class_empty   [$];
  int        derived_size       = -1;

  function void derive();
    int orders[bit [64:0]];
    bit [64:0] key;
    if (derived_size == items.size() + empty_by.size()) return;
    derived_size = items.size() + empty_by.size();
    foreach (items[i]) begin
      key = {32'(covered_by[i]), 1'b0, items[i]};
      orders[key] = orders.exists(key) ? orders[key] + 1 : 1;
    end
    foreach (empty_by[i]) begin
      key = {32'(empty_by[i]), 1'b1, 32'd0};
      orders[key] = orders.exists(key) ? orders[key] + 1 : 1;
    end
    class_index.delete();
    class_quantity.delete();
    class_orders.delete();
    class_empty.delete();
    foreach (orders[key]) begin
      class_index.push_back(int'(key[64:33]));
      class_empty.push_back(key[32]);
      class_quantity.push_back(key[31:0]);
      class_orders.push_back(orders[key]);
    end
  endfunction

  function void drop(int position);
    for (int i = items.size() - 1; i >= 0; i--)
    if (!class_empty[position] && covered_by[i] == class_index[position] &&
        items[i] == class_quantity[position]) begin
      items.delete(i);
      covered_by.delete(i);
    end
    for (int i = empty_by.size() - 1; i >= 0; i--)
    if (class_empty[position] && empty_by[i] == class_index[position]) empty_by.delete(i);
    derived_size = -1;
  endfunction
endclass

class ldw_place_queue;
  ldw_mass_place items[$];
endclass

class ldw_index_set;
  bit items[int];
endclass

class ldw_pair_set;
  bit items[bit [95:0]];
endclass

// Life of one order as seen on the report stream
class ldw_life;
  bit       [63:0] quantity_in;
  bit       [63:0] quantity_out;
  int              terminals;
  bit              side;
  bit              market;
  bit       [31:0] limit;
  bit              traded;
  bit       [31:0] last_trade_price;
  ldw_order        order;
endclass

// Functional coverage of the report stream
class ldw_coverage;
  bit [7:0] rec_type;
  bit [7:0] code;
  bit [7:0] detail;
  bit [7:0] flags;

  covergroup record_cg;
    type_cp: coverpoint rec_type {bins types[] = {[1 : 11]};}
    reject_cp: coverpoint code iff (rec_type == REC_REJECT) {bins codes[] = {[1 : 20]};}
    order_type_cp: coverpoint detail iff (rec_type == REC_ACK_ADD) {bins types[] = {[0 : 4]};}
    modify_cp: coverpoint code iff (rec_type == REC_ACK_MODIFY) {bins kinds[] = {[0 : 1]};}
    expire_cp: coverpoint code iff (rec_type == REC_EXPIRE) {bins codes[] = {0, 17, 18};}
    policy_cp: coverpoint code iff (rec_type == REC_STP) {bins policies[] = {[1 : 5]};}
    scope_cp: coverpoint detail iff (rec_type == REC_STP) {bins scopes[] = {[0 : 2]};}
    policy_scope_cx: cross policy_cp, scope_cp;
    trade_end_cp: coverpoint flags[1:0] iff (rec_type == REC_TRADE) {bins ends[] = {[0 : 3]};}
    stp_end_cp: coverpoint flags[1:0] iff (rec_type == REC_STP) {bins ends[] = {[0 : 3]};}
    mass_scope_cp: coverpoint code iff (rec_type == REC_MASS_ACK) {bins scopes[] = {[0 : 3]};}
  endgroup

  function new();
    record_cg = new();
  endfunction

  function void sample (ldw_record r);
    rec_type = r.rec_type;
    code     = r.code;
    detail   = r.detail;
    flags    = r.flags;
    record_cg.sample();
  endfunction
endclass

class ldw_scoreboard;
  ldw_model                model;
  ldw_coverage             coverage;
  int unsigned             instr_count;

  ldw_record_queue         expected[int];
  ldw_record               unordered                 [ $];
  ldw_record               mass_cancels[bit                [103:0]];
  ldw_record               mass_done[bit                   [ 31:0]];
  int                      mass_open[bit                   [ 31:0]];

  // MASS_CANCEL records seen by the generation they name, those seen after
  // that generation's MASS_DONE, and each MASS_DONE as it came
  int                      mass_named[bit                  [ 31:0]];
  int                      mass_late[bit                   [ 31:0]];
  ldw_record               mass_done_seen[bit              [ 31:0]];
  ldw_group_queue          groups[int];
  bit               [47:0] published_total[bit             [ 40:0]];
  bit               [15:0] published_count[bit             [ 40:0]];
  int                      published_index[bit             [ 40:0]];
  ldw_quantity_list        covered[bit                     [ 40:0]];
  ldw_delta                last_seen[bit                   [ 40:0]];
  ldw_life                 lives[bit                       [ 71:0]];

  // The older of two orders with one ID, after its order-ID entry was lost
  ldw_life                 older_lives[bit                 [ 71:0]];
  int                      zero_deltas[bit                 [ 40:0]];

  // Commit windows by the epoch they leave: the message indices seen under
  // the old and the new epoch, and the window of each message in one
  int                      window_old[int];
  int                      window_new[int];
  int                      window_of[int];
  bit                      window_exact[int];

  // Tracked epochs: every message's epoch, as a count of commits, from its
  // first record or delta, which must not fall in sequence order
  bit                      track_epochs;
  longint                  epoch_of[int];

  // Instruments whose book the model no longer knows (after a storage
  // fault), checked by rule from then on, with their messages by sequence
  bit                      by_rule[int];
  ldw_msg                  rule_msgs[bit                   [ 63:0]];
  bit                      rule_faulted[bit                [ 63:0]];
  int                      faults_seen;
  longint                  rule_records;
  longint                  rule_deltas;
  ldw_delta                rule_last_seen[bit              [ 40:0]];

  string                   errors                    [ $];
  int                      max_errors                                = 20;
  int                      subset_limit                              = 1 << 14;
  int                      state_limit                               = 1024;
  int                      widest_search;
  int                      widened_searches;
  longint                  records_checked;
  longint                  deltas_checked;
  longint                  purge_deltas;
  longint                  trades_seen;
  int                      capacity_rejects;
  int                      type_seen                 [16];

  // Every record in arrival order, for a test that checks the order of
  // records across instruments or times a mass cancel
  bit                      keep_log;
  ldw_record               arrivals                  [ $];
  int                      reject_seen               [32];
  int                      policy_seen               [ 8];

  // Deltas whose reading is still open, by instrument, and what the
  // deltas taken so far decided: the states of each level's covered orders,
  // whether the first waiting message has sent a delta, the levels where it
  // met covered orders, and the last message whose deltas are all taken
  ldw_reading_set          pending[int];
  ldw_resting_set          decided[bit                     [ 40:0]];
  bit                      group_started[int];
  bit                      group_met[bit                   [ 40:0]];
  int                      last_group_index[int];
  int                      last_record_index[int];
  bit                      ignore_epochs;

  // Messages that keep their place in their instrument's order, with the
  // side an add or modify sweeps
  bit               [ 7:0] msg_epoch[int];
  bit                      msg_either[int];
  bit                      msg_meet_side[int];
  bit               [71:0] msg_named[int];
  ldw_index_set            instrument_msgs[int];
  bit               [40:0] covered_level[bit               [ 71:0]];

  // Places where messages send the MASS_CANCEL records of covered orders
  // they met, and for each instrument the place of the last message record
  // taken and the sweep rank of the last MASS_CANCEL record at it
  ldw_place_queue          mass_places[bit                 [103:0]];
  int                      last_record_position[int];
  int                      rank_index[int];
  int                      rank_slot[int];
  int                      rank_last[int];
  int                      mass_placed;
  int                      mass_ahead;
  int                      mass_beside;
  int                      mass_background;
  int                      reading_limit                             = 4096;
  int                      widest_reading;
  int                      longest_pending;

  function new(ldw_model model, int unsigned instr_count);
    this.model       = model;
    coverage         = new();
    this.instr_count = instr_count;
    reset();
  endfunction

  function void reset();
    expected.delete();
    unordered.delete();
    mass_cancels.delete();
    mass_done.delete();
    mass_open.delete();
    mass_named.delete();
    mass_late.delete();
    mass_done_seen.delete();
    groups.delete();
    published_total.delete();
    published_count.delete();
    published_index.delete();
    covered.delete();
    last_seen.delete();
    pending.delete();
    decided.delete();
    group_started.delete();
    group_met.delete();
    last_group_index.delete();
    last_record_index.delete();
    last_record_position.delete();
    mass_places.delete();
    rank_index.delete();
    rank_slot.delete();
    rank_last.delete();
    msg_epoch.delete();
    msg_either.delete();
    msg_meet_side.delete();
    msg_named.delete();
    covered_level.delete();
    instrument_msgs.delete();
    lives.delete();
    older_lives.delete();
    zero_deltas.delete();
    by_rule.delete();
    rule_msgs.delete();
    rule_faulted.delete();
    rule_last_seen.delete();
    window_old.delete();
    window_new.delete();
    window_of.delete();
    window_exact.delete();
    epoch_of.delete();
  endfunction

  function void new_window(int old_epoch);
    window_old[old_epoch] = -1;
    window_new[old_epoch] = 32'h7fff_ffff;
  endfunction

  // A message in a commit window. Decided means the model already took its
  // epoch from the block, so its records must all carry exactly that one.
  function void join_window(int msg_index, int old_epoch, bit decided);
    window_of[msg_index] = old_epoch;
    if (decided) window_exact[msg_index] = 1'b1;
  endfunction

  function void error(string text);
    errors.push_back(text);
    $display("[%0t] SCOREBOARD ERROR: %s", $time, text);
    if (errors.size() >= max_errors) $fatal(1, "too many scoreboard errors");
  endfunction

  function string source_text(ldw_record r);
    return r.source != null ? r.source.describe() : "(no message)";
  endfunction

  // Expectations from the model

  function void add_outcome(ldw_outcome o);
    ldw_delta_group g;
    if (by_rule.exists(o.instrument) && o.unordered.size() == 0) begin
      rule_msgs[o.msg.seq_num] = o.msg;
      add_removals(o, 1'b1);
      return;
    end
    foreach (o.records[i]) begin
      if (!expected.exists(o.instrument)) expected[o.instrument] = new();
      o.records[i].position = i;
      expected[o.instrument].items.push_back(o.records[i]);
    end
    if (o.records.size() > 0) begin
      bit meets = 1'b0;
      bit side = 1'b0;
      foreach (o.records[i]) begin
        if (o.records[i].rec_type == REC_ACK_ADD || o.records[i].rec_type == REC_ACK_MODIFY) begin
          meets = 1'b1;
          side  = !o.records[i].flags[2];
        end else if (crossing_reject(o.records[i])) begin
          meets = 1'b1;
          side  = !order_side(o.msg);
        end
      end
      note_message(o.instrument, o.index, o.records[0].epoch, o.records[0].epoch_either, meets,
                   side, o.msg.msg_type >= MSG_ADD && o.msg.msg_type <= MSG_MODIFY, order_key(
                   o.instrument, o.msg.order_id));
    end
    foreach (o.unordered[i]) unordered.push_back(o.unordered[i]);
    add_removals(o, 1'b0);
    add_places(o);
    if (o.deltas.size() > 0) begin
      g = new();
      g.msg_index = o.index;
      foreach (o.deltas[i]) g.by_level[o.deltas[i].key()] = o.deltas[i];
      if (!groups.exists(o.instrument)) groups[o.instrument] = new();
      groups[o.instrument].items.push_back(g);
    end
  endfunction

  // Covered orders of a mass cancel. A mass cancel of scope 4 reaches other
  // instruments than its own, so the removals of instruments checked exactly
  // are expected even when the mass cancel's own instrument is checked by
  // rule, and those of instruments checked by rule never are.
  function void add_removals(ldw_outcome o, bit own_by_rule);
    foreach (o.mass_cancels[i]) begin
      ldw_record r = o.mass_cancels[i];
      if (by_rule.exists(r.instrument)) continue;
      if (mass_cancels.exists(mass_key(r)))
        error($sformatf(
              "two covered orders share an ID, so their records cannot be told apart: %s",
              r.describe()
              ));
      mass_cancels[mass_key(r)] = r;
      if (!mass_open.exists(r.other[31:0])) mass_open[r.other[31:0]] = 0;
      mass_open[r.other[31:0]]++;
    end
    foreach (o.mass_done[i]) begin
      if (own_by_rule) continue;
      mass_done[o.mass_done[i].other[31:0]] = o.mass_done[i];
      if (!mass_open.exists(o.mass_done[i].other[31:0])) mass_open[o.mass_done[i].other[31:0]] = 0;
    end
    foreach (o.covered[i]) begin
      if (by_rule.exists(o.covered[i].level[40:33])) continue;
      if (!covered.exists(o.covered[i].level)) covered[o.covered[i].level] = new();
      if (o.covered[i].empty_level) begin
        covered[o.covered[i].level].empty_by.push_back(o.index);
        continue;
      end
      covered_level[o.covered[i].order] = o.covered[i].level;
      covered[o.covered[i].level].items.push_back(o.covered[i].quantity);
      covered[o.covered[i].level].covered_by.push_back(o.index);
    end
  endfunction

  // Covered orders the message met, unless their records are out already
  function void add_places(ldw_outcome o);
    foreach (o.places[i]) begin
      ldw_mass_place p = o.places[i];
      if (!mass_cancels.exists(p.key)) continue;
      p.msg_index = o.index;
      p.source    = o.msg;
      if (!mass_places.exists(p.key)) mass_places[p.key] = new();
      mass_places[p.key].items.push_back(p);
    end
  endfunction

  // A post-only or halted add or modify looks for a cross before it is
  // rejected, and removes the covered orders it meets on the way
  function bit crossing_reject(ldw_record r);
    return r.rec_type == REC_REJECT && (r.code == RJ_HALTED || r.code == RJ_POST_ONLY) &&
        (r.detail == MSG_ADD || r.detail == MSG_MODIFY);
  endfunction

  // A modify keeps its order's side, whatever its own side field says
  function bit order_side(ldw_msg m);
    bit [71:0] k = order_key(m.instrument, m.order_id);
    if (m.msg_type == MSG_MODIFY && model.orders.exists(k)) return model.orders[k].side;
    return m.side[0];
  endfunction

  // An add can reuse the ID of a covered order before the block's record for
  // that order is compared, and a later mass cancel can cover the new order,
  // so the generation is part of the key
  function bit [103:0] mass_key(ldw_record r);
    return {r.other[31:0], order_key(r.instrument, r.order_id)};
  endfunction

  // Epoch check for a message that may sit on either side of a commit. The
  // epochs of a window's messages must step once, in sequence order.
  // A peek checks without recording the epoch.
  function bit epoch_ok(bit [7:0] expected_epoch, bit either, int msg_index, bit [7:0] seen,
                        bit peek = 1'b0);
    int old_epoch;
    if (track_epochs) return epoch_in_order(expected_epoch, either, msg_index, seen, peek);
    if (!either) return seen == expected_epoch;
    old_epoch = window_of.exists(msg_index) ? window_of[msg_index] : int'(expected_epoch);
    if (window_exact.exists(msg_index) && seen != expected_epoch) return 1'b0;
    if (!window_old.exists(old_epoch)) begin
      if (peek) return seen == 8'(old_epoch) || seen == 8'(old_epoch + 1);
      new_window(old_epoch);
    end
    if (seen == 8'(old_epoch)) begin
      if (msg_index >= window_new[old_epoch]) return 1'b0;
      if (!peek && msg_index > window_old[old_epoch]) window_old[old_epoch] = msg_index;
      return 1'b1;
    end
    if (seen == 8'(old_epoch + 1)) begin
      if (msg_index <= window_old[old_epoch]) return 1'b0;
      if (!peek && msg_index < window_new[old_epoch]) window_new[old_epoch] = msg_index;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Either means any epoch from the expected one up to the last requested
  function bit epoch_in_order(bit [7:0] expected_epoch, bit either, int msg_index, bit [7:0] seen,
                              bit peek = 1'b0);
    longint value = model.epoch_count(seen);
    int     neighbour = msg_index;
    int     oldest;
    bit     ordered;
    if (!either && seen != expected_epoch) return 1'b0;
    if (value < model.epoch_count(expected_epoch)) return 1'b0;
    if (epoch_of.exists(msg_index)) return epoch_of[msg_index] == value;

    // The simulator's prev and next step only from an index that is present,
    // so the message is entered before its neighbours are looked up
    epoch_of[msg_index] = value;
    ordered = !(epoch_of.prev(neighbour) && epoch_of[neighbour] > value);
    neighbour = msg_index;
    if (ordered) ordered = !(epoch_of.next(neighbour) && epoch_of[neighbour] < value);
    if (peek || !ordered) begin
      epoch_of.delete(msg_index);
      return ordered;
    end
    if (epoch_of.num() > 16384 && epoch_of.first(oldest)) epoch_of.delete(oldest);
    return 1'b1;
  endfunction

  // A message that met a covered order sends its MASS_CANCEL record at the
  // place the model gave, with the message's epoch, and a sweep sends them in
  // sweep order. The background removal sends it between two messages after
  // the mass cancel, with the mass cancel's epoch, and only ahead of the
  // message that meets the order. A record among one message's records can
  // only be that message's. Returns why the record is out of place, "epoch"
  // for an epoch that fits no sender, or nothing.
  function string mass_place_error(ldw_record e, ldw_record r);
    int                    instrument = int'(r.instrument);
    bit            [103:0] k = mass_key(r);
    int                    earlier = -1;
    int                    taken = 0;
    int                    later = 32'h7fff_ffff;
    int                    position = 0;
    bit                    amid;
    bit                    beside = 1'b0;
    ldw_mass_place         p;

    if (last_record_index.exists(instrument)) begin
      earlier = last_record_index[instrument];
      taken   = last_record_position[instrument] + 1;
    end
    if (expected.exists(instrument) && expected[instrument].items.size() > 0) begin
      later    = expected[instrument].items[0].msg_index;
      position = expected[instrument].items[0].position;
    end
    amid = earlier == later;

    if (mass_places.exists(k)) begin
      foreach (mass_places[k].items[i]) begin
        p = mass_places[k].items[i];
        if (p.kind == MEET_AT) begin
          if ((p.msg_index == earlier && p.slot == taken) ||
              (p.msg_index == later && p.slot == position))
            return at_place(p, e, r);
          if (p.msg_index <= earlier)
            return $sformatf(
                "after record %0d of message #%0d, expected after %0d records of %s",
                taken,
                earlier,
                p.slot,
                p.source.describe()
            );
        end else begin
          if (p.kind == MEET_NEAR && p.msg_index < earlier)
            return $sformatf(
                "after message #%0d, expected next to the records of %s",
                earlier,
                p.source.describe()
            );
          if (p.msg_index == earlier || p.msg_index == later)
            beside |= message_epoch(p.msg_index, r.epoch, 1'b0);
        end
      end
    end
    if (beside) begin
      mass_beside++;
      return "";
    end
    if (amid)
      return $sformatf(
          "after record %0d of message #%0d, which does not meet the order there", taken, earlier
      );
    if (later > e.msg_index && epoch_ok(e.epoch, e.epoch_either, e.msg_index, r.epoch, 1'b1)) begin
      mass_background++;
      return "";
    end
    if (record_met(earlier, e, r) || record_met(later, e, r)) begin
      mass_beside++;
      return "";
    end
    return "epoch";
  endfunction

  // Between two messages a record may also carry the epoch of one of them
  // when it sweeps the order's side or names the order
  function bit record_met(int index, ldw_record e, ldw_record r);
    bit meets;
    if (index <= e.msg_index || !msg_epoch.exists(index)) return 1'b0;
    meets = msg_meet_side.exists(index) && msg_meet_side[index] == r.flags[2];
    if (msg_named.exists(index)) meets |= msg_named[index] == order_key(r.instrument, r.order_id);
    return meets && epoch_ok(msg_epoch[index], msg_either[index], index, r.epoch, 1'b1);
  endfunction

  // At its place the record carries the message's epoch. Ahead of the
  // message's first record the background removal can have sent it instead.
  function string at_place(ldw_mass_place p, ldw_record e, ldw_record r);
    int instrument = int'(r.instrument);
    int later = 32'h7fff_ffff;
    bit background;
    if (expected.exists(instrument) && expected[instrument].items.size() > 0)
      later = expected[instrument].items[0].msg_index;
    background = p.slot == 0 && later > e.msg_index &&
        epoch_ok(e.epoch, e.epoch_either, e.msg_index, r.epoch, 1'b1);
    if (!background && !message_epoch(p.msg_index, r.epoch, 1'b0)) return "epoch";
    if (p.slot == 0) begin
      mass_ahead++;
      return "";
    end
    mass_placed++;

    // Sweep order among the records at one place
    if (rank_index.exists(
            instrument
        ) && rank_index[instrument] == p.msg_index && rank_slot[instrument] == p.slot &&
            rank_last[instrument] > p.rank)
      return $sformatf("out of sweep order after %0d records of %s", p.slot, p.source.describe());
    rank_index[instrument] = p.msg_index;
    rank_slot[instrument]  = p.slot;
    rank_last[instrument]  = p.rank;
    return "";
  endfunction

  // Records from the block

  function void on_record(ldw_record r);
    ldw_record e;
    string     d;
    string     place;
    records_checked++;
    if (keep_log) arrivals.push_back(r);
    coverage.sample(r);
    type_seen[r.rec_type[3:0]]++;
    if (r.rec_type == REC_REJECT) reject_seen[r.code[4:0]]++;
    if (r.rec_type == REC_STP) policy_seen[r.code[2:0]]++;
    if (r.rec_type == REC_MASS_CANCEL || r.rec_type == REC_MASS_DONE) count_mass(r);
    if (by_rule.exists(
            r.instrument
        ) && !(r.rec_type == REC_REJECT && (r.code == RJ_FRAMING || r.code == RJ_INSTRUMENT))) begin
      check_by_rule(r);
      return;
    end
    observe(r, expectation(r));

    if (r.rec_type == REC_MASS_CANCEL) begin
      bit [103:0] k = mass_key(r);
      if (!mass_cancels.exists(k)) begin
        error($sformatf("unexpected %s", r.describe()));
        return;
      end
      e = mass_cancels[k];
      d = e.diff(r);
      if (d == "") begin
        place = mass_place_error(e, r);
        if (place == "epoch") d = " epoch";
        else if (place != "")
          error($sformatf(
                "MASS_CANCEL record out of place, %s\n  stimulus: %s\n  expected: %s\n  seen:     %s",
                place,
                source_text(
                    e
                ),
                e.describe(),
                r.describe()
                ));
      end
      if (d != "")
        error($sformatf(
              "mass-cancel record mismatch (%s)\n  stimulus: %s\n  expected: %s\n  seen:     %s",
              d,
              source_text(
                  e
              ),
              e.describe(),
              r.describe()
              ));
      mass_cancels.delete(k);
      mass_places.delete(k);
      model.drop_ghost(k);
      mass_open[e.other[31:0]]--;
      return;
    end

    if (r.rec_type == REC_MASS_DONE) begin
      bit [31:0] g = r.other[31:0];
      if (!mass_done.exists(g)) begin
        error($sformatf("unexpected %s", r.describe()));
        return;
      end
      e = mass_done[g];
      d = e.diff(r);
      if (d == "" && !epoch_ok(e.epoch, e.epoch_either, e.msg_index, r.epoch)) d = " epoch";
      if (d != "")
        error($sformatf(
              "MASS_DONE mismatch (%s)\n  stimulus: %s\n  expected: %s\n  seen:     %s",
              d,
              source_text(
                  e
              ),
              e.describe(),
              r.describe()
              ));
      if (mass_open[g] != 0)
        error($sformatf(
              "MASS_DONE for generation %0d at cycle %0d before %0d of its MASS_CANCEL records",
              g,
              r.seen_cycle,
              mass_open[g]
              ));
      mass_done.delete(g);
      return;
    end

    if (r.rec_type == REC_REJECT &&
        (r.code == RJ_FRAMING || r.code == RJ_INSTRUMENT || int'(r.instrument) >= int'(instr_count))) begin
      foreach (unordered[i]) begin
        e = unordered[i];
        if (e.code != r.code) continue;
        if (r.code != RJ_FRAMING && e.other != r.other) continue;
        d = e.diff(r);
        if (d != "" || !epoch_ok(e.epoch, e.epoch_either, e.msg_index, r.epoch))
          error($sformatf(
                "unordered reject mismatch (%s)\n  stimulus: %s\n  expected: %s\n  seen:     %s",
                d,
                source_text(
                    e
                ),
                e.describe(),
                r.describe()
                ));
        unordered.delete(i);
        return;
      end
      error($sformatf("unexpected %s", r.describe()));
      return;
    end

    if (!expected.exists(r.instrument) || expected[r.instrument].items.size() == 0) begin
      error($sformatf("unexpected %s", r.describe()));
      return;
    end
    e = expected[r.instrument].items.pop_front();
    last_record_index[int'(r.instrument)] = e.msg_index;
    last_record_position[int'(r.instrument)] = e.position;
    if (capacity_reject_allowed(e, r)) return;
    d = e.diff(r);
    if (d != "" || !epoch_ok(e.epoch, e.epoch_either, e.msg_index, r.epoch)) begin
      if (d == "") d = " epoch";
      error($sformatf(
            "record mismatch (%s)\n  stimulus: %s\n  expected: %s\n  seen:     %s",
            d,
            source_text(
                e
            ),
            e.describe(),
            r.describe()
            ));
    end
  endfunction

  // Every MASS_CANCEL record and MASS_DONE, of every instrument, for the
  // count check at the end of the test
  function void count_mass(ldw_record r);
    bit [31:0] g = r.other[31:0];
    if (r.rec_type == REC_MASS_CANCEL) begin
      if (!mass_named.exists(g)) mass_named[g] = 0;
      mass_named[g]++;
      if (!mass_done_seen.exists(g)) return;
      if (!mass_late.exists(g)) mass_late[g] = 0;
      mass_late[g]++;
      return;
    end
    if (mass_done_seen.exists(g))
      error($sformatf("second MASS_DONE for generation %0d: %s", g, r.describe()));
    else mass_done_seen[g] = r;
  endfunction

  // MASS_DONE must count every MASS_CANCEL record that names its generation,
  // and none of them may follow it
  function void check_mass_counts();
    foreach (mass_done_seen[g]) begin
      int named = mass_named.exists(g) ? mass_named[g] : 0;
      int late = mass_late.exists(g) ? mass_late[g] : 0;
      if (named != int'(mass_done_seen[g].quantity) || late != 0)
        error($sformatf(
              "MASS_DONE for generation %0d at cycle %0d counts %0d, %0d MASS_CANCEL records name it, %0d after it",
              g,
              mass_done_seen[g].seen_cycle,
              mass_done_seen[g].quantity,
              named,
              late
              ));
    end
    foreach (mass_named[g])
    if (!mass_done_seen.exists(g))
      error($sformatf(
            "%0d MASS_CANCEL records name generation %0d, which sent no MASS_DONE", mass_named[g], g
            ));
  endfunction

  // Records of an instrument that the model has given up on
  function void check_by_rule(ldw_record r);
    bit sequenced = 1'b0;
    rule_records++;
    if (r.rec_type < REC_ACK_ADD || r.rec_type > REC_FAULT)
      error($sformatf("unknown record type: %s", r.describe()));
    if (r.epoch != model.epoch) error($sformatf("record epoch: %s", r.describe()));

    // Records that carry the message's sequence number must name one of its messages
    case (r.rec_type)
      REC_ACK_ADD, REC_ACK_MODIFY, REC_CANCEL, REC_REJECT, REC_EXPIRE, REC_MASS_ACK, REC_FAULT:
      sequenced = 1'b1;
      default: ;
    endcase
    if (!sequenced) return;
    if (!rule_msgs.exists(r.other)) begin
      error($sformatf("record names no message of the instrument: %s", r.describe()));
      return;
    end
    if (rule_faulted.exists(r.other))
      error($sformatf("record after the FAULT record of its message: %s", r.describe()));
    if (r.rec_type != REC_FAULT) return;

    faults_seen++;
    rule_faulted[r.other] = 1'b1;
    if (r.code != RJ_ENGINE_FAULT || r.order_id != rule_msgs[r.other].order_id ||
        (r.flags & ~FLAG_TERMINAL) != 0 || r.detail != 0 || r.aux != 0 || r.price != 0 ||
        r.quantity != 0)
      error(
          $sformatf(
          "FAULT record malformed: %s\n  stimulus: %s", r.describe(), rule_msgs[r.other].describe()
          ));
  endfunction

  // Near full, a resting add or a requeued modify may be refused for
  // capacity instead. A refused modify leaves its order as it was, so its
  // reject does not carry TERMINAL, and it cannot meet OID_FULL.
  function bit capacity_reject_allowed(ldw_record e, ldw_record r);
    ldw_record refused;
    string     d;
    bit        requeue = e.rec_type == REC_ACK_MODIFY;
    if (!e.capacity_optional || r.rec_type != REC_REJECT) return 1'b0;
    if (r.code != RJ_OID_FULL && r.code != RJ_LEVEL_FULL && r.code != RJ_BUCKET_FULL) return 1'b0;
    if (requeue && r.code == RJ_OID_FULL) return 1'b0;
    if (r.order_id != e.order_id || r.other != e.other) return 1'b0;

    // The rest of the record is checked as the reject the model would send
    refused            = new();
    refused.rec_type   = REC_REJECT;
    refused.instrument = e.instrument;
    refused.order_id   = e.order_id;
    refused.other      = e.other;
    refused.code       = r.code;
    refused.detail     = requeue ? MSG_MODIFY : MSG_ADD;
    refused.flags      = requeue ? 8'h00 : FLAG_TERMINAL;
    d                  = refused.diff(r);
    if (d != "" || !epoch_ok(e.epoch, e.epoch_either, e.msg_index, r.epoch))
      error($sformatf(
            "capacity reject mismatch (%s)\n  stimulus: %s\n  expected: %s\n  seen:     %s",
            d,
            source_text(
                e
            ),
            refused.describe(),
            r.describe()
            ));

    if (requeue) model.undo_requeue(e.other, r.code);
    else model.undo_add(e.optional_order, r.code);
    capacity_rejects++;
    foreach (groups[r.instrument].items[i]) begin
      if (groups[r.instrument].items[i].msg_index == e.msg_index) begin
        groups[r.instrument].items.delete(i);
        break;
      end
    end
    return 1'b1;
  endfunction

  // Invariants on the report stream alone

  // The expected record that the block's record will be compared with
  function ldw_record expectation(ldw_record r);
    if (r.rec_type == REC_MASS_CANCEL)
      return mass_cancels.exists(mass_key(r)) ? mass_cancels[mass_key(r)] : null;
    if (!expected.exists(r.instrument) || expected[r.instrument].items.size() == 0) return null;
    return expected[r.instrument].items[0];
  endfunction

  function ldw_life live(bit [7:0] instrument, bit [63:0] order_id, ldw_record r, bit older = 1'b0);
    bit [71:0] k = order_key(instrument, order_id);
    if (older && older_lives.exists(k)) begin
      if (older_lives[k].terminals > 0)
        error($sformatf("record after the terminal record of order %0d: %s", order_id, r.describe()
              ));
      return older_lives[k];
    end
    if (!lives.exists(k)) begin
      error($sformatf("record names an order never acknowledged: %s", r.describe()));
      lives[k] = new();
    end else if (lives[k].terminals > 0) begin
      error($sformatf("record after the terminal record of order %0d: %s", order_id, r.describe()));
    end
    return lives[k];
  endfunction

  function void end_life(ldw_life l, bit flag, ldw_record r);
    if (!flag) return;
    l.terminals++;
  endfunction

  function void observe(ldw_record r, ldw_record hint);
    ldw_life a;
    ldw_life b;
    bit [71:0] k;
    bit [63:0] left;
    bit older_order = hint != null && hint.lost_order;
    bit older_other = hint != null && hint.lost_other;

    case (r.rec_type)
      REC_ACK_ADD: begin
        k = order_key(r.instrument, r.order_id);
        if (lives.exists(k) && lives[k].terminals == 0) begin
          if (lives[k].order != null && lives[k].order.id_lost && !older_lives.exists(k))
            older_lives[k] = lives[k];
          else error($sformatf("ACK_ADD for an order that is still live: %s", r.describe()));
        end
        a             = new();
        a.quantity_in = r.quantity;
        a.side        = r.flags[2];
        a.market      = r.detail == OT_MARKET;
        a.limit       = r.price;
        if (model.accepted_adds.exists(r.other)) begin
          a.order = model.accepted_adds[r.other];
          model.accepted_adds.delete(r.other);
        end
        lives[k] = a;
      end
      REC_ACK_MODIFY: begin
        a    = live(r.instrument, r.order_id, r);
        left = a.quantity_in - a.quantity_out;
        if (64'(r.quantity) > left) a.quantity_in += 64'(r.quantity) - left;
        else a.quantity_out += left - 64'(r.quantity);
        if (r.code == MOD_REQUEUED) begin
          a.limit  = r.price;
          a.market = 1'b0;
          a.traded = 1'b0;
        end
      end
      REC_CANCEL, REC_EXPIRE, REC_MASS_CANCEL: begin
        a = live(r.instrument, r.order_id, r, older_order);
        a.quantity_out += r.quantity;
        end_life(a, r.flags[0], r);
      end
      REC_FAULT: begin
        k = order_key(r.instrument, r.order_id);
        if (r.flags[0] && lives.exists(k)) lives[k].terminals++;
      end
      REC_TRADE, REC_STP: begin
        a = live(r.instrument, r.order_id, r);
        b = live(r.instrument, r.other, r, older_other);
        if (r.rec_type == REC_TRADE) begin
          trades_seen++;
          a.quantity_out += r.quantity;
          b.quantity_out += r.quantity;
          check_trade(a, b, r);
        end else begin
          a.quantity_out += r.price;
          b.quantity_out += r.quantity;
        end
        end_life(a, r.flags[0], r);
        end_life(b, r.flags[1], r);
      end
      default: ;
    endcase
  endfunction

  function void check_trade(ldw_life aggressor, ldw_life resting, ldw_record r);
    bit [1:0] scope;

    // Limit and price order of one aggressor's fills
    if (!aggressor.market && !model.price_crosses(aggressor.side, aggressor.limit, r.price))
      error($sformatf("trade through the aggressor's limit %0d: %s", aggressor.limit, r.describe()
            ));
    if (aggressor.traded && r.price != aggressor.last_trade_price && model.price_crosses(
            aggressor.side, aggressor.last_trade_price, r.price
        ))
      error($sformatf(
            "trade at a better price after %0d: %s", aggressor.last_trade_price, r.describe()));
    aggressor.traded           = 1'b1;
    aggressor.last_trade_price = r.price;

    // No fill between own orders in the scope of the record's epoch, with the
    // attributes each order had when it was added
    if (aggressor.order != null && resting.order != null) begin
      scope = model.scope_history[r.epoch][r.instrument];
      if (model.is_own(aggressor.order, resting.order, scope))
        error($sformatf("trade between own orders in scope %0d: %s", scope, r.describe()));
    end
  endfunction

  // Deltas from the block

  // Covered orders only ever leave, and every removal gives its level a
  // delta, so each reading carries the set of states the covered orders of a
  // level can be in. A state gives the orders still resting in each class of
  // equal covering index and quantity, which is all a later delta can tell
  // apart. A delta shows the model's totals plus the covered orders still
  // resting that the model has taken out (covered before the reference
  // message), less those taken out by the block but not yet by the model
  // (covered at or after it). The states are searched depth first, bounded
  // by what the classes left can still add, and a search that grows past
  // the limit cannot decide, so it fails.
  //
  // An own delta may show orders covered before its message removed, because
  // the message can have met them. A removal must take out at least one
  // covered order. At a boundary between messages it is the background
  // removal of a mass cancel, with that mass cancel's epoch, or a message
  // between the boundaries met the orders and sent it with its own epoch.
  // Among a message's deltas it can only be that message's, at a level of
  // the side it sweeps.
  function ldw_resting_set advance(ldw_quantity_list l, ldw_resting_set from, ldw_delta d,
                                   int base_count, longint base_total, int reference_index,
                                   int boundary, bit removal, bit mass_ok[$], int met_bound);
    ldw_resting_set         to = new();
    int                     n = l.class_index.size();
    int                     need_count;
    longint                 need_total;
    int                     low                      [65];
    int                     high                     [65];
    int                     value                    [65];
    int                     count_sum                [65];
    longint                 total_sum                [65];
    int                     min_count                [65];
    int                     max_count                [65];
    longint                 min_total                [65];
    longint                 max_total                [65];
    bit             [511:0] starts                   [ $];
    bit             [511:0] start;
    bit             [511:0] v;
    int                     depth;
    int                     weight;
    int                     count;
    longint                 total;
    int                     orders = 0;
    longint                 steps = 0;

    if (n > 64) begin
      error($sformatf("level %h: %0d classes of covered orders, more than a state holds", d.key(), n
            ));
      return null;
    end
    need_count = int'(d.count) - base_count;
    need_total = longint'(d.total) - base_total;
    foreach (l.class_index[i]) begin
      if (l.class_orders[i] > 255) begin
        error($sformatf(
              "level %h: %0d covered orders in one class, more than a state holds",
              d.key(),
              l.class_orders[i]
              ));
        return null;
      end
      if (l.class_empty[i]) continue;
      if (l.class_index[i] >= reference_index) begin
        need_count += l.class_orders[i];
        need_total += longint'(l.class_quantity[i]) * l.class_orders[i];
      end
      if (l.class_index[i] < boundary) orders += l.class_orders[i];
    end
    if (orders > widest_search) widest_search = orders;

    // Classes the set did not know yet rest in full
    if (from == null) begin
      start = 0;
      foreach (l.class_orders[i]) start[8*i+:8] = 8'(l.class_orders[i]);
      starts.push_back(start);
    end else begin
      foreach (from.vectors[u]) begin
        start = u;
        for (int i = from.known; i < n; i++) start[8*i+:8] = 8'(l.class_orders[i]);
        starts.push_back(start);
      end
    end

    if (from != null && from.widened)
      return widen(l, starts, d, need_count, need_total, boundary, removal, mass_ok, met_bound);

    to.known = n;
    foreach (starts[s]) begin
      for (int i = 0; i < n; i++) begin
        high[i] = int'(starts[s][8*i+:8]);
        low[i]  = high[i];
        if (l.class_index[i] < boundary && (removal || !l.class_empty[i])) low[i] = 0;
      end
      min_count[n] = 0;
      max_count[n] = 0;
      min_total[n] = 0;
      max_total[n] = 0;
      for (int i = n - 1; i >= 0; i--) begin
        weight       = l.class_empty[i] ? 0 : 1;
        min_count[i] = min_count[i+1] + weight * low[i];
        max_count[i] = max_count[i+1] + weight * high[i];
        min_total[i] = min_total[i+1] + longint'(weight * low[i]) * l.class_quantity[i];
        max_total[i] = max_total[i+1] + longint'(weight * high[i]) * l.class_quantity[i];
      end
      if (need_count < min_count[0] || need_count > max_count[0] || need_total < min_total[0] ||
          need_total > max_total[0])
        continue;
      if (n == 0) begin
        if (!removal) to.vectors[0] = 1'b1;
        continue;
      end

      depth        = 0;
      value[0]     = high[0] + 1;
      count_sum[0] = 0;
      total_sum[0] = 0;
      while (depth >= 0) begin
        steps++;
        if (steps > subset_limit) begin
          widened_searches++;
          return widen(l, starts, d, need_count, need_total, boundary, removal, mass_ok, met_bound);
        end
        value[depth]--;
        if (value[depth] < low[depth]) begin
          depth--;
          continue;
        end
        weight = l.class_empty[depth] ? 0 : 1;
        count  = count_sum[depth] + weight * value[depth];
        total  = total_sum[depth] + longint'(weight * value[depth]) * l.class_quantity[depth];
        if (need_count - count < min_count[depth+1] || need_count - count > max_count[depth+1] ||
            need_total - total < min_total[depth+1] || need_total - total > max_total[depth+1])
          continue;
        if (depth < n - 1) begin
          depth++;
          count_sum[depth] = count;
          total_sum[depth] = total;
          value[depth]     = high[depth] + 1;
          continue;
        end
        if (removal && !removes_ok(l, high, value, mass_ok, met_bound)) continue;
        v = 0;
        for (int i = 0; i < n; i++) v[8*i+:8] = 8'(value[i]);
        to.vectors[v] = 1'b1;
        if (to.vectors.num() > state_limit) begin
          widened_searches++;
          return widen(l, starts, d, need_count, need_total, boundary, removal, mass_ok, met_bound);
        end
      end
    end
    if (to.vectors.num() == 0) return null;
    to.seal();
    return to;
  endfunction

  // Past the step or state limit the states of a level are widened to one vector that
  // holds, class by class, the most orders any state leaves. A delta must
  // then be reachable from it, which is searched as (count, total) pairs with
  // the removal rules as flags: some order removed, one by a mass cancel in
  // the delta's epoch, one that no meeting message can have removed. The
  // vector then keeps the most orders of each class that the delta allows,
  // so from then on the level is checked against subsets of those orders
  // rather than against the exact states.
  function ldw_resting_set widen(ldw_quantity_list l, bit [511:0] starts[$], ldw_delta d,
                                 int need_count, longint need_total, int boundary, bit removal,
                                 bit mass_ok[$], int met_bound);
    ldw_resting_set         to = new();
    int                     n = l.class_index.size();
    int                     low                      [65];
    int                     high                     [65];
    int                     least;
    int                     weight;
    int                     count;
    longint                 total;
    bit             [ 98:0] reach                    [bit  [98:0]];
    bit             [ 98:0] next                     [bit  [98:0]];
    bit             [  2:0] flags;
    bit             [511:0] box = 0;
    bit                     found = 1'b0;

    for (int i = 0; i < n; i++) begin
      high[i] = 0;
      least   = 255;
      foreach (starts[s]) begin
        if (int'(starts[s][8*i+:8]) > high[i]) high[i] = int'(starts[s][8*i+:8]);
        if (int'(starts[s][8*i+:8]) < least) least = int'(starts[s][8*i+:8]);
      end
      low[i] = (l.class_index[i] < boundary && (removal || !l.class_empty[i])) ? 0 : least;
      box[8*i+:8] = 8'(high[i]);
    end

    reach[0] = 1'b1;
    for (int i = 0; i < n; i++) begin
      next.delete();
      weight = l.class_empty[i] ? 0 : 1;
      foreach (reach[state]) begin
        for (int v = low[i]; v <= high[i]; v++) begin
          count = int'(state[98:67]) + weight * v;
          total = longint'(state[66:3]) + longint'(weight * v) * l.class_quantity[i];
          if (count > need_count || total > need_total) break;
          flags = state[2:0];
          if (v < high[i]) begin
            flags[0] = 1'b1;
            if (mass_ok[i]) flags[1] = 1'b1;
            if (l.class_empty[i] || l.class_index[i] >= met_bound) flags[2] = 1'b1;
          end
          next[{32'(count), 64'(total), flags}] = 1'b1;
        end
      end
      reach = next;
      if (reach.num() > subset_limit) begin
        error($sformatf(
              "level %h: %0d classes of covered orders, widened search stopped at %0d pairs",
              d.key(),
              n,
              reach.num()
              ));
        return null;
      end
    end
    foreach (reach[state]) begin
      if (int'(state[98:67]) != need_count || longint'(state[66:3]) != need_total) continue;
      flags = state[2:0];
      if (!removal || (flags[0] && (flags[1] || !flags[2]))) found = 1'b1;
    end
    if (!found) return null;
    box = tighten(l, low, high, need_count, need_total);
    to.known = n;
    to.widened = 1'b1;
    to.vectors[box] = 1'b1;
    to.seal();
    return to;
  endfunction

  // The most orders of each class that some pair of the others completes to
  // the delta's count and total, from the pairs of the classes ahead of it
  // and of those behind it
  function bit [511:0] tighten(ldw_quantity_list l, int low[65], int high[65], int need_count,
                               longint need_total);
    int n = l.class_index.size();
    ldw_pair_set leading[65];
    ldw_pair_set trailing[65];
    bit [511:0] box = 0;
    bit [95:0] key;
    int weight;
    int count;
    longint total;
    bit fits;

    leading[0] = new();
    leading[0].items[0] = 1'b1;
    for (int i = 0; i < n; i++) begin
      weight = l.class_empty[i] ? 0 : 1;
      leading[i+1] = new();
      foreach (leading[i].items[state])
      for (int v = low[i]; v <= high[i]; v++) begin
        count = int'(state[95:64]) + weight * v;
        total = longint'(state[63:0]) + longint'(weight * v) * l.class_quantity[i];
        if (count > need_count || total > need_total) break;
        leading[i+1].items[{32'(count), 64'(total)}] = 1'b1;
      end
    end
    trailing[n] = new();
    trailing[n].items[0] = 1'b1;
    for (int i = n - 1; i >= 0; i--) begin
      weight = l.class_empty[i] ? 0 : 1;
      trailing[i] = new();
      foreach (trailing[i+1].items[state])
      for (int v = low[i]; v <= high[i]; v++) begin
        count = int'(state[95:64]) + weight * v;
        total = longint'(state[63:0]) + longint'(weight * v) * l.class_quantity[i];
        if (count > need_count || total > need_total) break;
        trailing[i].items[{32'(count), 64'(total)}] = 1'b1;
      end
    end

    for (int i = 0; i < n; i++) begin
      weight = l.class_empty[i] ? 0 : 1;
      for (int v = high[i]; v >= low[i]; v--) begin
        fits = 1'b0;
        foreach (leading[i].items[state]) begin
          count = need_count - int'(state[95:64]) - weight * v;
          total = need_total - longint'(state[63:0]) - longint'(weight * v) * l.class_quantity[i];
          if (count < 0 || total < 0) continue;
          key = {32'(count), 64'(total)};
          if (trailing[i+1].items.exists(key)) begin
            fits = 1'b1;
            break;
          end
        end
        if (fits) begin
          box[8*i+:8] = 8'(v);
          break;
        end
      end
    end
    return box;
  endfunction

  // A removal takes out at least one covered order, and some message can
  // have sent it: a mass cancel whose orders it removed, or a later message
  // below the bound that met them. Only a mass cancel deletes an empty level.
  function bit removes_ok(ldw_quantity_list l, int high[65], int value[65], bit mass_ok[$],
                          int met_bound);
    bit removed = 1'b0;
    bit marks = 1'b0;
    int latest = -1;
    foreach (l.class_index[i]) begin
      if (value[i] >= high[i]) continue;
      removed = 1'b1;
      if (mass_ok[i]) return 1'b1;
      if (l.class_empty[i]) marks = 1'b1;
      if (l.class_index[i] > latest) latest = l.class_index[i];
    end
    return removed && !marks && latest < met_bound;
  endfunction

  // Whether some of the covered orders at k below the reference index, all
  // resting, make up count and total (a removal must take one out)
  function bit subset_matches(bit [40:0] k, int count, longint total, int reference_index,
                              bit background);
    ldw_delta d = new();
    bit       mass_ok   [$];
    if (!covered.exists(k)) return count == 0 && total == 0 && !background;
    covered[k].derive();
    d.instrument = k[40:33];
    d.side       = k[32];
    d.price      = k[31:0];
    d.count      = 16'(count);
    d.total      = 48'(total);
    foreach (covered[k].class_index[i]) mass_ok.push_back(1'b1);
    return advance(
        covered[k],
        null,
        d,
        0,
        0,
        reference_index,
        reference_index,
        background,
        mass_ok,
        32'h7fff_ffff
    ) != null;
  endfunction

  // Epoch and meeting side of a message that keeps its place in its
  // instrument's order
  function void note_message(int instrument, int index, bit [7:0] epoch, bit either, bit meets,
                             bit meet_side, bit names = 1'b0, bit [71:0] named = 0);
    msg_epoch[index]  = epoch;
    msg_either[index] = either;
    if (meets) msg_meet_side[index] = meet_side;
    if (names) msg_named[index] = named;
    if (!instrument_msgs.exists(instrument)) instrument_msgs[instrument] = new();
    instrument_msgs[instrument].items[index] = 1'b1;
  endfunction

  function bit message_epoch(int index, bit [7:0] seen, bit waived);
    if (waived || ignore_epochs) return 1'b1;
    if (!msg_epoch.exists(index)) return 1'b0;
    return epoch_ok(msg_epoch[index], msg_either[index], index, seen, 1'b1);
  endfunction

  // An add or modify meets covered orders on the side it sweeps, and an
  // add, cancel or modify meets the covered order whose ID it names. A
  // message sends one delta for each level, so not at a level it has a delta
  // of its own at.
  function bit can_meet(int index, bit [40:0] k, ldw_delta_group g);
    bit meets = msg_meet_side.exists(index) && msg_meet_side[index] == k[32];
    if (msg_named.exists(index) && covered_level.exists(msg_named[index]))
      meets |= covered_level[msg_named[index]] == k;
    if (!meets) return 1'b0;
    return g == null || g.msg_index != index || !g.by_level.exists(k);
  endfunction

  // The latest message from first to last that can have met covered orders
  // at the delta's level and sent it, or the lowest index when none can
  function int meeting_message(int first, int last, ldw_delta d, ldw_delta_group waiting,
                               ldw_delta_group previous);
    int                  index = last;
    bit           [40:0] k = d.key();
    ldw_index_set        list;
    if (!instrument_msgs.exists(int'(d.instrument))) return 32'h8000_0000;
    list = instrument_msgs[int'(d.instrument)];

    // The simulator steps only from an index that is present, so the walk
    // starts from the last message
    if (!list.items.last(index)) return 32'h8000_0000;
    while (index > last) if (!list.items.prev(index)) return 32'h8000_0000;
    while (index >= first) begin
      if (can_meet(
              index, k, waiting
          ) && can_meet(
              index, k, previous
          ) && message_epoch(
              index, d.epoch, d.epoch_waived
          ))
        return index;
      if (!list.items.prev(index)) break;
    end
    return 32'h8000_0000;
  endfunction

  // Covered orders that every state shows gone, below the published index,
  // can no longer change a delta, so their classes are dropped
  function void prune_covered(bit [40:0] k);
    ldw_quantity_list         l;
    ldw_resting_set           s;
    ldw_resting_set           kept;
    bit                       drop        [$];
    bit               [511:0] v;
    int                       slot;
    int                       dropped = 0;
    if (!covered.exists(k) || !decided.exists(k) || !published_index.exists(k)) return;
    l = covered[k];
    s = decided[k];
    l.derive();
    foreach (l.class_index[i]) begin
      bit gone = i < s.known && l.class_index[i] < published_index[k];
      if (gone) foreach (s.vectors[u]) if (u[8*i+:8] != 0) gone = 1'b0;
      drop.push_back(gone);
      dropped += int'(gone);
    end
    if (dropped == 0) return;

    kept         = new();
    kept.known   = s.known - dropped;
    kept.widened = s.widened;
    foreach (s.vectors[u]) begin
      v    = 0;
      slot = 0;
      for (int i = 0; i < s.known; i++) begin
        if (drop[i]) continue;
        v[8*slot+:8] = u[8*i+:8];
        slot++;
      end
      kept.vectors[v] = 1'b1;
    end
    kept.seal();
    for (int i = drop.size() - 1; i >= 0; i--) if (drop[i]) l.drop(i);
    l.derive();
    if (l.class_index.size() == 0) begin
      covered.delete(k);
      decided.delete(k);
    end else begin
      decided[k] = kept;
    end
  endfunction

  // Two readings that leave the same state will accept the same deltas from
  // here on, so only the first of them is kept
  function string reading_state(ldw_delta_reading r);
    string text = $sformatf("%0d %0d", r.position, r.in_message);
    foreach (r.taken[k]) text = {text, $sformatf(" t%h", k)};
    foreach (r.met[k]) text = {text, $sformatf(" m%h", k)};
    foreach (r.published[k]) text = {text, $sformatf(" p%h:%0d", k, r.published[k].msg_index)};
    foreach (r.resting[k]) text = {text, $sformatf(" r%h:%s", k, r.resting[k].signature)};
    return text;
  endfunction

  // Readings of one more delta after r, the message's own delta first
  function void extend(ldw_delta_reading r, ldw_delta d, ref ldw_delta_reading next[$]);
    bit               [40:0] k = d.key();
    int                      instrument = int'(d.instrument);
    int                      waiting_index = 32'h7fff_ffff;
    int                      first = 0;
    int                      met_bound = 32'h8000_0000;
    ldw_quantity_list        l;
    ldw_resting_set          from;
    ldw_resting_set          after;
    ldw_delta_group          g;
    ldw_delta_group          previous;
    ldw_delta                e;
    ldw_delta_reading        n;
    bit                      mass_ok                         [$];
    bit                      fits;
    bit               [47:0] base_total = 0;
    bit               [15:0] base_count = 0;
    int                      base_index = -1;

    if (covered.exists(k)) begin
      l = covered[k];
      l.derive();
      if (l.class_index.size() == 0) l = null;
    end
    if (r.resting.exists(k)) from = r.resting[k];
    else if (decided.exists(k)) from = decided[k];
    if (groups.exists(instrument)) begin
      if (r.position < groups[instrument].items.size()) begin
        g             = groups[instrument].items[r.position];
        waiting_index = g.msg_index;
      end
      if (r.position > 0) previous = groups[instrument].items[r.position-1];
    end

    // Own delta of the waiting message
    if (g != null && g.by_level.exists(k) && !r.taken.exists(k)) begin
      e = g.by_level[k];
      if (l == null) begin
        fits = d.count == e.count && d.total == e.total;
      end else begin
        after = advance(
            l,
            from,
            d,
            int'(e.count),
            longint'(e.total),
            e.msg_index,
            e.msg_index,
            1'b0,
            mass_ok,
            met_bound
        );
        fits = after != null;
      end
      if (fits) begin
        n = r.copy();
        n.own.push_back(1'b1);
        n.among.push_back(1'b0);
        n.after.push_back(after);
        if (after != null) n.resting[k] = after;
        n.published[k] = e;
        n.taken[k]     = 1'b1;
        n.in_message   = 1'b1;
        if (n.taken.num() == g.by_level.num()) begin
          n.position++;
          n.taken.delete();
          n.met.delete();
          n.in_message = 1'b0;
        end
        next.push_back(n);
      end
    end

    // Removal of covered orders, against the level as last published
    if (l == null) return;
    if (r.published.exists(k)) begin
      base_total = r.published[k].total;
      base_count = r.published[k].count;
      base_index = r.published[k].msg_index;
    end else if (published_total.exists(k)) begin
      base_total = published_total[k];
      base_count = published_count[k];
      base_index = published_index[k];
    end
    if (r.in_message) begin
      foreach (l.class_index[i]) mass_ok.push_back(1'b0);
      if (can_meet(
              g.msg_index, k, g
          ) && !r.met.exists(
              k
          ) && message_epoch(
              g.msg_index, d.epoch, d.epoch_waived
          ))
        met_bound = g.msg_index;
    end else begin
      foreach (l.class_index[i])
      mass_ok.push_back(message_epoch(l.class_index[i], d.epoch, d.epoch_waived));
      if (previous != null) first = previous.msg_index;
      else if (last_group_index.exists(instrument)) first = last_group_index[instrument];
      met_bound = meeting_message(first, waiting_index, d, g, previous);
    end
    after = advance(
        l,
        from,
        d,
        int'(base_count),
        longint'(base_total),
        base_index,
        waiting_index,
        1'b1,
        mass_ok,
        met_bound
    );
    if (after == null) return;
    n = r.copy();
    n.own.push_back(1'b0);
    n.among.push_back(r.in_message);
    n.after.push_back(after);
    n.resting[k] = after;
    if (r.in_message) n.met[k] = 1'b1;
    next.push_back(n);
  endfunction

  // Every reading of the open deltas, starting from what has been decided
  function void replay(ldw_reading_set s);
    ldw_delta_reading start = new();
    ldw_delta_reading next          [$];
    bit               states        [string];
    string            state;

    start.in_message = group_started.exists(s.instrument);
    foreach (group_met[k]) if (k[40:33] == 8'(s.instrument)) start.met[k] = 1'b1;
    s.readings.delete();
    s.readings.push_back(start);
    foreach (s.deltas[i]) begin
      next.delete();
      foreach (s.readings[j]) extend(s.readings[j], s.deltas[i], next);
      s.readings.delete();
      states.delete();
      foreach (next[j]) begin
        state = reading_state(next[j]);
        if (states.exists(state)) continue;
        states[state] = 1'b1;
        s.readings.push_back(next[j]);
      end
    end
  endfunction

  // Applies the reading of the oldest open delta
  function void take(ldw_delta d, bit own, ldw_resting_set after, bit among, bit prune = 1'b1);
    bit             [40:0] k = d.key();
    int                    instrument = int'(d.instrument);
    bit             [40:0] met_keys                        [$];
    ldw_delta_group        g;
    ldw_delta              e;

    if (after != null) decided[k] = after;
    if (!own) begin
      purge_deltas++;
      if (among) group_met[k] = 1'b1;
      return;
    end
    g = groups[instrument].items[0];
    e = g.by_level[k];
    if (!epoch_ok(e.epoch, e.epoch_either, e.msg_index, d.epoch))
      error($sformatf("delta epoch: expected %s, seen %s", e.describe(), d.describe()));
    published_total[k] = e.total;
    published_count[k] = e.count;
    published_index[k] = e.msg_index;
    if (prune) prune_covered(k);

    g.by_level.delete(k);
    group_started[instrument] = 1'b1;
    if (g.by_level.num() != 0) return;
    void'(groups[instrument].items.pop_front());
    last_group_index[instrument] = g.msg_index;
    group_started.delete(instrument);
    foreach (group_met[m]) if (m[40:33] == 8'(instrument)) met_keys.push_back(m);
    foreach (met_keys[i]) group_met.delete(met_keys[i]);
  endfunction

  // Open deltas are taken once every reading left agrees on them
  function void decide(ldw_reading_set s);
    bit agreed;
    while (s.deltas.size() > 0 && s.readings.size() > 0) begin
      agreed = 1'b1;
      foreach (s.readings[i]) if (s.readings[i].own[0] != s.readings[0].own[0]) agreed = 1'b0;
      if (!agreed) return;
      take(s.deltas.pop_front(), s.readings[0].own[0], s.readings[0].after[0],
           s.readings[0].among[0]);
      replay(s);
    end
  endfunction

  // Takes the reading that leaves the fewest message deltas missing
  function void close_set(ldw_reading_set s);
    ldw_delta_reading        best;
    bit               [40:0] touched[bit [40:0]];
    replay(s);
    if (s.readings.size() == 0) begin
      foreach (s.deltas[i]) error($sformatf("unexpected %s", s.deltas[i].describe()));
    end else begin
      best = s.readings[0];
      foreach (s.readings[i])
      if (s.readings[i].own_count() > best.own_count()) best = s.readings[i];

      // The states of the reading hold the class numbers of this moment, so
      // nothing is pruned until the reading is taken in full
      foreach (s.deltas[i]) begin
        take(s.deltas[i], best.own[i], best.after[i], best.among[i], 1'b0);
        touched[s.deltas[i].key()] = 1'b1;
      end
      foreach (touched[k]) prune_covered(k);
    end
    s.deltas.delete();
    replay(s);
  endfunction

  function void close_readings();
    foreach (pending[i]) close_set(pending[i]);
  endfunction

  // Messages whose deltas no open reading has taken in full
  function int waiting_groups(int instrument);
    int taken = 0;
    if (pending.exists(instrument))
      foreach (pending[instrument].readings[i])
      if (pending[instrument].readings[i].position > taken)
        taken = pending[instrument].readings[i].position;
    return groups[instrument].items.size() > taken ? groups[instrument].items.size() - taken : 0;
  endfunction

  function void report_unmatched(ldw_delta d, ldw_reading_set s);
    string          text = "";
    ldw_delta_group g;
    int             position = s.readings.size() > 0 ? s.readings[0].position : 0;
    if (!groups.exists(d.instrument) || position >= groups[d.instrument].items.size()) begin
      error($sformatf("unexpected %s", d.describe()));
      return;
    end
    g = groups[d.instrument].items[position];
    foreach (g.by_level[j]) text = {text, "\n    ", g.by_level[j].describe()};
    error($sformatf(
          "delta mismatch\n  seen: %s\n  expected one of (message #%0d):%s",
          d.describe(),
          g.msg_index,
          text
          ));
  endfunction

  // A delta is the waiting message's own or a removal of covered orders, and
  // equal totals can make both fit. Every reading of the instrument's open
  // deltas is kept until later deltas or the end of the test rule all but
  // one out.
  function void on_delta(ldw_delta d);
    bit             [40:0] k = d.key();
    ldw_reading_set        s;

    deltas_checked++;
    if (d.count == 0 && d.total == 0) begin
      if (!zero_deltas.exists(k)) zero_deltas[k] = 0;
      zero_deltas[k]++;
    end
    if (d.side_invalid || d.reserved != 0) error($sformatf("malformed delta: %s", d.describe()));
    if (int'(d.instrument) >= int'(instr_count)) begin
      error($sformatf("delta on an unknown instrument: %s", d.describe()));
      return;
    end
    if (by_rule.exists(d.instrument)) begin
      rule_deltas++;
      rule_last_seen[k] = d;

      // Messages, mass-cancel passes and compaction all carry the active
      // epoch while no commit is in flight
      if (d.epoch != model.epoch) error($sformatf("delta epoch by rule: %s", d.describe()));
      return;
    end
    last_seen[k] = d;

    if (!pending.exists(d.instrument)) begin
      pending[d.instrument]            = new();
      pending[d.instrument].instrument = int'(d.instrument);
    end
    s = pending[d.instrument];
    s.deltas.push_back(d);
    replay(s);

    // Deltas that fit only with other epochs are reported once and then read
    // without their epochs, so that the deltas behind them still match
    if (s.readings.size() == 0) begin
      ignore_epochs = 1'b1;
      replay(s);
      ignore_epochs = 1'b0;
      if (s.readings.size() > 0) begin
        error($sformatf(
              "delta epoch: no reading of the open deltas allows the epoch of %s", d.describe()));
        foreach (s.deltas[i]) s.deltas[i].epoch_waived = 1'b1;
        replay(s);
      end
    end

    // Left out when no reading explains it
    if (s.readings.size() == 0) begin
      void'(s.deltas.pop_back());
      replay(s);
      report_unmatched(d, s);
      if (s.readings.size() == 0) close_set(s);
      return;
    end

    if (s.deltas.size() > longest_pending) longest_pending = s.deltas.size();
    if (s.readings.size() > widest_reading) widest_reading = s.readings.size();
    if (s.readings.size() > reading_limit) begin
      error($sformatf(
            "instrument %0d: %0d readings of %0d open deltas, cannot decide",
            d.instrument,
            s.readings.size(),
            s.deltas.size()
            ));
      close_set(s);
      return;
    end
    decide(s);
  endfunction

  // An instrument checked by rule comes back to exact checking once its
  // published book is empty and the model's is too. Its old orders are
  // forgotten, because the block may have lost them without a record.
  function void rejoin(int instrument);
    bit [ 71:0] order_keys[$];
    bit [ 40:0] level_keys[$];
    bit [103:0] place_keys[$];
    foreach (rule_last_seen[k])
    if (k[40:33] == 8'(instrument) && (rule_last_seen[k].count != 0 || rule_last_seen[k].total != 0))
      error($sformatf(
            "level still published when checking resumes: %s", rule_last_seen[k].describe()));
    foreach (model.levels[k])
    if (k[40:33] == 8'(instrument))
      error($sformatf("model level %h still resting when checking resumes", k));
    foreach (lives[k]) if (k[71:64] == 8'(instrument)) order_keys.push_back(k);
    foreach (order_keys[i]) lives.delete(order_keys[i]);
    foreach (last_seen[k]) if (k[40:33] == 8'(instrument)) level_keys.push_back(k);
    foreach (rule_last_seen[k]) if (k[40:33] == 8'(instrument)) level_keys.push_back(k);
    foreach (published_total[k]) if (k[40:33] == 8'(instrument)) level_keys.push_back(k);
    foreach (covered[k]) if (k[40:33] == 8'(instrument)) level_keys.push_back(k);
    foreach (level_keys[i]) begin
      last_seen.delete(level_keys[i]);
      rule_last_seen.delete(level_keys[i]);
      published_total.delete(level_keys[i]);
      published_count.delete(level_keys[i]);
      published_index.delete(level_keys[i]);
      covered.delete(level_keys[i]);
    end
    if (expected.exists(instrument)) expected[instrument].items.delete();
    if (groups.exists(instrument)) groups[instrument].items.delete();
    pending.delete(instrument);
    foreach (level_keys[i]) begin
      decided.delete(level_keys[i]);
      group_met.delete(level_keys[i]);
    end
    group_started.delete(instrument);
    last_group_index.delete(instrument);
    last_record_index.delete(instrument);
    last_record_position.delete(instrument);
    rank_index.delete(instrument);
    foreach (mass_places[k]) if (k[71:64] == 8'(instrument)) place_keys.push_back(k);
    foreach (place_keys[i]) mass_places.delete(place_keys[i]);
    model.drop_ghosts(8'(instrument));
    by_rule.delete(instrument);
  endfunction

  // End of test

  function void print_summary();
    string text = "records by type:";
    for (int t = 1; t <= 11; t++)
    if (type_seen[t] != 0) text = {text, $sformatf(" %s %0d", rec_type_name(8'(t)), type_seen[t])};
    $display("%s", text);
    text = "rejects by code:";
    foreach (reject_seen[c])
    if (reject_seen[c] != 0) text = {text, $sformatf(" %0d:%0d", c, reject_seen[c])};
    $display("%s", text);
    text = "STP records by policy:";
    foreach (policy_seen[p])
    if (policy_seen[p] != 0) text = {text, $sformatf(" %0d:%0d", p, policy_seen[p])};
    $display("%s", text);
    $display(
        "MASS_CANCEL records: %0d in a sweep, %0d ahead of the message that met the order, %0d next to a message that may have met it, %0d from the background removal",
        mass_placed, mass_ahead, mass_beside, mass_background);
    $display("delta readings: up to %0d at once over up to %0d open deltas", widest_reading,
             longest_pending);
    if (widened_searches != 0)
      $display(
          "covered-order states widened after %0d searches past the step or state limit",
          widened_searches
      );
  endfunction

  function int outstanding();
    int n = unordered.size() + mass_cancels.num() + mass_done.num();
    foreach (expected[i]) n += expected[i].items.size();
    foreach (groups[i]) n += waiting_groups(i);
    return n;
  endfunction

  function void check_life(bit [71:0] k, ldw_life l);
    bit [63:0] left = l.quantity_in - l.quantity_out;
    ldw_order o = l.order;
    if (by_rule.exists(k[71:64]) || model.silent.exists(k)) return;
    if (o == null && model.orders.exists(k)) o = model.orders[k];
    if (o != null && model.holds(o)) begin
      if (l.terminals != 0) error($sformatf("resting order %h has a terminal record", k));
      if (left != 64'(o.remaining))
        error($sformatf(
              "order %h: quantity in %0d out %0d, resting %0d",
              k,
              l.quantity_in,
              l.quantity_out,
              o.remaining
              ));
    end else begin
      if (l.terminals != 1)
        error($sformatf("order %h ended with %0d terminal records", k, l.terminals));
      if (left != 0)
        error($sformatf(
              "order %h: quantity in %0d out %0d, nothing resting", k, l.quantity_in, l.quantity_out
              ));
    end
  endfunction

  function void final_check();
    bit [47:0] total;
    bit [15:0] count;

    close_readings();
    foreach (model.open_cases[i])
    error($sformatf("the model cannot decide: %s", model.open_cases[i]));

    foreach (expected[i])
    foreach (expected[i].items[j])
    error($sformatf(
          "missing record\n  stimulus: %s\n  expected: %s",
          source_text(
              expected[i].items[j]
          ),
          expected[i].items[j].describe()
          ));
    foreach (unordered[i]) error($sformatf("missing unordered %s", unordered[i].describe()));
    foreach (mass_cancels[k]) error($sformatf("missing %s", mass_cancels[k].describe()));
    foreach (mass_done[g]) error($sformatf("missing %s", mass_done[g].describe()));
    check_mass_counts();
    foreach (groups[i])
    foreach (groups[i].items[j])
    foreach (groups[i].items[j].by_level[k])
    error($sformatf(
          "missing %s (message #%0d)",
          groups[i].items[j].by_level[k].describe(),
          groups[i].items[j].msg_index
          ));

    // Published book against the model book
    foreach (model.levels[k]) begin
      if (by_rule.exists(k[40:33])) continue;
      total = model.levels[k].total();
      count = 16'(model.levels[k].orders.size());
      if (!last_seen.exists(k)) error($sformatf("level %h never published", k));
      else if (last_seen[k].total != total || last_seen[k].count != count)
        error($sformatf(
              "published level differs from the model (total %0d count %0d): %s",
              total,
              count,
              last_seen[k].describe()
              ));
    end
    foreach (last_seen[k]) begin
      if (by_rule.exists(k[40:33]) || model.forgiven_levels.exists(k)) continue;
      if (!model.levels.exists(k) && (last_seen[k].total != 0 || last_seen[k].count != 0))
        error($sformatf("published level is gone in the model: %s", last_seen[k].describe()));
    end

    // Conservation and terminal records per order
    foreach (lives[k]) check_life(k, lives[k]);
    foreach (older_lives[k]) check_life(k, older_lives[k]);
  endfunction
endclass
