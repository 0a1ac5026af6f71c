// Level creates while walks and a mass-cancel purge keep the level server busy

// Instruments 0 and 1 hold one own order on each of many ask levels, and
// buys of the same participant under skip walk the whole ladder again and
// again, asking for the next level at every step and changing nothing.
// Instrument 4 is mass cancelled, and its background removal reads levels
// while passive adds on instruments 8 to 13 each open a new level. Every add
// must be acknowledged while the walks still run. The level server answers a
// create within 56 cycles of taking it, so a create held back by the walks and
// the purge shows as an add latency well above the 36 cycles of an idle block.
class ldw_test_level_age extends ldw_test;
  localparam bit [31:0] WalkPrice = 300;
  localparam int PurgeLevels = 40;
  localparam int PurgeDepth = 4;
  localparam int Probes = 96;
  localparam int ProbeGap = 24;
  localparam int TrailingWalks = 2;

  // +walkers=<n> walks on more instruments, with shorter ladders to stay
  // below the level capacity
  bit [7:0] walk_pool[$] = '{8'd0, 8'd1, 8'd2, 8'd3, 8'd5, 8'd6, 8'd7, 8'd14, 8'd15};
  bit [7:0] walkers[$];
  int walk_levels = 120;
  bit [7:0] purged = 8'd4;
  bit [63:0] next_walk_id = 10_000;

  // Walks sent and ended per instrument, and the end of the last one
  int walks_sent[int];
  int walks_ended[int];
  ldw_msg walk_msgs[bit [63:0]];
  longint walk_cycles;
  longint last_walk_end;

  // Probe adds, and the cycles of their ACK_ADD and first delta
  ldw_msg probe_msgs[$];
  bit probe_ids[bit [63:0]];
  longint acked_cycle[bit [63:0]];
  int probe_level[bit [40:0]];
  longint delta_cycle[int];
  bit walking;

  longint tapped_record = -1;
  longint tapped_delta = -1;
  int purges;

  function new(ldw_env env);
    int count = 2;
    super.new(env, "level_age");
    void'($value$plusargs("walkers=%d", count));
    for (int w = 0; w < count && w < walk_pool.size(); w++) walkers.push_back(walk_pool[w]);
    if (count > 2) walk_levels = 240 / count;
    void'($value$plusargs("walk_levels=%d", walk_levels));
  endfunction

  function void take(ldw_record r);
    if (r.rec_type == REC_ACK_ADD && r.instrument >= 8'd8 && probe_ids.exists(
            r.order_id
        ) && !acked_cycle.exists(
            r.order_id
        ))
      acked_cycle[r.order_id] = r.seen_cycle;
    if (r.rec_type == REC_EXPIRE && walk_msgs.exists(r.order_id)) begin
      walks_ended[r.instrument]++;
      walk_cycles += r.seen_cycle - walk_msgs[r.order_id].accept_cycle;
      if (r.seen_cycle > last_walk_end) last_walk_end = r.seen_cycle;
    end
  endfunction

  task tap();
    forever begin
      longint newest_record = tapped_record;
      longint newest_delta = tapped_delta;
      @(posedge env.ctrl.clk);
      foreach (env.seen_records[i]) begin
        ldw_record r = env.seen_records[i];
        if (r.seen_cycle <= tapped_record) continue;
        take(r);
        if (r.seen_cycle > newest_record) newest_record = r.seen_cycle;
      end
      foreach (env.seen_deltas[i]) begin
        ldw_delta d = env.seen_deltas[i];
        if (d.seen_cycle <= tapped_delta) continue;
        if (probe_level.exists(d.key()) && !delta_cycle.exists(probe_level[d.key()]))
          delta_cycle[probe_level[d.key()]] = d.seen_cycle;
        if (d.seen_cycle > newest_delta) newest_delta = d.seen_cycle;
      end
      tapped_record = newest_record;
      tapped_delta  = newest_delta;
    end
  endtask

  task books();
    foreach (walkers[w])
      for (int level = 0; level < walk_levels; level++)
        env.send(builder.add(
                 walkers[w],
                 64'(1 + level),
                 SIDE_SELL,
                 WalkPrice + 32'(level),
                 32'(3 + level % 4),
                 16'(1 + w)
                 ));
    fill_purged();
    env.settle();
  endtask

  task fill_purged();
    bit [63:0] id = 64'(1000 * (purges + 1));
    for (int level = 0; level < PurgeLevels; level++)
      for (int n = 0; n < PurgeDepth; n++) begin
        env.send(builder.add(
                 purged,
                 id++,
                 n % 2,
                 n % 2 ? 32'(700 + level) : 32'(600 - level),
                 32'(1 + n),
                 16'(3 + n % 3)
                 ));
        throttle();
      end
  endtask

  task throttle();
    while (env.ingress.pending.size() > 8) begin
      if (walking) keep_walking();
      @(posedge env.ctrl.clk);
    end
  endtask

  // A buy of the ladder's own participant that walks every level under skip
  task send_walk(int w);
    ldw_msg m = builder.add(
        walkers[w],
        next_walk_id,
        SIDE_BUY,
        WalkPrice + 32'(walk_levels - 1),
        5,
        16'(1 + w),
        OT_IOC,
        POL_SKIP
    );
    walk_msgs[next_walk_id++] = m;
    walks_sent[walkers[w]]++;
    env.send(m);
  endtask

  function int in_flight(int w);
    return walks_sent[walkers[w]] - (walks_ended.exists(walkers[w]) ? walks_ended[walkers[w]] : 0);
  endfunction

  // Each walker has at most two walks in flight, so the dispatch store keeps
  // room for the probes
  task keep_walking();
    foreach (walkers[w]) if (in_flight(w) < 2) send_walk(w);
  endtask

  task mass_cancel_purged();
    env.send(builder.mass_cancel(purged, SCOPE_INSTRUMENT, 0));
    purges++;
  endtask

  task body();
    int     done;
    int     ended = 0;
    int     sent = 0;
    longint worst = 0;
    longint total = 0;
    longint worst_delta = 0;
    string  line = "";
    string  delta_line = "";

    foreach (walkers[w]) walks_sent[walkers[w]] = 0;
    fork
      tap();
    join_none
    books();

    // Walks first, then the purge, then a probe every ProbeGap cycles
    walking = 1'b1;
    repeat (2) keep_walking();
    env.wait_cycles(40);
    mass_cancel_purged();
    for (int p = 0; p < Probes; p++) begin
      bit [7:0] instrument = 8'(8 + p % 6);
      ldw_msg m = builder.add(
          instrument,
          64'(500 + p),
          p % 2,
          p % 2 ? 32'(900 + p) : 32'(200 - p),
          32'(1 + p % 5),
          16'(6 + p % 2)
      );
      probe_ids[m.order_id] = 1'b1;
      probe_level[level_key(m.instrument, m.side[0], m.price)] = p;
      probe_msgs.push_back(m);
      env.send(m);
      for (int c = 0; c < ProbeGap; c++) begin
        keep_walking();
        @(posedge env.ctrl.clk);
      end

      // The purge is renewed whenever its removal has finished
      if (p % 32 == 31) begin
        done = env.sb.type_seen[REC_MASS_DONE[3:0]];
        if (done >= purges) begin
          fill_purged();
          mass_cancel_purged();
        end
      end
    end
    walking = 1'b0;
    repeat (TrailingWalks) begin
      foreach (walkers[w]) while (in_flight(w) >= 2) @(posedge env.ctrl.clk);
      foreach (walkers[w]) send_walk(w);
    end
    env.settle();
    env.wait_cycles(2 * env.lag);

    // Latency of every probe from its last beat to its ACK_ADD and to the
    // first delta of its level
    foreach (probe_msgs[i]) begin
      bit     [63:0] id = probe_msgs[i].order_id;
      longint        latency;
      if (!acked_cycle.exists(id) || !delta_cycle.exists(i)) begin
        env.error($sformatf("probe add %0d: no ACK_ADD or no delta of its level", id));
        continue;
      end
      latency = acked_cycle[id] - probe_msgs[i].accept_cycle;
      total += latency;
      if (latency > worst) worst = latency;
      if (delta_cycle[i] - probe_msgs[i].accept_cycle > worst_delta)
        worst_delta = delta_cycle[i] - probe_msgs[i].accept_cycle;
      if (!env.loopback && acked_cycle[id] > last_walk_end)
        env.error($sformatf(
                  "probe add %0d acknowledged in cycle %0d, after the last walk ended in cycle %0d",
                  id,
                  acked_cycle[id],
                  last_walk_end
                  ));
      line = {line, $sformatf(" %0d", latency)};
      delta_line = {delta_line, $sformatf(" %0d", delta_cycle[i] - probe_msgs[i].accept_cycle)};
    end
    foreach (walkers[w]) begin
      sent += walks_sent[walkers[w]];
      if (walks_ended.exists(walkers[w])) ended += walks_ended[walkers[w]];
    end
    $display("level_age: ACK_ADD latencies in cycles:%s", line);
    $display("level_age: first delta latencies in cycles:%s", delta_line);
    $display("level_age: %0d probes, ACK_ADD mean %0d worst %0d, delta worst %0d cycles",
             probe_msgs.size(), total / probe_msgs.size(), worst, worst_delta);
    $display("level_age: %0d walkers of %0d levels, %0d walks of %0d cycles on average, %0d purges",
             walkers.size(), walk_levels, ended, ended > 0 ? walk_cycles / ended : 0, purges);
    if (!env.loopback && ended != sent)
      env.error($sformatf("%0d walks ended of %0d sent", ended, sent));

    // The books as the model has them, then empty
    foreach (walkers[w]) env.send(builder.mass_cancel(walkers[w], SCOPE_INSTRUMENT, 0));
    env.send(builder.mass_cancel(purged, SCOPE_INSTRUMENT, 0));
    for (int i = 8; i < 14; i++) env.send(builder.mass_cancel(8'(i), SCOPE_INSTRUMENT, 0));
    env.settle();
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_level_age_test(string name, ldw_env env);
  ldw_test_level_age level_age;
  case (name)
    "level_age": begin
      level_age = new(env);
      return level_age;
    end
    default: return null;
  endcase
endfunction
