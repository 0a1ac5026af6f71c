// Level creates while two walks and a mass-cancel purge keep the level server busy

// Instruments 0 and 1 hold one own order on each of many ask levels, and
// buys of the same participant under skip walk the whole ladder again and
// again, asking for the next level every few cycles and changing nothing.
// Instrument 4 is mass cancelled and filled again, so its background removal
// reads levels throughout. Meanwhile passive adds on instruments 8 to 13 each
// open a new level. Every one of them must be acknowledged while the walks
// still run.
class ldw_test_level_age extends ldw_test;
  localparam int WalkLevels = 120;
  localparam bit [31:0] WalkPrice = 300;
  localparam int PurgeLevels = 40;
  localparam int PurgeDepth = 4;
  localparam int Probes = 96;
  localparam int ProbeGap = 24;
  localparam int TrailingWalks = 2;

  bit     [ 7:0] walkers        [2]           = '{8'd0, 8'd1};
  bit     [ 7:0] purged                       = 8'd4;
  bit     [63:0] next_walk_id                 = 10_000;

  // Walks sent and ended per instrument, and the end of the last one
  int            walks_sent     [2];
  int            walks_ended    [2];
  longint        last_walk_end;
  bit     [63:0] walk_ids[bit        [63:0]];

  // Probe adds and the cycle of their ACK_ADD, by order ID
  ldw_msg        probe_msgs     [$];
  bit            probe_ids[bit       [63:0]];
  longint        acked_cycle[bit     [63:0]];
  bit            walking;

  longint        tapped_cycle                 = -1;
  int            purges;

  function new(ldw_env env);
    super.new(env, "level_age");
  endfunction

  function void take(ldw_record r);
    if (r.rec_type == REC_ACK_ADD && r.instrument >= 8'd8 && probe_ids.exists(
            r.order_id
        ) && !acked_cycle.exists(
            r.order_id
        ))
      acked_cycle[r.order_id] = r.seen_cycle;
    if (r.rec_type == REC_EXPIRE && walk_ids.exists(r.order_id) && r.instrument < 8'd2) begin
      walks_ended[r.instrument]++;
      if (r.seen_cycle > last_walk_end) last_walk_end = r.seen_cycle;
    end
  endfunction

  task tap();
    forever begin
      longint newest = tapped_cycle;
      @(posedge env.ctrl.clk);
      foreach (env.seen_records[i]) begin
        if (env.seen_records[i].seen_cycle <= tapped_cycle) continue;
        take(env.seen_records[i]);
        if (env.seen_records[i].seen_cycle > newest) newest = env.seen_records[i].seen_cycle;
      end
      tapped_cycle = newest;
    end
  endtask

  task books();
    foreach (walkers[w])
      for (int level = 0; level < WalkLevels; level++)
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
  function ldw_msg walk(int w);
    walk_ids[next_walk_id] = 1'b1;
    walks_sent[w]++;
    return builder.add(
        walkers[w],
        next_walk_id++,
        SIDE_BUY,
        WalkPrice + WalkLevels - 1,
        5,
        16'(1 + w),
        OT_IOC,
        POL_SKIP
    );
  endfunction

  // Each walker has at most two walks in flight, so the dispatch store keeps
  // room for the probes
  task keep_walking();
    foreach (walkers[w]) if (walks_sent[w] - walks_ended[w] < 2) env.send(walk(w));
  endtask

  task mass_cancel_purged();
    env.send(builder.mass_cancel(purged, SCOPE_INSTRUMENT, 0));
    purges++;
  endtask

  task body();
    int     done;
    int     latencies [$];
    longint worst = 0;
    longint total = 0;
    string  line;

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
    repeat (TrailingWalks) begin
      while (walks_sent[0] - walks_ended[0] >= 2 || walks_sent[1] - walks_ended[1] >= 2)
      @(posedge env.ctrl.clk);
      foreach (walkers[w]) env.send(walk(w));
    end
    walking = 1'b0;
    env.settle();
    env.wait_cycles(2 * env.lag);

    // Latency of every probe, from its last beat to its ACK_ADD
    line = "";
    foreach (probe_msgs[i]) begin
      bit [63:0] id = probe_msgs[i].order_id;
      longint    latency;
      if (!acked_cycle.exists(id)) begin
        env.error($sformatf("probe add %0d never acknowledged", id));
        continue;
      end
      latency = acked_cycle[id] - probe_msgs[i].accept_cycle;
      latencies.push_back(int'(latency));
      total += latency;
      if (latency > worst) worst = latency;
      if (!env.loopback && acked_cycle[id] > last_walk_end)
        env.error($sformatf(
                  "probe add %0d acknowledged in cycle %0d, after the last walk ended in cycle %0d",
                  id,
                  acked_cycle[id],
                  last_walk_end
                  ));
      line = {line, $sformatf(" %0d", latencies[$])};
    end
    $display("level_age: probe latencies in cycles:%s", line);
    if (latencies.size() > 0)
      $display(
          "level_age: %0d probes, mean %0d, worst %0d cycles, %0d walks, %0d purges",
          latencies.size(),
          total / latencies.size(),
          worst,
          walks_ended[0] + walks_ended[1],
          purges
      );
    if (!env.loopback && walks_ended[0] + walks_ended[1] != walks_sent[0] + walks_sent[1])
      env.error($sformatf(
                "%0d walks ended of %0d sent",
                walks_ended[0] + walks_ended[1],
                walks_sent[0] + walks_sent[1]
                ));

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
