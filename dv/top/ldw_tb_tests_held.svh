// Levels held after an ordinary mass cancel cut their chain at a link word

// Twelve bids at 100 fill three buckets, and the link word of the middle one
// is given a double-bit error, so a pass over the level cuts it after order 28
virtual class ldw_test_held extends ldw_test_recovery;
  int buckets[3];

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  task cut_level(bit [15:0] participants[12]);
    int slot;
    other_books();
    for (int n = 0; n < 12; n++)
      env.send(builder.add(target, 64'(21 + n), SIDE_BUY, 100, 32'(10 + n), participants[n]));
    env.send(builder.add(target, 40, SIDE_BUY, 99, 5, 4));
    env.send(builder.add(target, 41, SIDE_SELL, 110, 6, 4));
    env.settle();

    locate_order(22, slot, buckets[0]);
    locate_order(26, slot, buckets[1]);
    locate_order(30, slot, buckets[2]);
    if (!env.loopback &&
        (buckets[0] == buckets[1] || buckets[1] == buckets[2] || buckets[0] == buckets[2]))
      env.error($sformatf("the level does not span three buckets: %p", buckets));
    plant(RAM_BUCKET_LINK, 0, buckets[1]);
    env.model.cut_chain(target, 1'b0, 100, 8, 1);
  endtask

  // The link word is logged once, and holding the level logs nothing
  task expect_one_log_entry();
    bit [31:0] count;
    bit [31:0] data;
    bit [31:0] address;
    int        found = 0;
    env.read_reg(REG_ERRLOG_COUNT, count);
    for (int i = 0; i < int'(count); i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, address);
      env.write_reg(REG_ERRLOG_POP, 0);
      if (data[7:0] != ERRLOG_ECC_UNCORRECTABLE) continue;
      found++;
      if (data[15:8] != 8'(RAM_BUCKET_LINK) || address != 32'(buckets[1]))
        env.error($sformatf(
                  "uncorrectable log entry 0x%08h at %0d, expected RAM %0d at %0d",
                  data,
                  address,
                  RAM_BUCKET_LINK,
                  buckets[1]
                  ));
    end
    if (found != 1 && !env.loopback)
      env.error($sformatf("%0d uncorrectable log entries, expected the link word's only", found));
  endtask

  task expect_held(bit held);
    bit [40:0] k = level_key(target, 1'b0, 100);
    if (env.model.held_levels.exists(k) != held)
      env.error($sformatf("the model %s the level at 100 as held", held ? "does not show" : "shows"
                ));
  endtask
endclass

// An instrument mass cancel empties the cut level, which leaves the book while
// its record stays held. Creates on the halted instrument would take a freed
// record first, and the cut-off orders must not reach the new levels.
class ldw_test_held_emptied extends ldw_test_held;
  function new(ldw_env env);
    super.new(env, "held_emptied");
  endfunction

  task body();
    bit [15:0] participants[12];

    // Every level record is handed out once, so a freed one comes back soon
    levels_per_wave = 440;
    wave(0);
    wave(1);

    foreach (participants[n]) participants[n] = 16'(1 + n % 3);
    cut_level(participants);
    mass_cancel(SCOPE_INSTRUMENT, 0);
    expect_fault_halt(1'b1);
    expect_lost(1, 4, 0);
    expect_held(1'b0);

    // Non-crossing adds create levels, the price 100 among them
    env.send(builder.add(target, 60, SIDE_BUY, 97, 3, 5));
    env.send(builder.add(target, 61, SIDE_BUY, 98, 4, 6));
    env.send(builder.add(target, 62, SIDE_SELL, 120, 5, 5));
    env.send(builder.add(target, 63, SIDE_BUY, 100, 6, 7));
    env.send(builder.add(target, 64, SIDE_BUY, 97, 2, 6));
    for (int n = 0; n < 24; n++)
      env.send(builder.add(target, 64'(100 + n), SIDE_BUY, 32'(60 + n), 1, 5));
    env.settle();

    // Orders 29 to 32 were cut off and keep their order-ID entries
    env.send(builder.cancel(target, 30));
    env.send(builder.modify(target, 31, 100, 1));
    env.send(builder.modify(target, 29, 96, 5));
    env.send(builder.add(target, 32, SIDE_BUY, 95, 1, 5));
    env.send(builder.cancel(target, 21));
    env.settle();
    expect_one_log_entry();

    // The new levels are intact
    env.send(builder.modify(target, 61, 98, 2));
    env.send(builder.cancel(target, 60));
    env.send(builder.add(target, 65, SIDE_BUY, 100, 7, 8));
    env.send(builder.modify(target, 63, 99, 6));
    env.settle();
    expect_lost(1, 4, 0);

    recover(1'b1, 1, 4, 0);
  endtask
endclass

// A participant mass cancel cuts the chain and leaves six orders in front of
// the cut. The level is held: everything that reaches it faults, and later
// ordinary mass cancels still remove its covered orders until it is empty.
class ldw_test_held_orders extends ldw_test_held;
  function new(ldw_env env);
    super.new(env, "held_orders");
  endfunction

  task body();
    bit [15:0] participants[12] = '{1, 2, 1, 3, 2, 3, 2, 3, 1, 2, 3, 2};
    cut_level(participants);

    // Orders 21 and 23 leave with records and the third bucket is cut off
    mass_cancel(SCOPE_PARTICIPANT, 1);
    expect_fault_halt(1'b1);
    expect_lost(1, 4, 0);
    expect_held(1'b1);

    // In front of the cut, in the bucket whose link was cut, behind the cut,
    // and through the price
    env.send(builder.cancel(target, 22));
    env.send(builder.cancel(target, 26));
    env.send(builder.cancel(target, 30));
    env.send(builder.modify(target, 24, 100, 1));
    env.send(builder.modify(target, 25, 98, 11));
    env.send(builder.add(target, 70, SIDE_BUY, 100, 4, 5));
    env.settle();

    // Other levels of the instrument trade as on any halted instrument
    env.send(builder.add(target, 71, SIDE_BUY, 98, 3, 5));
    env.send(builder.cancel(target, 40));
    env.send(builder.modify(target, 41, 110, 2));
    env.settle();

    // Orders 24, 26 and 28 leave with records, and the level stays held
    mass_cancel(SCOPE_PARTICIPANT, 3);
    expect_held(1'b1);
    env.send(builder.cancel(target, 25));
    env.send(builder.modify(target, 27, 100, 3));
    env.settle();
    expect_lost(1, 4, 0);
    expect_one_log_entry();

    // Participant 2 takes the last three, so the level leaves the book and
    // its price can be created again
    mass_cancel(SCOPE_PARTICIPANT, 2);
    expect_held(1'b0);
    env.send(builder.cancel(target, 30));
    env.send(builder.add(target, 31, SIDE_BUY, 96, 1, 5));
    env.send(builder.add(target, 72, SIDE_BUY, 100, 4, 5));
    env.send(builder.modify(target, 72, 100, 2));
    env.settle();
    expect_lost(1, 4, 0);

    recover(1'b1, 1, 4, 0);
  endtask
endclass

// Compaction reaches the cut link while the target is quiet. Head and middle
// bucket keep two orders each, so the pair can merge. Ballast on the
// instruments without a book takes the bucket store down until the block
// shows the cut: one-order levels first, then chains of a full bucket and a
// bucket of one order in turn, which have no pair to merge.
class ldw_test_held_compaction extends ldw_test_held;
  localparam int SingleLevels = 400;
  localparam int FreeFloor = 8;

  bit [7:0] ballast_instruments[$];
  bit [63:0] ballast_id = 100000;

  function new(ldw_env env);
    super.new(env, "held_compaction");
  endfunction

  // The model takes the cut at once, as an outcome of no message. Nothing is
  // sent to the target until the block has made the cut too, so its delta
  // falls at one boundary of the target's messages.
  function void expect_compaction_cut();
    ldw_outcome outcome;
    int         index = env.next_index++;
    outcome = env.model.compaction_cut(index, target, 1'b0, 100);
    env.sb.note_message(target, index, env.model.epoch, 1'b0, 1'b0, 1'b0);
    env.sb.add_outcome(outcome);
    if (env.loopback) env.echo(outcome);
  endfunction

  function bit near_capacity();
    return env.model.resting_count() * 10 >= int'(env.model.bucket_count) * 9 ||
        env.model.resting_count() * 2 >= 2 * int'(env.model.oid_rows) * 4 + 8;
  endfunction

  // Near capacity the block may refuse an add, which the model can only undo
  // before the next message on that instrument
  task pace();
    if (near_capacity()) env.settle();
    else while (env.ingress.pending.size() > 16) @(posedge env.ctrl.clk);
  endtask

  task free_buckets(output int free);
    logic [511:0] word;
    env.peek(PEEK_BUCKET_FREE_LIST, 0, 0, word);
    free = int'(word[63:32]) + int'(env.model.bucket_count) - int'(word[127:96]);
  endtask

  // One bucket of a chain on every ballast instrument, four orders or one
  task chain_bucket(bit full);
    bit [63:0] first_id = ballast_id;
    for (int k = 0; k < 4; k++) begin
      foreach (ballast_instruments[i])
      env.send(builder.add(ballast_instruments[i], first_id + 64'(4 * i + k), SIDE_SELL, 500, 1, 7
               ));
      pace();
    end
    if (!full)
      foreach (ballast_instruments[i])
        for (int k = 0; k < 3; k++)
          env.send(builder.cancel(ballast_instruments[i], first_id + 64'(4 * i + k)));
    ballast_id += 64'(4 * ballast_instruments.size());
    pace();
  endtask

  // The link word halts the target when the pass reads it
  task wait_cut(int cycles, output bit found);
    bit [31:0] halts;
    found = env.loopback;
    for (int waited = 0; waited < cycles && !found; waited += 250) begin
      env.wait_cycles(250);
      env.read_reg(REG_FAULT_HALT + 16'(4 * (target / 32)), halts);
      found = halts[target%32];
    end
  endtask

  task body();
    int slot;
    int free;
    bit found = 1'b0;
    other_books();
    for (int n = 0; n < 12; n++)
      env.send(builder.add(target, 64'(21 + n), SIDE_BUY, 100, 32'(10 + n), 16'(1 + n % 3)));
    env.send(builder.add(target, 40, SIDE_BUY, 99, 5, 4));
    env.send(builder.add(target, 41, SIDE_SELL, 110, 6, 4));
    env.settle();
    locate_order(22, slot, buckets[0]);
    locate_order(26, slot, buckets[1]);
    locate_order(30, slot, buckets[2]);
    if (!env.loopback &&
        (buckets[0] == buckets[1] || buckets[1] == buckets[2] || buckets[0] == buckets[2]))
      env.error($sformatf("the level does not span three buckets: %p", buckets));

    // Orders 21, 24, 27 and 28 stay in front of the cut
    env.send(builder.cancel(target, 22));
    env.send(builder.cancel(target, 23));
    env.send(builder.cancel(target, 25));
    env.send(builder.cancel(target, 26));
    env.settle();
    plant(RAM_BUCKET_LINK, 0, buckets[1]);
    env.model.cut_chain(target, 1'b0, 100, 4, 1);
    expect_compaction_cut();

    for (int n = 0; n < int'(env.instr_count); n++)
      if (n != int'(target) && !(8'(n) inside {others})) ballast_instruments.push_back(8'(n));
    for (int n = 0; n < SingleLevels && !found; n++) begin
      bit [7:0] instrument = ballast_instruments[n%ballast_instruments.size()];
      bit       side = (n / ballast_instruments.size()) % 2;
      int       step = n / (2 * ballast_instruments.size());
      env.send(builder.add(
               instrument, ballast_id++, side, side ? 32'(1000 + step) : 32'(50 - step), 1, 7));
      while (env.ingress.pending.size() > 16) @(posedge env.ctrl.clk);
      if (n % 50 == 49) begin
        env.settle();
        wait_cut(1500, found);
      end
    end
    free_buckets(free);
    while (!found && free > FreeFloor) begin
      chain_bucket(1'b1);
      chain_bucket(1'b0);
      env.settle();
      wait_cut(1500, found);
      free_buckets(free);
    end
    if (!found) wait_cut(20000, found);
    $display("%s: cut found with %0d buckets free, %0d orders resting", name, free,
             env.model.resting_count());
    if (!found) env.error("compaction never reached the cut link word");
    env.wait_cycles(2000);
    expect_fault_halt(1'b1);
    expect_lost(1, 4, 0);
    expect_held(1'b1);

    // The halted target: the held level faults, the others trade
    env.send(builder.cancel(target, 21));
    env.send(builder.cancel(target, 30));
    env.send(builder.modify(target, 27, 100, 1));
    env.send(builder.add(target, 70, SIDE_BUY, 100, 4, 5));
    env.send(builder.add(target, 71, SIDE_SELL, 100, 2, 5));
    env.send(builder.add(target, 72, SIDE_BUY, 98, 3, 5));
    env.send(builder.cancel(target, 40));
    env.send(builder.modify(target, 41, 110, 2));
    env.settle();
    trade_on(others);
    expect_fault_halt(1'b1);
    expect_lost(1, 4, 0);
    expect_one_log_entry();

    recover(1'b1, 1, 4, 0);
  endtask
endclass

// Software clears the fault halt before any recovery. The level stays held
// on an open instrument, a mass cancel of scope 4 no longer covers it, and
// once an ordinary mass cancel has emptied it its record stays held and
// counts against LEVEL_COUNT. Only a block reset returns the record, which
// the storage audit at the end checks.
class ldw_test_held_clear extends ldw_test_held;
  bit [63:0] next_order_id          = 10000;
  int        next_price[bit [8:0]];

  function new(ldw_env env);
    super.new(env, "held_clear");
  endfunction

  // Bids fall from 90 and asks climb from 1000, so nothing crosses
  function ldw_msg new_level(int slot);
    bit [ 7:0] instrument = 8'(slot % env.instr_count);
    bit        side = (slot / env.instr_count) % 2;
    bit [ 8:0] k = {instrument, side};
    bit [31:0] price;
    if (!next_price.exists(k)) next_price[k] = 0;
    price = side ? 32'(1000 + next_price[k]) : 32'(90 - next_price[k]);
    next_price[k]++;
    return builder.add(instrument, next_order_id++, side, price, 1, 40);
  endfunction

  // Single adds near the band, so the model can undo one that the block refuses
  task fill_levels();
    int level_count = int'(env.model.level_count);
    int slot = 0;
    int tries = 0;
    int below_band = level_count * 9 / 10 - 8 - env.model.level_count_now();
    while (slot < below_band) begin
      env.send(new_level(slot++));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    while (env.model.level_count_now() < level_count && tries < level_count / 2) begin
      env.send(new_level(slot++));
      env.settle();
      tries++;
    end
    $display("%s: %0d live levels and %0d held records, %0d adds refused", name,
             env.model.levels.num(), env.model.level_count_now() - env.model.levels.num(),
             env.sb.capacity_rejects);
  endtask

  task body();
    bit [15:0] participants [12] = '{1, 2, 1, 3, 2, 3, 2, 3, 1, 2, 3, 2};
    int        full_rejects;
    cut_level(participants);
    mass_cancel(SCOPE_PARTICIPANT, 1);
    expect_fault_halt(1'b1);
    expect_lost(1, 4, 0);
    expect_held(1'b1);

    env.write_reg(REG_FAULT_HALT + 16'(4 * (target / 32)), 32'(1) << (target % 32));
    env.model.fault_halt[target] = 1'b0;
    env.write_reg(REG_INT_STATUS, 32'h7f);
    expect_fault_halt(1'b0);

    // Held, but a FAULT from it halts nothing, so the open target trades
    env.send(builder.cancel(target, 22));
    env.send(builder.cancel(target, 30));
    env.send(builder.modify(target, 24, 100, 1));
    env.send(builder.add(target, 70, SIDE_BUY, 100, 4, 5));
    env.send(builder.add(target, 71, SIDE_BUY, 110, 6, 5));
    env.send(builder.add(target, 72, SIDE_BUY, 98, 3, 5));
    env.settle();
    expect_fault_halt(1'b0);

    // Scope 4 masks no instrument now
    mass_cancel(SCOPE_FAULT_HALTED, 0);
    env.send(builder.cancel(target, 25));
    env.settle();
    expect_held(1'b1);

    // An ordinary mass cancel of the instrument empties the level, and the
    // cut-off orders keep their order-ID entries
    mass_cancel(SCOPE_INSTRUMENT, 0);
    expect_held(1'b0);
    env.send(builder.cancel(target, 30));
    env.send(builder.modify(target, 31, 100, 1));
    env.send(builder.add(target, 32, SIDE_BUY, 97, 1, 5));
    env.send(builder.add(target, 73, SIDE_BUY, 100, 2, 5));
    env.settle();
    expect_fault_halt(1'b0);
    expect_lost(1, 4, 0);
    expect_one_log_entry();

    // With every other record live, a new price gets LEVEL_FULL
    fill_levels();
    full_rejects = env.sb.reject_seen[RJ_LEVEL_FULL];
    for (int n = 0; n < 4; n++) env.send(new_level(n));
    env.send(builder.add(target, 74, SIDE_BUY, 100, 3, 5));
    env.settle();
    $display("%s: %0d adds at new prices refused with LEVEL_FULL", name,
             env.sb.reject_seen[RJ_LEVEL_FULL] - full_rejects);
    if (env.model.level_count_now() < int'(env.model.level_count))
      env.error($sformatf(
                "the pool never filled: %0d levels and held records", env.model.level_count_now()));
    env.check_counters();

    env.pulse_reset(8);
    env.wait_clear_done();
    expect_lost(0, 0, 0);
    expect_fault_halt(1'b0);
  endtask
endclass

function automatic ldw_test make_held_test(string name, ldw_env env);
  ldw_test_held_emptied held_emptied;
  ldw_test_held_orders held_orders;
  ldw_test_held_compaction held_compaction;
  ldw_test_held_clear held_clear;
  case (name)
    "held_emptied": begin
      held_emptied = new(env);
      return held_emptied;
    end
    "held_orders": begin
      held_orders = new(env);
      return held_orders;
    end
    "held_compaction": begin
      held_compaction = new(env);
      return held_compaction;
    end
    "held_clear": begin
      held_clear = new(env);
      return held_clear;
    end
    default: return null;
  endcase
endfunction
