// Level creates while two sweeps and a mass-cancel purge keep the level server busy

// Both walk contexts take a ladder of one-order levels each while the purge
// removes another book, and lone passive adds open new levels meanwhile
class ldw_test_level_age extends ldw_test;
  localparam bit [31:0] LadderPrice = 300;
  localparam bit [7:0] Purged = 4;
  localparam int PurgeLevels = 40;
  localparam int PurgeDepth = 4;
  localparam int ProbesPerRound = 120;

  // An add that creates its level is acknowledged within AckBound cycles of
  // its last beat. An idle engine takes 36 for an add at a live level, and
  // the create is one more level operation of 8 cycles. The level server
  // answers each of the two level operations within 56 cycles instead of 8,
  // and each of the three bucket accesses of the allocation can wait 16
  // cycles behind walk reads: 36 + 8 + 2 * 48 + 3 * 16.
  localparam int AckBound = 188;

  int ladder_levels = 100;
  int rounds = 3;

  // +skip walks the ladders under skip with their own participant instead,
  // which keeps them and asks for levels faster, with no delete or trade
  bit skip;
  bit [7:0] sweepers[2] = '{8'd0, 8'd1};
  bit [63:0] next_sweep_id = 10_000;
  bit [63:0] next_probe_id = 500;

  // Sweeps by order ID, and the cycle each ended with its EXPIRE
  bit sweep_ids[bit [63:0]];
  longint sweep_end[bit [63:0]];
  ldw_msg sweep_msgs[$];

  // Probe adds and the cycles of their ACK_ADD
  ldw_msg probes[$];
  bit probe_ids[bit [63:0]];
  longint acked_cycle[bit [63:0]];
  longint tapped_record = -1;

  function new(ldw_env env);
    super.new(env, "level_age");
    void'($value$plusargs("ladder_levels=%d", ladder_levels));
    void'($value$plusargs("rounds=%d", rounds));
    skip = $test$plusargs("skip");
  endfunction

  function void take(ldw_record r);
    if (r.rec_type == REC_ACK_ADD && probe_ids.exists(
            r.order_id
        ) && !acked_cycle.exists(
            r.order_id
        ))
      acked_cycle[r.order_id] = r.seen_cycle;
    if (r.rec_type == REC_EXPIRE && sweep_ids.exists(r.order_id))
      sweep_end[r.order_id] = r.seen_cycle;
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

  task throttle();
    while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
  endtask

  task fill_ladders();
    foreach (sweepers[s])
      for (int level = 0; level < ladder_levels; level++) begin
        env.send(builder.add(
                 sweepers[s],
                 next_sweep_id++,
                 SIDE_SELL,
                 LadderPrice + 32'(level),
                 32'(1 + level % 3),
                 16'(1 + s)
                 ));
        throttle();
      end
  endtask

  task fill_purged(int round);
    bit [63:0] id = 64'(1000 * (round + 1));
    for (int level = 0; level < PurgeLevels; level++)
      for (int n = 0; n < PurgeDepth; n++) begin
        env.send(builder.add(
                 Purged,
                 id++,
                 n % 2,
                 n % 2 ? 32'(700 + level) : 32'(600 - level),
                 32'(1 + n),
                 16'(3 + n % 3)
                 ));
        throttle();
      end
  endtask

  function bit sweeping(bit [63:0] ids[$]);
    foreach (ids[i]) if (!sweep_end.exists(ids[i])) return 1'b1;
    return 1'b0;
  endfunction

  task round(int index, ref int sent, ref longint last_end);
    bit     [63:0] ids         [$];
    ldw_msg        round_probes[$];
    int            done;

    if (!skip || index == 0) fill_ladders();
    fill_purged(index);
    env.settle();

    // Purge and both sweeps together. Each sweep asks for more than its ladder
    // holds, so it ends in EXPIRE.
    done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(Purged, SCOPE_INSTRUMENT, 0));
    foreach (sweepers[s]) begin
      ldw_msg m = builder.add(
          sweepers[s],
          next_sweep_id,
          SIDE_BUY,
          LadderPrice + 32'(ladder_levels - 1),
          32'(2 * ladder_levels + 1),
          skip ? 16'(1 + s) : 16'(9),
          OT_IOC,
          skip ? POL_SKIP : 8'(0)
      );
      sweep_ids[next_sweep_id] = 1'b1;
      sweep_msgs.push_back(m);
      ids.push_back(next_sweep_id++);
      env.send(m);
    end
    env.wait_cycles(40);

    // Probes only while both sweeps run, one at a time on the ingress
    while (round_probes.size() < ProbesPerRound && !sweep_end.exists(
        ids[0]
    ) && !sweep_end.exists(
        ids[1]
    )) begin
      int p = probes.size();
      ldw_msg m = builder.add(
          8'(8 + p % 6),
          next_probe_id,
          p % 2,
          p % 2 ? 32'(900 + p / 6) : 32'(250 - p / 6),
          32'(1 + p % 5),
          16'(6 + p % 2)
      );
      probe_ids[next_probe_id++] = 1'b1;
      probes.push_back(m);
      round_probes.push_back(m);
      env.send(m);
      env.wait_cycles(19 + p % 11);
    end
    sent += round_probes.size();
    while (sweeping(ids)) @(posedge env.ctrl.clk);
    foreach (ids[i]) if (sweep_end[ids[i]] > last_end) last_end = sweep_end[ids[i]];
    env.settle();

    // Empty books for the next round
    foreach (round_probes[i])
      env.send(builder.cancel(round_probes[i].instrument, round_probes[i].order_id));
    for (int i = 0; i < 50000 && env.sb.type_seen[REC_MASS_DONE[3:0]] <= done; i += 10)
      env.wait_cycles(10);
    if (env.sb.type_seen[REC_MASS_DONE[3:0]] <= done)
      env.error($sformatf("round %0d: no MASS_DONE of the purge", index));
    env.settle();
  endtask

  task body();
    int     sent = 0;
    int     waited = 0;
    longint fastest = -1;
    longint last_end = 0;
    longint worst = 0;
    longint total = 0;
    string  line = "";

    fork
      tap();
    join_none
    for (int r = 0; r < rounds; r++) round(r, sent, last_end);
    if (skip) foreach (sweepers[s]) env.send(builder.mass_cancel(sweepers[s], SCOPE_INSTRUMENT, 0));
    env.settle();
    env.wait_cycles(2 * env.lag);

    // Cycles per level of each sweep, from its last beat to its EXPIRE
    line = "";
    foreach (sweep_msgs[i])
      if (sweep_end.exists(sweep_msgs[i].order_id))
        line = {
          line,
          $sformatf(
              " %0.1f",
              real'(sweep_end[sweep_msgs[i].order_id] - sweep_msgs[i].accept_cycle) / ladder_levels
          )
        };
    $display("level_age: cycles per level of each sweep:%s", line);
    line = "";

    foreach (probes[i]) begin
      bit     [63:0] id = probes[i].order_id;
      longint        latency;
      if (!acked_cycle.exists(id)) begin
        env.error($sformatf("probe add %0d: no ACK_ADD", id));
        continue;
      end
      latency = acked_cycle[id] - probes[i].accept_cycle;
      total += latency;
      if (latency > worst) worst = latency;
      if (fastest < 0 || latency < fastest) fastest = latency;
      if (!env.loopback && latency > AckBound)
        env.error($sformatf(
                  "probe add %0d on instrument %0d acknowledged %0d cycles after its last beat, bound %0d",
                  id,
                  probes[i].instrument,
                  latency,
                  AckBound
                  ));
      line = {line, $sformatf(" %0d", latency)};
    end

    // Probes held back for more than the 8 cycles that start the age hold
    foreach (probes[i])
      if (acked_cycle.exists(
              probes[i].order_id
          ) && acked_cycle[probes[i].order_id] - probes[i].accept_cycle > fastest + 8)
        waited++;
    $display("level_age: ACK_ADD latencies in cycles:%s", line);
    $display(
        "level_age: %0d probes in %0d rounds of %0d-level sweeps, mean %0d, fastest %0d, worst %0d",
        probes.size(), rounds, ladder_levels, probes.size() > 0 ? total / probes.size() : 0,
        fastest, worst);
    $display(
        "level_age: %0d probes more than 8 cycles slower than the fastest, sweeps ended by cycle %0d",
        waited, last_end);
    if (!env.loopback && sent < 20 * rounds)
      env.error($sformatf("only %0d probes were sent while both sweeps ran", sent));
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
