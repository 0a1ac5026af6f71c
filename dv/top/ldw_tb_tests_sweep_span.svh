// Recovery set sweeps across the instrument range, shared hash sets and load

virtual class ldw_sweep_test extends ldw_test_recovery;
  localparam bit [31:0] ProbePrice = 100;

  int        last;
  bit [63:0] book_id = 64'd200_000;

  function new(ldw_env env, string name);
    super.new(env, name);
    last = int'(env.instr_count) - 1;
  endfunction

  task pace();
    while (env.ingress.pending.size() > 48) @(posedge env.ctrl.clk);
  endtask

  // Bids down from bid_top and asks up from ask_bottom, one or two orders a level
  task book(int instrument, int bid_levels, int ask_levels, bit [31:0] bid_top,
            bit [31:0] ask_bottom);
    for (int n = 0; n < bid_levels; n++)
      for (int k = 0; k <= int'(n % 4 == 1); k++) begin
        env.send(builder.add(
                 8'(instrument), book_id, SIDE_BUY, bid_top - 32'(n), 32'(2 + k), 16'(10 + k)));
        book_id++;
        pace();
      end
    for (int n = 0; n < ask_levels; n++)
      for (int k = 0; k <= int'(n % 4 == 1); k++) begin
        env.send(builder.add(
                 8'(instrument), book_id, SIDE_SELL, ask_bottom + 32'(n), 32'(2 + k), 16'(12 + k)));
        book_id++;
        pace();
      end
  endtask

  // One level of the given side with this many orders, so in whole buckets
  task deep_level(int instrument, bit side, bit [31:0] price, int orders, bit [63:0] first_id);
    for (int n = 0; n < orders; n++)
      env.send(builder.add(
               8'(instrument), first_id + 64'(n), side, price, 32'(4 + n), 16'(20 + n % 3)));
  endtask

  // Prices of the levels the model holds for one instrument and side
  function void level_prices(int instrument, bit side, ref bit [31:0] list[$]);
    list.delete();
    foreach (env.model.levels[k])
    if (int'(k[40:33]) == instrument && k[32] == side) list.push_back(k[31:0]);
  endfunction

  function bit [19:0] tag_key(int instrument, bit side, bit [31:0] price);
    return {8'(instrument), side, 11'(price % BAND_TICKS)};
  endfunction

  // Every hash entry against the model book. An instrument with a level
  // whose delete faulted or that is held may keep an entry the model does
  // not track, so it is left out.
  task check_hash(string what, output int fullest, output int full_sets, output int mixed_sets);
    int                               expected  [bit   [19:0]];
    int                               seen      [bit   [19:0]];
    bit                               skip      [int];
    bit                               owners    [int];
    logic                     [511:0] codeword;
    ldw_level_pkg::hash_set_t         set_word;
    int                               used;
    int                               wrong = 0;

    fullest    = 0;
    full_sets  = 0;
    mixed_sets = 0;
    if (skipped_in_loopback(env, $sformatf("%s: hash sets", what), "there is no storage")) return;
    foreach (env.model.stale_levels[k]) skip[int'(k[40:33])] = 1'b1;
    foreach (env.model.held_levels[k]) skip[int'(k[40:33])] = 1'b1;
    foreach (env.model.levels[k])
      if (!skip.exists(int'(k[40:33]))) expected[tag_key(int'(k[40:33]), k[32], k[31:0])] = 1;

    for (int bank = 0; bank < ldw_pkg::LEVEL_BANKS; bank++) begin
      for (int set = 0; set < env.level_sets; set++) begin
        env.peek(RAM_LEVEL_HASH, bank, set, codeword);
        set_word = ldw_level_pkg::hash_set_t'(codeword[$bits(ldw_level_pkg::hash_set_t)-1:0]);
        used = 0;
        owners.delete();
        for (int way = 0; way < ldw_pkg::LEVEL_WAYS; way++) begin
          ldw_level_pkg::hash_entry_t e = set_word[way];
          bit [19:0] key;
          if (!e.valid) continue;
          used++;
          owners[int'(e.tag.instrument)] = 1'b1;
          key = {8'(e.tag.instrument), 1'(e.tag.side), 11'(e.tag.band_bit)};
          if (int'(e.tag.instrument) >= int'(env.instr_count)) begin
            env.error($sformatf(
                      "%s: hash bank %0d set %0d way %0d names instrument %0d",
                      what,
                      bank,
                      set,
                      way,
                      e.tag.instrument
                      ));
            continue;
          end
          if (skip.exists(int'(e.tag.instrument))) continue;
          if (!seen.exists(key)) seen[key] = 0;
          seen[key]++;
          if (!expected.exists(key) && wrong++ < 8)
            env.error($sformatf(
                      "%s: hash bank %0d set %0d way %0d holds instrument %0d side %0d price %0d, which the model book does not",
                      what,
                      bank,
                      set,
                      way,
                      e.tag.instrument,
                      e.tag.side,
                      e.tag.band_bit
                      ));
        end
        if (used > fullest) fullest = used;
        if (used == ldw_pkg::LEVEL_WAYS) full_sets++;
        if (owners.num() > 1) mixed_sets++;
      end
    end

    foreach (expected[key]) begin
      if (!seen.exists(key)) begin
        if (wrong++ < 8)
          env.error($sformatf(
                    "%s: level of instrument %0d side %0d price %0d has no hash entry",
                    what,
                    key[19:12],
                    key[11],
                    key[10:0]
                    ));
      end else if (seen[key] > 1 && wrong++ < 8)
        env.error($sformatf(
                  "%s: level of instrument %0d side %0d price %0d has %0d hash entries",
                  what,
                  key[19:12],
                  key[11],
                  key[10:0],
                  seen[key]
                  ));
    end
    $display("%s: %0d levels in the hash, fullest set %0d ways, %0d full sets, %0d sets shared",
             what, expected.num(), fullest, full_sets, mixed_sets);
  endtask

  task hash_matches(string what);
    int fullest;
    int full_sets;
    int mixed_sets;
    check_hash(what, fullest, full_sets, mixed_sets);
  endtask

  // The lone bid at ProbePrice is the only level in its bitmap word, and its
  // cancel deletes the level through that word, which halts the instrument
  task halt_by_bitmap(int instrument, bit [63:0] lone_id);
    int row = instrument * 2 * (BAND_TICKS / 64) + int'(ProbePrice[10:6]);
    env.flip(RAM_LEVEL_BITMAP, 0, row, 1, 0, 1);
    env.model.expect_delete_fault(8'(instrument), 1'b0);
    env.send(builder.cancel(8'(instrument), lone_id));
    env.settle();
    env.flip(RAM_LEVEL_BITMAP, 0, row, 1, 0, 1, 1'b1);
    clear_log();
  endtask

  function bit [63:0] probe_of(int instrument);
    return 64'(900_000 + instrument);
  endfunction

  task rest_probe(int instrument);
    env.send(builder.add(8'(instrument), probe_of(instrument), SIDE_BUY, ProbePrice, 3, 50));
  endtask

  // Clears the fault halt of every instrument but the kept ones, in the
  // block and in the model, while no recovery is open
  task keep_halted(bit keep[int]);
    bit [31:0] bits;
    for (int k = 0; k < halt_words(); k++) begin
      bits = 0;
      for (int j = 0; j < 32; j++) begin
        int i = 32 * k + j;
        if (i >= int'(env.instr_count) || keep.exists(i)) continue;
        bits[j] = 1'b1;
        env.model.fault_halt[i] = 1'b0;
      end
      if (bits != 0) env.write_reg(REG_FAULT_HALT + 16'(4 * k), bits);
    end
    env.expect_fault_halts("with only the swept instruments halted");
  endtask

  // A mass cancel of one fault-halted instrument, then the halts cleared
  task recover_instrument(int instrument);
    int done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(8'(instrument), SCOPE_INSTRUMENT, 0));
    env.settle();
    wait_mass_done(done + 1);
    env.expect_fault_halts($sformatf("after the recovery of instrument %0d", instrument));
    env.clear_fault_halts();
    env.write_reg(REG_INT_STATUS, 32'h7f);
    env.expect_fault_halts("after the clear");
  endtask

  // A recovery that meets records whose identity does not decode. Its pass
  // reads each of those words once more before it marks the record lost,
  // which is a new error in a shared word, so every instrument is halted
  // again when it ends. Nothing else is damaged, so software clears them.
  task recover_lost(int instrument, bit [7:0] scope, int words);
    int done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(8'(instrument), scope, 0));
    env.settle();
    wait_mass_done(done + 1);
    expect_identity_log(words);
    env.model.shared_fault();
    env.expect_fault_halts("after the recovery of lost records");
    env.clear_fault_halts();
    env.write_reg(REG_INT_STATUS, 32'h7f);
    env.expect_fault_halts("after the clear");
  endtask

  // Uncorrectable identity entries in the log, all popped
  task expect_identity_log(int count);
    bit [31:0] entries;
    bit [31:0] data;
    bit [31:0] where;
    int        found = 0;
    if (skipped_in_loopback(env, $sformatf("%s: identity entries in the error log", name))) return;
    env.read_reg(REG_ERRLOG_COUNT, entries);
    for (int i = 0; i < int'(entries); i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, where);
      env.write_reg(REG_ERRLOG_POP, 0);
      if (data[7:0] == ERRLOG_ECC_UNCORRECTABLE && data[15:8] == 8'(RAM_LEVEL_IDENTITY)) found++;
    end
    if (found < count)
      env.error($sformatf(
                "%0d uncorrectable identity entries in the log, expected %0d", found, count));
  endtask

  // One more order at every level of these instruments, and a new bid level
  // on each instrument in the new list
  task join_and_create(int joined[$], int created[$], bit [31:0] new_bid, int every = 1);
    bit [31:0] prices[$];
    foreach (joined[i])
      for (int side = 0; side < 2; side++) begin
        level_prices(joined[i], side[0], prices);
        foreach (prices[p]) begin
          if (p % every != 0) continue;
          env.send(builder.add(8'(joined[i]), book_id, side[0], prices[p], 1, 30));
          book_id++;
          pace();
        end
      end
    foreach (created[i]) begin
      env.send(builder.add(8'(created[i]), book_id, SIDE_BUY, new_bid, 2, 31));
      book_id++;
    end
    env.settle();
  endtask

  function void all_instruments(ref int list[$]);
    list.delete();
    for (int i = 0; i < int'(env.instr_count); i++) list.push_back(i);
  endfunction

  function void all_bytes(ref bit [7:0] list[$]);
    list.delete();
    for (int i = 0; i < int'(env.instr_count); i++) list.push_back(8'(i));
  endfunction
endclass

// Identity words of a bid level of instrument 0 and an ask level of the last
// instrument do not decode. After the shared fault only those two stay
// halted, so the scope-4 recovery sweeps the hash for instrument 0 and the
// highest instrument together, while their neighbours keep full books.
class ldw_test_sweep_span_lost extends ldw_sweep_test;
  localparam bit [31:0] LostBid = 240;
  localparam bit [31:0] LostAsk = 1500;
  localparam int LostOrders = 6;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    int       wide = int'(env.model.level_count) / 32;
    int       narrow = int'(env.model.level_count) / 128;
    int       rows                                       [2];
    bit       keep                                       [int];
    int       everyone                                   [$];
    bit [7:0] traders                                    [$];

    // Books, deepest on the instruments at both ends of the range
    for (int i = 0; i < int'(env.instr_count); i++) begin
      int levels = (i <= 1 || i >= last - 1) ? wide : narrow;
      book(i, levels, levels, 200, 1000);
    end
    deep_level(0, SIDE_BUY, LostBid, LostOrders, 100);
    deep_level(last, SIDE_SELL, LostAsk, LostOrders, 100);
    env.settle();
    hash_matches("sweep_span_lost before the fault");

    target = 8'(0);
    locate_level(100, rows[0]);
    target = 8'(last);
    locate_level(100, rows[1]);

    // Both identities found by one unrelated pass, which is a shared fault
    take_base();
    clear_log();
    target = 8'(0);
    plant(RAM_LEVEL_IDENTITY, 0, rows[0]);
    target = 8'(last);
    plant(RAM_LEVEL_IDENTITY, 0, rows[1]);
    meet();
    expect_shared_fault();
    expect_identity_log(2);
    env.model.lose_level(8'(0), SIDE_BUY, LostBid, 1'b1, (LostOrders + 3) / 4);
    env.model.lose_level(8'(last), SIDE_SELL, LostAsk, 1'b1, (LostOrders + 3) / 4);

    keep[0]    = 1'b1;
    keep[last] = 1'b1;
    keep_halted(keep);
    recover_lost(last, SCOPE_FAULT_HALTED, 2);
    expect_losses(2 * ((LostOrders + 3) / 4), 2 * LostOrders, 2);
    hash_matches("sweep_span_lost after the recovery");
    audit_storage(env);

    // The neighbours find their levels, the swept ends create theirs anew
    all_instruments(everyone);
    join_and_create(everyone, everyone, 250);
    env.send(builder.add(8'(0), 300, SIDE_BUY, LostBid, 3, 32));
    env.send(builder.add(8'(last), 300, SIDE_SELL, LostAsk, 3, 32));
    env.send(builder.add(8'(1), 300, SIDE_BUY, 200, 3, 32));
    env.send(builder.add(8'(last - 1), 300, SIDE_SELL, 1000, 3, 32));
    env.settle();
    hash_matches("sweep_span_lost after the adds");

    all_bytes(traders);
    trade_on(traders);
    expect_losses(2 * ((LostOrders + 3) / 4), 2 * LostOrders, 2);
    env.check_counters();
  endtask
endclass

// Bitmap faults halt the last instrument, then instrument 0, then both.
// Each is recovered by a mass cancel of its own, and both together by scope
// 4, while instruments 1 and the one below the last keep deep books.
class ldw_test_sweep_span_owner extends ldw_sweep_test;
  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  // Asks before the fault and bids after it, away from the probe's bitmap word
  task halted_book(int instrument);
    book(instrument, 0, int'(env.model.level_count) / 32, 0, 1100);
    rest_probe(instrument);
    env.settle();
  endtask

  task after_halt(int instrument);
    book(instrument, 8, 0, 40, 0);
    env.settle();
  endtask

  task body();
    int       wide = int'(env.model.level_count) / 32;
    int       done;
    int       everyone                                [$];
    bit [7:0] traders                                 [$];

    for (int i = 1; i < last; i++) begin
      int levels = (i == 1 || i == last - 1) ? wide : int'(env.model.level_count) / 128;
      book(i, levels, levels, 200, 1000);
    end

    // The last instrument alone
    halted_book(last);
    halt_by_bitmap(last, probe_of(last));
    after_halt(last);
    env.expect_fault_halts("after the bitmap fault of the last instrument");
    recover_instrument(last);
    hash_matches("sweep_span_owner after the last instrument");

    // Instrument 0 alone, with the last one's book back
    halted_book(last);
    halted_book(0);
    halt_by_bitmap(0, probe_of(0));
    after_halt(0);
    env.expect_fault_halts("after the bitmap fault of instrument 0");
    recover_instrument(0);
    hash_matches("sweep_span_owner after instrument 0");

    // Both ends in one scope-4 recovery, acknowledged on instrument 1
    halted_book(0);
    halt_by_bitmap(0, probe_of(0));
    halt_by_bitmap(last, probe_of(last));
    after_halt(0);
    after_halt(last);
    env.expect_fault_halts("after both bitmap faults");
    done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(8'(1), SCOPE_FAULT_HALTED, 0));
    env.settle();
    wait_mass_done(done + 1);
    env.expect_fault_halts("after the scope-4 recovery");
    env.clear_fault_halts();
    env.write_reg(REG_INT_STATUS, 32'h7f);
    hash_matches("sweep_span_owner after both ends");
    audit_storage(env);

    all_instruments(everyone);
    join_and_create(everyone, everyone, 250);
    hash_matches("sweep_span_owner after the adds");
    all_bytes(traders);
    trade_on(traders);
    env.check_counters();
  endtask
endclass

// Six instruments fill the level pool, to four fifths or to nearly all of it,
// so most hash sets hold levels of several of them. The identity of a level
// in the set with the most instruments is lost, and that level's instrument
// is recovered alone. Every level left must then be found by a new add, and
// the recovered instrument's prices must be created again.
class ldw_test_sweep_shared_sets extends ldw_sweep_test;
  int fill_percent;

  function new(ldw_env env, string name, int fill_percent);
    super.new(env, name);
    this.fill_percent = fill_percent;
  endfunction

  task body();
    int                               filled          [$];
    int                               others          [$];
    int                               per;
    int                               fullest;
    int                               full_sets;
    int                               mixed_sets;
    int                               best_owners = 0;
    int                               chosen = -1;
    bit                               chosen_side;
    bit                       [ 31:0] chosen_price;
    bit                       [ 31:0] old_prices      [2]   [$];
    int                               row;
    int                               orders;
    bit                               keep            [int];
    bit                       [ 63:0] named;
    bit                       [  7:0] traders         [$];
    logic                     [511:0] codeword;
    ldw_level_pkg::hash_set_t         set_word;

    for (int i = 0; i < int'(env.instr_count); i += 3) filled.push_back(i);
    if (filled[$] != last) filled.push_back(last);
    for (int i = 0; i < int'(env.instr_count); i++)
      if (i % 3 != 0 && i != last) others.push_back(i);
    per = int'(env.model.level_count) * fill_percent / 100 / filled.size();
    foreach (filled[i]) book(filled[i], per / 2, per - per / 2, 200, 1000);
    env.settle();
    check_hash($sformatf("%s filled", name), fullest, full_sets, mixed_sets);
    if (mixed_sets == 0 && !env.loopback) env.error("no hash set holds levels of two instruments");

    // The set with the most instruments, and one of its levels with orders
    for (int bank = 0; bank < ldw_pkg::LEVEL_BANKS && !env.loopback; bank++)
      for (int set = 0; set < env.level_sets; set++) begin
        bit owners[int];
        env.peek(RAM_LEVEL_HASH, bank, set, codeword);
        set_word = ldw_level_pkg::hash_set_t'(codeword[$bits(ldw_level_pkg::hash_set_t)-1:0]);
        for (int way = 0; way < ldw_pkg::LEVEL_WAYS; way++)
        if (set_word[way].valid) owners[int'(set_word[way].tag.instrument)] = 1'b1;
        if (owners.num() <= best_owners) continue;
        best_owners = owners.num();
        for (int way = 0; way < ldw_pkg::LEVEL_WAYS; way++) begin
          if (!set_word[way].valid) continue;
          chosen       = int'(set_word[way].tag.instrument);
          chosen_side  = set_word[way].tag.side;
          chosen_price = 32'(set_word[way].tag.band_bit);
        end
      end
    if (env.loopback) begin
      chosen       = filled[0];
      chosen_side  = SIDE_BUY;
      chosen_price = 200;
    end
    if (chosen < 0 || !env.model.levels.exists(
            level_key(8'(chosen), chosen_side, chosen_price)
        )) begin
      env.error("no level of the fullest hash set is in the model book");
      return;
    end
    orders = env.model.levels[level_key(8'(chosen), chosen_side, chosen_price)].orders.size();
    named  = env.model.levels[level_key(8'(chosen), chosen_side, chosen_price)].orders[0].order_id;
    $display("%s: %0d instruments share the fullest set, instrument %0d side %0d price %0d is lost",
             name, best_owners, chosen, chosen_side, chosen_price);
    for (int side = 0; side < 2; side++) level_prices(chosen, side[0], old_prices[side]);

    target = 8'(chosen);
    locate_level(named, row);
    take_base();
    clear_log();
    plant(RAM_LEVEL_IDENTITY, 0, row);
    meet();
    expect_shared_fault();
    expect_identity_log(1);
    env.model.lose_level(8'(chosen), chosen_side, chosen_price, 1'b1, 1);
    keep[chosen] = 1'b1;
    keep_halted(keep);
    recover_lost(chosen, SCOPE_INSTRUMENT, 1);
    expect_losses(1, orders, 1);
    hash_matches($sformatf("%s after the recovery", name));

    // Joins everywhere else, a new bid on every instrument without a book,
    // and the recovered instrument's old prices again
    for (int i = filled.size() - 1; i >= 0; i--) if (filled[i] == chosen) filled.delete(i);
    join_and_create(filled, others, 150, int'(env.model.level_count) < 512 ? 2 : 1);
    for (int side = 0; side < 2; side++)
      foreach (old_prices[side][p]) begin
        env.send(builder.add(8'(chosen), book_id, side[0], old_prices[side][p], 2, 33));
        book_id++;
        pace();
      end
    env.settle();
    check_hash($sformatf("%s after the adds", name), fullest, full_sets, mixed_sets);

    // Sweeps through the top of every book
    all_bytes(traders);
    foreach (filled[i]) begin
      env.send(builder.add(8'(filled[i]), book_id, SIDE_SELL, 195, 20, 34, OT_IOC));
      env.send(builder.add(8'(filled[i]), book_id + 1, SIDE_BUY, 1005, 20, 34, OT_IOC));
      book_id += 2;
    end
    env.send(builder.add(8'(chosen), book_id, SIDE_SELL, 195, 20, 34, OT_IOC));
    book_id++;
    env.settle();
    hash_matches($sformatf("%s after the sweeps", name));
    trade_on(traders);
    env.check_counters();
  endtask
endclass

// A recovery of the last instrument, started while instrument 0 and the one
// below the last add, cancel and trade back to back, so levels are created
// and deleted in the sets the recovery sweeps. With ecc set, every word of
// the level RAMs carries a single-bit error while the recovery runs. With
// moves set, the traffic moves resting orders by price instead, which
// creates and deletes as many levels with no order-ID delete.
class ldw_test_sweep_under_load extends ldw_sweep_test;
  localparam int IntEccCorrected = 1;

  bit ecc;
  bit moves;
  int ram_ids[$] = '{
      RAM_LEVEL_HASH,
      RAM_LEVEL_POOL,
      RAM_LEVEL_BITMAP,
      RAM_LEVEL_SIDE,
      RAM_LEVEL_IDENTITY
  };

  // Back-to-back steps within which the recovery must end
  int full_steps = 120;

  function new(ldw_env env, string name, bit ecc, bit moves);
    super.new(env, name);
    this.ecc   = ecc;
    this.moves = moves;
    void'($value$plusargs("full_steps=%d", full_steps));
  endfunction

  // One step of traffic on an instrument. Each step creates a bid and an ask
  // level and deletes the two made twelve steps before.
  task step(int instrument, int s);
    bit [63:0] id = 64'(3_000_000 + 10 * s);
    bit [63:0] old = 64'(3_000_000 + 10 * (s - 12));
    bit [31:0] bid = 32'(150 + s % 24);
    bit [31:0] ask = 32'(1100 + s % 24);
    if (moves) begin
      move(instrument, s);
      return;
    end
    env.send(builder.add(8'(instrument), id, SIDE_BUY, bid, 3, 40));
    env.send(builder.add(8'(instrument), id + 1, SIDE_BUY, bid, 2, 41));
    env.send(builder.add(8'(instrument), id + 2, SIDE_SELL, ask, 2, 42));
    if (s >= 12) begin
      env.send(builder.cancel(8'(instrument), old));
      env.send(builder.cancel(8'(instrument), old + 1));
      env.send(builder.cancel(8'(instrument), old + 2));
    end
    if (s % 5 == 4) env.send(builder.add(8'(instrument), id + 3, SIDE_SELL, 140, 4, 43, OT_IOC));
  endtask

  // Twelve bids and twelve asks, each moved to a price of its own every
  // twelve steps, so every step empties two levels and opens two
  task move(int instrument, int s);
    bit [63:0] id = 64'(4_000_000 + 2 * (s % 12));
    bit [31:0] bid = 32'(150 + s % 24);
    bit [31:0] ask = 32'(1100 + s % 24);
    if (s < 12) begin
      env.send(builder.add(8'(instrument), id, SIDE_BUY, bid, 3, 40));
      env.send(builder.add(8'(instrument), id + 1, SIDE_SELL, ask, 3, 42));
    end else begin
      env.send(builder.modify(8'(instrument), id, bid, 3));
      env.send(builder.modify(8'(instrument), id + 1, ask, 3));
    end
  endtask

  task flip_levels(bit restore);
    env.flip(RAM_LEVEL_HASH, 0, 0, env.level_sets, 0, -1, restore);
    env.flip(RAM_LEVEL_HASH, 1, 0, env.level_sets, 0, -1, restore);
    env.flip(RAM_LEVEL_POOL, 0, 0, int'(env.model.level_count), 0, -1, restore);
    env.flip(RAM_LEVEL_IDENTITY, 0, 0, int'(env.model.level_count), 0, -1, restore);
    env.flip(RAM_LEVEL_BITMAP, 0, 0, words_of(RAM_LEVEL_BITMAP), 0, -1, restore);
    env.flip(RAM_LEVEL_SIDE, 0, 0, words_of(RAM_LEVEL_SIDE), 0, -1, restore);
  endtask

  task check_ecc();
    bit [31:0] value;
    bit [31:0] entries;
    bit [31:0] data;
    if (skipped_in_loopback(env, $sformatf("%s: ECC status, counters and log", name))) return;
    env.read_reg(REG_INT_STATUS, value);
    if (!value[IntEccCorrected]) env.error("INT_STATUS.ECC_CORRECTED clear after the flips");
    if (value[INT_ECC_UNCORRECTABLE])
      env.error("INT_STATUS.ECC_UNCORRECTABLE set by single-bit errors");
    if (value[INT_SHARED_FAULT]) env.error("INT_STATUS.SHARED_FAULT set by single-bit errors");
    foreach (ram_ids[r]) begin
      env.read_reg(REG_CNT_ECC_CORRECTED + 16'(4 * ram_ids[r]), value);
      $display("%s: CNT_ECC_CORRECTED[%0d] %0d", name, ram_ids[r], value);
      if (value == 0 && ram_ids[r] == RAM_LEVEL_HASH)
        env.error("no corrected error counted in the level hash");
      env.read_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * ram_ids[r]), value);
      if (value != 0 && ram_ids[r] != RAM_LEVEL_BITMAP)
        env.error($sformatf("CNT_ECC_UNCORRECTABLE[%0d] %0d", ram_ids[r], value));
    end
    env.read_reg(REG_ERRLOG_COUNT, entries);
    for (int i = 0; i < int'(entries); i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.write_reg(REG_ERRLOG_POP, 0);
      if (data[7:0] != ERRLOG_ECC_CORRECTED)
        env.error($sformatf("error log entry 0x%08h during the single-bit burst", data));
    end
    env.write_reg(REG_INT_STATUS, 32'h7f);
  endtask

  // MASS_DONE records that have left the block. Under steady traffic the
  // scoreboard compares records long after they arrive, so the ones still
  // waiting for it are counted as well.
  function int mass_done_arrived();
    int count = env.sb.type_seen[REC_MASS_DONE[3:0]];
    foreach (env.seen_records[i]) if (env.seen_records[i].rec_type == REC_MASS_DONE) count++;
    return count;
  endfunction

  // Cycles of the recovery's records, as they left the block
  function void report_records(bit [31:0] generation, longint accepted, longint traffic_end);
    longint first_cancel = -1;
    longint last_cancel = -1;
    longint done_cycle = -1;
    foreach (env.sb.arrivals[i]) begin
      ldw_record r = env.sb.arrivals[i];
      if (r.rec_type == REC_MASS_CANCEL && r.other[31:0] == generation) begin
        if (first_cancel < 0) first_cancel = r.seen_cycle;
        last_cancel = r.seen_cycle;
      end
      if (r.rec_type == REC_MASS_DONE && r.other[31:0] == generation) done_cycle = r.seen_cycle;
    end
    $display(
        "%s: recovery taken at cycle %0d, MASS_CANCEL from %0d to %0d, MASS_DONE at %0d, full-rate traffic until %0d",
        name, accepted, first_cancel, last_cancel, done_cycle, traffic_end);
  endfunction

  task body();
    int            busy          [2];
    int            done;
    int            finished = -1;
    int            s = 0;
    longint        full_end;
    bit     [31:0] generation;
    ldw_msg        recovery;
    bit     [ 7:0] traders       [$];

    env.sb.keep_log = 1'b1;
    busy[0] = 0;
    busy[1] = last - 1;
    for (int i = 0; i < int'(env.instr_count); i++) if (i != last) book(i, 4, 4, 100, 1300);
    book(last, 0, int'(env.model.level_count) / 8, 0, 1200);
    rest_probe(last);
    env.settle();
    halt_by_bitmap(last, probe_of(last));
    after_halt();
    env.expect_fault_halts("after the bitmap fault");
    clear_log();

    // Back to back, with the recovery sent at step 10
    done = mass_done_arrived();
    generation = env.model.generation + 1;
    for (; s < full_steps && (finished < 0 || s < finished + 40); s++) begin
      foreach (busy[b]) step(busy[b], s);
      if (s == 10) begin
        if (ecc) flip_levels(1'b0);
        recovery = builder.mass_cancel(8'(last), SCOPE_INSTRUMENT, 0);
        env.send(recovery);
      end
      if (finished < 0 && mass_done_arrived() > done) finished = s;
      while (env.ingress.pending.size() > 24) @(posedge env.ctrl.clk);
    end
    full_end = env.ctrl.cycle;
    if (finished < 0 && !env.loopback)
      env.error(
          $sformatf(
          "the recovery had not ended after %0d steps at full rate, so its sweep met no traffic", s
          ));
    env.settle();
    wait_mass_done(done + 1);
    $display("%s: %0d steps of traffic, MASS_DONE seen at step %0d", name, s, finished);
    if (!env.loopback) report_records(generation, recovery.accept_cycle, full_end);
    if (ecc) begin
      flip_levels(1'b1);
      check_ecc();
    end

    env.expect_fault_halts("after the recovery under load");
    env.clear_fault_halts();
    env.write_reg(REG_INT_STATUS, 32'h7f);
    hash_matches($sformatf("%s after the recovery", name));
    audit_storage(env);

    traders.push_back(8'(last));
    traders.push_back(8'(0));
    traders.push_back(8'(last - 1));
    book(last, 4, 4, 100, 1300);
    env.settle();
    trade_on(traders);
    hash_matches($sformatf("%s at the end", name));
    env.check_counters();
  endtask

  task after_halt();
    book(last, 8, 0, 40, 0);
    env.settle();
  endtask
endclass

function automatic ldw_test make_sweep_span_test(string name, ldw_env env);
  ldw_test_sweep_span_lost   span_lost;
  ldw_test_sweep_span_owner  span_owner;
  ldw_test_sweep_shared_sets shared_sets;
  ldw_test_sweep_under_load  under_load;
  case (name)
    "sweep_span_lost": begin
      span_lost = new(env, name);
      return span_lost;
    end
    "sweep_span_owner": begin
      span_owner = new(env, name);
      return span_owner;
    end
    "sweep_shared_sets": begin
      shared_sets = new(env, name, 80);
      return shared_sets;
    end
    "sweep_shared_sets_full": begin
      shared_sets = new(env, name, 97);
      return shared_sets;
    end
    "sweep_under_load": begin
      under_load = new(env, name, 1'b0, 1'b0);
      return under_load;
    end
    "sweep_under_load_ecc": begin
      under_load = new(env, name, 1'b1, 1'b0);
      return under_load;
    end
    "sweep_under_load_moves": begin
      under_load = new(env, name, 1'b0, 1'b1);
      return under_load;
    end
    default: return null;
  endcase
endfunction
