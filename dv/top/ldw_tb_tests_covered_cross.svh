// Covered orders met with the level pool full, and a commit behind GO under load

// One order resting at one price
class ldw_placement;
  bit [ 7:0] instrument;
  bit [ 7:0] side;
  bit [31:0] price;
  bit [31:0] quantity;
  bit [15:0] participant;
  bit [63:0] order_id;
endclass

// How a round leans on the background removal
class ldw_cross_round;
  int hold;
  int delay;
  int fillers;
  bit targets[int];

  function new(int hold, int delay, int fillers);
    this.hold    = hold;
    this.delay   = delay;
    this.fillers = fillers;
  endfunction
endclass

// The pool is filled with one-order levels on the filler instruments, and
// the book of a round (load levels on 12 to 14, one case per instrument on 6
// to 11) takes the rest. Four mass cancels then cover the load levels and the
// one covered order of every case, and the messages under test follow at
// once while the removal passes over the pool.
virtual class ldw_test_covered_full extends ldw_test;
  localparam bit [15:0] Covered = 35;
  localparam bit [15:0] Live = 40;
  localparam bit [15:0] Aggressor = 41;
  localparam int LoadLevels = 6;
  localparam int LoadDepth = 4;

  bit             [ 7:0] filler_instruments   [$]          = '{0, 1, 2, 3, 4, 5, 15};
  bit             [ 7:0] load_instruments     [$]          = '{12, 13, 14};
  bit             [63:0] next_id                           = 1;
  int                    next_filler_price[bit     [8:0]];
  bit             [71:0] filler_orders        [$];
  ldw_placement          book                 [$];
  ldw_cross_round        rounds               [$];
  int                    round_levels;
  int                    log_start;

  function new(ldw_env env, string name);
    super.new(env, name);
    env.sb.keep_log = 1'b1;
  endfunction

  function bit [63:0] new_id();
    new_id  = next_id;
    next_id = next_id + 1;
  endfunction

  function bit is_filler(bit [7:0] instrument);
    foreach (filler_instruments[i]) if (filler_instruments[i] == instrument) return 1'b1;
    return 1'b0;
  endfunction

  function int filler_levels();
    int count = 0;
    foreach (env.model.levels[k]) if (is_filler(k[40:33])) count++;
    return count;
  endfunction

  // Bids from 100 up and asks from 1500 up, so fillers never cross
  function ldw_msg filler(int slot);
    bit [7:0] instrument = filler_instruments[slot%filler_instruments.size()];
    bit [7:0] side = 8'((slot / filler_instruments.size()) % 2);
    bit [8:0] k = {instrument, side[0]};
    bit [31:0] price;
    ldw_msg m;
    if (!next_filler_price.exists(k)) next_filler_price[k] = 0;
    price = 32'((side == SIDE_BUY ? 100 : 1500) + next_filler_price[k]++);
    m = builder.add(instrument, new_id(), side, price, 32'(1 + slot % 5), 16'(1 + instrument % 7));
    filler_orders.push_back(order_key(instrument, m.order_id));
    return m;
  endfunction

  function void place(bit [7:0] instrument, bit [7:0] side, int price, int quantity,
                      bit [15:0] participant, bit [63:0] order_id = 0);
    ldw_placement p = new();
    p.instrument  = instrument;
    p.side        = side;
    p.price       = 32'(price);
    p.quantity    = 32'(quantity);
    p.participant = participant;
    p.order_id    = order_id;
    book.push_back(p);
  endfunction

  // Load levels first, then the cases, each with its covered order last
  pure virtual function void place_cases();

  // Messages under test of one case, sent right behind the mass cancels
  pure virtual function void case_messages(int instrument, ref ldw_msg messages[$]);

  pure virtual task check_round(int round);

  function void build_book();
    bit counted[bit [40:0]];
    book.delete();
    foreach (load_instruments[l])
    for (int level = 0; level < LoadLevels; level++)
    for (int n = 0; n < LoadDepth; n++)
    place(load_instruments[l], SIDE_SELL, 1100 + level, 2 + n, 16'(36 + l));
    place_cases();
    foreach (book[i]) counted[level_key(book[i].instrument, book[i].side[0], book[i].price)] = 1'b1;
    round_levels = counted.num();
  endfunction

  // Cancels or adds fillers until the filler levels and the round's book
  // fill the pool exactly
  task top_up();
    int want = int'(env.model.level_count) - round_levels;
    int slot = 0;
    for (int tries = 0; tries < 8 && filler_levels() != want; tries++) begin
      while (filler_levels() > want && filler_orders.size() > 0) begin
        bit [71:0] k = filler_orders.pop_back();
        if (!env.model.orders.exists(k)) continue;
        env.send(builder.cancel(k[71:64], k[63:0]));
        env.settle();
      end
      for (int n = filler_levels(); n < want; n++) begin
        env.send(filler(slot++));
        while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
      end
      env.settle();
    end
    if (filler_levels() != want)
      env.error($sformatf("%0d filler levels, expected %0d", filler_levels(), want));
  endtask

  // The round's book fills the last records, and one more level is refused
  task fill_pool();
    int rejects_before;
    top_up();
    foreach (book[i]) begin
      ldw_placement p = book[i];
      if (p.order_id == 0) p.order_id = new_id();
      env.send(builder.add(p.instrument, p.order_id, p.side, p.price, p.quantity, p.participant));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    if (env.model.level_count_now() != int'(env.model.level_count))
      env.error($sformatf("%0d levels in use before the mass cancels", env.model.level_count_now()
                ));
    rejects_before = env.sb.reject_seen[RJ_LEVEL_FULL];
    env.send(filler(0));
    env.settle();
    if (!env.loopback && env.sb.reject_seen[RJ_LEVEL_FULL] != rejects_before + 1)
      env.error("a new level was taken with every level record in use");
  endtask

  task run_round(int round);
    ldw_cross_round r = rounds[round];
    ldw_msg messages[$];
    log_start = env.sb.arrivals.size();
    fill_pool();

    if (r.hold > 0) env.reports.ready.set(0);
    foreach (load_instruments[l])
      env.send(builder.mass_cancel(load_instruments[l], SCOPE_PARTICIPANT, 16'(36 + l)));
    env.send(builder.mass_cancel(10, SCOPE_PARTICIPANT, Covered));
    if (r.delay > 0) begin
      while (env.ingress.busy()) @(posedge env.ctrl.clk);
      env.wait_cycles(r.delay);
    end
    foreach (r.targets[instrument]) case_messages(instrument, messages);
    foreach (messages[i]) env.send(messages[i]);
    for (int n = 0; n < r.fillers; n++) env.send(filler(n));
    if (r.hold > 0) begin
      env.wait_cycles(r.hold);
      env.reports.ready.set(100);
    end
    env.settle();
    check_round(round);
    clear_cases();
  endtask

  // Every order of the cases and load instruments goes, the fillers stay
  task clear_cases();
    bit [71:0] keys[$];
    foreach (env.model.orders[k]) if (!is_filler(k[71:64])) keys.push_back(k);
    foreach (keys[i]) env.send(builder.cancel(keys[i][71:64], keys[i][63:0]));
    env.settle();
  endtask

  // Records of one order since the round began, one line
  function string records_of(bit [7:0] instrument, bit [63:0] order_id, bit [63:0] seq_num);
    string text = "";
    for (int i = log_start; i < env.sb.arrivals.size(); i++) begin
      ldw_record a = env.sb.arrivals[i];
      if (a.instrument != instrument) continue;
      if (a.order_id != order_id && !(a.rec_type == REC_TRADE && a.other == order_id)) continue;
      if (a.rec_type == REC_MASS_CANCEL) continue;
      if (a.rec_type != REC_TRADE && a.other != seq_num) continue;
      text = {text, text == "" ? "" : ", ", rec_type_name(a.rec_type)};
      if (a.rec_type == REC_REJECT || a.rec_type == REC_EXPIRE)
        text = {text, $sformatf(" %0d", a.code)};
    end
    return text == "" ? "nothing" : text;
  endfunction

  function ldw_record find(bit [7:0] rec_type, bit [7:0] instrument, bit [63:0] order_id,
                           bit [63:0] other);
    for (int i = log_start; i < env.sb.arrivals.size(); i++) begin
      ldw_record a = env.sb.arrivals[i];
      if (a.rec_type == rec_type && a.instrument == instrument && a.order_id == order_id &&
          a.other == other)
        return a;
    end
    return null;
  endfunction

  task body();
    build_book();
    foreach (rounds[i]) begin
      run_round(i);
      if (env.sb.errors.size() + env.errors.size() > 0) begin
        $display("%s: stopped after round %0d", name, i);
        break;
      end
    end
    env.check_counters();
  endtask
endclass

// Limit, IOC and market adds whose price reaches only covered orders
class ldw_test_cross_covered_full extends ldw_test_covered_full;
  ldw_msg sent[int];

  function new(ldw_env env);
    ldw_cross_round r;
    super.new(env, "cross_covered_full");

    // Nothing else asks for a record, so the add can take one the removal frees
    r = new(0, 0, 0);
    r.targets[10] = 1'b1;
    rounds.push_back(r);
    r = new(400, 0, 0);
    r.targets[10] = 1'b1;
    rounds.push_back(r);

    // A sell at the price of a level that only a covered order holds
    r = new(0, 0, 0);
    r.targets[6] = 1'b1;
    rounds.push_back(r);
    r = new(400, 0, 14);
    r.targets[6] = 1'b1;
    rounds.push_back(r);

    // Fillers behind the adds take the records that the removal frees
    r = new(0, 0, 14);
    for (int i = 7; i <= 11; i++) r.targets[i] = 1'b1;
    rounds.push_back(r);
    r = new(400, 0, 14);
    r.targets = rounds[4].targets;
    rounds.push_back(r);
    r = new(0, 40, 14);
    r.targets = rounds[4].targets;
    rounds.push_back(r);
    r = new(0, 150, 14);
    r.targets = rounds[4].targets;
    rounds.push_back(r);
  endfunction

  function void place_cases();
    place(10, SIDE_SELL, 1010, 5, Covered, 735);
    place(11, SIDE_SELL, 1010, 5, Covered);
    place(9, SIDE_SELL, 1010, 5, Covered);
    place(8, SIDE_SELL, 1011, 20, Live);
    place(8, SIDE_SELL, 1010, 5, Covered);
    place(7, SIDE_BUY, 995, 5, Covered);
    place(6, SIDE_SELL, 1010, 5, Covered);
  endfunction

  function void case_messages(int instrument, ref ldw_msg messages[$]);
    ldw_msg m;
    case (instrument)
      10: m = builder.add(10, 882, SIDE_BUY, 1012, 14, Aggressor);
      11: m = builder.add(11, new_id(), SIDE_BUY, 1012, 9, Aggressor, OT_IOC);
      9: m = builder.add(9, new_id(), SIDE_BUY, 0, 5, Aggressor, OT_MARKET);
      8: m = builder.add(8, new_id(), SIDE_BUY, 1012, 14, Aggressor);
      7: m = builder.add(7, new_id(), SIDE_SELL, 990, 6, Aggressor);
      default: m = builder.add(6, new_id(), SIDE_SELL, 1010, 4, Aggressor);
    endcase
    sent[instrument] = m;
    messages.push_back(m);
  endfunction

  task check_round(int round);
    ldw_cross_round r = rounds[round];
    foreach (r.targets[instrument]) begin
      ldw_msg m = sent[instrument];
      $display("cross_covered_full: round %0d (hold %0d, delay %0d, %0d fillers) i%0d %s: %s",
               round, r.hold, r.delay, r.fillers, instrument, m.describe(), records_of(
               m.instrument, m.order_id, m.seq_num));
    end

    // With no other add in flight the sell finds either the level or its
    // freed record, so it must rest
    if (r.targets.exists(
            6
        ) && r.fillers == 0 && !env.loopback && find(
            REC_ACK_ADD, 6, sent[6].order_id, sent[6].seq_num
        ) == null)
      env.error($sformatf(
                "add at the price of a level holding only covered orders did not rest: %s",
                sent[6].describe()
                ));
  endtask
endclass

// Requeueing modifies whose new price reaches only covered orders
class ldw_test_requeue_covered_full extends ldw_test_covered_full;
  ldw_msg        sent[int];
  bit     [63:0] first[int];
  bit     [63:0] second[int];
  int            old_price[int];

  function new(ldw_env env);
    ldw_cross_round r;
    super.new(env, "requeue_covered_full");
    r = new(0, 0, 0);
    r.targets[10] = 1'b1;
    rounds.push_back(r);
    r = new(400, 0, 0);
    r.targets[10] = 1'b1;
    rounds.push_back(r);
    r = new(0, 0, 14);
    for (int i = 7; i <= 11; i++) r.targets[i] = 1'b1;
    rounds.push_back(r);
    r = new(400, 0, 14);
    r.targets = rounds[2].targets;
    rounds.push_back(r);
    r = new(0, 40, 14);
    r.targets = rounds[2].targets;
    rounds.push_back(r);
  endfunction

  // Two orders share the old level, so a refused modify must keep the first
  // one ahead of the second
  function void pair(bit [7:0] instrument, bit [7:0] side, int price);
    first[instrument]     = new_id();
    second[instrument]    = new_id();
    old_price[instrument] = price;
    place(instrument, side, price, 10, Live, first[instrument]);
    place(instrument, side, price, 5, Live, second[instrument]);
  endfunction

  function void place_cases();
    first.delete();
    second.delete();
    pair(10, SIDE_BUY, 1000);
    place(10, SIDE_SELL, 1010, 5, Covered);
    pair(7, SIDE_SELL, 1020);
    place(7, SIDE_BUY, 995, 5, Covered);
    pair(8, SIDE_BUY, 1000);
    place(8, SIDE_SELL, 1011, 20, Aggressor);
    place(8, SIDE_SELL, 1010, 5, Covered);
    pair(11, SIDE_BUY, 1000);
    place(11, SIDE_SELL, 1010, 5, Covered);
    pair(9, SIDE_BUY, 1000);
    place(9, SIDE_SELL, 1010, 5, Covered);
  endfunction

  function void case_messages(int instrument, ref ldw_msg messages[$]);
    bit [7:0] i = 8'(instrument);
    ldw_msg m;
    case (instrument)
      7: m = builder.modify(i, first[i], 990, 10, OT_LIMIT, 0, Live);
      9: m = builder.modify(i, first[i], 1012, 15, OT_LIMIT, 0, Live);
      11: m = builder.modify(i, first[i], 1012, 10, OT_POST_ONLY, 0, Live);
      default: m = builder.modify(i, first[i], 1012, 10, OT_LIMIT, 0, Live);
    endcase
    sent[instrument] = m;
    messages.push_back(m);
  endfunction

  // An IOC at the old price shows where the first order rests: a refused
  // modify leaves it at its old price ahead of the second order
  task check_round(int round);
    ldw_cross_round r = rounds[round];
    ldw_msg probes[int];
    foreach (r.targets[instrument]) begin
      ldw_msg m = sent[instrument];
      bit [7:0] i = 8'(instrument);
      $display("requeue_covered_full: round %0d (hold %0d, delay %0d, %0d fillers) i%0d %s: %s",
               round, r.hold, r.delay, r.fillers, instrument, m.describe(), records_of(
               m.instrument, m.order_id, m.seq_num));
      if (instrument == 8) continue;
      probes[instrument] = builder.add(
          i,
          new_id(),
          instrument == 7 ? SIDE_BUY : SIDE_SELL,
          32'(old_price[instrument]),
          3,
          Aggressor,
          OT_IOC
      );
      env.send(probes[instrument]);
    end
    env.settle();

    foreach (probes[instrument]) begin
      ldw_msg    m = sent[instrument];
      bit        refused = find(REC_REJECT, m.instrument, m.order_id, m.seq_num) != null;
      ldw_record trade = null;
      for (int n = log_start; n < env.sb.arrivals.size(); n++) begin
        ldw_record a = env.sb.arrivals[n];
        if (a.rec_type == REC_TRADE && a.instrument == m.instrument &&
            a.order_id == probes[instrument].order_id) begin
          trade = a;
          break;
        end
      end
      if (env.loopback || !refused) continue;
      if (trade == null || trade.other != first[instrument] ||
          trade.price != 32'(old_price[instrument]))
        env.error($sformatf(
                  "after the refused %s the first order does not trade at %0d ahead of order %0d: %s",
                  m.describe(),
                  old_price[instrument],
                  second[instrument],
                  trade == null ? "no trade" : trade.describe()
                  ));
    end
  endtask
endclass

// Four filters open on a loaded book and a fifth mass cancel waiting at the
// sequence point, then GO for a halted instrument and a commit that opens it
class ldw_test_commit_after_go_load extends ldw_test_ports;
  localparam int OrdersPerFilter = 250;
  localparam bit [7:0] Halted = 9;

  function new(ldw_env env);
    super.new(env, "commit_after_go_load");
    env.epoch_timeout = 40000;
    env.sb.keep_log   = 1'b1;
  endfunction

  // Every message from the mass cancels on has exactly one acknowledgment or
  // reject, all records that carry its sequence number have one epoch, and
  // the epoch steps once, in sequence order
  function void check_answers(bit [63:0] first_seq, bit [7:0] old_epoch);
    int       answers          [bit [63:0]];
    bit [7:0] epochs           [bit [63:0]];
    bit [7:0] last = old_epoch;
    int       stepped = 0;
    foreach (env.sb.arrivals[i]) begin
      ldw_record a = env.sb.arrivals[i];
      if (a.other < first_seq || a.other >= builder.next_sequence) continue;
      case (a.rec_type)
        REC_ACK_ADD, REC_REJECT, REC_MASS_ACK: begin
          if (!answers.exists(a.other)) answers[a.other] = 0;
          answers[a.other]++;
        end
        REC_EXPIRE: ;
        default: continue;
      endcase
      if (epochs.exists(a.other) && epochs[a.other] != a.epoch)
        env.error($sformatf(
                  "message %0d has records in epochs %0d and %0d", a.other, epochs[a.other], a.epoch
                  ));
      epochs[a.other] = a.epoch;
    end
    for (bit [63:0] q = first_seq; q < builder.next_sequence; q++) begin
      if (!answers.exists(q) || answers[q] != 1) begin
        env.error($sformatf("message %0d answered %0d times", q, answers.exists(q) ? answers[q] : 0
                  ));
        continue;
      end
      if (epochs[q] != last) begin
        stepped++;
        if (epochs[q] != 8'(last + 1))
          env.error($sformatf("message %0d in epoch %0d after epoch %0d", q, epochs[q], last));
        last = epochs[q];
      end
    end
    if (stepped != 1 && !env.loopback)
      env.error($sformatf("the epoch stepped %0d times over the messages, expected once", stepped));
  endfunction

  task body();
    ldw_commit_window        window;
    ldw_event                ev;
    bit               [31:0] data;
    longint                  response = -1;
    longint                  cleared = -1;
    longint                  acknowledged = -1;
    int                      latency;
    int                      polls;
    bit               [31:0] epoch_before;
    bit               [63:0] first_seq;

    env.write_instrument(Halted, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();
    for (int n = 0; n < 5 * OrdersPerFilter; n++) begin
      int f = n % 5;
      env.send(builder.add(8'(1 + f), 64'(n), SIDE_SELL, 32'(100 + n % 20), 2, 16'(10 + f)));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    for (int n = 0; n < 6; n++) begin
      env.send(builder.add(Halted, 64'(n), SIDE_SELL, 32'(600 + n), 4, 2));
      env.send(builder.add(Halted, 64'(100 + n), SIDE_BUY, 32'(500 - n), 4, 3));
    end
    env.settle();
    env.read_reg(REG_EPOCH, epoch_before);
    first_seq = builder.next_sequence;

    // The fifth mass cancel waits for a filter to close
    for (int f = 0; f < 5; f++)
      env.send(builder.mass_cancel(8'(1 + f), SCOPE_PARTICIPANT, 16'(10 + f)));
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
    env.wait_cycles(20);
    env.read_reg(REG_GENERATION, data);
    $display("commit_after_go_load: GENERATION %0d at GO", data);
    if (!env.loopback && data != 4)
      env.error($sformatf("GENERATION %0d at GO, so no mass cancel was waiting", data));

    env.write_instrument(Halted, STATE_OPEN, SCOPE_PARTICIPANT);
    reanchor_start(Halted, SIDE_SELL, 300, ev);

    // The commit takes effect in the cycle before bvalid of its write
    if (env.loopback) response = env.ctrl.cycle;
    else
      fork
        begin
          do @(posedge env.ctrl.clk); while (!(env.axil.vif.bvalid && env.axil.vif.bready));
          response = env.ctrl.cycle;
        end
      join_none
    commit_write(32'h1, window);
    wait (response >= 0);

    // Taken behind GO, so each of them runs on one side of the commit
    for (int n = 0; n < 4; n++) env.send(builder.add(7, 64'(n), SIDE_BUY, 32'(400 + n), 3, 2));
    env.send(builder.add(Halted, 200, SIDE_BUY, 601, 6, 4));
    polls = 0;
    do begin
      env.read_reg(REG_STATUS, data);
      polls++;
    end while (data[1] && polls < 40000 && !env.loopback);
    cleared = env.loopback ? response : longint'(env.axil.last_read_time / CLOCK_PERIOD);
    commit_wait(window, latency);
    if (data[1]) env.error("commit still pending after 40000 polls");
    $display("commit after GO pending %0d cycles", cleared - (response - 1));
    if (!env.loopback && cleared - (response - 1) > 64)
      env.error($sformatf(
                "commit written after GO took effect %0d cycles after its write, above 64",
                cleared - (response - 1)
                ));

    // Behind the commit the instrument is open in its new band
    env.send(builder.add(Halted, 201, SIDE_SELL, 250, 1, 4));
    env.send(builder.add(Halted, 202, SIDE_SELL, 499, 2, 5));
    reanchor_finish(ev);
    env.settle();
    for (int i = 0; i < env.sb.arrivals.size() && acknowledged < 0; i++)
      if (env.sb.arrivals[i].rec_type == REC_MASS_ACK && env.sb.arrivals[i].price == 5)
        acknowledged = env.sb.arrivals[i].seen_cycle;
    $display("commit_after_go_load: fifth MASS_ACK out %0d cycles after the commit write",
             acknowledged - response);
    check_answers(first_seq, 8'(epoch_before));
    env.expect_reg(REG_EPOCH, epoch_before + 1, "EPOCH");
    env.expect_reg(REG_EPOCH, env.model.epoch, "EPOCH against the model");
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * Halted), 32'h0, "INST_ACTIVE");
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_covered_cross_test(string name, ldw_env env);
  ldw_test_cross_covered_full   cross_covered_full;
  ldw_test_requeue_covered_full requeue_covered_full;
  ldw_test_commit_after_go_load commit_after_go_load;
  case (name)
    "cross_covered_full": begin
      cross_covered_full = new(env);
      return cross_covered_full;
    end
    "requeue_covered_full": begin
      requeue_covered_full = new(env);
      return requeue_covered_full;
    end
    "commit_after_go_load": begin
      commit_after_go_load = new(env);
      return commit_after_go_load;
    end
    default: return null;
  endcase
endfunction
