// Top-level tests of covered orders, storage errors and compaction

// Adds that reuse the order ID of a covered order, at that order's level,
// resting there or sweeping it, on both sides
class ldw_test_covered_reuse extends ldw_test;
  function new(ldw_env env);
    super.new(env, "covered_reuse");
  endfunction

  function bit [7:0] side_of(int c, bit [7:0] side);
    return 8'(side ^ 8'(c % 2));
  endfunction

  function bit [31:0] price_of(int c, int price);
    return 32'(c % 2 ? 300 - price : price);
  endfunction

  task body();
    for (int c = 0; c < 8; c++) begin
      bit [7:0] i = 8'(c);
      env.send(builder.add(i, 1, side_of(c, SIDE_BUY), price_of(c, 100), 5, 1));
      env.send(builder.add(i, 2, side_of(c, SIDE_BUY), price_of(c, 100), 7, 2));
      env.send(builder.add(i, 3, side_of(c, SIDE_SELL), price_of(c, 110), 4, 1));
      env.send(builder.add(i, 4, side_of(c, SIDE_SELL), price_of(c, 110), 6, 2));
      env.send(builder.add(i, 5, side_of(c, SIDE_SELL), price_of(c, 112), 3, 1));
    end
    env.settle();

    // Right behind the mass cancel, before the background removal can get there
    env.send(builder.mass_cancel(0, SCOPE_PARTICIPANT, 1));
    for (int c = 0; c < 8; c++) begin
      bit [7:0] i = 8'(c);
      case (c / 2)
        0: begin
          env.send(builder.add(i, 1, side_of(c, SIDE_BUY), price_of(c, 100), 3, 3));
          env.send(builder.add(i, 3, side_of(c, SIDE_SELL), price_of(c, 110), 2, 3));
        end
        1: begin
          env.send(builder.add(i, 3, side_of(c, SIDE_BUY), price_of(c, 110), 4, 3));
          env.send(builder.add(i, 1, side_of(c, SIDE_SELL), price_of(c, 100), 9, 3));
        end
        2: begin
          env.send(builder.add(i, 5, side_of(c, SIDE_BUY), price_of(c, 112), 20, 3));
          env.send(builder.add(i, 1, side_of(c, SIDE_BUY), price_of(c, 101), 2, 3));
        end
        default: begin
          env.send(builder.add(i, 3, side_of(c, SIDE_SELL), price_of(c, 111), 2, 3));
          env.send(builder.add(i, 5, side_of(c, SIDE_SELL), price_of(c, 112), 2, 3, OT_POST_ONLY));
          env.send(builder.add(i, 1, side_of(c, SIDE_BUY), price_of(c, 100), 1, 3, OT_IOC));
        end
      endcase
    end
    env.settle();
    env.check_counters();
  endtask
endclass

// More covered orders at one level than a search over all subsets could try
class ldw_test_covered_many extends ldw_test;
  function new(ldw_env env);
    super.new(env, "covered_many");
  endfunction

  // The subset search must refuse a delta that no subset explains
  function void check_search();
    bit [40:0] k = level_key(8'(env.instr_count - 1), 1'b1, 32'd2000);
    ldw_quantity_list list = new();
    for (int i = 0; i < 40; i++) begin
      list.items.push_back(32'(2 + 2 * (i % 5)));
      list.covered_by.push_back(0);
    end
    env.sb.covered[k] = list;
    if (!env.sb.subset_matches(k, 40, 240, 1, 1'b0))
      env.error("subset search misses all 40 covered orders");
    if (!env.sb.subset_matches(k, 17, 100, 1, 1'b0))
      env.error("subset search misses 17 of 40 covered orders");
    if (env.sb.subset_matches(k, 17, 101, 1, 1'b0))
      env.error("subset search takes an odd total from even quantities");
    if (env.sb.subset_matches(k, 41, 242, 1, 1'b0))
      env.error("subset search takes more orders than are covered");
    env.sb.covered.delete(k);
    env.sb.widest_search = 0;
  endfunction

  task body();
    check_search();

    for (int c = 0; c < 4; c++) begin
      bit [7:0] i = 8'(c);
      for (int n = 0; n < 24 + 8 * c; n++)
      env.send(builder.add(i, 64'(100 + n), SIDE_SELL, 500, 32'(1 + n % 7), 5));
      for (int n = 0; n < 3; n++) env.send(builder.add(i, 64'(200 + n), SIDE_SELL, 500, 4, 6));
      env.send(builder.add(i, 210, SIDE_SELL, 501, 9, 5));
    end
    env.settle();

    // Every message right behind the mass cancel meets the crowded level
    env.send(builder.mass_cancel(0, SCOPE_PARTICIPANT, 5));
    for (int c = 0; c < 4; c++) begin
      bit [7:0] i = 8'(c);
      env.send(builder.add(i, 300, SIDE_SELL, 500, 2, 7));
      env.send(builder.modify(i, 201, 500, 3));
      env.send(builder.add(i, 301, SIDE_BUY, 500, 5, 8));
      env.send(builder.add(i, 302, SIDE_SELL, 500, 1, 7));
      env.send(builder.cancel(i, 200));
    end
    env.settle();
    env.check_counters();
    $display("covered_many: up to %0d covered orders in one subset search", env.sb.widest_search);
    if (!env.loopback && env.sb.widest_search <= 16)
      env.error("no delta met more than 16 covered orders");
  endtask
endclass

// A double-bit error in one order-ID entry, found by a cancel on one
// instrument, must be rewritten then, so lookups from other instruments
// that read the same row see a clean entry. The hash is not known here, so
// the row is found by unknown-ID cancels and then hit by many keys.
class ldw_test_oid_fault_rewrite extends ldw_test;
  int faulted = 2;
  int row = 5;
  int lookups = 6000;

  function new(ldw_env env);
    super.new(env, "oid_fault_rewrite");
  endfunction

  task body();
    bit [31:0] data;
    bit [31:0] low;
    bit [31:0] block_base   [$];
    bit [31:0] model_base   [$];
    bit [63:0] order_id = 1;
    int        instrument;

    env.write_reg(REG_INT_ENABLE, 32'h21);
    env.sb.by_rule[faulted] = 1'b1;

    // Way 0, entry 0 of one row
    env.flip(RAM_OID_ENTRY, 0, row, 1, 0, 1);
    while (env.sb.faults_seen == 0 && order_id < 8192) begin
      for (int n = 0; n < 64; n++) env.send(builder.cancel(8'(faulted), order_id++));
      env.settle();
    end
    env.wait_cycles(200);
    $display("oid_fault_rewrite: first FAULT after %0d cancels", order_id - 1);
    if (!env.loopback && env.sb.faults_seen == 0) env.error("no FAULT record from the damaged row");

    // An order-ID row is shared, so its fault halts every instrument
    env.model.shared_fault();

    // Keys of every other instrument, enough that some surely share the row
    env.read_counters(block_base);
    env.model_counters(model_base);
    for (int n = 0; n < lookups; n++) begin
      instrument = n % (env.instr_count - 1);
      if (instrument >= faulted) instrument++;
      env.send(builder.cancel(8'(instrument), 64'(100000 + n)));
      while (env.ingress.pending.size() > 16) @(posedge env.ctrl.clk);
    end
    env.settle();
    env.check_counters_since(block_base, model_base);

    if (!env.loopback && env.sb.faults_seen != 1)
      env.error($sformatf("%0d FAULT records, expected 1", env.sb.faults_seen));
    env.expect_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * RAM_OID_ENTRY), 1,
                   "CNT_ECC_UNCORRECTABLE of the order-ID entries");
    env.expect_reg(REG_CNT_ECC_CORRECTED + 16'(4 * RAM_OID_ENTRY), 0,
                   "CNT_ECC_CORRECTED of the order-ID entries");
    env.expect_fault_halts("after the order-ID fault");
    env.read_reg(REG_STATUS, data);
    if (!env.loopback && !data[2]) env.error("STATUS.OID_LOST not set after a lost entry");
    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback && data[6:0] != 7'h61)
      env.error(
          $sformatf(
          "INT_STATUS 0x%02h, expected ECC_UNCORRECTABLE, OID_LOST and SHARED_FAULT", data[6:0]));

    // One log entry, for entry position 0 of the row
    env.expect_reg(REG_ERRLOG_COUNT, 1, "ERRLOG_COUNT");
    env.read_reg(REG_ERRLOG_DATA0, data);
    env.read_reg(REG_ERRLOG_DATA1, low);
    if (!env.loopback &&
        (data[7:0] != ERRLOG_ECC_UNCORRECTABLE || data[15:8] != RAM_OID_ENTRY || low != 32'(row) ||
         (data[24] && data[23:16] != 8'(faulted))))
      env.error($sformatf("error log entry 0x%08h address %0d", data, low));
    env.write_reg(REG_ERRLOG_POP, 0);
    env.check_shared_fault();
    env.clear_fault_halts();
    env.expect_fault_halts("after the clear");
  endtask
endclass

// A double-bit error in the entry of the only live order, found by a cancel
// of it. The entry is lost, so the order can no longer be cancelled or
// modified, but a sweep and a mass cancel still reach it.
class ldw_test_oid_lost_entry extends ldw_test;
  int instrument = 6;

  function new(ldw_env env);
    super.new(env, "oid_lost_entry");
  endfunction

  task flip_table(bit restore);
    for (int copy = 0; copy < 8; copy++)
      env.flip(RAM_OID_ENTRY, copy, 0, int'(env.model.oid_rows), 0, 1, restore);
  endtask

  task body();
    bit [31:0] data;
    bit [ 7:0] i = 8'(instrument);

    env.send(builder.add(i, 77, SIDE_BUY, 100, 5, 1));
    env.settle();

    // Only the cancel reads the table while every entry is bad
    flip_table(1'b0);
    env.model.expect_oid_fault(instrument);
    env.send(builder.cancel(i, 77));
    env.settle();
    flip_table(1'b1);

    env.read_reg(REG_STATUS, data);
    if (!env.loopback && !data[2]) env.error("STATUS.OID_LOST not set after a lost entry");
    env.read_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * RAM_OID_ENTRY), data);
    if (!env.loopback && data == 0) env.error("no uncorrectable order-ID error counted");
    env.expect_fault_halts("after the order-ID fault");
    env.check_shared_fault();
    env.clear_fault_halts();
    env.expect_fault_halts("after the clear");

    env.send(builder.cancel(i, 77));
    env.send(builder.modify(i, 77, 100, 3));
    env.send(builder.modify(i, 77, 101, 5));
    env.send(builder.add(i, 90, SIDE_SELL, 100, 2, 3));
    env.send(builder.mass_cancel(i, SCOPE_INSTRUMENT, 0));
    env.settle();
    env.check_counters();
  endtask
endclass

// More order-ID errors at once than the server buffers per source, first
// single-bit errors in every row of way 0, then double-bit errors in way 1
// beside them. Unknown-ID cancels on several instruments are sent back to
// back, so the lookups overlap and each reads four bad words per flipped way.
class ldw_test_oid_error_burst extends ldw_test;
  int lookups = 16;

  function new(ldw_env env);
    super.new(env, "oid_error_burst");
  endfunction

  // Flips the four entry positions of one way and returns the words changed
  task flip_way(int way, int second_bit, bit restore, output int words);
    int start = env.flip_words;
    for (int entry = 0; entry < 4; entry++)
      env.flip(RAM_OID_ENTRY, 4 * way + entry, 0, int'(env.model.oid_rows), 0, second_bit, restore);
    words = env.flip_words - start;
  endtask

  task burst(int first_instrument, int instruments, bit [63:0] first_id);
    for (int n = 0; n < lookups; n++)
      env.send(builder.cancel(8'(first_instrument + n % instruments), first_id + 64'(n)));
    env.settle();
    env.wait_cycles(1000);
  endtask

  // Words the block rewrote are not flipped back. Each of them was read with
  // its error, and when none was rewritten every lookup read four bad words.
  function int least_errors(int kept);
    int words = 4 * int'(env.model.oid_rows);
    int least = kept == words ? 4 * lookups : words - kept;
    return least < 4 ? 4 : least;
  endfunction

  task check_count(bit [15:0] address, bit [31:0] base, int least, string what);
    bit [31:0] data;
    env.read_reg(address, data);
    $display("oid_error_burst: %0d %s errors counted, at least %0d expected", data - base, what,
             least);
    if (!env.loopback && int'(data - base) < least)
      env.error($sformatf("%0d %s errors counted, at least %0d expected", data - base, what, least
                ));
  endtask

  // The log keeps the first 16 events and flags the rest
  task check_log(bit [31:0] status_bits);
    bit [31:0] data;
    env.expect_reg(REG_ERRLOG_COUNT, 16, "ERRLOG_COUNT");
    env.read_reg(REG_STATUS, data);
    if (!env.loopback && !data[3]) env.error("STATUS.ERRLOG_OVERFLOW not set");
    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback && data[6:0] != status_bits[6:0])
      env.error($sformatf("INT_STATUS 0x%02h, expected 0x%02h", data[6:0], status_bits[6:0]));
    for (int i = 0; i < 16; i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      if (!env.loopback && (data[15:8] != RAM_OID_ENTRY || (data[7:0] != ERRLOG_ECC_CORRECTED &&
                                                            data[7:0] != ERRLOG_ECC_UNCORRECTABLE)))
        env.error($sformatf("error log entry %0d: 0x%08h", i, data));
      env.write_reg(REG_ERRLOG_POP, 0);
    end
    env.write_reg(REG_INT_STATUS, 32'h7f);
  endtask

  task body();
    bit [31:0] data;
    bit [31:0] corrected_base;
    int        words;
    int        kept_corrected;
    int        kept_uncorrectable;

    env.write_reg(REG_INT_ENABLE, 32'h33);

    // Corrected errors only
    flip_way(0, -1, 1'b0, words);
    burst(8, 8, 5000);
    flip_way(0, -1, 1'b1, kept_corrected);
    check_count(REG_CNT_ECC_CORRECTED + 16'(4 * RAM_OID_ENTRY), 0, least_errors(kept_corrected),
                "corrected");
    env.expect_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * RAM_OID_ENTRY), 0,
                   "CNT_ECC_UNCORRECTABLE of the order-ID entries");
    check_log(32'h12);
    env.check_counters();
    env.read_reg(REG_CNT_ECC_CORRECTED + 16'(4 * RAM_OID_ENTRY), corrected_base);

    // Both kinds, so every lookup also ends in FAULT
    for (int i = 0; i < 4; i++) env.sb.by_rule[i] = 1'b1;
    flip_way(0, -1, 1'b0, words);
    flip_way(1, 1, 1'b0, words);
    burst(0, 4, 7000);
    flip_way(0, -1, 1'b1, kept_corrected);
    flip_way(1, 1, 1'b1, kept_uncorrectable);
    env.model.shared_fault();
    $display("oid_error_burst: %0d FAULT records", env.sb.faults_seen);
    check_count(REG_CNT_ECC_CORRECTED + 16'(4 * RAM_OID_ENTRY), corrected_base, least_errors(
                kept_corrected), "corrected");
    check_count(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * RAM_OID_ENTRY), 0, least_errors(
                kept_uncorrectable), "uncorrectable");
    if (!env.loopback && env.sb.faults_seen == 0) env.error("no FAULT record");
    if (!env.loopback && kept_uncorrectable == words && env.sb.faults_seen != lookups)
      env.error($sformatf("%0d FAULT records, expected %0d", env.sb.faults_seen, lookups));
    env.read_reg(REG_STATUS, data);
    if (!env.loopback && !data[2]) env.error("STATUS.OID_LOST not set");
    check_log(32'h73);
    env.check_shared_fault(1'b0);
    env.expect_fault_halts("after the uncorrectable burst");
    env.clear_fault_halts();
    env.expect_fault_halts("after the clear");
  endtask
endclass

// Levels whose buckets hold only status words that do not decode, recovered
// by a mass cancel of the instrument, then used again
class ldw_test_status_recovery extends ldw_test;
  int damaged = 3;

  function new(ldw_env env);
    super.new(env, "status_recovery");
  endfunction

  task flip_status(bit restore);
    for (int copy = 0; copy < 4; copy++)
      env.flip(RAM_BUCKET_STATUS, copy, 0, int'(env.model.bucket_count), 0, 1, restore);
  endtask

  task rest_book(bit [63:0] first_id);
    bit [7:0] i = 8'(damaged);
    for (int n = 0; n < 6; n++)
      env.send(builder.add(i, first_id + n, SIDE_BUY, 100, 3 + n, 1 + n % 3));
    for (int n = 0; n < 3; n++) env.send(builder.add(i, first_id + 10 + n, SIDE_BUY, 99, 4, 2));
    for (int n = 0; n < 5; n++)
      env.send(builder.add(i, first_id + 20 + n, SIDE_SELL, 110, 2 + n, 4));
    env.send(builder.add(i, first_id + 30, SIDE_SELL, 112, 8, 5));
  endtask

  // Levels of the instrument whose last delta is not count 0 and total 0
  function void published(bit by_rule, ref ldw_delta left[$]);
    left.delete();
    if (by_rule) begin
      foreach (env.sb.rule_last_seen[k])
      if (k[40:33] == 8'(damaged) &&
            (env.sb.rule_last_seen[k].count != 0 || env.sb.rule_last_seen[k].total != 0))
        left.push_back(env.sb.rule_last_seen[k]);
    end else begin
      foreach (env.sb.last_seen[k])
      if (k[40:33] == 8'(damaged) &&
            (env.sb.last_seen[k].count != 0 || env.sb.last_seen[k].total != 0))
        left.push_back(env.sb.last_seen[k]);
    end
  endfunction

  task wait_deleted(bit by_rule);
    ldw_delta left       [$];
    int       waited = 0;
    published(by_rule, left);
    while (left.size() > 0 && waited < 20000) begin
      @(posedge env.ctrl.clk);
      waited++;
      published(by_rule, left);
    end
    env.wait_cycles(200);
    published(by_rule, left);
    foreach (left[i])
      env.error($sformatf("level not deleted by the mass cancel: %s", left[i].describe()));
  endtask

  // A level below the scan position is reached only after the scan wraps, so
  // the removal has finished when its MASS_DONE has come
  task wait_mass_done(int count);
    for (int i = 0; i < 50000 && env.sb.type_seen[REC_MASS_DONE[3:0]] < count; i += 10)
      env.wait_cycles(10);
    if (env.sb.type_seen[REC_MASS_DONE[3:0]] < count)
      env.error("MASS_DONE not seen within 50,000 cycles");
  endtask

  task body();
    bit [31:0] data;
    int        orders = 0;
    int        done;

    env.write_reg(REG_INT_ENABLE, 32'h1);
    rest_book(1);
    env.settle();
    foreach (env.model.orders[k]) if (k[71:64] == 8'(damaged)) orders++;

    // Only this instrument holds buckets while the status words are bad
    env.model.damage_orders(8'(damaged));
    flip_status(1'b0);
    done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(8'(damaged), SCOPE_INSTRUMENT, 0));
    env.settle();
    wait_deleted(1'b0);
    wait_mass_done(done + 1);
    flip_status(1'b1);

    // Every resting order's status word was read by the removal
    env.read_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * RAM_BUCKET_STATUS), data);
    $display("status_recovery: %0d uncorrectable status words counted for %0d orders", data,
             orders);
    if (!env.loopback && int'(data) < orders)
      env.error($sformatf(
                "%0d uncorrectable status words counted, at least %0d expected", data, orders));
    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback && !data[0]) env.error("INT_STATUS.ECC_UNCORRECTABLE not set");
    for (int k = 0; k < 8; k++)
      env.expect_reg(REG_FAULT_HALT + 16'(4 * k), k == damaged / 32 ? 32'(1) << (damaged % 32) : 0,
                     $sformatf("FAULT_HALT[%0d]", k));
    env.write_reg(REG_FAULT_HALT + 16'(4 * (damaged / 32)), 32'(1) << (damaged % 32));
    env.model.fault_halt[damaged] = 1'b0;
    env.write_reg(REG_INT_STATUS, 32'h3f);

    // The same prices again, then a sweep through them
    rest_book(101);
    env.send(builder.add(8'(damaged), 200, SIDE_BUY, 111, 30, 6));
    env.send(builder.add(8'(damaged), 201, SIDE_SELL, 99, 40, 6));
    for (int i = 4; i < 8; i++) env.send(builder.add(8'(i), 64'(300 + i), SIDE_SELL, 100, 5, 1));
    env.settle();
    env.check_counters();

    // Again, found first by a cancel, which ends in FAULT, so the instrument
    // is checked by rule until the mass cancel has emptied its book
    env.sb.by_rule[damaged] = 1'b1;
    flip_status(1'b0);
    env.send(builder.cancel(8'(damaged), 104));
    done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(8'(damaged), SCOPE_INSTRUMENT, 0));
    env.settle();
    wait_deleted(1'b1);
    wait_mass_done(done + 1);
    flip_status(1'b1);
    if (!env.loopback && env.sb.faults_seen == 0) env.error("no FAULT record from the cancel");
    env.write_reg(REG_FAULT_HALT + 16'(4 * (damaged / 32)), 32'(1) << (damaged % 32));
    env.model.fault_halt[damaged] = 1'b0;
    env.write_reg(REG_INT_STATUS, 32'h3f);
    env.sb.rejoin(damaged);
    rest_book(401);
    env.send(builder.add(8'(damaged), 500, SIDE_BUY, 112, 30, 6));
    env.settle();
  endtask
endclass

// Compaction below the low-water mark on a book with no mergeable pair. One
// bid and one ask level per instrument hold a chain of 30 buckets, in which
// every other bucket keeps one order of four, so neighbours always hold five.
// Short levels of one full bucket and one with a single order leave two
// buckets free. Once the scan has been over every level it has nothing left
// to do, so an add meets the idle-engine budget of 36 cycles. Each measured
// add opens a level of its own, which its cancel deletes again, so no level
// it leaves behind has changed.
class ldw_test_compaction_idle extends ldw_test;
  int long_buckets = 30;
  int short_levels = 31;
  int samples = 1000;

  function new(ldw_env env);
    super.new(env, "compaction_idle");
  endfunction

  function bit [63:0] long_id(int instrument, int side, int n);
    return 64'(100000 * (1 + side) + 1000 * instrument + n);
  endfunction

  function bit near_capacity();
    return env.model.orders.num() * 10 >= int'(env.model.bucket_count) * 9 ||
        env.model.orders.num() * 2 >= 2 * int'(env.model.oid_rows) * 4 + 8;
  endfunction

  // Near capacity the block may refuse an add, which the model can only undo
  // before the next message on that instrument
  task pace();
    if (near_capacity()) env.settle();
    else while (env.ingress.pending.size() > 16) @(posedge env.ctrl.clk);
  endtask

  task fill();
    int instruments = int'(env.instr_count);
    int bucket;

    for (int level = 0; level < short_levels; level++) begin
      for (int n = 0; n < 5; n++)
      env.send(builder.add(
               8'(level / 2),
               64'(10 * level + n),
               8'(level % 2),
               level % 2 ? 199 : 101,
               32'(1 + n),
               16'(n)
               ));
      pace();
    end

    for (int n = 0; n < 4 * long_buckets; n++) begin
      for (int side = 0; side < 2; side++) begin
        for (int i = 0; i < instruments; i++)
        env.send(builder.add(
                 8'(i), long_id(i, side, n), 8'(side), side ? 200 : 100, 32'(1 + n % 9), 16'(n % 8)
                 ));
        pace();
      end
      bucket = n / 4;
      if (n % 4 != 3 || bucket % 2 == 0) continue;
      for (int side = 0; side < 2; side++)
      for (int i = 0; i < instruments; i++)
      for (int k = 1; k < 4; k++) env.send(builder.cancel(8'(i), long_id(i, side, 4 * bucket + k)));
      pace();
    end
    env.settle();
  endtask

  task body();
    longint       accepted;
    longint       latency;
    longint       worst = 0;
    longint       beats;
    int           over = 0;
    bit     [7:0] instrument;

    fill();
    $display("compaction_idle: %0d orders at %0d levels, %0d adds refused", env.model.orders.num(),
             env.model.levels.num(), env.sb.capacity_rejects);
    env.wait_cycles(30000);

    for (int n = 0; n < samples; n++) begin
      instrument = 8'(n % env.instr_count);
      env.settle();
      env.wait_cycles(40 + $urandom_range(80));
      beats = env.reports.beats;
      env.send_now(builder.add(instrument, 64'(900000 + n), SIDE_BUY, 32'(90 + n % 7), 1, 1),
                   accepted);
      while (env.reports.beats == beats) @(posedge env.ctrl.clk);
      latency = env.reports.last_beat_cycle - accepted;
      if (latency > worst) worst = latency;
      if (latency > 36) over++;
      env.send(builder.cancel(instrument, 64'(900000 + n)));
    end
    $display("compaction_idle: worst add latency %0d cycles, %0d of %0d adds above 36", worst,
             over, samples);
    if (over != 0) env.error($sformatf("%0d adds above 36 cycles, worst %0d", over, worst));
  endtask
endclass

// Records built at load (rejects, closed adds and mass-cancel acks) packed
// between sweeps, cancels and covered-order removals on the same instruments,
// with the report stream slow so the record queue is often one entry from full.
// Participant 7's orders are the ones mass cancels cover, 3 lots each by
// default. The same-size variant gives them the totals of the later messages'
// deltas, so a background delta can be read as either.
class ldw_test_load_records extends ldw_test;
  int        rounds               = 120;
  int        covered_quantity     = 3;
  bit [63:0] next_order_id        = 1;
  bit [63:0] resting[int]    [$];

  function new(ldw_env env, string name = "load_records");
    super.new(env, name);
  endfunction

  function ldw_msg rest(int instrument, bit [15:0] participant, int price);
    int quantity = participant == 7 ? covered_quantity : 2;
    resting[instrument].push_back(next_order_id);
    return builder.add(
        8'(instrument), next_order_id++, SIDE_SELL, 32'(price), 32'(quantity), participant
    );
  endfunction

  task body();
    int latency;

    // Instrument 6 is closed, the rest open
    for (int i = 0; i < 8; i++) env.write_instrument(i, i == 6 ? STATE_CLOSED : STATE_OPEN, 2'd0);
    for (int p = 0; p < 8; p++) env.write_participant(p, 1'b1, 3'd1);
    env.commit(latency);

    env.reports.ready.set(35, 20, 30);
    env.deltas.ready.set(60, 5, 20);
    env.ingress.gap_max = 0;

    for (int r = 0; r < rounds; r++) begin
      int i = r % 6;
      int j = (r + 1) % 6;

      // Book for the round, some of it to be covered
      env.send(rest(i, 1, 100));
      env.send(rest(i, 7, 100));
      env.send(rest(i, 2, 101));
      env.send(rest(j, 7, 100));

      // Reject at load right behind a sweep, and a cancel right behind that
      env.send(builder.add(8'(i), next_order_id++, SIDE_BUY, 101, 3, 3));
      env.send(builder.add(8'(i), next_order_id++, SIDE_BUY, 100, 0, 3));
      if (resting[i].size() > 0)
        env.send(builder.cancel(8'(i), resting[i][$urandom_range(resting[i].size()-1)]));

      // Closed add and an ack on another instrument between them
      env.send(builder.add(6, next_order_id++, SIDE_BUY, 100, 1, 3));
      env.send(builder.mass_cancel(8'(j), SCOPE_PARTICIPANT, 16'(5)));

      // Mass cancel and a sweep into its covered orders on the same instrument
      if (r % 3 == 0) begin
        env.send(builder.mass_cancel(8'(i), SCOPE_PARTICIPANT, 7));
        env.send(builder.add(8'(i), next_order_id++, SIDE_BUY, 101, 4, 3, OT_IOC));
        env.send(builder.add(8'(j), next_order_id++, SIDE_BUY, 100, 0, 3));
        env.send(builder.add(8'(j), next_order_id++, SIDE_BUY, 100, 1, 3, OT_IOC));
      end

      while (env.ingress.pending.size() > 24) @(posedge env.ctrl.clk);
    end
    env.settle();
    env.check_counters();
  endtask
endclass

// One uncorrectable word planted in the storage of one instrument, found by
// a mass-cancel pass or a level delete, and the recovery by a mass cancel of
// the instrument. The words are found through the error log: a single-bit
// error in every word of one RAM copy is corrected and logged with its row
// by the messages that read it.
virtual class ldw_test_damage extends ldw_test;
  bit [7:0] target = 5;
  bit [7:0] others[$] = '{8'd2, 8'd9};

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  task other_books();
    foreach (others[i]) begin
      env.send(builder.add(others[i], 900, SIDE_BUY, 100, 5, 20));
      env.send(builder.add(others[i], 901, SIDE_BUY, 100, 3, 21));
      env.send(builder.add(others[i], 902, SIDE_BUY, 99, 4, 20));
      env.send(builder.add(others[i], 903, SIDE_SELL, 110, 6, 21));
      env.send(builder.add(others[i], 904, SIDE_SELL, 111, 2, 20));
    end
    env.settle();
  endtask

  // The level RAMs hold a side row per side and a bitmap word per 64 prices
  // of a side, beyond the words that the whole-RAM flips reach
  function int words_of(int ram);
    backdoor_ram_t rams[$];
    if (ram == RAM_LEVEL_SIDE) return 2 * int'(env.instr_count);
    if (ram == RAM_LEVEL_BITMAP) return 2 * (BAND_TICKS / 64) * int'(env.instr_count);
    env.backdoor_rams(rams);
    foreach (rams[i]) if (rams[i].ram == ram) return rams[i].words;
    return 0;
  endfunction

  task clear_log();
    bit [31:0] count;
    env.read_reg(REG_ERRLOG_COUNT, count);
    repeat (count) env.write_reg(REG_ERRLOG_POP, 0);
    env.write_reg(REG_INT_STATUS, 32'h3f);
  endtask

  // Rows of one RAM copy that the probe messages read
  task probe(int ram, int copy, ldw_msg probes[$], output int rows[$]);
    int        words = words_of(ram);
    bit [31:0] count;
    bit [31:0] data;
    bit [31:0] address;
    bit        known                 [int];
    rows.delete();
    clear_log();
    env.flip(ram, copy, 0, words, 0);
    foreach (probes[i]) env.send(probes[i]);
    env.settle();
    env.flip(ram, copy, 0, words, 0, -1, 1'b1);
    env.read_reg(REG_ERRLOG_COUNT, count);
    for (int i = 0; i < int'(count); i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, address);
      env.write_reg(REG_ERRLOG_POP, 0);
      if (data[7:0] != ERRLOG_ECC_CORRECTED || data[15:8] != 8'(ram)) continue;
      if (known.exists(int'(address))) continue;
      known[int'(address)] = 1'b1;
      rows.push_back(int'(address));
    end
    env.write_reg(REG_INT_STATUS, 32'h3f);
  endtask

  // Slot and bucket of a resting order of the target, found by quantity-down
  // modifies, each of which reads and writes the order's slot
  task locate_order(bit [63:0] order_id, output int slot, output int bucket);
    int     rows  [$];
    ldw_msg probes[$];
    slot   = 0;
    bucket = 0;
    if (env.loopback) return;
    for (int copy = 0; copy < 4; copy++) begin
      ldw_order o = env.model.orders[order_key(target, order_id)];
      probes.delete();
      probes.push_back(builder.modify(target, order_id, o.price, o.remaining - 1));
      probe(RAM_BUCKET_STATUS, copy, probes, rows);
      if (rows.size() == 0) continue;
      if (rows.size() > 1) env.error($sformatf("order %0d: status rows %p read", order_id, rows));
      slot   = copy;
      bucket = rows[0];
      $display("%s: order %0d in slot %0d of bucket %0d", name, order_id, slot, bucket);
      return;
    end
    env.error($sformatf("order %0d: no status word read by its modify", order_id));
  endtask

  task plant(int ram, int copy, int row);
    $display("%s: double-bit error in RAM %0d copy %0d row %0d", name, ram, copy, row);
    env.flip(ram, copy, row, 1, 0, 1);
  endtask

  task wait_mass_done(int count);
    for (int i = 0; i < 50000 && env.sb.type_seen[REC_MASS_DONE[3:0]] < count; i += 10)
      env.wait_cycles(10);
    if (env.sb.type_seen[REC_MASS_DONE[3:0]] < count)
      env.error("MASS_DONE not seen within 50,000 cycles");
    env.wait_cycles(200);
  endtask

  task mass_cancel(bit [7:0] scope, bit [15:0] value);
    int done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(target, scope, value));
    env.settle();
    wait_mass_done(done + 1);
  endtask

  task expect_fault_halt(bit halted);
    env.expect_reg(REG_FAULT_HALT + 16'(4 * (target / 32)), halted ? 32'(1) << (target % 32) : 0,
                   $sformatf("FAULT_HALT of instrument %0d", target));
  endtask

  task expect_lost(int buckets, int orders, int entries);
    if (env.model.lost_buckets != buckets || env.model.lost_orders != orders ||
        env.model.lost_oid_entries != entries)
      env.error($sformatf(
                "model counts %0d lost buckets, %0d orders, %0d entries, the plant gives %0d, %0d, %0d",
                env.model.lost_buckets,
                env.model.lost_orders,
                env.model.lost_oid_entries,
                buckets,
                orders,
                entries
                ));
    env.expect_reg(REG_LOST_BUCKETS, env.model.lost_buckets, "LOST_BUCKETS");
    env.expect_reg(REG_LOST_ORDERS, env.model.lost_orders, "LOST_ORDERS");
    env.expect_reg(REG_LOST_OID_ENTRIES, env.model.lost_oid_entries, "LOST_OID_ENTRIES");
  endtask

  // The mass cancel of the fault-halted instrument, then proof that its book
  // is empty and works again, and that the other books are as they were
  task recover(bit halted, int buckets, int orders, int entries);
    expect_fault_halt(halted);
    mass_cancel(SCOPE_INSTRUMENT, 0);
    expect_fault_halt(halted || buckets != 0 || orders != 0);
    expect_lost(buckets, orders, entries);
    mass_cancel(SCOPE_INSTRUMENT, 0);
    if (env.sb.mass_done.num() != 0) env.error("a mass cancel is still open");
    after_recovery();
    env.write_reg(REG_FAULT_HALT + 16'(4 * (target / 32)), 32'(1) << (target % 32));
    env.model.fault_halt[target] = 1'b0;
    env.write_reg(REG_INT_STATUS, 32'h3f);

    // Anything left on either side would trade with these
    env.send(builder.add(target, 800, SIDE_BUY, 2000, 1000, 9, OT_IOC));
    env.send(builder.add(target, 801, SIDE_SELL, 1, 1000, 9, OT_IOC));
    env.send(builder.add(target, 802, SIDE_BUY, 100, 3, 10));
    env.send(builder.add(target, 803, SIDE_BUY, 99, 2, 11));
    env.send(builder.add(target, 804, SIDE_SELL, 110, 4, 12));
    env.send(builder.add(target, 805, SIDE_SELL, 99, 4, 13));
    foreach (others[i]) env.send(builder.add(others[i], 810, SIDE_BUY, 111, 100, 22, OT_IOC));
    env.settle();
    mass_cancel(SCOPE_INSTRUMENT, 0);
    expect_lost(buckets, orders, entries);
    env.check_counters();
  endtask

  virtual task after_recovery();
  endtask
endclass

// A participant-scope mass cancel meets a slot whose status word does not
// decode and whose order belongs to another participant, at a level where it
// removes an order of its own
class ldw_test_damage_slot extends ldw_test_damage;
  int       ram   = RAM_BUCKET_STATUS;
  bit [7:0] scope = SCOPE_PARTICIPANT;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    int slot;
    int bucket;
    other_books();
    env.send(builder.add(target, 1, SIDE_BUY, 100, 10, 2, OT_LIMIT, 0, 0, 8));
    env.send(builder.add(target, 2, SIDE_BUY, 100, 4, 1, OT_LIMIT, 0, 0, 7));
    env.send(builder.add(target, 3, SIDE_BUY, 100, 6, 3, OT_LIMIT, 0, 0, 9));
    env.send(builder.add(target, 4, SIDE_BUY, 99, 5, 3, OT_LIMIT, 0, 0, 9));
    env.send(builder.add(target, 5, SIDE_SELL, 110, 7, 2, OT_LIMIT, 0, 0, 8));
    env.send(builder.add(target, 6, SIDE_SELL, 111, 3, 1, OT_LIMIT, 0, 0, 7));
    env.settle();

    locate_order(1, slot, bucket);
    plant(ram, slot, bucket);
    env.model.damage_order(target, 1);
    mass_cancel(scope, scope == SCOPE_PARTICIPANT ? 16'd1 : 16'd7);
    recover(1'b1, 0, 1, 0);
  endtask
endclass

// A chain of three buckets at one level whose middle link word does not decode
class ldw_test_damage_link_cut extends ldw_test_damage;
  function new(ldw_env env);
    super.new(env, "damage_link_cut");
  endfunction

  task body();
    int slot;
    int buckets[3];
    other_books();
    for (int n = 0; n < 12; n++)
      env.send(builder.add(target, 64'(21 + n), SIDE_BUY, 100, 32'(10 + n), 16'(1 + n % 3)));
    env.send(builder.add(target, 40, SIDE_BUY, 99, 5, 4));
    env.send(builder.add(target, 41, SIDE_SELL, 110, 6, 4));
    env.settle();

    // Orders 21 to 24 fill the head bucket, 25 to 28 the middle one
    locate_order(22, slot, buckets[0]);
    locate_order(26, slot, buckets[1]);
    locate_order(30, slot, buckets[2]);
    if (!env.loopback &&
        (buckets[0] == buckets[1] || buckets[1] == buckets[2] || buckets[0] == buckets[2]))
      env.error($sformatf("the level does not span three buckets: %p", buckets));
    plant(RAM_BUCKET_LINK, 0, buckets[1]);
    env.model.cut_chain(target, 1'b0, 100, 8, 1);
    recover(1'b0, 1, 4, 0);
  endtask
endclass

// A level delete that meets a bitmap word or side row that does not decode.
// The cancel that empties the level on that side faults, and the recovery
// deletes the level with one more delta of total and count 0.
class ldw_test_damage_level extends ldw_test_damage;
  int ram;

  function new(ldw_env env, string name, int ram);
    super.new(env, name);
    this.ram = ram;
  endfunction

  task body();
    int     rows  [$];
    ldw_msg probes[$];
    other_books();
    env.send(builder.add(target, 41, SIDE_BUY, 100, 5, 1));
    env.send(builder.add(target, 42, SIDE_BUY, 98, 3, 2));
    env.send(builder.add(target, 43, SIDE_BUY, 98, 4, 3));
    env.send(builder.add(target, 44, SIDE_SELL, 110, 6, 2));
    env.send(builder.add(target, 45, SIDE_SELL, 112, 2, 3));
    env.settle();

    // Only the delete of a bid level in the same 64-price word reads the word
    if (!env.loopback) begin
      env.send(builder.add(target, 49, SIDE_BUY, 101, 1, 6));
      env.settle();
      probes.push_back(builder.cancel(target, 49));
      probe(ram, 0, probes, rows);
      if (rows.size() != 1) env.error($sformatf("RAM %0d rows %p read by the probe", ram, rows));
      if (rows.size() > 0) plant(ram, 0, rows[0]);
    end
    env.model.expect_delete_fault(target, 1'b0);
    env.send(builder.cancel(target, 41));
    env.settle();
    recover(1'b1, 0, 0, 0);
  endtask

  // Software sets the anchor again, which the damaged side row lost
  task after_recovery();
    bit [40:0] emptied = level_key(target, 1'b0, 100);
    int        zeros = env.sb.zero_deltas.exists(emptied) ? env.sb.zero_deltas[emptied] : 0;
    if (zeros != 2)
      env.error($sformatf("%0d deltas of total and count 0 for the emptied level, expected 2", zeros
                ));
    env.reanchor(target, 1'b0, env.model.anchor[target][0]);
  endtask
endclass

// An order-ID entry lost while its order rests, then an add of the same ID.
// Cancels and modifies act on the new order, and a sweep takes the old one
// with records that carry the same ID. Only the first order is in the table
// when every entry is bad, so the cancel loses the eight entries it reads,
// all of them empty but that one.
class ldw_test_lost_id_reuse extends ldw_test_damage;
  function new(ldw_env env);
    super.new(env, "lost_id_reuse");
  endfunction

  task flip_table(bit restore);
    for (int copy = 0; copy < 8; copy++)
      env.flip(RAM_OID_ENTRY, copy, 0, int'(env.model.oid_rows), 0, 1, restore);
  endtask

  task body();
    env.send(builder.add(target, 50, SIDE_SELL, 105, 5, 1));
    env.settle();
    flip_table(1'b0);
    env.model.expect_oid_fault(target, 8);
    env.send(builder.cancel(target, 50));
    env.settle();
    flip_table(1'b1);
    env.expect_fault_halts("after the order-ID fault");
    env.check_shared_fault();
    expect_lost(0, 0, 8);

    // Not crossing, so the halted instrument takes them
    other_books();
    env.send(builder.add(target, 51, SIDE_SELL, 107, 3, 2));
    env.send(builder.add(target, 52, SIDE_BUY, 100, 4, 2));
    env.send(builder.add(target, 50, SIDE_SELL, 106, 2, 3));
    env.send(builder.modify(target, 50, 106, 1));
    env.settle();
    env.clear_fault_halts();
    env.expect_fault_halts("after the clear");

    env.send(builder.add(target, 53, SIDE_BUY, 105, 6, 4, OT_IOC));
    env.send(builder.cancel(target, 50));
    env.send(builder.cancel(target, 50));
    env.send(builder.add(target, 50, SIDE_BUY, 101, 2, 3));
    env.send(builder.add(target, 54, SIDE_SELL, 101, 1, 4));
    env.settle();
    recover(1'b0, 0, 0, 8);
  endtask
endclass

function automatic ldw_test make_storage_test(string name, ldw_env env);
  ldw_test_covered_reuse     covered_reuse;
  ldw_test_covered_many      covered_many;
  ldw_test_oid_fault_rewrite oid_fault_rewrite;
  ldw_test_oid_error_burst   oid_error_burst;
  ldw_test_oid_lost_entry    oid_lost_entry;
  ldw_test_status_recovery   status_recovery;
  ldw_test_compaction_idle   compaction_idle;
  ldw_test_load_records      load_records;
  ldw_test_damage_slot       damage_slot;
  ldw_test_damage_link_cut   damage_link_cut;
  ldw_test_damage_level      damage_level;
  ldw_test_lost_id_reuse     lost_id_reuse;
  case (name)
    "covered_reuse": begin
      covered_reuse = new(env);
      return covered_reuse;
    end
    "covered_many": begin
      covered_many = new(env);
      return covered_many;
    end
    "oid_fault_rewrite": begin
      oid_fault_rewrite = new(env);
      return oid_fault_rewrite;
    end
    "oid_lost_entry": begin
      oid_lost_entry = new(env);
      return oid_lost_entry;
    end
    "oid_error_burst": begin
      oid_error_burst = new(env);
      return oid_error_burst;
    end
    "status_recovery": begin
      status_recovery = new(env);
      return status_recovery;
    end
    "compaction_idle": begin
      compaction_idle = new(env);
      return compaction_idle;
    end
    "load_records": begin
      load_records = new(env);
      return load_records;
    end
    "load_records_same_size": begin
      load_records = new(env, "load_records_same_size");
      load_records.covered_quantity = 2;
      return load_records;
    end
    "damage_status_outside_scope": begin
      damage_slot = new(env, name);
      return damage_slot;
    end
    "damage_attr_valid": begin
      damage_slot       = new(env, name);
      damage_slot.ram   = RAM_BUCKET_ATTR;
      damage_slot.scope = SCOPE_STP_GROUP;
      return damage_slot;
    end
    "damage_link_cut": begin
      damage_link_cut = new(env);
      return damage_link_cut;
    end
    "damage_bitmap": begin
      damage_level = new(env, name, RAM_LEVEL_BITMAP);
      return damage_level;
    end
    "damage_side_row": begin
      damage_level = new(env, name, RAM_LEVEL_SIDE);
      return damage_level;
    end
    "lost_id_reuse": begin
      lost_id_reuse = new(env);
      return lost_id_reuse;
    end
    default: return null;
  endcase
endfunction
