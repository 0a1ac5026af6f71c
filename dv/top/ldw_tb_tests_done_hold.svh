// MASS_DONE of four generations at once behind a held report stream

// A resting order of the test's own book, and which mass cancels cover it
class ldw_hold_order;
  bit [ 7:0] instrument;
  bit        side;
  bit [31:0] price;
  bit [63:0] order_id;
  bit [31:0] quantity;
  int        kind;
endclass

// Four mass cancels of participant, firm, STP-key and instrument scope open
// together over books on four instruments. While they are open, each
// instrument gets a sell that reaches only covered bids, IOC sweeps of both
// sides through covered and live orders, a cancel and a modify of covered
// orders, and on one instrument an add that reuses a covered order's ID.
// The report stream is held from before those messages and released in
// short bursts, first when the generations should retire (as measured in
// the first round, which runs with the stream free) and then after holds of
// hundreds to a few thousand cycles, until every MASS_DONE is out. Each
// generation's MASS_DONE is then checked against the MASS_CANCEL records
// on the stream that name it and against the model. Every third round
// rests only the covered bids and sends only the sells, once every MASS_ACK
// is out, so that the scan can go round while their records wait.
class ldw_test_mass_done_hold extends ldw_test;
  localparam int Live = 0;
  localparam int ByParticipant = 1;
  localparam int ByFirm = 2;
  localparam int ByKey = 3;
  localparam int ByParticipantFirm = 4;
  localparam int ByFirmKey = 5;

  localparam bit [15:0] CoveredParticipant = 21;
  localparam bit [15:0] CoveredFirm = 3;
  localparam bit [15:0] CoveredKey = 5;

  int                   rounds                             = 9;
  int                   burst_limit                        = 80;
  bit            [63:0] next_id                            = 1;
  int                   lap;
  int                   order_count;

  ldw_hold_order        book             [$];
  ldw_msg               per_instrument   [4]          [$];
  bit            [ 7:0] instruments      [4];
  ldw_msg               mass_msgs        [4];
  bit            [31:0] generations      [4];
  bit            [ 1:0] scopes           [4];
  longint               burst_start      [$];
  longint               burst_end        [$];
  longint               hold_start;
  int                   arrival_base;

  // Messages of the hold phase: the kind of each by sequence number, and the
  // order IDs of the sweeps
  string                hold_kind[bit         [63:0]];
  bit                   sweep_ids[bit         [71:0]];

  // Totals over the held rounds
  int                   held_generations;
  int                   behind_message;
  int                   held_past_retire;
  int                   by_sweeps;
  int                   beside_messages;
  int                   by_background;

  function new(ldw_env env);
    super.new(env, "mass_done_hold");
    void'($value$plusargs("rounds=%d", rounds));
    lap = 23 * int'(env.model.level_count) / 10;
  endfunction

  // Book

  function void attributes(int kind, int n, output bit [15:0] participant, output bit [15:0] firm,
                           output bit [15:0] key);
    participant = 16'(30 + n % 8);
    firm        = 16'(n % 3);
    key         = 16'(n % 5);
    if (kind == ByParticipant || kind == ByParticipantFirm) participant = CoveredParticipant;
    if (kind == ByFirm || kind == ByParticipantFirm || kind == ByFirmKey) firm = CoveredFirm;
    if (kind == ByKey || kind == ByFirmKey) key = CoveredKey;
  endfunction

  function int covered_kind();
    return 1 + $urandom_range(4);
  endfunction

  function int scope_kind(bit [1:0] scope);
    case (scope)
      SCOPE_PARTICIPANT: return ByParticipant;
      SCOPE_FIRM: return ByFirm;
      default: return ByKey;
    endcase
  endfunction

  task rest(bit [7:0] instrument, bit side, bit [31:0] price, int kind);
    ldw_hold_order o = new();
    bit [15:0] participant;
    bit [15:0] firm;
    bit [15:0] key;
    attributes(kind, order_count++, participant, firm, key);
    o.instrument = instrument;
    o.side       = side;
    o.price      = price;
    o.order_id   = next_id++;
    o.quantity   = kind == Live ? 32'(5 + $urandom_range(5)) : 32'(1 + $urandom_range(8));
    o.kind       = kind;
    book.push_back(o);
    env.send(builder.add(
             instrument, o.order_id, side, price, o.quantity, participant, OT_LIMIT, 0, firm, key));
    while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
  endtask

  // Asks from 1001 up and bids from 999 down. The two best bid levels hold
  // covered orders only. The deepest ask holds the modify's target and the
  // deepest bid the cancel's, each of a kind given by the caller, and the
  // sweeps stop short of both.
  task rest_book(bit [7:0] instrument, int asks, int bids, int modify_kind, int cancel_kind);
    for (int l = 1; l <= asks; l++) begin
      if (l == asks) begin
        rest(instrument, SIDE_SELL, 32'(1000 + l), modify_kind);
        rest(instrument, SIDE_SELL, 32'(1000 + l), Live);
        continue;
      end
      repeat (1 + $urandom_range(
          2
      ))
      rest(instrument, SIDE_SELL, 32'(1000 + l), $urandom_range(1) ? Live : covered_kind());
    end
    for (int l = 1; l <= bids; l++) begin
      if (l <= 2) begin
        repeat (1 + $urandom_range(1)) rest(instrument, SIDE_BUY, 32'(1000 - l), covered_kind());
      end else if (l == bids) begin
        rest(instrument, SIDE_BUY, 32'(1000 - l), cancel_kind);
        rest(instrument, SIDE_BUY, 32'(1000 - l), covered_kind());
        rest(instrument, SIDE_BUY, 32'(1000 - l), Live);
      end else begin
        repeat (1 + $urandom_range(2))
            rest(instrument, SIDE_BUY, 32'(1000 - l), $urandom_range(1) ? Live : covered_kind());
      end
    end
  endtask

  // Only the two best bid levels, covered, and on the instrument of the
  // instrument-scope mass cancel one uncovered order beside them, which
  // that mass cancel covers whatever its place among the four
  task rest_pocket(bit [7:0] instrument, int first_kind, int second_kind, bit uncovered);
    rest(instrument, SIDE_BUY, 999, first_kind);
    rest(instrument, SIDE_BUY, 999, covered_kind());
    rest(instrument, SIDE_BUY, 998, second_kind);
    if (uncovered) rest(instrument, SIDE_BUY, 998, Live);
  endtask

  // First resting order of the test's book at a price and of a kind
  function ldw_hold_order find(bit [7:0] instrument, bit side, bit [31:0] price, bit covered,
                               int kind = -1);
    foreach (book[i]) begin
      ldw_hold_order o = book[i];
      if (o.instrument != instrument || o.side != side || o.price != price) continue;
      if (covered != (o.kind != Live)) continue;
      if (kind >= 0 && o.kind != kind) continue;
      return o;
    end
    return null;
  endfunction

  // Messages that meet covered orders

  function ldw_msg note(ldw_msg m, string kind);
    hold_kind[m.seq_num] = kind;
    m.gap_before = $urandom_range(40);
    return m;
  endfunction

  // The sell at 998 reaches only the covered bids at 999 and 998. It comes
  // first on its instrument, because a sweep of the bids would meet them
  // otherwise. It and the ID reuse come from other participants than the
  // sweeps, so that a sweep never meets its own participant's order.
  function void meeting_messages(bit [7:0] instrument, int index, int asks, int bids, bit reuse,
                                 bit pocket);
    ldw_msg               list                                                 [$];
    ldw_msg               m;
    ldw_hold_order        target;
    bit            [15:0] aggressor = 16'(50 + index);
    bit            [ 7:0] covered_type = $urandom_range(1) ? OT_LIMIT : OT_IOC;

    m = builder.add(instrument, next_id++, SIDE_SELL, 998, 4, aggressor + 4, covered_type, 0, 1, 0);
    per_instrument[index].push_back(note(m, "covered-only sell"));
    if (pocket) return;

    m = builder.add(
        instrument,
        next_id++,
        SIDE_BUY,
        32'(1000 + 2 + $urandom_range(
            asks - 3
        )),
        1000,
        aggressor,
        OT_IOC,
        0,
        1,
        0
    );
    sweep_ids[order_key(instrument, m.order_id)] = 1'b1;
    list.push_back(note(m, "ask sweep"));

    m = builder.add(
        instrument,
        next_id++,
        SIDE_SELL,
        32'(1000 - 3 - $urandom_range(
            bids - 4
        )),
        1000,
        aggressor,
        OT_IOC,
        0,
        1,
        0
    );
    sweep_ids[order_key(instrument, m.order_id)] = 1'b1;
    list.push_back(note(m, "bid sweep"));

    target = find(instrument, SIDE_BUY, 32'(1000 - bids), 1'b1);
    list.push_back(note(builder.cancel(instrument, target.order_id), "cancel"));

    target = find(instrument, SIDE_SELL, 32'(1000 + asks), 1'b1);
    if ($urandom_range(1))
      m = builder.modify(instrument, target.order_id, target.price, 1, OT_LIMIT, 0, aggressor);
    else
      m = builder.modify(instrument, target.order_id, target.price + 3, 2, OT_LIMIT, 0, aggressor);
    list.push_back(note(m, "modify"));

    // The second covered bid at the deepest level
    if (reuse) begin
      foreach (book[i]) begin
        if (book[i].instrument == instrument && book[i].side == SIDE_BUY &&
            book[i].price == 32'(1000 - bids) && book[i].kind != Live)
          target = book[i];
      end
      m = builder.add(instrument, target.order_id, SIDE_BUY, 985, 3, aggressor + 8, OT_LIMIT, 0, 1,
                      0);
      list.push_back(note(m, "ID reuse"));
    end

    list.shuffle();
    foreach (list[i]) per_instrument[index].push_back(list[i]);
  endfunction

  // Interleaves the instruments' messages, keeping each one's own order.
  // Sequence numbers are then handed out again in sending order, because
  // the block rejects any that is not above the last one as stale.
  function void interleave(ref ldw_msg out[$]);
    int           left = 0;
    bit    [63:0] numbers  [$];
    string        kinds    [bit [63:0]];
    foreach (per_instrument[i]) left += per_instrument[i].size();
    while (left > 0) begin
      int pick = $urandom_range(3);
      if (per_instrument[pick].size() == 0) continue;
      out.push_back(per_instrument[pick].pop_front());
      left--;
    end
    foreach (out[i]) numbers.push_back(out[i].seq_num);
    numbers.sort();
    foreach (out[i]) begin
      kinds[numbers[i]] = hold_kind[out[i].seq_num];
      out[i].seq_num = numbers[i];
    end
    hold_kind = kinds;
  endfunction

  // Report stream

  function bit done_seen(bit [31:0] generation);
    if (env.sb.mass_done_seen.exists(generation)) return 1'b1;
    foreach (env.seen_records[i])
    if (env.seen_records[i].rec_type == REC_MASS_DONE && env.seen_records[i].other[31:0] == generation)
      return 1'b1;
    return 1'b0;
  endfunction

  function int acks_out();
    ldw_record seen[$] = {env.sb.arrivals, env.seen_records};
    int n = 0;
    foreach (seen[i])
    if (seen[i].rec_type == REC_MASS_ACK && seen[i].price > generations[0] - 1 &&
        seen[i].price <= generations[3])
      n++;
    return n;
  endfunction

  function bit all_done();
    foreach (generations[k]) if (!done_seen(generations[k])) return 1'b0;
    return 1'b1;
  endfunction

  task burst();
    burst_start.push_back(env.ctrl.cycle);
    env.reports.ready.set(100);
    env.wait_cycles(8 + $urandom_range(40));
    env.reports.ready.set(0);
    burst_end.push_back(env.ctrl.cycle);
  endtask

  // Bursts at the moments the generations should retire, then after
  // random holds until every MASS_DONE of the round is out
  task release_in_bursts();
    longint moments[$];
    longint last_moment = 0;
    foreach (mass_msgs[k])
      moments.push_back(mass_msgs[k].accept_cycle + lap - 60 + $urandom_range(360));
    moments.sort();
    foreach (moments[k]) begin
      if (all_done()) break;
      if (moments[k] < last_moment + 8) continue;
      while (env.ctrl.cycle < moments[k]) @(posedge env.ctrl.clk);
      burst();
      last_moment = env.ctrl.cycle;
    end
    while (!all_done() && burst_start.size() < burst_limit) begin
      env.wait_cycles(300 + $urandom_range(2200));
      burst();
    end
    env.reports.ready.set(100);
    if (!all_done())
      $display("not every MASS_DONE out after %0d bursts, stream released", burst_limit);
  endtask

  // Checks on the stream

  // Where a MASS_CANCEL record left: inside a sweep's records, just ahead of
  // the first record of a hold-phase message that names or reaches covered
  // orders, or elsewhere (the background removal)
  function string origin(int position);
    ldw_record r = env.sb.arrivals[position];
    ldw_record previous = null;
    ldw_record following = null;
    for (int i = position - 1; i >= arrival_base && previous == null; i--) begin
      ldw_record s = env.sb.arrivals[i];
      if (s.instrument == r.instrument && s.rec_type != REC_MASS_CANCEL && s.rec_type != REC_MASS_DONE)
        previous = s;
    end
    for (int i = position + 1; i < env.sb.arrivals.size() && following == null; i++) begin
      ldw_record s = env.sb.arrivals[i];
      if (s.instrument == r.instrument && s.rec_type != REC_MASS_CANCEL && s.rec_type != REC_MASS_DONE)
        following = s;
    end
    if (previous != null && following != null && previous.rec_type inside {REC_ACK_ADD, REC_TRADE, REC_STP} &&
        following.rec_type inside {REC_TRADE, REC_STP, REC_EXPIRE} && previous.order_id == following.order_id &&
        sweep_ids.exists(
            order_key(r.instrument, previous.order_id)
        ))
      return "sweep";
    if (following != null && following.rec_type inside {REC_ACK_ADD, REC_ACK_MODIFY, REC_REJECT} &&
        hold_kind.exists(
            following.other
        ))
      return "message";
    return "background";
  endfunction

  function int burst_of(longint cycle);
    foreach (burst_start[b]) if (cycle >= burst_start[b] && cycle <= burst_end[b] + 2) return b;
    return -1;
  endfunction

  // Expected MASS_DONE count of a generation, from the model's outcome of
  // its mass cancel
  function int model_count(bit [31:0] generation);
    foreach (env.outcomes[i])
    foreach (env.outcomes[i].mass_done[j])
    if (env.outcomes[i].mass_done[j].other[31:0] == generation)
      return int'(env.outcomes[i].mass_done[j].quantity);
    return -1;
  endfunction

  function void check_generation(int index, bit held, int k);
    bit        [31:0] generation = generations[k];
    int               done_at = -1;
    int               named = 0;
    int               late = 0;
    int               sweeps = 0;
    int               messages = 0;
    int               background = 0;
    int               expected = model_count(generation);
    int               done_burst;
    int               in_burst = 0;
    int               background_in_burst = 0;
    longint           last_met = 0;
    longint           hold = 0;
    ldw_record        done = null;
    string            where;

    for (int i = arrival_base; i < env.sb.arrivals.size(); i++) begin
      ldw_record r = env.sb.arrivals[i];
      if (r.other[31:0] != generation) continue;
      if (r.rec_type == REC_MASS_DONE) begin
        if (done != null) env.error($sformatf("second MASS_DONE of generation %0d", generation));
        done    = r;
        done_at = i;
      end
      if (r.rec_type != REC_MASS_CANCEL) continue;
      named++;
      if (done != null) late++;
    end
    if (done == null) begin
      env.error($sformatf("round %0d: no MASS_DONE of generation %0d", index, generation));
      return;
    end
    if (late != 0 || int'(done.quantity) != named || int'(done.quantity) != expected)
      env.error($sformatf(
                "round %0d: MASS_DONE of generation %0d counts %0d, %0d MASS_CANCEL records name it (%0d after it), the model expects %0d",
                index,
                generation,
                done.quantity,
                named,
                late,
                expected
                ));

    done_burst = held ? burst_of(done.seen_cycle) : -1;
    if (done_burst > 0) hold = burst_start[done_burst] - burst_end[done_burst-1];
    else if (done_burst == 0) hold = burst_start[0] - hold_start;
    for (int i = arrival_base; i < done_at; i++) begin
      ldw_record r = env.sb.arrivals[i];
      if (r.rec_type != REC_MASS_CANCEL || r.other[31:0] != generation) continue;
      where = origin(i);
      if (where == "sweep") sweeps++;
      else if (where == "message") messages++;
      else background++;
      if (where != "background") last_met = r.seen_cycle;
      if (done_burst >= 0 && burst_of(r.seen_cycle) == done_burst) begin
        if (where == "background") background_in_burst++;
        else in_burst++;
      end
    end
    $display(
        "round %0d: generation %0d scope %0d, %0d removed (%0d in sweeps, %0d next to a message, %0d other), model %0d, MASS_DONE at %0d%s",
        index, generation, scopes[k], named, sweeps, messages, background, expected,
        done.seen_cycle, held ? $sformatf
        (" in burst %0d after a hold of %0d, %0d removals by messages in that burst, last at %0d",
         done_burst, hold, in_burst, last_met) : "");
    if (!held) return;
    held_generations++;
    by_sweeps += sweeps;
    beside_messages += messages;
    by_background += background;
    if (in_burst > 0 && background_in_burst == 0) behind_message++;

    // Records of the messages still in the block after the time a pass of
    // the first round took, with no removal of the scan's own to wait for
    if (background == 0 && last_met > mass_msgs[k].accept_cycle + lap) held_past_retire++;
  endfunction

  // The round's messages are rejected only for naming a covered order, and
  // the sweeps trade
  function void check_stimulus(int index, bit pocket);
    int trades = 0;
    for (int i = arrival_base; i < env.sb.arrivals.size(); i++) begin
      ldw_record r = env.sb.arrivals[i];
      if (r.rec_type == REC_TRADE) trades++;
      if (r.rec_type == REC_REJECT && r.code != RJ_UNKNOWN_ID)
        env.error($sformatf(
                  "round %0d: message rejected, so it met no covered order: %s", index, r.describe()
                  ));
    end
    if (!pocket && trades == 0) env.error($sformatf("round %0d: the sweeps made no trade", index));
  endfunction

  // The book each level last published against the model
  function bit in_round(bit [7:0] instrument);
    foreach (instruments[j]) if (instruments[j] == instrument) return 1'b1;
    return 1'b0;
  endfunction

  function void check_book();
    int levels = 0;
    foreach (env.model.levels[k]) begin
      if (!in_round(k[40:33])) continue;
      levels++;
      if (!env.sb.last_seen.exists(k))
        env.error($sformatf("level %h of the model never published", k));
      else if (env.sb.last_seen[k].total != env.model.levels[k].total() ||
               env.sb.last_seen[k].count != 16'(env.model.levels[k].orders.size()))
        env.error($sformatf(
                  "level %h published with total %0d count %0d, the model has %0d and %0d",
                  k,
                  env.sb.last_seen[k].total,
                  env.sb.last_seen[k].count,
                  env.model.levels[k].total(),
                  env.model.levels[k].orders.size()
                  ));
    end
    foreach (env.sb.last_seen[k]) begin
      if (!in_round(k[40:33]) || env.model.levels.exists(k)) continue;
      if (env.sb.last_seen[k].total != 0 || env.sb.last_seen[k].count != 0)
        env.error($sformatf(
                  "level %h published as %s, gone in the model", k, env.sb.last_seen[k].describe()
                  ));
    end
    $display("book of %0d levels matches the model", levels);
  endfunction

  // Round

  task round(int index);
    bit held = index > 0;
    bit early = index % 2 == 0;
    bit pocket = held && index % 3 == 2;
    int asks[4];
    int bids[4];
    ldw_msg train[$];
    bit [1:0] order[$] = '{SCOPE_PARTICIPANT, SCOPE_FIRM, SCOPE_STP_GROUP, SCOPE_INSTRUMENT};
    bit [1:0] others[$];
    bit [31:0] base;
    int reuse = $urandom_range(3);

    foreach (instruments[j]) instruments[j] = 8'((4 * index + j) % int'(env.instr_count));
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    book.delete();
    hold_kind.delete();
    sweep_ids.delete();
    burst_start.delete();
    burst_end.delete();

    // Each scope other than the instrument's is the cancel's target kind
    // on one instrument and the modify's on the next
    order.shuffle();
    foreach (order[k]) begin
      scopes[k] = order[k];
      if (order[k] != SCOPE_INSTRUMENT) others.push_back(order[k]);
    end
    foreach (instruments[j]) begin
      asks[j] = 5 + $urandom_range(3);
      bids[j] = 5 + $urandom_range(3);
    end
    for (int j = 0; j < 4; j++) begin
      if (pocket)
        rest_pocket(instruments[j], scope_kind(others[j%3]), scope_kind(others[(j+1)%3]), j == 3);
      else
        rest_book(instruments[j], asks[j], bids[j], scope_kind(others[(j+1)%3]), scope_kind(
                  others[j%3]));
    end
    env.settle();

    // Mass cancels, the instrument scope on the last instrument, and the
    // messages that meet covered orders, built in the order they are sent
    // and against the book as it rests
    base = env.model.generation;
    foreach (scopes[k]) begin
      generations[k] = base + 32'(k + 1);
      case (scopes[k])
        SCOPE_PARTICIPANT:
        mass_msgs[k] = builder.mass_cancel(instruments[k], SCOPE_PARTICIPANT, CoveredParticipant);
        SCOPE_FIRM: mass_msgs[k] = builder.mass_cancel(instruments[k], SCOPE_FIRM, CoveredFirm);
        SCOPE_STP_GROUP:
        mass_msgs[k] = builder.mass_cancel(instruments[k], SCOPE_STP_GROUP, CoveredKey);
        default: mass_msgs[k] = builder.mass_cancel(instruments[3], SCOPE_INSTRUMENT, 0);
      endcase
    end
    for (int j = 0; j < 4; j++)
      meeting_messages(instruments[j], j, asks[j], bids[j], j == reuse, pocket);
    interleave(train);

    arrival_base = env.sb.arrivals.size();
    hold_start   = env.ctrl.cycle;
    if (held && early && !pocket) env.reports.ready.set(0);
    foreach (mass_msgs[k]) begin
      longint accepted;
      env.send_now(mass_msgs[k], accepted);
      env.wait_cycles($urandom_range(150));
    end
    if (held && !early && !pocket) begin
      env.wait_cycles($urandom_range(600));
      hold_start = env.ctrl.cycle;
      env.reports.ready.set(0);
    end

    // A pocket round holds the stream once every MASS_ACK is out, so the
    // sells' records are the only ones held while the scan goes round
    if (pocket) begin
      while (acks_out() < 4) @(posedge env.ctrl.clk);
      hold_start = env.ctrl.cycle;
      env.reports.ready.set(0);
    end

    foreach (train[i]) env.send(train[i]);
    if (held) release_in_bursts();
    env.settle(40000);

    // Checks, and the first round's retire time for the bursts that follow
    if (!held) begin
      longint fastest = 0;
      foreach (mass_msgs[k])
      foreach (env.sb.arrivals[i])
      if (env.sb.arrivals[i].rec_type == REC_MASS_DONE &&
          env.sb.arrivals[i].other[31:0] == generations[k] &&
          (fastest == 0 || env.sb.arrivals[i].seen_cycle - mass_msgs[k].accept_cycle < fastest))
        fastest = env.sb.arrivals[i].seen_cycle - mass_msgs[k].accept_cycle;
      if (fastest > 0) lap = int'(fastest);
      $display("round %0d: fastest MASS_DONE %0d cycles after its mass cancel", index, lap);
    end
    check_stimulus(index, pocket);
    foreach (generations[k]) check_generation(index, held, k);
    check_book();
    audit_storage(env);
    env.outcomes.delete();

    // Empty the four books for the next round
    foreach (instruments[j]) env.send(builder.mass_cancel(instruments[j], SCOPE_INSTRUMENT, 0));
    env.settle(40000);
  endtask

  task body();
    env.epoch_timeout = 40000;
    env.sb.keep_log   = 1'b1;
    env.keep_outcomes = 1'b1;
    for (int r = 0; r < rounds; r++) round(r);
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
    if (!env.loopback && by_sweeps + beside_messages == 0)
      env.error(
          "no MASS_CANCEL record came from a message, so the held rounds met no covered order");
    $display(
        "%0d held generations, %0d with MASS_DONE in the burst that carried their last removals by messages, %0d removed only by messages whose last record left after a first-round pass time; removals %0d in sweeps, %0d next to a message, %0d other",
        held_generations, behind_message, held_past_retire, by_sweeps, beside_messages,
        by_background);
  endtask
endclass

function automatic ldw_test make_done_hold_test(string name, ldw_env env);
  ldw_test_mass_done_hold mass_done_hold;
  if (name != "mass_done_hold") return null;
  mass_done_hold = new(env);
  return mass_done_hold;
endfunction
