// Levels emptied and filled again while other instruments walk and purge

// One planned message. It is built only when it is sent, so sequence numbers
// follow the order in which the instruments' plans are interleaved.
class ldw_free_step;
  bit [ 7:0] msg_type;
  bit [ 7:0] instrument;
  bit [63:0] order_id;
  bit [ 7:0] side;
  bit [31:0] price;
  bit [31:0] quantity;
  bit [15:0] participant;
  bit [ 7:0] order_type;
  bit [15:0] firm;
  bit [15:0] stp_key;
  bit [ 7:0] scope;
  bit [15:0] value;
endclass

// A walk or a mass cancel that may hold the bucket store. It counts as in
// flight from the cycle it was taken until its last record leaves the block.
class ldw_free_load;
  int             instrument;
  longint         accept_cycle;
  bit             is_purge;
  bit     [ 63:0] generation;
  bit     [143:0] last_record;
  longint         end_cycle     = -1;
endclass

virtual class ldw_test_free_order extends ldw_test;
  localparam int RoleIdle = 0;
  localparam int RoleWalk = 1;
  localparam int RolePurge = 2;
  localparam int RoleChurn = 3;

  localparam int WalkLevels = 5;
  localparam int RefillLimit = 450;
  localparam int MinimumReused = 100;

  bit           [63:0] next_order_id                          = 1;
  ldw_free_step        plan               [16]           [$];
  int                  role               [16];
  bit           [ 7:0] walk_side          [16];
  bit           [ 7:0] filler                                 = 8'd15;

  // Counts
  int                  emptied;
  int                  emptied_busy;
  int                  reused_busy;
  int                  lone_requeues;
  int                  lone_requeues_busy;
  int                  purge_emptied;
  int                  purge_emptied_busy;
  int                  purge_reused_busy;
  int                  walks;
  int                  purges;
  int                  outcomes;
  int                  last_index                             = -1;

  // Levels emptied under load, waiting to be used again: 1 when a message
  // emptied the level, 2 when a mass cancel did
  int                  waiting_reuse[bit        [ 40:0]];
  ldw_free_load        loads              [ $];

  // Records from the port, by instrument, type and order IDs
  longint              record_seen[bit          [143:0]];
  longint              done_seen[bit            [ 63:0]];
  longint              tapped_cycle                           = -1;

  // Held streams keep the first record of a message back for longer than
  // the model's usual wait for its epoch
  function new(ldw_env env, string name);
    super.new(env, name);
    env.epoch_timeout = 40000;
  endfunction

  // Planning

  function ldw_free_step step(bit [7:0] msg_type, bit [7:0] instrument);
    ldw_free_step s = new();
    s.msg_type   = msg_type;
    s.instrument = instrument;
    s.order_type = OT_LIMIT;
    plan[instrument].push_back(s);
    return s;
  endfunction

  function bit [63:0] add(bit [7:0] instrument, bit [7:0] side, int price, int quantity,
                          bit [15:0] participant, bit [7:0] order_type = OT_LIMIT,
                          bit [15:0] firm = 0, bit [15:0] stp_key = 0);
    ldw_free_step s = step(MSG_ADD, instrument);
    s.order_id    = next_order_id++;
    s.side        = side;
    s.price       = 32'(price);
    s.quantity    = 32'(quantity);
    s.participant = participant;
    s.order_type  = order_type;
    s.firm        = firm;
    s.stp_key     = stp_key;
    return s.order_id;
  endfunction

  function void cancel(bit [7:0] instrument, bit [63:0] order_id);
    ldw_free_step s = step(MSG_CANCEL, instrument);
    s.order_id = order_id;
  endfunction

  function void modify(bit [7:0] instrument, bit [63:0] order_id, int price, int quantity,
                       bit [15:0] participant);
    ldw_free_step s = step(MSG_MODIFY, instrument);
    s.order_id    = order_id;
    s.price       = 32'(price);
    s.quantity    = 32'(quantity);
    s.participant = participant;
  endfunction

  function void mass_cancel(bit [7:0] instrument, int scope, int value);
    ldw_free_step s = step(MSG_MASS_CANCEL, instrument);
    s.scope = 8'(scope);
    s.value = 16'(value);
  endfunction

  function void send_step(ldw_free_step s);
    case (s.msg_type)
      MSG_ADD:
      env.send(builder.add(
               s.instrument,
               s.order_id,
               s.side,
               s.price,
               s.quantity,
               s.participant,
               s.order_type,
               0,
               s.firm,
               s.stp_key
               ));
      MSG_CANCEL: env.send(builder.cancel(s.instrument, s.order_id));
      MSG_MODIFY:
      env.send(builder.modify(
               s.instrument, s.order_id, s.price, s.quantity, OT_LIMIT, 0, s.participant));
      default: env.send(builder.mass_cancel(s.instrument, s.scope, s.value));
    endcase
  endfunction

  function int between(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function void shuffle(ref bit [63:0] ids[$]);
    for (int i = ids.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      bit [63:0] held = ids[i];
      ids[i] = ids[j];
      ids[j] = held;
    end
  endfunction

  function int model_total(bit [7:0] instrument, bit [7:0] side, int price);
    bit [40:0] k = level_key(instrument, side[0], 32'(price));
    if (!env.model.levels.exists(k)) return 0;
    return int'(env.model.levels[k].total());
  endfunction

  function int model_count(bit [7:0] instrument, bit [7:0] side, int price);
    bit [40:0] k = level_key(instrument, side[0], 32'(price));
    if (!env.model.levels.exists(k)) return 0;
    return env.model.levels[k].orders.size();
  endfunction

  // Walk instruments: deep levels on one side, refilled from the model's
  // view of the book and then walked two to five levels deep. The model runs
  // a few messages behind, so the walk size is only close to the levels'
  // totals. Resting orders come from participants 1 to 8 and aggressors
  // from 40 to 47, so no walk meets an own order.
  function void plan_walk(bit [7:0] instrument);
    bit [ 7:0] side = walk_side[instrument];
    bit [ 7:0] other = side == SIDE_SELL ? SIDE_BUY : SIDE_SELL;
    int        prices                                           [WalkLevels];
    int        totals                                           [WalkLevels];
    int        depth;
    int        levels;
    int        quantity = 0;
    int        kind = between(0, 2);
    bit [15:0] participant;
    bit [40:0] hole;
    bit [63:0] aggressor;
    walk_side[instrument] = other;

    foreach (prices[l]) prices[l] = side == SIDE_SELL ? 600 + l : 590 - l;

    // Refill
    foreach (prices[l]) begin
      totals[l] = model_total(instrument, side, prices[l]);
      depth = between(6, 18);
      for (int n = model_count(instrument, side, prices[l]); n < depth; n++) begin
        int size = between(1, 3);
        if (env.model.resting_count() > RefillLimit) break;
        void'(add(instrument, side, prices[l], size, 16'(1 + n % 8), OT_LIMIT, 16'(1 + n % 3)));
        totals[l] += size;
      end
    end

    // A hole in a deeper level
    hole = level_key(instrument, side[0], 32'(prices[2]));
    if (between(0, 1) == 1 && env.model.levels.exists(hole)) begin
      ldw_level level = env.model.levels[hole];
      cancel(instrument, level.orders[between(0, level.orders.size()-1)].order_id);
    end

    // Walk, then cancel a remainder that rests where the last level was
    levels = between(2, WalkLevels);
    for (int l = 0; l < levels; l++) quantity += totals[l];
    participant = 16'(between(40, 47));
    if (quantity == 0) kind = 0;
    case (kind)
      0:
      void'(add(
          instrument, other, prices[levels-1], quantity + between(1, 6), participant, OT_IOC, 40
      ));
      1: begin
        aggressor = add(instrument, other, prices[levels-1], quantity + between(1, 6), participant,
                        OT_LIMIT, 40);
        cancel(instrument, aggressor);
      end
      default:
      void'(add(
          instrument,
          other,
          prices[levels-1],
          quantity > 3 ? quantity - 2 : 1,
          participant,
          OT_LIMIT,
          40
      ));
    endcase
  endfunction

  // Purge instruments: a book of three levels a side from participants 1 to
  // 4, a mass cancel of one scope, messages on the same levels behind it and
  // a mass cancel of the instrument
  function void plan_purge(bit [7:0] instrument);
    bit [63:0] ids                   [$];
    int        rows = between(6, 12);
    int        scope = between(0, 3);

    for (int j = 0; j < rows; j++) begin
      for (int level = 0; level < 3; level++) begin
        for (int side = 0; side < 2; side++) begin
          ids.push_back(add(
                        instrument,
                        8'(side),
                        side == SIDE_SELL ? 610 + level : 580 - level,
                        1 + (j + level) % 5,
                        16'(1 + j % 4),
                        OT_LIMIT,
                        16'(10 + (j / 2 + level) % 3),
                        j % 5 == 2 ? 16'(0) : 16'(20 + (j + side) % 3)
                        ));
        end
      end
    end

    case (scope)
      SCOPE_PARTICIPANT: mass_cancel(instrument, scope, between(1, 4));
      SCOPE_FIRM: mass_cancel(instrument, scope, between(10, 12));
      SCOPE_STP_GROUP: mass_cancel(instrument, scope, between(20, 22));
      default: mass_cancel(instrument, scope, 0);
    endcase

    // Same levels again, covered orders met by a sweep, a cancel and a modify
    for (int level = 0; level < 3; level++) begin
      void'(add(instrument, SIDE_SELL, 610 + level, 2, 5, OT_LIMIT, 15, 25));
      void'(add(instrument, SIDE_BUY, 580 - level, 2, 6, OT_LIMIT, 15, 25));
    end
    void'(add(instrument, SIDE_BUY, 611, between(8, 18), 45, OT_IOC, 40));
    cancel(instrument, ids[between(0, ids.size()-1)]);
    modify(instrument, ids[between(0, ids.size()-1)], between(605, 606), 3, 7);
    void'(add(instrument, SIDE_SELL, 579, between(6, 12), 46, OT_IOC, 40));
    mass_cancel(instrument, SCOPE_INSTRUMENT, 0);
  endfunction

  // Churn instruments: short episodes that start and end on an empty book and
  // empty levels over and over, each refilled at the same price at once
  function void plan_churn(bit [7:0] instrument);
    bit [ 7:0] side = 8'(between(0, 1));
    bit [ 7:0] other = side == SIDE_SELL ? SIDE_BUY : SIDE_SELL;
    int        price = between(594, 596);
    int        step = between(1, 2);
    int        away = side == SIDE_SELL ? price + step : price - step;
    int        toward = side == SIDE_SELL ? price - 2 : price + 2;
    int        deepest = side == SIDE_SELL ? price - 3 : price + 3;
    int        episode = between(0, 5);
    int        count = between(1, 5);
    bit [63:0] ids                                                    [$];
    bit [63:0] moved                                                  [$];
    int        total = 0;

    case (episode)
      // Cancel the whole level, add at the price again, cancel again
      0: begin
        repeat (between(1, 6)) ids.push_back(add(instrument, side, price, 2, 28));
        shuffle(ids);
        foreach (ids[i]) cancel(instrument, ids[i]);
        ids.delete();
        repeat (between(1, 4)) ids.push_back(add(instrument, side, price, 3, 29));
        shuffle(ids);
        foreach (ids[i]) cancel(instrument, ids[i]);
      end

      // Move every order of the level away and back
      1: begin
        repeat (between(1, 3)) ids.push_back(add(instrument, side, price, 2, 28));
        foreach (ids[i]) modify(instrument, ids[i], away, 2, 28);
        moved.push_back(add(instrument, side, price, 1, 29));
        foreach (ids[i]) modify(instrument, ids[i], price, 3, 28);
        foreach (ids[i]) cancel(instrument, ids[i]);
        cancel(instrument, moved[0]);
      end

      // A lone order requeued at its own price, then moved off and back
      2: begin
        ids.push_back(add(instrument, side, price, 3, 28));
        modify(instrument, ids[0], price, 5, 28);
        modify(instrument, ids[0], price, 2, 28);
        modify(instrument, ids[0], away, 2, 28);
        modify(instrument, ids[0], price, 4, 28);
        cancel(instrument, ids[0]);
      end

      // Every aggressor takes the whole level and rests on the other side at
      // the same price, so each message frees one level and creates another
      3: begin
        bit [ 7:0] resting_side = side;
        bit [63:0] last_id;
        int        rounds = between(2, 6);
        repeat (count) begin
          int size = between(1, 4);
          last_id = add(instrument, side, price, size, 30);
          total += size;
        end
        for (int round = 0; round < rounds; round++) begin
          int rest = between(1, 4);
          resting_side = resting_side == SIDE_SELL ? SIDE_BUY : SIDE_SELL;
          last_id = add(instrument, resting_side, price, total + rest, 16'(20 + round % 8));
          total = rest;
        end
        cancel(instrument, last_id);
      end

      // A modify moves the only order of one level onto the other side's
      // level, takes all of it and rests the remainder there
      4: begin
        ids.push_back(add(instrument, side, price, 2, 32));
        repeat (count) begin
          int size = between(1, 4);
          void'(add(instrument, other, toward, size, 33));
          total += size;
        end
        modify(instrument, ids[0], toward, total + between(1, 4), 32);
        cancel(instrument, ids[0]);
      end

      // A walk through three small levels that rests where the last one was,
      // then the same price taken back from the other side
      default: begin
        for (int level = 1; level <= 3; level++) begin
          repeat (1 + (count + level) % 6) begin
            int size = between(1, 3);
            void'(add(
                instrument,
                other,
                side == SIDE_SELL ? price - level : price + level,
                size,
                16'(33 + level)
            ));
            total += size;
          end
        end
        ids.push_back(add(instrument, side, deepest, total + between(2, 5), 37));
        ids.push_back(add(instrument, other, deepest, between(6, 9), 38));
        cancel(instrument, ids[1]);
      end
    endcase
  endfunction

  function void plan_next(bit [7:0] instrument);
    case (role[instrument])
      RoleWalk:  plan_walk(instrument);
      RolePurge: plan_purge(instrument);
      RoleChurn: plan_churn(instrument);
      default:   ;
    endcase
  endfunction

  // Roles turn by `shift` instruments, leaving the filler out. A walk
  // instrument that takes another role is cleared by a mass cancel first,
  // because its deep levels lie across the prices of the other roles.
  function void assign_roles(int shift);
    for (int i = 0; i < 15; i++) begin
      int slot = (i + shift) % 15;
      int next = slot < 3 ? RoleWalk : slot < 7 ? RolePurge : RoleChurn;
      if (role[i] == RoleWalk && next != RoleWalk) mass_cancel(8'(i), SCOPE_INSTRUMENT, 0);
      role[i] = next;
    end
    role[filler] = RoleIdle;
  endfunction

  task pace(int limit = 16);
    while (env.ingress.pending.size() > limit) @(posedge env.ctrl.clk);
  endtask

  // Interleaved traffic. An instrument whose role changed finishes the plan it
  // has before it starts on the new one.
  task traffic(int messages);
    int candidates[$];
    for (int n = 0; n < messages; n++) begin
      int instrument;
      candidates.delete();
      for (int i = 0; i < 16; i++) begin
        if (role[i] == RoleIdle && plan[i].size() == 0) continue;
        candidates.push_back(i);

        // Walk instruments are drawn twice as often, because most messages of
        // a walk episode only refill its levels
        if (role[i] == RoleWalk) candidates.push_back(i);
      end
      instrument = candidates[between(0, candidates.size()-1)];
      if (plan[instrument].size() == 0) plan_next(8'(instrument));
      if (plan[instrument].size() == 0) continue;
      send_step(plan[instrument].pop_front());
      pace();
    end
  endtask

  // Sends what is left of every plan, interleaved
  task finish_plans();
    int candidates[$];
    do begin
      candidates.delete();
      for (int i = 0; i < 16; i++) if (plan[i].size() > 0) candidates.push_back(i);
      if (candidates.size() > 0) begin
        int instrument = candidates[between(0, candidates.size()-1)];
        send_step(plan[instrument].pop_front());
        pace();
      end
    end while (candidates.size() > 0);
  endtask

  // Every bucket is handed out once, so a freed chain is the next to be
  // allocated and a late write to it lands in a live level. Each round rests
  // 896 orders in 224 buckets, which stays below the capacity thresholds.
  task use_every_bucket();
    int rounds = (int'(env.model.bucket_count) + 223) / 224;
    for (int round = 0; round < rounds; round++) begin
      for (int level = 0; level < 14; level++) begin
        for (int n = 0; n < 64; n++) begin
          env.send(
              builder.add(
              filler, next_order_id++, SIDE_BUY, 32'(200 + level), 32'(1 + n % 5), 16'(1 + n % 4)));
          pace();
        end
      end
      env.settle();
      env.send(builder.mass_cancel(filler, SCOPE_INSTRUMENT, 0));
      env.settle();
    end
  endtask

  // Counting from the model and the report port

  function bit [143:0] record_key(ldw_record r);
    return {r.instrument, r.rec_type, r.order_id, r.other};
  endfunction

  task tap();
    forever begin
      longint newest = tapped_cycle;
      @(posedge env.ctrl.clk);
      foreach (env.seen_records[i]) begin
        ldw_record r = env.seen_records[i];
        if (r.seen_cycle <= tapped_cycle) continue;
        if (r.rec_type == REC_MASS_DONE) done_seen[r.other] = r.seen_cycle;
        else record_seen[record_key(r)] = r.seen_cycle;
        if (r.seen_cycle > newest) newest = r.seen_cycle;
      end
      tapped_cycle = newest;
    end
  endtask

  function bit busy_elsewhere(int instrument, longint at);
    bit busy = 1'b0;
    for (int i = loads.size() - 1; i >= 0; i--) begin
      ldw_free_load load = loads[i];
      if (load.end_cycle < 0) begin
        if (load.is_purge && done_seen.exists(load.generation))
          load.end_cycle = done_seen[load.generation];
        if (!load.is_purge && record_seen.exists(load.last_record))
          load.end_cycle = record_seen[load.last_record];
      end

      // Ended loads never count again, because messages are modelled in order
      if (load.end_cycle >= 0 && load.end_cycle < at) begin
        loads.delete(i);
        continue;
      end
      if (load.instrument != instrument && load.accept_cycle <= at) busy = 1'b1;
    end
    return busy;
  endfunction

  function void take(ldw_outcome o);
    bit     [31:0] prices                  [bit [31:0]];
    int            trades = 0;
    bit            busy;
    bit            requeued = 1'b0;
    bit     [40:0] purge_levels            [bit [40:0]];
    longint        at = o.msg.accept_cycle;

    busy = busy_elsewhere(o.instrument, at);

    foreach (o.records[i]) begin
      if (o.records[i].rec_type == REC_TRADE || o.records[i].rec_type == REC_STP) begin
        trades++;
        prices[o.records[i].price] = o.records[i].price;
      end
      if (o.records[i].rec_type == REC_ACK_MODIFY && o.records[i].code == MOD_REQUEUED)
        requeued = 1'b1;
    end

    // Levels emptied and filled by the message
    foreach (o.deltas[i]) begin
      bit [40:0] k = o.deltas[i].key();
      if (o.deltas[i].count == 0) begin
        emptied++;
        if (busy) begin
          emptied_busy++;
          waiting_reuse[k] = 1;
        end
      end else if (waiting_reuse.exists(k)) begin
        if (busy && waiting_reuse[k] == 1) reused_busy++;
        if (busy && waiting_reuse[k] == 2) purge_reused_busy++;
        waiting_reuse.delete(k);
      end
    end

    // A requeued lone order leaves its level and enters it again
    if (o.msg.msg_type == MSG_MODIFY && requeued && trades == 0 && o.deltas.size() == 1 &&
        o.deltas[0].count == 1 && o.deltas[0].price == o.msg.price) begin
      lone_requeues++;
      if (busy) lone_requeues_busy++;
    end

    // Levels emptied by a mass cancel
    foreach (o.covered[i]) begin
      bit [40:0] k = o.covered[i].level;
      if (!env.model.levels.exists(k)) purge_levels[k] = k;
    end
    foreach (purge_levels[k]) begin
      purge_emptied++;
      if (busy) begin
        purge_emptied_busy++;
        waiting_reuse[k] = 2;
      end
    end

    // Loads for the other instruments
    if (o.records.size() > 0 && (prices.num() >= 2 || trades >= 4)) begin
      ldw_free_load load = new();
      load.instrument   = o.instrument;
      load.accept_cycle = at;
      load.last_record  = record_key(o.records[o.records.size()-1]);
      loads.push_back(load);
      walks++;
    end
    if (o.msg.msg_type == MSG_MASS_CANCEL && o.mass_cancels.size() > 0 && o.mass_done.size() > 0)
    begin
      ldw_free_load load = new();
      load.instrument   = o.instrument;
      load.accept_cycle = at;
      load.is_purge     = 1'b1;
      load.generation   = o.mass_done[0].other;
      loads.push_back(load);
      purges++;
    end
  endfunction

  // The model may take several messages in one cycle after waiting for an
  // epoch, so its outcomes are queued by the environment
  task watch_outcomes();
    ldw_outcome last;
    env.keep_outcomes = 1'b1;
    forever begin
      @(posedge env.ctrl.clk);
      while (env.outcomes.size() > 0) begin
        last = env.outcomes.pop_front();
        if (last_index >= 0 && last.index != last_index + 1)
          env.error(
              $sformatf(
              "message #%0d modelled after #%0d, so the counts miss some", last.index, last_index));
        last_index = last.index;
        outcomes++;
        take(last);
      end
    end
  endtask

  function void report_counts();
    $display("%s: %0d walks and %0d mass cancels with covered orders", name, walks, purges);
    $display(
        "%s: %0d levels emptied by messages, %0d under load, %0d of these used again under load",
        name, emptied, emptied_busy, reused_busy);
    $display(
        "%s: %0d levels emptied by mass cancels, %0d under load, %0d of these used again under load",
        name, purge_emptied, purge_emptied_busy, purge_reused_busy);
    $display("%s: %0d lone orders requeued at their own price, %0d under load", name,
             lone_requeues, lone_requeues_busy);
    if (outcomes != env.next_index)
      env.error($sformatf("%0d messages taken but %0d outcomes counted", env.next_index, outcomes));
    if (reused_busy < MinimumReused)
      env.error($sformatf(
                "only %0d levels emptied and used again under load, fewer than %0d",
                reused_busy,
                MinimumReused
                ));
  endfunction

  // Audit with the books standing, then empty every instrument so that the
  // final audit sees every bucket free
  task finish_checks();
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    finish_plans();
    env.settle();
    env.wait_cycles(2 * env.lag);
    env.settle();
    audit_storage(env);
    for (int i = 0; i < 16; i++) env.send(builder.mass_cancel(8'(i), SCOPE_INSTRUMENT, 0));
    env.settle();
    env.wait_cycles(2 * env.lag);
    env.settle();
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.expect_reg(REG_LOST_BUCKETS, 0, "LOST_BUCKETS");
    env.expect_reg(REG_LOST_ORDERS, 0, "LOST_ORDERS");
    env.check_counters();
    report_counts();
  endtask

  task start_watching();
    fork
      tap();
      watch_outcomes();
    join_none
  endtask
endclass

// Phases of 600 messages under three ready patterns in turn, with every
// bucket handed out first
class ldw_test_free_order_steady extends ldw_test_free_order;
  int messages = 6000;

  function new(ldw_env env);
    super.new(env, "free_order_steady");
  endfunction

  task body();
    start_watching();
    env.ingress.gap_max = 0;
    use_every_bucket();
    assign_roles(0);
    for (int phase = 0; phase * 600 < messages; phase++) begin
      case (phase % 3)
        0: begin
          env.reports.ready.set(100);
          env.deltas.ready.set(100);
        end
        1: begin
          env.reports.ready.set(60, 4, 60);
          env.deltas.ready.set(70, 4, 60);
        end
        default: begin
          env.reports.ready.set(35, 2, 120);
          env.deltas.ready.set(50, 2, 80);
        end
      endcase
      if (phase % 4 == 3) assign_roles(phase);
      traffic(600);
    end
    finish_checks();
  endtask
endclass

// Report and delta streams held for thousands of cycles while the traffic
// goes on, as in long_backpressure, then released a little at a time
class ldw_test_free_order_held extends ldw_test_free_order;
  int rounds = 6;

  function new(ldw_env env);
    super.new(env, "free_order_held");
  endfunction

  task hold(int round);
    bit held_reports = round % 3 != 1;
    bit held_deltas = round % 3 != 0;
    if (held_reports) env.reports.ready.set(0);
    if (held_deltas) env.deltas.ready.set(0);
    env.wait_cycles(between(1500, 3000));
    if (held_reports) env.reports.ready.set(5, 20, 400);
    if (held_deltas) env.deltas.ready.set(5, 20, 400);
    env.wait_cycles(1500);
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
  endtask

  task body();
    start_watching();
    env.ingress.gap_max = 0;
    use_every_bucket();
    for (int round = 0; round < rounds; round++) begin
      assign_roles(round * 4);
      fork
        hold(round);
        traffic(900);
      join
    end
    finish_checks();
  endtask
endclass

// Roles move every phase, and each phase draws its own ready patterns, with a
// hold now and then. The buckets are not handed out first, so the early
// phases allocate above the high-water count.
class ldw_test_free_order_random extends ldw_test_free_order;
  int messages = 6000;

  function new(ldw_env env);
    super.new(env, "free_order_random");
  endfunction

  task streams();
    if (between(0, 4) == 0) begin
      env.reports.ready.set(between(0, 1) * 100);
      env.deltas.ready.set(between(0, 1) * 100);
      env.wait_cycles(between(500, 2500));
    end
    env.reports.ready.set(between(20, 100), between(0, 5), between(0, 300));
    env.deltas.ready.set(between(20, 100), between(0, 5), between(0, 300));
  endtask

  task body();
    start_watching();
    env.ingress.gap_max = 0;
    for (int phase = 0; phase * 300 < messages; phase++) begin
      assign_roles(between(0, 14));
      fork
        streams();
        traffic(300);
      join
    end
    finish_checks();
  endtask
endclass

function automatic ldw_test make_free_order_test(string name, ldw_env env);
  ldw_test_free_order_steady steady;
  ldw_test_free_order_held   held;
  ldw_test_free_order_random random_order;
  case (name)
    "free_order_steady": begin
      steady = new(env);
      void'($value$plusargs("messages=%d", steady.messages));
      return steady;
    end
    "free_order_held": begin
      held = new(env);
      return held;
    end
    "free_order_random": begin
      random_order = new(env);
      void'($value$plusargs("messages=%d", random_order.messages));
      return random_order;
    end
    default: return null;
  endcase
endfunction
