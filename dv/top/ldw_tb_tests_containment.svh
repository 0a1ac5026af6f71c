// Level deletes that fault, and what may become of the level's chain

// A level of the faulted instrument is emptied by cancels or by a sweep while
// its bitmap word does not decode, so its delete faults. Another instrument
// then takes every bucket that the chain would have freed, the faulted
// instrument adds at the same price again, and its mass cancel recovers it.
// The other instruments are checked exactly. The faulted one is checked by
// rule, and each of its orders must end with exactly one terminal record.
class ldw_test_delete_fault extends ldw_test;
  localparam int FillerRounds = 3;
  localparam int FillerLevels = 14;
  localparam int FillerDepth = 100;
  localparam int BitmapWords = 32;

  bit            by_sweep;
  bit     [ 7:0] faulted                = 8'd3;
  bit     [ 7:0] other                  = 8'd5;
  bit     [ 7:0] filler                 = 8'd7;
  bit     [31:0] price                  = 300;
  bit     [ 7:0] side;
  int            resting                = 10;
  bit     [31:0] level_total;

  // Records of the faulted instrument, tapped before the scoreboard sees them
  bit            tapping;
  longint        tapped_cycle           = -1;
  bit            named[bit     [63:0]];
  int            terminals[bit [63:0]];
  int            trades;
  int            faults;

  function new(ldw_env env, string name, bit by_sweep);
    super.new(env, name);
    this.by_sweep = by_sweep;
    side = by_sweep ? SIDE_SELL : SIDE_BUY;
  endfunction

  function void take(ldw_record r);
    if (r.instrument != faulted) return;
    case (r.rec_type)
      REC_ACK_ADD: begin
        if (named.exists(r.order_id))
          env.error($sformatf("order acknowledged a second time: %s", r.describe()));
        named[r.order_id] = 1'b1;
      end
      REC_REJECT: if (r.flags[0]) named[r.order_id] = 1'b1;
      REC_TRADE, REC_STP: begin
        if (r.rec_type == REC_TRADE) trades++;
        if (r.flags[1]) terminals[r.other]++;
      end
      REC_FAULT: faults++;
      default: ;
    endcase
    if (r.flags[0] && r.rec_type != REC_MASS_ACK && r.rec_type != REC_MASS_DONE)
      terminals[r.order_id]++;
  endfunction

  task tap();
    forever begin
      longint newest = tapped_cycle;
      @(posedge env.ctrl.clk);
      if (!tapping) continue;
      foreach (env.seen_records[i]) begin
        if (env.seen_records[i].seen_cycle <= tapped_cycle) continue;
        take(env.seen_records[i]);
        if (env.seen_records[i].seen_cycle > newest) newest = env.seen_records[i].seen_cycle;
      end
      tapped_cycle = newest;
    end
  endtask

  task throttle();
    while (env.ingress.pending.size() > 16) @(posedge env.ctrl.clk);
  endtask

  task wait_mass_done(int count);
    for (int i = 0; i < 50000 && env.sb.type_seen[REC_MASS_DONE[3:0]] < count; i += 10)
      env.wait_cycles(10);
    if (env.sb.type_seen[REC_MASS_DONE[3:0]] < count)
      env.error("MASS_DONE not seen within 50,000 cycles");
  endtask

  // Every bucket is handed out once, so that a freed chain is the next to go
  task use_every_bucket();
    bit [63:0] id = 64'd100_000;
    for (int round = 0; round < FillerRounds; round++) begin
      int done = env.sb.type_seen[REC_MASS_DONE[3:0]];
      for (int level = 0; level < FillerLevels; level++) begin
        for (int n = 0; n < FillerDepth; n++) begin
          env.send(builder.add(
                   filler, id++, SIDE_BUY, 32'(200 + level), 32'(1 + n % 5), 16'(1 + n % 4)));
          throttle();
        end
      end
      env.settle();
      env.send(builder.mass_cancel(filler, SCOPE_INSTRUMENT, 0));
      env.settle();
      wait_mass_done(done + 1);
    end
  endtask

  task drop_error_log();
    bit [31:0] count;
    env.read_reg(REG_ERRLOG_COUNT, count);
    repeat (count) env.write_reg(REG_ERRLOG_POP, 0);
  endtask

  // The bitmap word of the level must be the one the block reports
  task check_error_log(int address);
    bit [31:0] count;
    bit [31:0] data;
    bit [31:0] logged_address;
    bit        found = 1'b0;
    env.read_reg(REG_ERRLOG_COUNT, count);
    for (int i = 0; i < int'(count); i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, logged_address);
      $display("error log: kind %0d RAM %0d instrument %0d (valid %0d) address %0d", data[7:0],
               data[15:8], data[23:16], data[24], logged_address);
      if (data[7:0] == ERRLOG_ECC_UNCORRECTABLE && data[15:8] == RAM_LEVEL_BITMAP &&
          int'(logged_address) == address)
        found = 1'b1;
      env.write_reg(REG_ERRLOG_POP, 0);
    end
    if (!env.loopback && !found)
      env.error($sformatf("no uncorrectable bitmap entry at address %0d in the error log", address
                ));
  endtask

  task body();
    bit [63:0] id;
    int        row;
    int        address;
    int        done;
    int        faults_before;
    int        waited = 0;

    tapping = 1'b1;
    fork
      tap();
    join_none
    use_every_bucket();

    // Books: the level to fault, one more level on each side, and the other
    // instrument's orders
    for (int n = 0; n < resting; n++) begin
      env.send(builder.add(faulted, 64'(1 + n), side, price, 32'(2 + n), 16'(1 + n % 3)));
      level_total += 32'(2 + n);
    end
    for (int n = 0; n < 4; n++) begin
      env.send(builder.add(faulted, 64'(20 + n), side, by_sweep ? 320 : 200, 3, 2));
      env.send(builder.add(faulted, 64'(30 + n), !side, by_sweep ? 100 : 1500, 4, 2));
    end
    for (int n = 0; n < 12; n++)
      env.send(builder.add(other, 64'(500 + n), n % 2, n % 2 ? 700 : 600, 32'(5 + n), 16'(4)));
    env.settle();
    drop_error_log();

    // Cancels take the level down to its last order
    if (!by_sweep) begin
      for (int n = 1; n < resting; n++) env.send(builder.cancel(faulted, 64'(1 + n)));
      env.settle();
    end

    // From here on the faulted instrument is checked by rule
    env.sb.by_rule[faulted] = 1'b1;
    faults_before = env.sb.faults_seen;
    row = int'(faulted) * 2 + int'(side);
    address = row * BitmapWords + int'(price[10:6]);
    env.flip(RAM_LEVEL_BITMAP, 0, address, 1, int'(price % 64) + 1, int'(price % 64) + 2);
    if (by_sweep) env.send(builder.add(faulted, 40, !side, price, level_total, 9));
    else env.send(builder.cancel(faulted, 1));
    env.settle();
    while (env.sb.faults_seen == faults_before && waited < 5000) begin
      @(posedge env.ctrl.clk);
      waited++;
    end
    env.wait_cycles(200);
    if (!env.loopback && env.sb.faults_seen == faults_before)
      env.error("no FAULT record from the message that emptied the level");
    if (by_sweep && !env.loopback && trades != resting)
      env.error($sformatf("%0d trades before the fault, so the level was not emptied", trades));
    check_error_log(address);
    env.expect_reg(REG_FAULT_HALT + 16'(4 * (faulted / 32)), 32'(1) << (faulted % 32),
                   "FAULT_HALT after the delete fault");

    // Enough buckets for the other instrument to take the chain, had it been freed
    id = 600;
    for (int n = 0; n < 64; n++) begin
      env.send(builder.add(other, id++, SIDE_BUY, 32'(610 + n / 32), 32'(1 + n % 7), 16'(5)));
      throttle();
    end
    env.settle();

    // No bucket of the faulted level may have been handed out again
    audit_storage(env, faulted);

    // Again at the faulted price, without crossing, then the recovery
    env.send(builder.add(faulted, 41, side, price, 6, 2));
    env.settle();
    done = env.sb.type_seen[REC_MASS_DONE[3:0]];
    env.send(builder.mass_cancel(faulted, SCOPE_INSTRUMENT, 0));
    env.settle();
    wait_mass_done(done + 1);
    env.wait_cycles(4 * env.lag);
    tapping = 1'b0;

    // Every order of the faulted instrument ended exactly once
    $display("%s: %0d orders named, %0d trades, %0d FAULT records on instrument %0d", name,
             named.size(), trades, faults, faulted);
    foreach (named[k])
      if (!terminals.exists(k) || terminals[k] != 1)
        env.error($sformatf(
                  "order %0d of instrument %0d ended with %0d terminal records",
                  k,
                  faulted,
                  terminals.exists(
                      k
                  ) ? terminals[k] : 0
                  ));
    foreach (terminals[k])
      if (!named.exists(k))
        env.error($sformatf(
                  "terminal record for order %0d, never added on instrument %0d", k, faulted));

    // Back to exact checking, with the faulted price in use again
    env.write_reg(REG_FAULT_HALT + 16'(4 * (faulted / 32)), 32'(1) << (faulted % 32));
    env.write_reg(REG_INT_STATUS, 32'h3f);
    env.sb.rejoin(faulted);
    env.send(builder.add(faulted, 50, side, price, 8, 1));
    env.send(builder.add(faulted, 51, side, price, 9, 2));
    env.send(builder.add(faulted, 52, !side, price, 10, 3));

    // The other instrument's book must be as the model has it
    for (int n = 0; n < 12; n += 2) env.send(builder.cancel(other, 64'(500 + n)));
    env.send(builder.add(other, 700, SIDE_SELL, 610, 200, 6));
    env.settle();
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_containment_test(string name, ldw_env env);
  ldw_test_delete_fault delete_fault;
  case (name)
    "delete_fault_cancel": begin
      delete_fault = new(env, "delete_fault_cancel", 1'b0);
      return delete_fault;
    end
    "delete_fault_sweep": begin
      delete_fault = new(env, "delete_fault_sweep", 1'b1);
      return delete_fault;
    end
    default: return null;
  endcase
endfunction
