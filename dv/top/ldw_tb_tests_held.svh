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

function automatic ldw_test make_held_test(string name, ldw_env env);
  ldw_test_held_emptied held_emptied;
  ldw_test_held_orders  held_orders;
  case (name)
    "held_emptied": begin
      held_emptied = new(env);
      return held_emptied;
    end
    "held_orders": begin
      held_orders = new(env);
      return held_orders;
    end
    default: return null;
  endcase
endfunction
