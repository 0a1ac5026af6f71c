// Shared-word faults and the recovery mass cancel

virtual class ldw_shared_test extends ldw_test;
  // Every instrument rests a bid at this price, which a sell at the same
  // price crosses
  bit [31:0] probe_price = 100;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  function bit [63:0] probe_id(int instrument);
    return 64'(1_000_000 + 1000 * instrument);
  endfunction

  task rest_probes();
    for (int i = 0; i < int'(env.instr_count); i++)
      env.send(builder.add(8'(i), probe_id(i), SIDE_BUY, probe_price, 5, 16'(1 + i % 4)));
  endtask

  // A crossing sell on every instrument, which a halted instrument rejects
  task cross_every_instrument(bit [63:0] first_id);
    for (int i = 0; i < int'(env.instr_count); i++)
      env.send(builder.add(8'(i), first_id + 64'(i), SIDE_SELL, probe_price, 1, 16'(5 + i % 4)));
    env.settle();
  endtask

  // Trading after the recovery: a bid and a sell that meets it on every
  // instrument, at the probe price and at one more price
  task trade_every_instrument(bit [63:0] first_id, bit [31:0] other_price);
    for (int i = 0; i < int'(env.instr_count); i++) begin
      bit [63:0] id = first_id + 64'(10 * i);
      env.send(builder.add(8'(i), id, SIDE_BUY, probe_price, 7, 16'(1 + i % 4)));
      env.send(builder.add(8'(i), id + 1, SIDE_BUY, other_price, 4, 16'(2 + i % 4)));
      env.send(builder.add(8'(i), id + 2, SIDE_SELL, probe_price, 9, 16'(5 + i % 4)));
      env.send(builder.add(8'(i), id + 3, SIDE_SELL, other_price + 50, 3, 16'(6 + i % 4)));
    end
    env.settle();
  endtask

  function int mass_done_index(bit [31:0] generation);
    foreach (env.sb.arrivals[i])
    if (env.sb.arrivals[i].rec_type == REC_MASS_DONE && env.sb.arrivals[i].other[31:0] == generation)
      return i;
    return -1;
  endfunction

  // Waits for the MASS_DONE of a generation and returns the cycle it left
  task wait_mass_done(bit [31:0] generation, output longint cycle, input int limit = 200_000);
    int index = -1;
    for (int waited = 0; waited < limit && index < 0; waited += 10) begin
      env.wait_cycles(10);
      index = mass_done_index(generation);
    end
    cycle = 0;
    if (index < 0) env.error($sformatf("no MASS_DONE of generation %0d", generation));
    else cycle = env.sb.arrivals[index].seen_cycle;
  endtask

  // One error log entry for a shared word: uncorrectable, the given RAM and
  // address. The specification logs it like any other, so the instrument
  // field is printed but not checked.
  task expect_shared_log(int ram, int address);
    bit [31:0] data;
    bit [31:0] where;
    env.expect_reg(REG_ERRLOG_COUNT, 1, "ERRLOG_COUNT");
    env.read_reg(REG_ERRLOG_DATA0, data);
    env.read_reg(REG_ERRLOG_DATA1, where);
    if (!env.loopback && data[24])
      $display("error log entry names instrument %0d for a shared word", data[23:16]);
    if (!env.loopback && (data[7:0] != ERRLOG_ECC_UNCORRECTABLE || data[15:8] != 8'(ram) ||
                          (address >= 0 && where != 32'(address))))
      env.error($sformatf(
                "error log entry 0x%08h address %0d, expected kind 2, RAM %0d, address %0d",
                data,
                where,
                ram,
                address
                ));
    env.write_reg(REG_ERRLOG_POP, 0);
    env.expect_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * ram), 1, $sformatf(
                   "CNT_ECC_UNCORRECTABLE[%0d]", ram));
  endtask

  // After the shared fault: every instrument halted, the status bits set,
  // and crossing orders refused everywhere
  task check_halted_everywhere(bit [63:0] first_id);
    env.expect_fault_halts("after the shared fault");
    env.check_shared_fault();
    cross_every_instrument(first_id);
  endtask

  // One recovery of scope 4, then the software steps: FAULT_HALT is cleared
  // only after MASS_DONE, and the loss counters match the model
  task recover_all(bit [7:0] instrument, output longint accept_cycle, output longint done_cycle);
    bit [31:0] generation = env.model.generation + 1;
    ldw_msg    m = builder.mass_cancel(instrument, SCOPE_FAULT_HALTED, 16'h00a5);
    env.settle();
    env.send_now(m, accept_cycle);
    wait_mass_done(generation, done_cycle);
    env.settle();
    env.check_losses();
    env.expect_fault_halts("after MASS_DONE");
    env.clear_fault_halts();
    env.expect_fault_halts("after the clear");
    env.write_reg(REG_INT_STATUS, 32'h7f);
  endtask

  // Hands every by-rule instrument back to exact checking once its book is gone
  task rejoin_all();
    int instruments[$];
    foreach (env.sb.by_rule[i]) instruments.push_back(i);
    foreach (instruments[i]) env.sb.rejoin(instruments[i]);
  endtask
endclass

// A hash set holding levels of two instruments gets a double-bit error and is
// met first by the lookup of an add at one of those levels
class ldw_test_shared_hash_two extends ldw_shared_test;
  function new(ldw_env env);
    super.new(env, "shared_hash_two");
  endfunction

  // Ask levels that spread over the hash sets, 8 an instrument
  function bit [31:0] spread_price(int n);
    return 32'(1200 + 8 * n);
  endfunction

  task body();
    ldw_level_pkg::hash_set_t         set_word;
    logic                     [511:0] codeword;
    int                               found_bank = -1;
    int                               found_set = -1;
    int                               first = -1;
    int                               second = -1;
    bit                       [ 31:0] first_price;
    longint                           accept_cycle;
    longint                           done_cycle;

    env.sb.keep_log = 1'b1;
    env.write_reg(REG_INT_ENABLE, 32'h7f);
    rest_probes();
    for (int i = 0; i < int'(env.instr_count); i++)
      for (int n = 0; n < 8; n++)
        env.send(builder.add(
                 8'(i), probe_id(i) + 64'(10 + n), SIDE_SELL, spread_price(n), 3, 16'(2 + n % 4)));
    env.settle();

    // A set with levels of two instruments and no probe level
    for (int bank = 0; bank < ldw_pkg::LEVEL_BANKS && found_set < 0; bank++) begin
      for (int set = 0; set < env.level_sets && found_set < 0; set++) begin
        bit probe = 1'b0;
        int a = -1;
        int b = -1;
        bit [31:0] a_band;
        env.peek(RAM_LEVEL_HASH, bank, set, codeword);
        set_word = ldw_level_pkg::hash_set_t'(codeword[$bits(ldw_level_pkg::hash_set_t)-1:0]);
        for (int way = 0; way < ldw_pkg::LEVEL_WAYS; way++) begin
          ldw_level_pkg::hash_entry_t e = set_word[way];
          if (!e.valid) continue;
          if (e.tag.side == 1'b0) probe = 1'b1;
          if (a < 0) begin
            a = int'(e.tag.instrument);
            a_band = 32'(e.tag.band_bit);
          end else if (int'(e.tag.instrument) != a) b = int'(e.tag.instrument);
        end
        if (probe || b < 0) continue;
        found_bank = bank;
        found_set = set;
        first = a;
        second = b;
        for (int n = 0; n < 8; n++)
        if (spread_price(n) % BAND_TICKS == a_band) first_price = spread_price(n);
      end
    end
    if (env.loopback) return;
    if (found_set < 0) begin
      env.error("no hash set holds levels of two instruments, so the test cannot run");
      return;
    end
    $display("shared_hash_two: bank %0d set %0d holds instruments %0d and %0d, lookup at %0d",
             found_bank, found_set, first, second, first_price);

    // The add's records are checked by rule, because the specification only
    // says that it ends with FAULT
    env.flip(RAM_LEVEL_HASH, found_bank, found_set, 1, 0, 1);
    env.sb.by_rule[first] = 1'b1;
    env.model.expect_add_fault(first, 1'b1);
    env.send(builder.add(8'(first), probe_id(first) + 100, SIDE_SELL, first_price, 2, 3));
    env.settle();
    env.wait_cycles(200);
    if (env.sb.faults_seen != 1)
      env.error($sformatf("%0d FAULT records from the lookup, expected 1", env.sb.faults_seen));
    expect_shared_log(RAM_LEVEL_HASH, found_bank * env.level_sets + found_set);
    check_halted_everywhere(probe_id(0) + 200);

    recover_all(8'(second), accept_cycle, done_cycle);
    env.check_shared_fault(1'b0);
    rejoin_all();
    trade_every_instrument(5_000_000, first_price - 600);
    env.check_counters();
  endtask
endclass

// A double-bit error in order-ID entry 0 of way 0, met by a cancel
class ldw_test_shared_oid_row extends ldw_shared_test;
  int faulted = 6;

  function new(ldw_env env);
    super.new(env, "shared_oid_row");
  endfunction

  task flip_table(bit restore);
    env.flip(RAM_OID_ENTRY, 0, 0, int'(env.model.oid_rows), 0, 1, restore);
  endtask

  task body();
    bit     [31:0] data;
    longint        accept_cycle;
    longint        done_cycle;

    env.sb.keep_log = 1'b1;
    env.write_reg(REG_INT_ENABLE, 32'h7f);
    rest_probes();
    for (int i = 0; i < int'(env.instr_count); i++)
      for (int n = 0; n < 3; n++)
        env.send(builder.add(
                 8'(i), probe_id(i) + 64'(10 + n), SIDE_SELL, 1200 + 32'(n), 4, 16'(2 + n)));
    env.settle();

    // Only the cancel reads the table while the words are bad. The model
    // takes the named order's entry as lost.
    flip_table(1'b0);
    env.model.expect_oid_fault(faulted);
    env.send(builder.cancel(8'(faulted), probe_id(faulted) + 11));
    env.settle();
    flip_table(1'b1);
    if (!env.loopback && env.sb.faults_seen != 0)
      env.error("a FAULT record was checked by rule, none was expected");
    env.read_reg(REG_STATUS, data);
    if (!env.loopback && !data[STATUS_OID_LOST]) env.error("STATUS.OID_LOST not set");
    expect_shared_log(RAM_OID_ENTRY, -1);
    check_halted_everywhere(probe_id(0) + 200);

    recover_all(8'(faulted), accept_cycle, done_cycle);
    env.check_shared_fault(1'b0);
    trade_every_instrument(5_000_000, 300);
    env.check_counters();
  endtask
endclass

// A double-bit error in a queued order-ID delete. The delete queue is shared,
// so every instrument halts whatever instrument the damaged slot names.
class ldw_test_shared_delete_queue extends ldw_shared_test;
  int sweeper = 4;

  function new(ldw_env env);
    super.new(env, "shared_delete_queue");
  endfunction

  task body();
    longint         accept_cycle;
    longint         done_cycle;
    logic   [511:0] first_row;
    logic   [511:0] row_now;
    bit             stored = 1'b0;

    env.sb.keep_log = 1'b1;
    env.write_reg(REG_INT_ENABLE, 32'h7f);
    rest_probes();
    for (int n = 0; n < 40; n++)
      env.send(builder.add(8'(sweeper), 64'(500 + n), SIDE_SELL, 1200, 2, 16'(2 + n % 4)));
    env.settle();

    // A sweep of 40 orders queues 40 deletes behind its trades. The queue is
    // flipped in every word while they wait, and the model cannot tell how
    // many of them were lost, so the sweeping instrument is checked by rule.
    env.sb.by_rule[sweeper] = 1'b1;
    env.peek(RAM_OID_DELETE, 0, 0, first_row);
    env.send(builder.add(8'(sweeper), 64'(600), SIDE_BUY, 1200, 80, 7));

    // Rows that find the queue empty skip the banks, and no delete was
    // stored before this one, so the flip waits for the write of bank 0, row 0
    for (int waited = 0; waited < 4000 && !stored && !env.loopback; waited++) begin
      env.peek(RAM_OID_DELETE, 0, 0, row_now);
      stored = row_now !== first_row;
    end
    if (!env.loopback && !stored)
      env.error("no delete of the sweep was stored in the queue, so the flip cannot reach one");
    env.flip(RAM_OID_DELETE, 0, 0, 16, 0, 1);
    env.flip(RAM_OID_DELETE, 1, 0, 16, 0, 1);
    env.settle();
    env.model.shared_fault();
    env.wait_cycles(200);
    env.flip(RAM_OID_DELETE, 0, 0, 16, 0, 1, 1'b1);
    env.flip(RAM_OID_DELETE, 1, 0, 16, 0, 1, 1'b1);
    env.expect_fault_halts("after the delete-queue fault");
    env.check_shared_fault();
    cross_every_instrument(probe_id(0) + 200);

    recover_all(8'(0), accept_cycle, done_cycle);
    rejoin_all();
    trade_every_instrument(5_000_000, 300);
  endtask
endclass

// Fault-halts one instrument through a bitmap word, so only it is halted.
// Its bid at the probe price is alone in its bitmap word, and cancelling it
// makes the level delete read that word.
virtual class ldw_recover_test extends ldw_shared_test;
  int halted = 5;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  task halt_through_bitmap(bit [63:0] lone_id);
    int row = (halted * 2 + 0) * 32 + int'(probe_price[10:6]);
    env.flip(RAM_LEVEL_BITMAP, 0, row, 1, 0, 1);
    env.model.expect_delete_fault(8'(halted), 1'b0);
    env.send(builder.cancel(8'(halted), lone_id));
    env.settle();
    env.flip(RAM_LEVEL_BITMAP, 0, row, 1, 0, 1, 1'b1);
    env.expect_fault_halts("after the bitmap fault");
    env.write_reg(REG_ERRLOG_POP, 0);
    env.write_reg(REG_INT_STATUS, 32'h7f);
  endtask

  // A book away from the probe price: bids at 30 and asks from 1200
  task rest_book(bit [63:0] first_id, int ask_levels);
    bit [7:0] i = 8'(halted);
    for (int n = 0; n < 3; n++) env.send(builder.add(i, first_id + 64'(n), SIDE_BUY, 30, 2 + n, 2));
    for (int n = 0; n < ask_levels; n++)
      for (int k = 0; k < 4; k++)
        env.send(builder.add(
                 i, first_id + 64'(100 + 4 * n + k), SIDE_SELL, 1200 + 32'(n), 3, 16'(3 + k)));
  endtask
endclass

// A recovery followed at once by an add, a cancel and a modify on its
// instrument: they wait, so they are answered after MASS_DONE, while MASS_ACK
// comes before the recovery's MASS_CANCEL records
class ldw_test_recover_wait extends ldw_recover_test;
  function new(ldw_env env);
    super.new(env, "recover_wait");
  endfunction

  // Arrival order of the records of one recovery and of the three messages
  function void check_order(bit [31:0] generation, bit [63:0] first_seq, string what);
    int ack = -1;
    int first_cancel = -1;
    int last_cancel = -1;
    int done = -1;
    int answers[3] = '{-1, -1, -1};
    foreach (env.sb.arrivals[i]) begin
      ldw_record r = env.sb.arrivals[i];
      case (r.rec_type)
        REC_MASS_ACK: if (r.price == generation) ack = i;
        REC_MASS_CANCEL:
        if (r.other[31:0] == generation) begin
          if (first_cancel < 0) first_cancel = i;
          last_cancel = i;
        end
        REC_MASS_DONE: if (r.other[31:0] == generation) done = i;
        REC_ACK_ADD, REC_ACK_MODIFY, REC_REJECT:
        if (r.other >= first_seq && r.other < first_seq + 3 && answers[r.other-first_seq] < 0)
          answers[r.other-first_seq] = i;
        default: ;
      endcase
    end
    $display("%s: MASS_ACK %0d, MASS_CANCEL %0d to %0d, MASS_DONE %0d, answers %0d %0d %0d", what,
             ack, first_cancel, last_cancel, done, answers[0], answers[1], answers[2]);
    if (env.loopback) return;
    if (ack < 0 || done < 0 || first_cancel < 0) begin
      env.error($sformatf("%s: MASS_ACK, MASS_CANCEL or MASS_DONE missing", what));
      return;
    end
    if (ack > first_cancel || ack > done)
      env.error($sformatf("%s: MASS_ACK after a MASS_CANCEL record or MASS_DONE", what));
    if (last_cancel > done) env.error($sformatf("%s: MASS_CANCEL after MASS_DONE", what));
    foreach (answers[n])
    if (answers[n] < done)
      env.error($sformatf("%s: message %0d of 3 answered before MASS_DONE", what, n + 1));
  endfunction

  task round(bit [7:0] scope, bit [63:0] first_id, string what);
    bit [31:0] generation;
    bit [63:0] first_seq;
    longint    done_cycle;
    ldw_msg    mass;

    rest_book(first_id, 6);
    env.settle();
    generation = env.model.generation + 1;
    mass = builder.mass_cancel(8'(halted), scope, 0);
    env.send(mass);
    first_seq = mass.seq_num + 1;
    env.send(builder.add(8'(halted), first_id + 900, SIDE_BUY, 40, 5, 4));
    env.send(builder.cancel(8'(halted), first_id + 1));
    env.send(builder.modify(8'(halted), first_id + 900, 40, 3));
    wait_mass_done(generation, done_cycle);
    env.settle();
    check_order(generation, first_seq, what);
  endtask

  task body();
    env.sb.keep_log = 1'b1;
    env.write_reg(REG_INT_ENABLE, 32'h7f);
    rest_probes();
    env.settle();

    // With no fault halt a scope-4 mass cancel covers nothing, and scope 5
    // is refused
    env.send(builder.mass_cancel(8'(halted), SCOPE_FAULT_HALTED, 16'h0123));
    env.send(builder.mass_cancel(8'(halted), SCOPE_FAULT_HALTED + 1, 0));
    env.settle();
    halt_through_bitmap(probe_id(halted));

    round(SCOPE_INSTRUMENT, 20_000, "recover_wait instrument scope");
    env.expect_fault_halts("after the first recovery");
    round(SCOPE_FAULT_HALTED, 30_000, "recover_wait scope 4");
    env.check_losses();
    env.expect_fault_halts("after the second recovery");
    env.clear_fault_halts();
    env.expect_fault_halts("after the clear");
    trade_every_instrument(5_000_000, 300);
    env.check_counters();
  endtask
endclass

// A FAULT_HALT clear while the recovery is open is refused and changes
// nothing. After MASS_DONE the same write clears the bit.
class ldw_test_recover_clear extends ldw_recover_test;
  function new(ldw_env env);
    super.new(env, "recover_clear");
  endfunction

  task body();
    bit     [ 1:0] resp;
    bit     [31:0] generation;
    longint        write_cycle;
    longint        done_cycle;
    int            ack_seen = 0;

    env.sb.keep_log = 1'b1;
    env.write_reg(REG_INT_ENABLE, 32'h7f);
    rest_probes();
    env.settle();
    halt_through_bitmap(probe_id(halted));

    // A large book keeps the recovery busy for a while
    rest_book(20_000, 60);
    env.settle();
    generation = env.model.generation + 1;
    env.send(builder.mass_cancel(8'(halted), SCOPE_INSTRUMENT, 0));
    for (int waited = 0; waited < 20000 && ack_seen == 0; waited++) begin
      @(posedge env.ctrl.clk);
      foreach (env.sb.arrivals[i])
      if (env.sb.arrivals[i].rec_type == REC_MASS_ACK && env.sb.arrivals[i].price == generation)
        ack_seen = 1;
      if (env.loopback) ack_seen = 1;
    end
    if (env.loopback) return;

    // The MASS_ACK shows the filter is open; the write is refused unless the
    // recovery had already ended, in which case the check could not run
    write_cycle = env.ctrl.cycle;
    env.axil.write(REG_FAULT_HALT + 16'(4 * (halted / 32)), 32'(1) << (halted % 32), resp, 4'hf);
    wait_mass_done(generation, done_cycle);
    $display("recover_clear: clear written at cycle %0d, response %0d, MASS_DONE at %0d",
             write_cycle, resp, done_cycle);
    if (done_cycle != 0 && done_cycle <= write_cycle)
      env.error("recover_clear: MASS_DONE came before the clear, so the SLVERR check did not run");
    else if (resp != RESP_SLVERR)
      env.error($sformatf("FAULT_HALT clear during the recovery: resp %0d, expected SLVERR", resp));
    env.settle();
    env.expect_fault_halts("after the refused clear");

    env.clear_fault_halts();
    env.expect_fault_halts("after the clear");
    env.check_losses();
    trade_every_instrument(5_000_000, 300);
    env.check_counters();
  endtask
endclass

// A scope-4 recovery of a full book at the testbench sizes, timed from the
// mass cancel's last beat to MASS_DONE
class ldw_test_recover_cycles extends ldw_shared_test;
  int faulted = 9;
  int levels_per_instrument;
  int orders_per_level = 5;

  function new(ldw_env env);
    super.new(env, "recover_cycles");
  endfunction

  function bit [31:0] level_price(int n);
    return n % 2 == 0 ? 32'(100 - n / 2) : 32'(1200 + n / 2);
  endfunction

  function bit [63:0] order_id(int instrument, int n);
    return 64'(100_000 * (instrument + 1) + n);
  endfunction

  // The bound adds the architecture's rates term by term, with no overlap:
  // the scan at three records every seven cycles, a level delete of 11
  // cycles for each level, two bucket accesses at one in four cycles for each
  // bucket, an order-ID delete at one writing operation in two cycles for
  // each order, the sweep of both ways' rows and the level cleanup of both
  // hash banks and every side row at a read and a write each, and 1,000
  // cycles for the report path
  function longint bound(longint levels, longint buckets, longint orders, longint rows,
                         longint sets, longint instruments);
    return (levels * 7 + 2) / 3 + 11 * levels + 8 * buckets + 2 * orders + 2 * 2 * rows +
        2 * 2 * sets + 2 * 2 * instruments + 1000;
  endfunction

  task body();
    longint accept_cycle;
    longint done_cycle;
    longint limit;
    longint full_size;
    int     resting;

    env.sb.keep_log = 1'b1;
    env.write_reg(REG_INT_ENABLE, 32'h7f);
    levels_per_instrument = int'(env.model.level_count) / int'(env.instr_count);

    // One add on every instrument per batch, so a capacity reject is always
    // the last message modelled on its instrument
    for (int n = 0; n < levels_per_instrument * orders_per_level; n++) begin
      for (int i = 0; i < int'(env.instr_count); i++)
      env.send(builder.add(
               8'(i),
               order_id(
                   i, n
               ),
               n / orders_per_level % 2 == 0 ? SIDE_BUY : SIDE_SELL,
               level_price(
                   n / orders_per_level
               ),
               2,
               16'(1 + n % 8)
               ));
      env.settle();
    end
    resting = env.model.resting_count();
    $display("recover_cycles: %0d levels, %0d resting orders, %0d capacity rejects",
             env.model.levels.num(), resting, env.sb.capacity_rejects);

    // The shared fault: a cancel meets order-ID entry 0 of way 0 damaged
    env.flip(RAM_OID_ENTRY, 0, 0, int'(env.model.oid_rows), 0, 1);
    env.model.expect_oid_fault(faulted);
    env.send(builder.cancel(8'(faulted), order_id(faulted, 0)));
    env.settle();
    env.flip(RAM_OID_ENTRY, 0, 0, int'(env.model.oid_rows), 0, 1, 1'b1);
    env.expect_fault_halts("after the shared fault");
    env.write_reg(REG_ERRLOG_POP, 0);

    recover_all(8'(faulted), accept_cycle, done_cycle);
    limit = bound(
        env.model.level_count,
        env.model.bucket_count,
        resting,
        env.model.oid_rows,
        env.level_sets,
        env.instr_count
    );
    full_size = bound(16384, 16384, 65536, 16384, 4096, 256);
    $display(
        "recover_cycles: %0d cycles from the mass cancel's last beat to MASS_DONE, bound %0d (full size %0d, %0.2f ms at 320 MHz)",
        done_cycle - accept_cycle, limit, full_size, real'(full_size) / 320_000.0);
    if (!env.loopback && (done_cycle == 0 || done_cycle - accept_cycle > limit))
      env.error($sformatf("recovery took %0d cycles, bound %0d", done_cycle - accept_cycle, limit));

    trade_every_instrument(5_000_000, 300);
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_shared_test(string name, ldw_env env);
  ldw_test_shared_hash_two     hash_two;
  ldw_test_shared_oid_row      oid_row;
  ldw_test_shared_delete_queue delete_queue;
  ldw_test_recover_wait        recover_wait;
  ldw_test_recover_clear       recover_clear;
  ldw_test_recover_cycles      recover_cycles;
  case (name)
    "shared_hash_two": begin
      hash_two = new(env);
      return hash_two;
    end
    "shared_oid_row": begin
      oid_row = new(env);
      return oid_row;
    end
    "shared_delete_queue": begin
      delete_queue = new(env);
      return delete_queue;
    end
    "recover_wait": begin
      recover_wait = new(env);
      return recover_wait;
    end
    "recover_clear": begin
      recover_clear = new(env);
      return recover_clear;
    end
    "recover_cycles": begin
      recover_cycles = new(env);
      return recover_cycles;
    end
    default: return null;
  endcase
endfunction
