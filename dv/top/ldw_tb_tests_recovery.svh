// Recovery of level records, free lists and lost orders

// Pseudo RAM for env.peek: bucket free-list head, count, valid bit and high-water mark
localparam int PEEK_BUCKET_FREE_LIST = 256;

// Faults met by background work while traffic is quiet, then the software
// recovery steps of the specification with a mass cancel of scope 4
virtual class ldw_test_recovery extends ldw_test_damage;
  localparam bit [15:0] UnusedParticipant = 16'd63;

  int        lost_levels_expected;
  bit [31:0] base_lost_buckets;
  bit [31:0] base_lost_orders;
  bit [31:0] base_lost_levels;
  bit [31:0] base_removed;
  bit [63:0] next_id               = 64'd5000;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  function int halt_words();
    return (int'(env.instr_count) + 31) / 32;
  endfunction

  function bit [31:0] all_halted(int k);
    int bits = int'(env.instr_count) - 32 * k;
    return bits >= 32 ? '1 : (32'(1) << bits) - 1;
  endfunction

  task take_base();
    env.read_reg(REG_LOST_BUCKETS, base_lost_buckets);
    env.read_reg(REG_LOST_ORDERS, base_lost_orders);
    env.read_reg(REG_LOST_LEVELS, base_lost_levels);
    env.read_reg(REG_CNT_MASS_REMOVED, base_removed);
  endtask

  // Pool row of a level, from the corrected events of a modify on one of its orders
  task locate_level(bit [63:0] order_id, output int row);
    int       rows                                              [$];
    ldw_msg   probes                                            [$];
    ldw_order o = env.model.orders[order_key(target, order_id)];
    row = 0;
    if (env.loopback) return;
    probes.push_back(builder.modify(target, order_id, o.price, o.remaining - 1));
    probe(RAM_LEVEL_POOL, 0, probes, rows);
    if (rows.size() != 1) begin
      env.error($sformatf("order %0d: level rows %p read by its modify", order_id, rows));
      return;
    end
    row = rows[0];
    $display("%s: order %0d rests at level record %0d", name, order_id, row);
  endtask

  // An unrelated mass cancel whose pass over the pool meets the planted word
  task meet();
    mass_cancel(SCOPE_PARTICIPANT, UnusedParticipant);
  endtask

  // One uncorrectable entry of this RAM in the log, naming the instrument or not
  task expect_log(int ram, bit instrument_valid, bit [7:0] instrument, int address);
    bit [31:0] count;
    bit [31:0] data;
    bit [31:0] where;
    int        found = 0;
    if (skipped_in_loopback(env, $sformatf("%s: error log of RAM %0d", name, ram))) return;
    env.read_reg(REG_ERRLOG_COUNT, count);
    for (int i = 0; i < int'(count); i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, where);
      env.write_reg(REG_ERRLOG_POP, 0);
      if (data[7:0] != ERRLOG_ECC_UNCORRECTABLE || data[15:8] != 8'(ram)) continue;
      found++;
      if (data[24] != instrument_valid || (instrument_valid && data[23:16] != instrument))
        env.error($sformatf(
                  "RAM %0d log entry 0x%08h: instrument valid %0d, instrument %0d expected",
                  ram,
                  data,
                  instrument_valid,
                  instrument
                  ));
      if (address >= 0 && where != 32'(address))
        env.error($sformatf("RAM %0d log entry at address %0d, expected %0d", ram, where, address));
    end
    if (found == 0)
      env.error($sformatf("no uncorrectable log entry of RAM %0d among %0d entries", ram, count));
  endtask

  // Every instrument halted and the shared-fault bits set
  task expect_shared_fault();
    bit [31:0] status;
    if (!skipped_in_loopback(env, $sformatf("%s: shared-fault halts and status", name))) begin
      for (int k = 0; k < halt_words(); k++) begin
        env.expect_reg(REG_FAULT_HALT + 16'(4 * k), all_halted(k), $sformatf("FAULT_HALT[%0d]", k));
      end
      env.read_reg(REG_STATUS, status);
      if (!status[STATUS_SHARED_FAULT])
        env.error("STATUS.SHARED_FAULT is clear after a shared fault");
      env.read_reg(REG_INT_STATUS, status);
      if (!status[INT_SHARED_FAULT])
        env.error("INT_STATUS.SHARED_FAULT is clear after a shared fault");
    end
    env.model.shared_fault();
  endtask

  // Only the target halted, no shared fault
  task expect_owner_fault();
    bit [31:0] status;
    if (!skipped_in_loopback(env, $sformatf("%s: fault halts and status", name))) begin
      for (int k = 0; k < halt_words(); k++) begin
        env.expect_reg(REG_FAULT_HALT + 16'(4 * k), k == target / 32 ? 32'(1) << (target % 32) : 0,
                       $sformatf("FAULT_HALT[%0d]", k));
      end
      env.read_reg(REG_STATUS, status);
      if (status[STATUS_SHARED_FAULT])
        env.error("STATUS.SHARED_FAULT is set by a word of one instrument");
    end
    env.model.fault_halt[target] = 1'b1;
  endtask

  // Software steps: read the halts, scope 4, wait, re-anchor, clear what was read
  task recover_faulted(bit reanchor_bid = 1'b0);
    bit [31:0] halted[8];
    for (int k = 0; k < halt_words(); k++) env.read_reg(REG_FAULT_HALT + 16'(4 * k), halted[k]);

    // Loopback has no register to read, so the model's halts stand in for them
    if (env.loopback)
      for (int k = 0; k < halt_words(); k++)
        for (int j = 0; j < 32; j++) halted[k][j] = env.model.fault_halt[32*k+j];
    mass_cancel(SCOPE_FAULT_HALTED, 0);
    if (env.sb.mass_done.num() != 0) env.error("a mass cancel is still open after the recovery");
    if (reanchor_bid) env.reanchor(target, 1'b0, env.model.anchor[target][0]);
    for (int k = 0; k < halt_words(); k++) begin
      env.expect_reg(REG_FAULT_HALT + 16'(4 * k), halted[k], $sformatf(
                     "FAULT_HALT[%0d] after the recovery", k));
      env.write_reg(REG_FAULT_HALT + 16'(4 * k), halted[k]);
      for (int j = 0; j < 32; j++) if (halted[k][j]) env.model.fault_halt[32*k+j] = 1'b0;
    end
    env.write_reg(REG_INT_STATUS, 32'h7f);
    for (int k = 0; k < halt_words(); k++)
      env.expect_reg(REG_FAULT_HALT + 16'(4 * k), 0, $sformatf("FAULT_HALT[%0d] cleared", k));
  endtask

  // Changes of the loss registers since take_base, block and model
  task expect_losses(int buckets, int orders, int levels);
    bit [31:0] value;
    if (skipped_in_loopback(env, $sformatf("%s: loss counters", name))) return;
    env.expect_reg(REG_LOST_BUCKETS, base_lost_buckets + 32'(buckets), "LOST_BUCKETS");
    env.expect_reg(REG_LOST_ORDERS, base_lost_orders + 32'(orders), "LOST_ORDERS");
    env.expect_reg(REG_LOST_LEVELS, base_lost_levels + 32'(levels), "LOST_LEVELS");
    env.read_reg(REG_LOST_BUCKETS, value);
    if (value != env.model.lost_buckets)
      env.error($sformatf("LOST_BUCKETS %0d, the model counts %0d", value, env.model.lost_buckets));
    env.read_reg(REG_LOST_ORDERS, value);
    if (value != env.model.lost_orders)
      env.error($sformatf("LOST_ORDERS %0d, the model counts %0d", value, env.model.lost_orders));
    env.read_reg(REG_LOST_LEVELS, value);
    if (value != env.model.lost_levels)
      env.error($sformatf("LOST_LEVELS %0d, the model counts %0d", value, env.model.lost_levels));
  endtask

  function int held_orders(int instrument);
    ldw_order list      [$];
    int       count = 0;
    env.model.resting_orders(list);
    foreach (list[i]) if (instrument < 0 || list[i].instrument == instrument) count++;
    return count;
  endfunction

  // A level of the target on the bid side at this price, in whole buckets
  task rest_level(bit [63:0] first_id, int orders, bit [31:0] price);
    for (int n = 0; n < orders; n++)
      env.send(builder.add(target, first_id + 64'(n), SIDE_BUY, price, 32'(10 + n), 16'(1 + n % 3)
               ));
    env.send(builder.add(target, first_id + 64'(orders), SIDE_BUY, price - 1, 5, 4));
    env.send(builder.add(target, first_id + 64'(orders + 1), SIDE_SELL, price + 10, 6, 4));
    env.settle();
  endtask

  // Crossing trades, rests and cancels on these instruments, checked by the model
  task trade_on(bit [7:0] instruments[$]);
    foreach (instruments[i]) begin
      bit [7:0] n = instruments[i];
      env.send(builder.add(n, next_id, SIDE_SELL, 300, 3, 30));
      env.send(builder.add(n, next_id + 1, SIDE_BUY, 300, 5, 31));
      env.send(builder.add(n, next_id + 2, SIDE_SELL, 0, 1, 32, OT_MARKET));
      env.send(builder.add(n, next_id + 3, SIDE_BUY, 296, 4, 33));
      env.send(builder.add(n, next_id + 4, SIDE_SELL, 310, 2, 30));
      env.send(builder.modify(n, next_id + 3, 297, 3));
      env.send(builder.cancel(n, next_id + 1));
      env.send(builder.add(n, next_id + 5, SIDE_SELL, 290, 9, 34, OT_IOC));
      next_id += 6;
    end
    env.settle();
  endtask

  int levels_per_wave = 400;

  // One-order levels take a record and a bucket each, and their cancels free both
  task wave(int wave_index);
    for (int n = 0; n < levels_per_wave; n++) begin
      bit [7:0] i = 8'(n % int'(env.instr_count));
      env.send(builder.add(
               i,
               64'(30000 + wave_index * 1000 + n),
               SIDE_BUY,
               32'(1000 + n / int'(env.instr_count)),
               1,
               40
               ));
      if (n % 64 == 0) while (env.ingress.pending.size() > 48) @(posedge env.ctrl.clk);
    end
    env.settle();
    for (int n = 0; n < levels_per_wave; n++) begin
      env.send(builder.cancel(8'(n % int'(env.instr_count)), 64'(30000 + wave_index * 1000 + n)));
      if (n % 64 == 0) while (env.ingress.pending.size() > 48) @(posedge env.ctrl.clk);
    end
    env.settle();
  endtask

  function void every_instrument(ref bit [7:0] list[$]);
    list.delete();
    for (int i = 0; i < int'(env.instr_count); i++) list.push_back(8'(i));
  endfunction
endclass

// A free level record whose identity word does not decode
class ldw_test_recover_level_free extends ldw_test_recovery;
  function new(ldw_env env);
    super.new(env, "recover_level_free");
  endfunction

  task body();
    int       row;
    bit [7:0] all [$];
    other_books();
    rest_level(60, 2, 104);
    locate_level(60, row);
    env.send(builder.cancel(target, 60));
    env.send(builder.cancel(target, 61));
    env.settle();

    take_base();
    clear_log();
    plant(RAM_LEVEL_IDENTITY, 0, row);
    meet();
    expect_shared_fault();
    expect_log(RAM_LEVEL_IDENTITY, 1'b0, 0, row);
    recover_faulted();
    expect_losses(0, 0, 0);

    // Creates on every instrument, enough to take the record off the free stack
    every_instrument(all);
    foreach (all[i])
      for (int p = 0; p < 4; p++) begin
        env.send(builder.add(all[i], next_id, SIDE_BUY, 200 + 32'(p), 2, 5));
        env.send(builder.add(all[i], next_id + 1, SIDE_SELL, 400 + 32'(p), 2, 6));
        next_id += 2;
      end
    env.settle();
    trade_on(all);
    expect_losses(0, 0, 0);
    env.check_counters();
  endtask
endclass

// The identity word of a live level with three buckets
class ldw_test_recover_level_live extends ldw_test_recovery;
  function new(ldw_env env);
    super.new(env, "recover_level_live");
  endfunction

  task body();
    int       row;
    bit [7:0] all [$];
    other_books();
    rest_level(21, 12, 100);
    locate_level(21, row);

    take_base();
    clear_log();
    plant(RAM_LEVEL_IDENTITY, 0, row);
    meet();
    expect_shared_fault();
    expect_log(RAM_LEVEL_IDENTITY, 1'b0, 0, row);

    // The recovery marks the record lost and counts its body
    env.model.lose_level(target, 1'b0, 100, 1'b1, 3);
    recover_faulted();
    expect_losses(3, 12, 1);

    // The same key again, and the lost orders are unknown
    env.send(builder.add(target, 70, SIDE_BUY, 100, 4, 2));
    env.send(builder.cancel(target, 25));
    env.send(builder.modify(target, 30, 100, 1));
    env.send(builder.add(target, 71, SIDE_SELL, 100, 1, 3));
    env.settle();
    every_instrument(all);
    trade_on(all);
    expect_losses(3, 12, 1);
    env.check_counters();
  endtask
endclass

// The body word of a live level with three buckets, counted from the identity copies
class ldw_test_recover_level_body extends ldw_test_recovery;
  function new(ldw_env env);
    super.new(env, "recover_level_body");
  endfunction

  function int zero_deltas(bit [40:0] level);
    return env.sb.zero_deltas.exists(level) ? env.sb.zero_deltas[level] : 0;
  endfunction

  task body();
    int        row;
    int        held;
    bit [31:0] removed;
    bit [31:0] lost;
    bit [ 7:0] list                                   [$];
    bit [40:0] emptied = level_key(target, 1'b0, 100);
    int        zeros;
    other_books();
    rest_level(21, 12, 100);
    locate_level(21, row);

    take_base();
    clear_log();
    plant(RAM_LEVEL_POOL, 0, row);
    meet();
    expect_owner_fault();
    expect_log(RAM_LEVEL_POOL, 1'b1, target, row);

    held  = held_orders(target);
    zeros = zero_deltas(emptied);
    env.model.lose_level(target, 1'b0, 100, 1'b0, 3);
    recover_faulted();
    zeros = zero_deltas(emptied) - zeros;
    if (zeros != 1)
      env.error($sformatf(
                "%0d deltas of total and count 0 for the level deleted by its identity", zeros));
    env.read_reg(REG_CNT_MASS_REMOVED, removed);
    env.read_reg(REG_LOST_ORDERS, lost);
    if (!skipped_in_loopback(env, $sformatf("%s: removed and lost orders", name))) begin
      if ((removed - base_removed) + (lost - base_lost_orders) != 32'(held))
        env.error($sformatf(
                  "MASS_DONE count %0d and lost orders %0d do not add up to the %0d held",
                  removed - base_removed,
                  lost - base_lost_orders,
                  held
                  ));
    end
    expect_losses(3, 12, 0);

    list.push_back(target);
    foreach (others[i]) list.push_back(others[i]);
    env.send(builder.add(target, 70, SIDE_BUY, 100, 4, 2));
    env.send(builder.cancel(target, 29));
    env.settle();
    trade_on(list);
    env.check_counters();
  endtask
endclass

// A bitmap word or side row of a live level, damaged but untouched until the
// recovery of an instrument that a bucket word halted
class ldw_test_recover_level_word extends ldw_test_recovery;
  int ram;

  function new(ldw_env env, string name, int ram);
    super.new(env, name);
    this.ram = ram;
  endfunction

  task body();
    int           rows   [$];
    int           slot;
    int           bucket;
    ldw_msg       probes [$];
    bit     [7:0] list   [$];
    other_books();
    env.send(builder.add(target, 41, SIDE_BUY, 100, 5, 1));
    env.send(builder.add(target, 42, SIDE_BUY, 98, 3, 2));
    env.send(builder.add(target, 43, SIDE_BUY, 98, 4, 3));
    env.send(builder.add(target, 44, SIDE_SELL, 110, 6, 2));
    env.send(builder.add(target, 45, SIDE_SELL, 112, 2, 3));
    env.send(builder.add(target, 46, SIDE_SELL, 112, 7, 4));
    env.settle();

    // Only the delete of a bid level in the same 64-price word reads the word
    env.send(builder.add(target, 49, SIDE_BUY, 101, 1, 6));
    env.settle();
    probes.push_back(builder.cancel(target, 49));
    probe(ram, 0, probes, rows);
    if (rows.size() != 1 && !env.loopback)
      env.error($sformatf("RAM %0d rows %p read by the probe", ram, rows));
    locate_order(45, slot, bucket);

    // The bucket word halts the target through a pass that removes order 46
    take_base();
    clear_log();
    if (rows.size() > 0) plant(ram, 0, rows[0]);
    plant(RAM_BUCKET_STATUS, slot, bucket);
    env.model.damage_order(target, 45);
    mass_cancel(SCOPE_PARTICIPANT, 4);
    expect_owner_fault();

    recover_faulted(ram == RAM_LEVEL_SIDE);
    expect_losses(0, 1, 0);
    list.push_back(target);
    list.push_back(others[0]);
    trade_on(list);
    env.check_counters();
  endtask
endclass

// A link cut on the target while the other instruments fill the order-ID table
// past half, so that inserts kick entries, and the recovery under that traffic
class ldw_test_recover_kicks extends ldw_test_recovery;
  int per_instrument = 150;

  function new(ldw_env env);
    super.new(env, "recover_kicks");
  endfunction

  task fill(int first, int count);
    int n = 0;
    for (int k = first; k < first + count; k++)
      for (int i = 0; i < int'(env.instr_count); i++) begin
        bit side = k % 2;
        if (i == int'(target)) continue;
        env.send(builder.add(
                 8'(i),
                 64'(10000 + k),
                 side,
                 side ? 32'(111 + k % 10) : 32'(90 - k % 10),
                 32'(1 + k % 7),
                 16'(20 + k % 5)
                 ));
        if (++n % 64 == 0) while (env.ingress.pending.size() > 48) @(posedge env.ctrl.clk);
      end
  endtask

  task churn(int first, int count);
    for (int k = first; k < first + count; k++)
      for (int i = 0; i < int'(env.instr_count); i++) begin
        if (i == int'(target)) continue;
        env.send(builder.cancel(8'(i), 64'(10000 + k)));
        env.send(builder.add(8'(i), 64'(20000 + k), SIDE_BUY, 80, 2, 25));
        while (env.ingress.pending.size() > 48) @(posedge env.ctrl.clk);
      end
  endtask

  task body();
    int           slot;
    int           buckets    [3];
    int           row;
    int           reused = 0;
    int           done;
    logic [511:0] word;
    bit   [  7:0] list       [$];
    // Every level record handed out once, so that later creates take freed ones
    wave(0);
    wave(1);
    other_books();
    rest_level(21, 12, 100);
    locate_level(22, row);
    locate_order(22, slot, buckets[0]);
    locate_order(26, slot, buckets[1]);
    locate_order(30, slot, buckets[2]);
    if (!env.loopback &&
        (buckets[0] == buckets[1] || buckets[1] == buckets[2] || buckets[0] == buckets[2]))
      env.error($sformatf("the level does not span three buckets: %p", buckets));
    fill(0, per_instrument / 2);
    env.settle();

    // Found by a mass cancel of the target in the middle of the adds
    take_base();
    plant(RAM_BUCKET_LINK, 0, buckets[1]);
    env.model.cut_chain(target, 1'b0, 100, 8, 1);
    fill(per_instrument / 2, per_instrument / 4);
    done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(target, SCOPE_INSTRUMENT, 0));
    fill(per_instrument / 2 + per_instrument / 4, per_instrument / 4);
    env.settle();
    wait_mass_done(done + 1);
    expect_owner_fault();
    $display("%s: %0d orders resting", name, held_orders(-1));

    // The recovery while the others cancel and add
    done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(target, SCOPE_INSTRUMENT, 0));
    churn(0, per_instrument / 3);
    env.settle();
    wait_mass_done(done + 1);
    env.write_reg(REG_FAULT_HALT + 16'(4 * (target / 32)), 32'(1) << (target % 32));
    env.model.fault_halt[target] = 1'b0;
    env.write_reg(REG_INT_STATUS, 32'h7f);
    expect_losses(1, 4, 0);

    // New levels on the target until the old record holds one of them
    for (int n = 0; n < 64 && !reused && !env.loopback; n++) begin
      env.send(builder.add(target, 64'(600 + n), SIDE_SELL, 32'(130 + n), 1, 7));
      env.settle();
      env.peek(RAM_LEVEL_IDENTITY, 0, row, word);
      reused = word[74];
    end
    if (!reused && !env.loopback) env.error($sformatf("level record %0d was never reused", row));
    env.send(builder.cancel(target, 30));
    env.send(builder.modify(target, 31, 100, 2));
    env.send(builder.cancel(target, 32));
    env.settle();
    list.push_back(target);
    list.push_back(others[1]);
    trade_on(list);
    expect_losses(1, 4, 0);
    env.check_counters();
  endtask
endclass

// A link word on the bucket free list that does not decode
class ldw_test_free_list_cut extends ldw_test_recovery;
  localparam int CutPosition = 3;

  function new(ldw_env env);
    super.new(env, "free_list_cut");
  endfunction

  task free_list(output int head, output int count, output bit valid, output int high_water);
    logic [511:0] word;
    env.peek(PEEK_BUCKET_FREE_LIST, 0, 0, word);
    head       = int'(word[31:0]);
    count      = int'(word[63:32]);
    valid      = word[64];
    high_water = int'(word[127:96]);
  endtask


  task body();
    int                            head;
    int                            count;
    bit                            valid;
    int                            high_water;
    int                            order      [$];
    int                            lost;
    int                            bucket;
    bit                    [ 31:0] value;
    logic                  [511:0] word;
    ldw_pkg::bucket_link_t         link;
    bit                    [  7:0] list       [$];
    other_books();

    // Every bucket handed out once, so that the next ones come from the list
    for (int w = 0; w < 4 && !env.loopback; w++) begin
      free_list(head, count, valid, high_water);
      if (high_water >= int'(env.model.bucket_count)) break;
      wave(w);
    end
    env.wait_cycles(2000);
    free_list(head, count, valid, high_water);
    $display("%s: free list of %0d buckets from %0d, high water %0d", name, count, head,
             high_water);
    if (!env.loopback && (!valid || count <= CutPosition + 1))
      env.error($sformatf("the free list holds %0d buckets, too few to cut", count));

    // Walk the list through its link words
    bucket = head;
    for (int n = 0; n < count && !env.loopback; n++) begin
      order.push_back(bucket);
      env.peek(RAM_BUCKET_LINK, 0, bucket, word);
      link = ldw_pkg::bucket_link_t'(word[$bits(ldw_pkg::bucket_link_t)-1:0]);
      if (!link.has_next) break;
      bucket = int'(link.next);
    end
    if (order.size() != count && !env.loopback)
      env.error($sformatf("free list links reach %0d buckets, its count is %0d", order.size(), count
                ));

    take_base();
    clear_log();
    lost = count - 1 - CutPosition;
    if (order.size() > CutPosition) plant(RAM_BUCKET_LINK, 0, order[CutPosition]);

    // New levels until the prefetch reaches the cut
    for (int n = 0; n < 2 * CutPosition + 8 && !env.loopback; n++) begin
      env.send(builder.add(
               8'(n % int'(env.instr_count)), 64'(40000 + n), SIDE_SELL, 32'(1500 + n), 1, 41));
      env.settle();
      env.read_reg(REG_LOST_BUCKETS, value);
      if (value != base_lost_buckets) break;
    end
    if (value == base_lost_buckets && !env.loopback)
      env.error("the new levels never reached the cut link word");
    env.model.lose_free_buckets(lost);
    expect_log(RAM_BUCKET_LINK, 1'b0, 0, order.size() > CutPosition ? order[CutPosition] : -1);
    for (int k = 0; k < halt_words(); k++)
      env.expect_reg(REG_FAULT_HALT + 16'(4 * k), 0, $sformatf("FAULT_HALT[%0d]", k));
    expect_losses(lost, 0, 0);

    // Trading goes on with the few buckets that are left
    for (int n = 0; n < 2 * CutPosition + 8; n++)
      env.send(builder.cancel(8'(n % int'(env.instr_count)), 64'(40000 + n)));
    foreach (others[i]) for (int n = 900; n < 905; n++) env.send(builder.cancel(others[i], n));
    env.settle();
    list.push_back(target);
    trade_on(list);
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_recovery_test(string name, ldw_env env);
  ldw_test_recover_level_free recover_level_free;
  ldw_test_recover_level_live recover_level_live;
  ldw_test_recover_level_body recover_level_body;
  ldw_test_recover_level_word recover_level_word;
  ldw_test_recover_kicks      recover_kicks;
  ldw_test_free_list_cut      free_list_cut;
  case (name)
    "recover_level_free": begin
      recover_level_free = new(env);
      return recover_level_free;
    end
    "recover_level_live": begin
      recover_level_live = new(env);
      return recover_level_live;
    end
    "recover_level_body": begin
      recover_level_body = new(env);
      return recover_level_body;
    end
    "recover_bitmap": begin
      recover_level_word = new(env, name, RAM_LEVEL_BITMAP);
      return recover_level_word;
    end
    "recover_side": begin
      recover_level_word = new(env, name, RAM_LEVEL_SIDE);
      return recover_level_word;
    end
    "recover_kicks": begin
      recover_kicks = new(env);
      return recover_kicks;
    end
    "free_list_cut": begin
      free_list_cut = new(env);
      return free_list_cut;
    end
    default: return null;
  endcase
endfunction
