// Mass cancel and compaction while the bucket store is busy

virtual class ldw_test_purge_load extends ldw_test;
  bit [63:0] next_order_id     = 1;
  bit [63:0] load_ids[int][$];
  int        load_step;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  function bit [63:0] rest(bit [7:0] instrument, bit [7:0] side, int price, int quantity,
                           bit [15:0] participant, bit [15:0] firm = 0, bit [15:0] stp_key = 0);
    bit [63:0] order_id = next_order_id++;
    env.send(builder.add(
             instrument,
             order_id,
             side,
             32'(price),
             32'(quantity),
             participant,
             OT_LIMIT,
             0,
             firm,
             stp_key
             ));
    return order_id;
  endfunction

  function void ioc(bit [7:0] instrument, bit [7:0] side, int price, int quantity,
                    bit [15:0] participant = 48);
    env.send(builder.add(
             instrument, next_order_id++, side, 32'(price), 32'(quantity), participant, OT_IOC));
  endfunction

  task pace(int limit = 24);
    while (env.ingress.pending.size() > limit) @(posedge env.ctrl.clk);
  endtask

  // Traffic on instruments 12 to 15 that keeps the bucket store and the walk
  // busy. Participants 40 to 48 and firms and keys from 30 up lie outside
  // every scope the tests cancel.
  function void load(int count);
    for (int n = 0; n < count; n++) begin
      bit [7:0] instrument = 8'(12 + load_step % 4);
      bit [7:0] side = 8'($urandom_range(1));
      bit [15:0] participant = 16'(40 + $urandom_range(7));
      int roll = $urandom_range(5);
      int position;
      load_step++;

      // Walk several levels of one side
      if (roll == 0) begin
        if (side == SIDE_BUY) ioc(instrument, SIDE_BUY, 506, 10 + $urandom_range(15));
        else ioc(instrument, SIDE_SELL, 489, 10 + $urandom_range(15));
        continue;
      end

      if ((roll == 1 || load_ids[instrument].size() > 48) && load_ids[instrument].size() > 0) begin
        position = $urandom_range(load_ids[instrument].size() - 1);
        env.send(builder.cancel(instrument, load_ids[instrument][position]));
        load_ids[instrument].delete(position);
        continue;
      end

      load_ids[instrument].push_back(rest(
                                     instrument,
                                     side,
                                     side == SIDE_SELL ? 500 + $urandom_range(
                                         5
                                     ) : 490 + $urandom_range(
                                         5
                                     ),
                                     1 + $urandom_range(
                                         3
                                     ),
                                     participant,
                                     16'(30 + participant % 4),
                                     16'(30 + participant % 3)
                                     ));
    end
  endfunction

  function void clear_load();
    for (int i = 12; i < 16; i++) begin
      env.send(builder.mass_cancel(8'(i), SCOPE_INSTRUMENT, 0));
      load_ids[i].delete();
    end
  endfunction

  // Three levels a side, twelve orders each. Participant, firm and STP key
  // change at different rates along a level, so each scope covers another
  // mix of slots in every bucket.
  function void book(bit [7:0] instrument, ref bit [63:0] ids[$], input int load_every = 4);
    for (int j = 0; j < 12; j++) begin
      for (int level = 0; level < 3; level++) begin
        for (int side = 0; side < 2; side++) begin
          ids.push_back(rest(
                        instrument,
                        8'(side),
                        side == SIDE_SELL ? 200 + level : 190 - level,
                        1 + (j + level) % 7,
                        16'(1 + j % 4),
                        16'(10 + (j / 2 + level) % 3),
                        j % 5 == 2 ? 16'(0) : 16'(20 + (j + side) % 3)
                        ));
        end
      end
      if (load_every > 0 && j % load_every == 0) load(2);
    end
  endfunction

  function ldw_msg scoped(bit [7:0] instrument, int scope, int value);
    case (scope)
      SCOPE_PARTICIPANT:
      return builder.mass_cancel(instrument, SCOPE_PARTICIPANT, 16'(1 + value % 4));
      SCOPE_FIRM: return builder.mass_cancel(instrument, SCOPE_FIRM, 16'(10 + value % 3));
      SCOPE_STP_GROUP: return builder.mass_cancel(instrument, SCOPE_STP_GROUP, 16'(20 + value % 3));
      default: return builder.mass_cancel(instrument, SCOPE_INSTRUMENT, 0);
    endcase
  endfunction

  function bit [63:0] pick(bit [63:0] ids[$]);
    return ids[$urandom_range(ids.size()-1)];
  endfunction

  function void busy_streams();
    env.reports.ready.set(60, 4, 60);
    env.deltas.ready.set(70, 4, 60);
    env.ingress.gap_max = 0;
  endfunction
endclass

// Every scope, each sent while books of three instruments are still being
// built and the load instruments walk, then messages that meet the covered
// orders on all three
class ldw_test_purge_load_scopes extends ldw_test_purge_load;
  int rounds = 12;

  function new(ldw_env env);
    super.new(env, "purge_load_scopes");
  endfunction

  task body();
    bit [63:0] ids[3][$];

    busy_streams();
    for (int round = 0; round < rounds; round++) begin
      int scope = round % 4;
      bit [7:0] target = 8'(2 + round % 3);

      for (int t = 0; t < 3; t++) begin
        ids[t].delete();
        book(8'(2 + t), ids[t]);
        pace();
      end

      // Mass cancel right behind the books
      load(3);
      env.send(scoped(target, scope, round));

      // Covered orders met by sweeps, cancels, modifies and new adds
      for (int t = 0; t < 3; t++) begin
        bit [7:0] instrument = 8'(2 + t);
        ioc(instrument, SIDE_BUY, 202, 20 + 4 * t);
        env.send(builder.add(instrument, next_order_id++, SIDE_SELL, 201, 3, 5, OT_LIMIT, 0, 15, 25
                 ));
        load(2);
        for (int n = 0; n < 3; n++) env.send(builder.cancel(instrument, pick(ids[t])));
        env.send(builder.modify(instrument, pick(ids[t]), 199, 2, OT_LIMIT, 0, 5));
        env.send(builder.modify(instrument, pick(ids[t]), 189, 1, OT_LIMIT, 0, 5));
        ioc(instrument, SIDE_SELL, 188, 15 + 3 * t);
        load(2);
        pace();
      end
      load(20);
      env.settle();

      // Empty the three books under load, one filter each
      for (int t = 0; t < 3; t++) begin
        env.send(builder.mass_cancel(8'(2 + t), SCOPE_INSTRUMENT, 0));
        load(4);
      end
      pace();
    end
    clear_load();
    env.settle();
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
  endtask
endclass

// Mass cancels of every scope back to back on one instrument with deep
// levels, so the fifth waits for a filter, with adds at the same levels
// between them
class ldw_test_purge_load_back_to_back extends ldw_test_purge_load;
  int rounds = 8;

  function new(ldw_env env);
    super.new(env, "purge_load_back_to_back");
  endfunction

  // Four levels a side of 20 orders, five buckets each
  function void deep_book(ref bit [63:0] ids[$]);
    for (int j = 0; j < 20; j++) begin
      for (int level = 0; level < 4; level++) begin
        for (int side = 0; side < 2; side++) begin
          ids.push_back(rest(
                        6,
                        8'(side),
                        side == SIDE_SELL ? 300 + level : 290 - level,
                        1 + (j + level) % 5,
                        16'(1 + j % 4),
                        16'(10 + j % 3),
                        16'(20 + (j / 2) % 3)
                        ));
        end
      end
      if (j % 3 == 0) load(2);
    end
  endfunction

  task body();
    bit [63:0] ids[$];

    busy_streams();
    for (int round = 0; round < rounds; round++) begin
      ids.delete();
      deep_book(ids);

      // Odd rounds start from a settled book, even ones from one still arriving
      if (round % 2 == 1) env.settle();
      else pace(8);

      // Five in a row, with messages on the same levels between some of them
      env.send(scoped(6, SCOPE_PARTICIPANT, round));
      env.send(builder.add(
               6, next_order_id++, SIDE_SELL, 301, 2, 16'(1 + round % 4), OT_LIMIT, 0, 11, 21));
      env.send(scoped(6, SCOPE_FIRM, round));
      env.send(scoped(6, SCOPE_STP_GROUP, round + 1));
      env.send(builder.cancel(6, pick(ids)));
      env.send(builder.modify(6, pick(ids), 302, 3, OT_LIMIT, 0, 5));
      env.send(scoped(6, SCOPE_PARTICIPANT, round + 1));
      if (round % 4 != 3) env.send(scoped(6, SCOPE_INSTRUMENT, 0));
      else env.send(scoped(6, SCOPE_PARTICIPANT, round + 2));
      load(6);

      // The same prices again behind the waiting mass cancel, then sweeps
      for (int j = 0; j < 8; j++)
      ids.push_back(
          rest(6, 8'(j % 2), j % 2 ? 300 + j / 2 : 290 - j / 2, 2, 16'(5 + j % 2), 16'(15), 16'(25)
          ));
      ioc(6, SIDE_BUY, 302, 7);
      ioc(6, SIDE_SELL, 288, 60);
      for (int n = 0; n < 4; n++) env.send(builder.cancel(6, pick(ids)));
      load(10);
      pace();
      env.send(scoped(6, SCOPE_INSTRUMENT, 0));
      load(10);
    end
    clear_load();
    env.settle();
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
  endtask
endclass

// A mass cancel that leaves every bucket of three levels partly filled, so
// compaction can merge them, followed at once by cancels, modifies and sweeps
// of the orders that stay. Ballast levels with one order per bucket hold
// most of the store. The first phase runs under load, the second waits for
// the store to go quiet and audits it before the same follow-ups.
class ldw_test_purge_load_merge extends ldw_test_purge_load;
  int ballast_buckets = 28;
  int target_buckets  = 16;

  function new(ldw_env env);
    super.new(env, "purge_load_merge");
  endfunction

  // Sixteen levels on instruments 8 to 11. The first three orders of every
  // bucket are cancelled and the fourth stays, so no later add can take
  // those slots without passing an older order.
  task ballast();
    bit [63:0] ids[4];
    for (int b = 0; b < ballast_buckets; b++) begin
      for (int level = 0; level < 16; level++) begin
        bit [7:0] instrument = 8'(8 + level / 4);
        bit [7:0] side = 8'(level % 2);
        int price = side == SIDE_SELL ? 600 + (level / 2) % 2 : 580 - (level / 2) % 2;
        for (int k = 0; k < 4; k++)
        ids[k] = rest(instrument, side, price, 1 + (b + k) % 4, 16'(50 + k), 50, 0);
        for (int k = 0; k < 3; k++) env.send(builder.cancel(instrument, ids[k]));
        pace(16);
      end
    end
  endtask

  function bit near_capacity();
    return env.model.resting_count() * 10 >= int'(env.model.bucket_count) * 9 ||
        env.model.resting_count() * 2 >= 2 * int'(env.model.oid_rows) * 4 + 8;
  endfunction

  // Near capacity the block may refuse an add, which the model can only undo
  // before the next message on that instrument
  task pace_capacity();
    if (near_capacity()) env.settle();
    else pace(16);
  endtask

  // The same sixteen levels with chains of full buckets and buckets of one
  // order in turn, so no two neighbours fit in one bucket and the store stays
  // below the compaction low-water mark. This rests about 2,300 orders.
  task full_ballast(int buckets);
    bit [63:0] ids[16][4];
    for (int b = 0; b < buckets; b++) begin
      for (int k = 0; k < 4; k++) begin
        for (int level = 0; level < 16; level++) begin
          bit [7:0] side = 8'(level % 2);
          ids[level][k] = rest(
              8'(8 + level / 4),
              side,
              side == SIDE_SELL ? 600 + (level / 2) % 2 : 580 - (level / 2) % 2,
              1 + (b + k) % 4,
              16'(50 + k),
              50,
              0
          );
        end
        pace_capacity();
      end
      if (b % 2 == 0) continue;
      for (int level = 0; level < 16; level++)
      for (int k = 0; k < 3; k++) env.send(builder.cancel(8'(8 + level / 4), ids[level][k]));
      pace_capacity();
    end
    env.settle();
  endtask

  // Sell 400 holds A B A B per bucket, buy 380 A A B B and sell 401 B A A A.
  // A is participant 1 (firm 11, key 21) and B participant 2 (firm 12, key 22).
  function void target_book(ref bit [63:0] kept[3][$], input bit with_load, input int buckets);
    for (int b = 0; b < buckets; b++) begin
      for (int level = 0; level < 3; level++) begin
        for (int k = 0; k < 4; k++) begin
          bit is_b;
          bit [63:0] order_id;
          case (level)
            0: is_b = k % 2 == 1;
            1: is_b = k >= 2;
            default: is_b = k == 0;
          endcase
          order_id = rest(
              5,
              level == 1 ? SIDE_BUY : SIDE_SELL,
              level == 0 ? 400 : level == 1 ? 380 : 401,
              is_b ? 1 + (b + k) % 5 : 1 + (b + k) % 3,
              is_b ? 16'(2) : 16'(1),
              is_b ? 16'(12) : 16'(11),
              is_b ? 16'(22) : 16'(21)
          );
          if (is_b) kept[level].push_back(order_id);
        end
      end
      if (with_load && b % 2 == 0) load(3);
    end
  endfunction

  task target_book_paced(ref bit [63:0] kept[3][$]);
    for (int b = 0; b < target_buckets; b += 2) begin
      bit [63:0] part[3][$];
      target_book(part, 1'b0, 2);
      foreach (part[l]) foreach (part[l][i]) kept[l].push_back(part[l][i]);
      pace_capacity();
    end
    env.settle();
  endtask

  // Follow-ups on the orders that stay, by position along each level
  // Near capacity a requeue could be refused, which the model cannot undo,
  // so only in-place modifies are sent then
  function void follow(ref bit [63:0] kept[3][$], input bit with_load, input bit in_place = 1'b0);
    // Sell 400: cancels, modifies in place and one requeue, then a sweep of about half
    foreach (kept[0][i]) begin
      case (i % 8)
        0: env.send(builder.cancel(5, kept[0][i]));
        3: env.send(builder.modify(5, kept[0][i], 400, 1, OT_LIMIT, 0, 2));
        5: env.send(builder.modify(5, kept[0][i], 400, in_place ? 1 : 9, OT_LIMIT, 0, 2));
        default: ;
      endcase
      if (with_load && i % 6 == 0) load(1);
    end
    ioc(5, SIDE_BUY, 400, 45);

    // Buy 380: the same from the other side
    foreach (kept[1][i]) begin
      case (i % 7)
        1: env.send(builder.cancel(5, kept[1][i]));
        2: env.send(builder.modify(5, kept[1][i], 380, 1, OT_LIMIT, 0, 2));
        4: env.send(builder.modify(5, kept[1][i], in_place ? 380 : 379, 1, OT_LIMIT, 0, 2));
        default: ;
      endcase
      if (with_load && i % 6 == 0) load(1);
    end
    ioc(5, SIDE_SELL, 379, 70);

    // Sell 401: one order left per bucket, a new tail, then a sweep through all of it
    for (int i = 0; i < kept[2].size(); i += 3) env.send(builder.cancel(5, kept[2][i]));
    env.send(builder.add(5, next_order_id++, SIDE_SELL, 401, 4, 3, OT_LIMIT, 0, 13, 23));
    ioc(5, SIDE_BUY, 401, 200);
  endfunction

  task body();
    bit [63:0] kept[3][$];

    env.ingress.gap_max = 0;
    ballast();
    env.settle();
    $display("purge_load_merge: ballast of %0d orders, one per bucket", env.model.resting_count());

    // Under load, with no idle cycle after the mass cancel
    busy_streams();
    target_book(kept, 1'b1, target_buckets);
    load(4);
    env.send(builder.mass_cancel(5, SCOPE_PARTICIPANT, 1));
    follow(kept, 1'b1);
    load(30);
    env.settle();
    env.send(builder.mass_cancel(5, SCOPE_INSTRUMENT, 0));
    clear_load();
    env.settle();

    // On a quiet store, once compaction has had time to finish
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    foreach (kept[l]) kept[l].delete();
    target_book(kept, 1'b0, target_buckets);
    env.settle();
    env.send(builder.mass_cancel(5, SCOPE_FIRM, 11));
    env.settle();
    env.wait_cycles(20000);
    $display("purge_load_merge: %0d chain buckets before compaction if nothing merged",
             ballast_buckets * 16 + 3 * target_buckets);
    audit_storage(env);
    follow(kept, 1'b0);
    env.settle();
    env.send(builder.mass_cancel(5, SCOPE_INSTRUMENT, 0));
    for (int i = 8; i < 12; i++) env.send(builder.mass_cancel(8'(i), SCOPE_INSTRUMENT, 0));
    env.settle();

    // Below the low-water mark, follow-ups at once and then after a quiet spell
    full_ballast(58);
    $display("purge_load_merge: full ballast of %0d orders", env.model.resting_count());
    for (int phase = 0; phase < 2; phase++) begin
      foreach (kept[l]) kept[l].delete();
      target_book_paced(kept);
      env.send(builder.mass_cancel(5, phase ? SCOPE_STP_GROUP : SCOPE_PARTICIPANT, phase ? 21 : 1));
      if (phase == 1) begin
        env.settle();
        env.wait_cycles(20000);
        $display("purge_load_merge: %0d chain buckets if nothing merged",
                 58 * 16 + 3 * target_buckets);
        audit_storage(env);
      end
      follow(kept, 1'b0, 1'b1);
      env.settle();
      env.send(builder.mass_cancel(5, SCOPE_INSTRUMENT, 0));
      env.settle();
    end
    for (int i = 8; i < 12; i++) env.send(builder.mass_cancel(8'(i), SCOPE_INSTRUMENT, 0));
    env.settle();
    env.expect_reg(REG_LOST_ORDERS, 0, "LOST_ORDERS");
    env.expect_reg(REG_LOST_BUCKETS, 0, "LOST_BUCKETS");
    env.check_counters();
  endtask
endclass

// Mass cancels that race an epoch commit. The commit changes the state and
// scope of the instrument being cancelled and the default policy of the
// participants whose orders rest there, and lands at a different point of
// the burst in every round. Epochs are tracked, so the adds behind the mass
// cancel are predicted under the epoch the block gives them.
class ldw_test_purge_load_commit extends ldw_test_purge_load;
  int rounds = 16;

  function new(ldw_env env);
    super.new(env, "purge_load_commit");
  endfunction

  task write_tables(int round, bit [7:0] target);
    case (round % 4)
      0: env.write_instrument(target, STATE_OPEN, SCOPE_FIRM);
      1: env.write_instrument(target, STATE_HALTED, SCOPE_PARTICIPANT);
      2: env.write_instrument(target, STATE_OPEN, SCOPE_STP_GROUP);
      default: env.write_instrument(target, STATE_OPEN, SCOPE_PARTICIPANT);
    endcase
    env.write_participant(1 + round % 4, 1'b1, 3'(1 + round % 5));
  endtask

  task body();
    bit [63:0] ids       [$];
    int        latency;
    int        worst = 0;

    busy_streams();
    for (int round = 0; round < rounds; round++) begin
      bit [7:0] target = 8'(2 + round % 2);
      ids.delete();
      book(target, ids, 6);
      env.settle();
      write_tables(round, target);

      fork
        begin
          load(2);
          env.send(scoped(target, round % 4, round / 4));
          ioc(target, SIDE_BUY, 202, 12, 16'(1 + (round + 1) % 4));
          env.send(builder.add(
                   target,
                   next_order_id++,
                   SIDE_SELL,
                   189,
                   6,
                   16'(1 + (round + 2) % 4),
                   OT_LIMIT,
                   0,
                   16'(10 + round % 3),
                   16'(20 + round % 3)
                   ));
          env.send(builder.cancel(target, pick(ids)));
          env.send(builder.modify(target, pick(ids), 198, 4, OT_LIMIT, 0, 16'(1 + round % 4)));
          load(3);
          env.send(builder.add(
                   target,
                   next_order_id++,
                   SIDE_BUY,
                   201,
                   9,
                   16'(1 + round % 4),
                   OT_LIMIT,
                   0,
                   16'(10 + round % 3),
                   16'(20 + round % 3)
                   ));
          ioc(target, SIDE_SELL, 188, 30, 16'(1 + (round + 3) % 4));
          load(2);
        end
        begin
          env.wait_cycles(3 * (round % 8));
          env.commit(latency);
          if (latency > worst) worst = latency;
        end
      join
      env.settle();
      env.send(builder.mass_cancel(target, SCOPE_INSTRUMENT, 0));
      load(6);
      env.settle();
    end
    if (worst > 64) env.error($sformatf("commit latency %0d cycles is above 64", worst));
    clear_load();
    env.settle();
    env.wait_cycles(env.lag + 2);
    env.expect_reg(REG_EPOCH, 32'(env.model.epoch), "EPOCH");
    env.check_counters();
    $display("purge_load_commit: %0d messages on changed tables ran before a commit and %0d after",
             env.decided_old, env.decided_new);
  endtask
endclass

// Random traffic over deep levels with a high share of mass cancels of every
// scope, bursts of them on one instrument, cancels and modifies of orders that
// may already be covered, and report stalls that hold the removal back
class ldw_test_purge_load_random extends ldw_test_purge_load;
  int        messages        = 3000;
  bit [63:0] issued[int][$];

  function new(ldw_env env);
    super.new(env, "purge_load_random");
  endfunction

  function int price_of(int instrument, bit [7:0] side, int offset);
    return side == SIDE_SELL ? 1000 + offset : 995 - offset;
  endfunction

  function void random_message();
    bit [7:0] instrument = 8'($urandom_range(11));
    bit [7:0] side = 8'($urandom_range(1));
    int       participant = 1 + $urandom_range(7);
    int       roll = $urandom_range(99);
    int       crowded = env.model.resting_count() > 600;

    if (crowded && roll < 10) begin
      env.send(builder.mass_cancel(instrument, SCOPE_INSTRUMENT, 0));
      return;
    end

    // Cancels and modifies by order ID, covered or not
    if (roll >= 55 && roll < 80 && issued[instrument].size() > 0) begin
      bit [63:0] order_id = pick(issued[instrument]);
      case ($urandom_range(
          3
      ))
        0, 1: env.send(builder.cancel(instrument, order_id));
        2:
        env.send(builder.modify(
                 instrument,
                 order_id,
                 32'(price_of(
                     instrument, side, $urandom_range(3)
                 )),
                 32'(1 + $urandom_range(
                     4
                 )),
                 OT_LIMIT,
                 0,
                 16'(participant)
                 ));
        default:
        env.send(builder.modify(
                 instrument,
                 order_id,
                 32'(995 + $urandom_range(
                     5
                 )),
                 32'(1 + $urandom_range(
                     9
                 )),
                 $urandom_range(
                     1
                 ) ? OT_LIMIT : OT_POST_ONLY,
                 8'($urandom_range(
                     5
                 )),
                 16'(participant)
                 ));
      endcase
      return;
    end

    // Crossing adds that walk two or three levels
    if (roll >= 45 && roll < 55) begin
      env.send(builder.add(
               instrument,
               next_order_id++,
               side,
               32'(side == SIDE_BUY ? 1002 + $urandom_range(
                   2
               ) : 993 - $urandom_range(
                   2
               )),
               32'(5 + $urandom_range(
                   30
               )),
               16'(participant),
               $urandom_range(
                   2
               ) == 0 ? OT_LIMIT : OT_IOC,
               8'($urandom_range(
                   5
               )),
               16'(10 + participant % 4),
               16'(20 + participant % 3)
               ));
      return;
    end

    // Mass cancels, now and then several on one instrument in a row
    if (roll >= 92 && roll < 98) begin
      env.send(scoped(instrument, $urandom_range(3), $urandom_range(11)));
      return;
    end
    if (roll >= 98) begin
      repeat (3 + $urandom_range(
          2
      ))
      env.send(scoped(instrument, $urandom_range(3), $urandom_range(11)));
      return;
    end

    // Resting adds on four prices a side
    issued[instrument].push_back(rest(
                                 instrument,
                                 side,
                                 price_of(
                                     instrument, side, $urandom_range(3)
                                 ),
                                 1 + $urandom_range(
                                     7
                                 ),
                                 16'(participant),
                                 16'(10 + participant % 4),
                                 participant % 4 == 0 ? 16'(0) : 16'(20 + participant % 3)
                                 ));
    if (issued[instrument].size() > 80) void'(issued[instrument].pop_front());
  endfunction

  task body();
    // Report stalls of up to 100 cycles at 35% ready hold a message's first
    // record back for longer than the usual wait
    env.epoch_timeout = 40000;
    for (int n = 0; n < messages; n++) begin
      if (n % 400 == 0) begin
        case ($urandom_range(
            2
        ))
          0: begin
            env.reports.ready.set(100);
            env.deltas.ready.set(100);
          end
          1: begin
            env.reports.ready.set(60, 2, 300);
            env.deltas.ready.set(70, 2, 200);
          end
          default: begin
            env.reports.ready.set(35, 1, 100);
            env.deltas.ready.set(50);
          end
        endcase
      end
      random_message();
      if (n % 5 == 0) load(1);
      pace(16);
    end
    for (int i = 0; i < 12; i++) env.send(builder.mass_cancel(8'(i), SCOPE_INSTRUMENT, 0));
    clear_load();
    env.settle();
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_purge_load_test(string name, ldw_env env);
  ldw_test_purge_load_scopes       scopes;
  ldw_test_purge_load_back_to_back back_to_back;
  ldw_test_purge_load_merge        merge;
  ldw_test_purge_load_commit       commit;
  ldw_test_purge_load_random       random_load;
  case (name)
    "purge_load_scopes": begin
      scopes = new(env);
      return scopes;
    end
    "purge_load_back_to_back": begin
      back_to_back = new(env);
      return back_to_back;
    end
    "purge_load_merge": begin
      merge = new(env);
      return merge;
    end
    "purge_load_commit": begin
      commit = new(env);
      return commit;
    end
    "purge_load_random": begin
      random_load = new(env);
      void'($value$plusargs("messages=%d", random_load.messages));
      return random_load;
    end
    default: return null;
  endcase
endfunction
