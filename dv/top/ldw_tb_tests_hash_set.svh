// Level hash sets filled in both banks

// The specification does not give the level hash, so we find the two sets of
// a key from the error log. With a single-bit error in every hash set, an add
// logs the address of the set it reads in each bank. The sets are taken to be
// an affine function of the key bits (instrument, side and offset in the
// band), learned from one key and its neighbour in each bit, and every key
// that is rested or asked for is checked against it under the same errors.
//
// Sixteen keys of one pair of sets (a, b) fill both sets, and eight keys of
// the pair (a', b) then fill a'. A further key of (a', b) finds every way of
// its two sets taken, whatever order the block placed the levels in.
class ldw_test_hash_set_full extends ldw_test_damage;
  localparam bit [31:0] SellAnchor = 2048;
  localparam int Ways = 8;
  localparam bit [15:0] Swept = 16'd33;

  int        key_bits;
  int        base             [2];
  int        column           [$] [2];
  int        reads[int]           [$];
  bit [63:0] next_id                   = 64'd1000;
  bit [63:0] order_at[int];
  bit [31:0] quantity_at[int];

  // The plan: keys resting in (a, b) and in (a', b), keys of (a', b) asked
  // for, a key whose lone order is requeued onto one of those, a key outside
  // the three sets at the best price of its side whose order is requeued
  // onto another, keys of (a', b) whose orders a mass cancel removes and one
  // whose order a cancel removes
  int        first            [$];
  int        second           [$];
  int        asked            [$];
  int        lone;
  int        lone_target;
  int        free_key;
  int        free_target;
  int        swept            [$];
  int        cancelled;
  int        sets_of_plan     [3];

  function new(ldw_env env, string name);
    super.new(env, name);
    key_bits = 12 + $clog2(int'(env.instr_count));
  endfunction

  // Keys

  function bit [7:0] instrument_of(int key);
    return 8'(key >> 12);
  endfunction

  function bit side_of(int key);
    return key[11];
  endfunction

  function bit [31:0] price_of(int key);
    return 32'(key % BAND_TICKS) + (key[11] ? SellAnchor : 0);
  endfunction

  function bit [40:0] level_of(int key);
    return level_key(instrument_of(key), side_of(key), price_of(key));
  endfunction

  function string describe_key(int key);
    return
        $sformatf("i%0d %s %0d", instrument_of(key), side_of(key) ? "ask" : "bid", price_of(key));
  endfunction

  function void predict(int key, output int sets[2]);
    sets = base;
    for (int b = 0; b < key_bits; b++) begin
      if (!key[b]) continue;
      sets[0] ^= column[b][0];
      sets[1] ^= column[b][1];
    end
  endfunction

  function ldw_msg add_at(int key, bit [15:0] participant);
    bit [31:0] quantity = 32'(2 + next_id % 5);
    ldw_msg m = builder.add(
        instrument_of(key), next_id, side_of(key), price_of(key), quantity, participant
    );
    if (!order_at.exists(key)) begin
      order_at[key]    = next_id;
      quantity_at[key] = quantity;
    end
    next_id++;
    return m;
  endfunction

  // Every sell band moves up to start at SellAnchor, so no buy crosses a sell
  // and every key has the whole band of its side
  task separate_sides();
    for (int i = 0; i < int'(env.instr_count); i++)
      env.write_instrument(i, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();
    for (int i = 0; i < int'(env.instr_count); i++) env.reanchor(i, 1'b1, SellAnchor);
    for (int i = 0; i < int'(env.instr_count); i++)
      env.write_instrument(i, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
  endtask

  // Error log

  task flip_hash(bit restore);
    env.flip(RAM_LEVEL_HASH, 0, 0, env.level_sets, 0, -1, restore);
    env.flip(RAM_LEVEL_HASH, 1, 0, env.level_sets, 0, -1, restore);
  endtask

  // Sends the messages with a single-bit error in every hash set and keeps
  // the hash addresses that each instrument's messages read
  task send_flipped(ldw_msg batch[$]);
    bit [31:0] count;
    bit [31:0] data;
    bit [31:0] address;
    reads.delete();
    clear_log();
    flip_hash(1'b0);
    foreach (batch[i]) env.send(batch[i]);
    env.settle();
    flip_hash(1'b1);
    env.read_reg(REG_STATUS, data);
    if (data[3]) env.error("the error log overflowed while the hash sets were read");
    env.read_reg(REG_ERRLOG_COUNT, count);
    for (int i = 0; i < int'(count); i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, address);
      env.write_reg(REG_ERRLOG_POP, 0);
      if (data[7:0] != ERRLOG_ECC_CORRECTED || data[15:8] != 8'(RAM_LEVEL_HASH) || !data[24]) begin
        env.error($sformatf("unexpected error log entry 0x%08h at 0x%08h", data, address));
        continue;
      end
      reads[int'(data[23:16])].push_back(int'(address));
    end
    env.write_reg(REG_INT_STATUS, 32'h7f);
  endtask

  // The set of each bank that an instrument's messages read, -1 for none and
  // -2 for more than one
  function void sets_read(int instrument, output int sets[2]);
    int bank;
    sets = '{-1, -1};
    if (!reads.exists(instrument)) return;
    foreach (reads[instrument][r]) begin
      bank = reads[instrument][r] / env.level_sets;
      if (bank > 1) return;
      if (sets[bank] == -1) sets[bank] = reads[instrument][r] % env.level_sets;
      else if (sets[bank] != reads[instrument][r] % env.level_sets) sets[bank] = -2;
    end
  endfunction

  // Sets of one key, from an order rested there and cancelled again
  task probe_key(int key, output int sets[2]);
    ldw_msg batch[$];
    batch.push_back(add_at(key, 1));
    send_flipped(batch);
    sets_read(instrument_of(key), sets);
    env.send(builder.cancel(instrument_of(key), order_at[key]));
    order_at.delete(key);
    env.settle();
    if (sets[0] < 0 || sets[1] < 0)
      env.error($sformatf("an add at %s read hash sets %p", describe_key(key), sets));
  endtask

  task learn();
    int sets[2];
    probe_key(0, base);
    for (int b = 0; b < key_bits; b++) begin
      probe_key(1 << b, sets);
      column.push_back('{sets[0] ^ base[0], sets[1] ^ base[1]});
    end
  endtask

  // Adds at these keys one at a time, each checked to read exactly the sets
  // predicted for it. A create writes its set back with fresh check bits, so
  // a later add in the same window would not see the error there.
  task add_checked(int keys[$], bit [15:0] participant = 0, output bit ok);
    int     sets [2];
    int     seen [2];
    ldw_msg batch[$];
    ok = 1'b1;
    foreach (keys[k]) begin
      batch.delete();
      batch.push_back(add_at(keys[k], participant != 0 ? participant : 16'(1 + keys[k] % 6)));
      send_flipped(batch);
      predict(keys[k], sets);
      sets_read(instrument_of(keys[k]), seen);
      if (seen == sets) continue;
      env.error(
          $sformatf(
          "an add at %s read hash sets %p, not the %p learned", describe_key(keys[k]), seen, sets));
      ok = 1'b0;
    end
  endtask

  // Plan

  function bit contains(int list[$], int key);
    foreach (list[i]) if (list[i] == key) return 1'b1;
    return 1'b0;
  endfunction

  function int asked_on(bit side);
    foreach (asked[i]) if (side_of(asked[i]) == side) return asked[i];
    return -1;
  endfunction

  // A key on the instrument and side of the target, in front of every key
  // resting there, whose sets are none of the three
  function bit find_free(int target);
    int row = target >> 11;
    int best = side_of(target) ? BAND_TICKS : -1;
    int sets                                     [2];
    int resting                                  [$] = {first, second};
    foreach (resting[i]) begin
      if (resting[i] >> 11 != row) continue;
      if (side_of(target) && resting[i] % BAND_TICKS < best) best = resting[i] % BAND_TICKS;
      if (!side_of(target) && resting[i] % BAND_TICKS > best) best = resting[i] % BAND_TICKS;
    end
    for (int step = 0; step < BAND_TICKS; step++) begin
      int offset = side_of(target) ? step : BAND_TICKS - 1 - step;
      if (side_of(target) ? offset >= best : offset <= best) break;
      predict((row << 11) | offset, sets);
      if (sets[0] == sets_of_plan[0] || sets[0] == sets_of_plan[1] || sets[1] == sets_of_plan[2])
        continue;
      free_key    = (row << 11) | offset;
      free_target = target;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit try_plan(int pair_one[$], int pair_two[$]);
    int sets[2];
    first = pair_one[0:2*Ways-1];
    predict(pair_one[0], sets);
    sets_of_plan[0] = sets[0];
    sets_of_plan[2] = sets[1];
    predict(pair_two[0], sets);
    sets_of_plan[1] = sets[0];

    // The lone order's key shares instrument and side with the key it is
    // requeued onto
    foreach (pair_two[u]) begin
      int mate = -1;
      foreach (first[l]) if (first[l] >> 11 == pair_two[u] >> 11) mate = first[l];
      foreach (pair_two[l])
      if (mate < 0 && l != u && pair_two[l] >> 11 == pair_two[u] >> 11) mate = pair_two[l];
      if (mate < 0) continue;

      second.delete();
      asked.delete();
      if (!contains(first, mate)) second.push_back(mate);
      asked.push_back(pair_two[u]);
      foreach (pair_two[k]) begin
        if (k == u || pair_two[k] == mate) continue;
        if (second.size() < Ways) second.push_back(pair_two[k]);
        else if (asked.size() < Ways) asked.push_back(pair_two[k]);
      end
      if (second.size() < Ways || asked.size() < 6 || asked_on(1'b0) < 0 || asked_on(1'b1) < 0)
        continue;
      lone        = mate;
      lone_target = pair_two[u];

      // Orders of three resting keys of (a', b) are swept and one is cancelled
      swept.delete();
      foreach (second[k]) if (second[k] != lone && swept.size() < 3) swept.push_back(second[k]);
      cancelled = -1;
      foreach (second[k])
      if (second[k] != lone && !contains(swept, second[k])) cancelled = second[k];
      if (cancelled < 0) continue;

      foreach (asked[t]) if (find_free(asked[t])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit plan();
    int by_pair[int][$];
    int sets   [2];
    int q;
    for (int key = 0; key < (1 << key_bits); key++) begin
      if (int'(instrument_of(key)) >= int'(env.instr_count)) continue;
      predict(key, sets);
      by_pair[sets[0]*env.level_sets+sets[1]].push_back(key);
    end
    foreach (by_pair[p]) begin
      if (by_pair[p].size() < 2 * Ways) continue;
      for (int other = 0; other < env.level_sets; other++) begin
        q = other * env.level_sets + p % env.level_sets;
        if (q == p || !by_pair.exists(q) || by_pair[q].size() < 2 * Ways) continue;
        if (try_plan(by_pair[p], by_pair[q])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Steps

  task add_one(int key, output bit ok);
    int keys[$];
    keys.push_back(key);
    add_checked(keys, 0, ok);
  endtask

  function int level_full_seen();
    return env.sb.reject_seen[RJ_LEVEL_FULL];
  endfunction

  task expect_refusals(int earlier, int count, string what);
    if (level_full_seen() - earlier != count)
      env.error($sformatf(
                "%s: %0d LEVEL_FULL rejects, expected %0d", what, level_full_seen() - earlier, count
                ));
  endtask

  task body();
    int        sets     [2];
    int        keys     [$];
    int        refused;
    int        accepted;
    int        done;
    bit        ok;
    bit [63:0] moved;

    separate_sides();
    learn();
    if (!plan()) begin
      env.error("no two pairs of hash sets with sixteen keys each were found");
      return;
    end
    $display("%s: sets %0d and %0d of bank 0 and %0d of bank 1, free level %s", name,
             sets_of_plan[0], sets_of_plan[1], sets_of_plan[2], describe_key(free_key));
    keys = {first, second, asked};
    keys.push_back(free_key);
    foreach (keys[k]) begin
      bit [40:0] level = level_of(keys[k]);
      predict(keys[k], sets);
      foreach (sets[b]) env.model.hash_sets[level][b] = sets[b];
    end

    // Both sets of (a, b), then a' of (a', b). The swept orders belong to
    // a participant of their own.
    add_checked(first, 0, ok);
    if (!ok) return;
    add_checked(swept, Swept, ok);
    keys.delete();
    foreach (second[k]) if (!contains(swept, second[k])) keys.push_back(second[k]);
    add_checked(keys, 0, ok);
    keys.delete();
    keys.push_back(free_key);
    add_checked(keys, 2, ok);
    if (!ok) return;
    env.send(add_at(free_key, 3));
    env.settle();

    // New levels of (a', b) on both sides are refused, an existing level
    // still takes orders
    refused = level_full_seen();
    keys.delete();
    keys.push_back(asked_on(1'b0));
    keys.push_back(asked_on(1'b1));
    add_checked(keys, 0, ok);
    expect_refusals(refused, 2, "adds at new levels of the full sets");
    env.send(add_at(first[0] == lone ? first[1] : first[0], 4));
    env.settle();

    // A requeue onto a full set is refused and keeps the order's place, so a
    // market order on the other side still meets it first
    refused = level_full_seen();
    moved   = order_at[free_key];
    env.send(builder.modify(
             instrument_of(free_key), moved, price_of(free_target), quantity_at[free_key]));
    env.settle();
    env.send(builder.add(
             instrument_of(
                 free_key
             ),
             next_id++,
             !side_of(
                 free_key
             ),
             0,
             quantity_at[free_key],
             9,
             OT_MARKET
             ));
    env.settle();

    // The lone order of a level in the full sets is refused as well, because
    // the modify is checked as a new add while the order still rests
    env.send(builder.modify(
             instrument_of(lone), order_at[lone], price_of(lone_target), quantity_at[lone]));
    env.settle();
    expect_refusals(refused, 2, "requeues onto the full sets");

    // A cancel frees a way of a', which the next key takes, and the one after
    // is refused again
    env.send(builder.cancel(instrument_of(cancelled), order_at[cancelled]));
    env.settle();
    refused = level_full_seen();
    add_one(asked[1], ok);
    add_one(asked[2], ok);
    expect_refusals(refused, 1, "adds after a cancel freed one way");

    // The mass cancel removes three levels of a' in the background. An add
    // right behind it may or may not find their ways, and after MASS_DONE the
    // freed ways are taken until the sets are full again.
    done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    refused = level_full_seen();
    env.send(builder.mass_cancel(instrument_of(swept[0]), SCOPE_PARTICIPANT, Swept));
    env.send(add_at(asked[3], 1));
    env.settle();
    wait_mass_done(done + 1);
    accepted = level_full_seen() == refused ? 1 : 0;
    refused  = level_full_seen();
    for (int k = 4; k < asked.size() && level_full_seen() == refused; k++) begin
      add_one(asked[k], ok);
      if (level_full_seen() == refused) accepted++;
    end
    if (level_full_seen() == refused)
      env.error("the sets were not full again after the keys left were added");
    if (accepted != swept.size())
      env.error($sformatf(
                "%0d new levels took the %0d ways the mass cancel freed", accepted, swept.size()));
    $display("%s: %0d LEVEL_FULL rejects in all", name, level_full_seen());
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_hash_set_test(string name, ldw_env env);
  ldw_test_hash_set_full full;
  case (name)
    "hash_set_full": begin
      full = new(env, name);
      return full;
    end
    default: return null;
  endcase
endfunction
