// Crossing adds while a mass-cancel filter is open

// One participant's large book rests on instrument 12, and two other
// participants trade on the instruments under test. A mass cancel of that
// participant or of instrument 12 then stays open for as long as its removal
// runs, and every crossing add meets a live best order.
virtual class ldw_test_cross_rate extends ldw_test;
  localparam bit [7:0] Loaded = 12;
  localparam bit [15:0] Unrelated = 30;
  localparam bit [15:0] Resting = 20;
  localparam bit [15:0] Aggressor = 21;
  localparam int LoadLevels = 50;
  localparam int LoadDepth = 16;
  localparam int RestingDepth = 4;

  // Only a non-crossing limit add has a latency requirement (last ingress
  // beat to first report beat). We hold crossing adds to the same figure,
  // with and without a filter open.
  localparam int AckBound = 36;

  int            filter_scope;
  bit     [ 7:0] targets      [$]          = '{1, 2, 3, 4};
  bit     [63:0] next_id                   = 1;
  bit     [31:0] generation;
  longint        filter_opened             = -1;
  longint        filter_closed             = -1;

  // First records of the adds under test, by order ID
  bit            measured[bit     [63:0]];
  longint        acked[bit        [63:0]];
  longint        traded[bit       [63:0]];
  longint        ended[bit        [63:0]];
  longint        tapped_record             = -1;

  // A scope of -1 opens no filter
  function new(ldw_env env, string name, int filter_scope);
    super.new(env, name);
    this.filter_scope = filter_scope;
  endfunction

  function void take(ldw_record r);
    if (r.rec_type == REC_MASS_ACK && r.price == generation && filter_opened < 0)
      filter_opened = r.seen_cycle;
    if (r.rec_type == REC_MASS_DONE && r.other[31:0] == generation && filter_closed < 0)
      filter_closed = r.seen_cycle;
    if (!measured.exists(r.order_id) || r.rec_type == REC_MASS_CANCEL) return;
    if (r.rec_type == REC_ACK_ADD && !acked.exists(r.order_id)) acked[r.order_id] = r.seen_cycle;
    if (r.rec_type == REC_TRADE && !traded.exists(r.order_id)) traded[r.order_id] = r.seen_cycle;
    if (r.flags[0] && !ended.exists(r.order_id)) ended[r.order_id] = r.seen_cycle;
  endfunction

  task tap();
    forever begin
      longint newest = tapped_record;
      @(posedge env.ctrl.clk);
      foreach (env.seen_records[i]) begin
        ldw_record r = env.seen_records[i];
        if (r.seen_cycle <= tapped_record) continue;
        take(r);
        if (r.seen_cycle > newest) newest = r.seen_cycle;
      end
      tapped_record = newest;
    end
  endtask

  function bit [63:0] new_id();
    new_id  = next_id;
    next_id = next_id + 1;
  endfunction

  task throttle();
    while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
  endtask

  // Buys on the even slots of the target list and sells on the odd ones,
  // each against the other side's best level
  function ldw_msg aggressor(int slot, bit [7:0] order_type, bit [31:0] quantity);
    bit [7:0] side = slot % 2 ? SIDE_SELL : SIDE_BUY;
    ldw_msg m = builder.add(
        targets[slot],
        new_id(),
        side,
        side == SIDE_BUY ? 32'd1012 : 32'd988,
        quantity,
        Aggressor,
        order_type
    );
    measured[m.order_id] = 1'b1;
    return m;
  endfunction

  task rest_books();
    for (int level = 0; level < LoadLevels; level++)
      for (int n = 0; n < LoadDepth; n++) begin
        env.send(builder.add(Loaded, new_id(), SIDE_SELL, 32'(1500 + level), 5, Unrelated));
        throttle();
      end
    foreach (targets[t])
      for (int n = 0; n < RestingDepth; n++) begin
        bit [7:0] side = t % 2 ? SIDE_BUY : SIDE_SELL;
        env.send(builder.add(
                 targets[t], new_id(), side, side == SIDE_SELL ? 32'd1010 : 32'd990, 100, Resting));
        throttle();
      end
    env.settle();
  endtask

  // The add under test follows the mass cancel, so the filter applies to it
  // from its sequence point on. The wait lets the scan get going first.
  task open_filter();
    int waited = 0;
    if (filter_scope < 0) return;
    generation = env.model.generation + 1;
    env.send(builder.mass_cancel(
             Loaded, 8'(filter_scope), filter_scope == SCOPE_INSTRUMENT ? 16'd0 : Unrelated));
    while (filter_opened < 0 && waited++ < 2000) @(posedge env.ctrl.clk);
    if (filter_opened < 0) env.error($sformatf("no MASS_ACK of generation %0d", generation));
    env.wait_cycles(100);
  endtask

  task wait_ended(ldw_msg batch[$], int timeout);
    int waited = 0;
    foreach (batch[i])
      while (!ended.exists(
          batch[i].order_id
      ) && waited < timeout) begin
        @(posedge env.ctrl.clk);
        waited++;
      end
    foreach (batch[i])
      if (!ended.exists(batch[i].order_id))
        env.error($sformatf("no terminal record of %s", batch[i].describe()));
  endtask

  function longint last_end(ldw_msg batch[$]);
    last_end = 0;
    foreach (batch[i])
    if (ended.exists(batch[i].order_id) && ended[batch[i].order_id] > last_end)
      last_end = ended[batch[i].order_id];
  endfunction

  // A filter that closed early would leave figures taken with no filter open
  function void check_open(longint last);
    if (filter_scope < 0 || env.loopback) return;
    if (filter_closed >= 0 && filter_closed <= last)
      env.error($sformatf(
                "filter of generation %0d closed at cycle %0d, before the last add under test ended at cycle %0d",
                generation,
                filter_closed,
                last
                ));
  endfunction

  function void show_filter();
    if (filter_scope < 0) return;
    $display(
        "%s: filter of generation %0d open from MASS_ACK at cycle %0d to MASS_DONE at cycle %0d",
        name, generation, filter_opened, filter_closed);
  endfunction
endclass

// Lone crossing limit and IOC adds, each sent once the one before has ended
class ldw_test_cross_rate_latency extends ldw_test_cross_rate;
  localparam int Quantity = 3;

  int rounds = 2;

  function new(ldw_env env, string name, int filter_scope);
    super.new(env, name, filter_scope);
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  task body();
    string  kind_name  [2] = '{"limit", "IOC"};
    longint ack_worst  [2] = '{0, 0};
    longint ack_total  [2] = '{0, 0};
    longint trade_worst[2] = '{0, 0};
    longint trade_total[2] = '{0, 0};
    int     count      [2] = '{0, 0};
    ldw_msg sent       [$];
    ldw_msg one        [$];
    longint accepted;

    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    fork
      tap();
    join_none
    rest_books();
    open_filter();

    for (int round = 0; round < rounds; round++)
      for (int kind = 0; kind < 2; kind++)
        foreach (targets[t]) begin
          ldw_msg m = aggressor(t, kind == 0 ? OT_LIMIT : OT_IOC, Quantity);
          one = '{m};
          env.send_now(m, accepted);
          wait_ended(one, 4000);
          sent.push_back(m);
          env.wait_cycles(50);
        end
    check_open(last_end(sent));

    foreach (sent[i]) begin
      ldw_msg m = sent[i];
      int     kind = m.order_type == OT_IOC;
      longint ack;
      longint trade;
      if (!acked.exists(m.order_id) || !traded.exists(m.order_id)) begin
        env.error($sformatf("no ACK_ADD or no TRADE of %s", m.describe()));
        continue;
      end
      ack   = acked[m.order_id] - m.accept_cycle;
      trade = traded[m.order_id] - m.accept_cycle;
      $display(
          "%s: %0s %0s on i%0d, ACK_ADD %0d cycles and first TRADE %0d cycles after the last beat",
          name, kind_name[kind], m.side == SIDE_BUY ? "buy" : "sell", m.instrument, ack, trade);
      count[kind]++;
      ack_total[kind] += ack;
      trade_total[kind] += trade;
      if (ack > ack_worst[kind]) ack_worst[kind] = ack;
      if (trade > trade_worst[kind]) trade_worst[kind] = trade;
    end

    for (int kind = 0; kind < 2; kind++) begin
      if (count[kind] == 0) continue;
      $display(
          "%s: %0d crossing %s adds, ACK_ADD mean %0.1f worst %0d cycles, first TRADE mean %0.1f worst %0d cycles (bound %0d on ACK_ADD)",
          name, count[kind], kind_name[kind], real'(ack_total[kind]) / count[kind],
          ack_worst[kind], real'(trade_total[kind]) / count[kind], trade_worst[kind], AckBound);
      if (!env.loopback && ack_worst[kind] > AckBound)
        env.error($sformatf(
                  "crossing %s add acknowledged %0d cycles after its last beat, above %0d",
                  kind_name[kind],
                  ack_worst[kind],
                  AckBound
                  ));
    end

    env.settle();
    show_filter();
    env.check_counters();
  endtask
endclass

// Crossing adds back to back on six instruments, first with no filter and
// then with the participant filter open. No message rate is given for
// crossing adds, so the figures are printed and not bounded.
class ldw_test_cross_rate_sustained extends ldw_test_cross_rate;
  int adds = 120;

  function new(ldw_env env);
    super.new(env, "cross_rate_sustained", SCOPE_PARTICIPANT);
    targets = '{1, 2, 3, 4, 5, 6};
    void'($value$plusargs("adds=%d", adds));
  endfunction

  task stream(string label, output longint finished);
    ldw_msg batch[$];
    longint stalls = env.ingress.stall_cycles;
    longint first;
    for (int n = 0; n < adds; n++) begin
      ldw_msg m = aggressor(n % targets.size(), (n / targets.size()) % 2 ? OT_IOC : OT_LIMIT, 1);
      batch.push_back(m);
      env.send(m);
    end
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
    wait_ended(batch, 100 * adds);
    first    = batch[0].accept_cycle;
    finished = last_end(batch);
    $display(
        "%s, %s: %0d crossing adds on %0d instruments taken at %0.1f cycles each, the last ended %0d cycles after the first was taken (%0.1f cycles an add), %0d cycles of ingress backpressure",
        name, label, adds, targets.size(), real'(batch[adds-1].accept_cycle - first) / (adds - 1),
        finished - first, real'(finished - first) / adds, env.ingress.stall_cycles - stalls);
  endtask

  task body();
    longint finished;
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    fork
      tap();
    join_none
    rest_books();
    stream("no filter", finished);
    env.settle();
    open_filter();
    stream("participant filter open", finished);
    check_open(finished);
    env.settle();
    show_filter();
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_cross_rate_test(string name, ldw_env env);
  ldw_test_cross_rate_latency   latency;
  ldw_test_cross_rate_sustained sustained;
  case (name)
    "cross_rate_no_filter": begin
      latency = new(env, name, -1);
      return latency;
    end
    "cross_rate_participant": begin
      latency = new(env, name, SCOPE_PARTICIPANT);
      return latency;
    end
    "cross_rate_instrument": begin
      latency = new(env, name, SCOPE_INSTRUMENT);
      return latency;
    end
    "cross_rate_sustained": begin
      sustained = new(env);
      return sustained;
    end
    default: return null;
  endcase
endfunction
