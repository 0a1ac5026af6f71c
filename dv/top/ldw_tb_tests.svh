// Top-level tests

virtual class ldw_test;
  ldw_env         env;
  ldw_msg_factory f;
  string          name;

  function new(ldw_env env, string name);
    this.env  = env;
    this.f    = env.factory;
    this.name = name;
  endfunction

  pure virtual task body();

  task commit_now();
    int latency;
    env.settle();
    env.commit(latency);
  endtask

  task run();
    env.bring_up();
    body();
    env.drain();
    void'(env.finish(name));
  endtask
endclass

// Add, cancel, both kinds of modify, a partial fill and every order type
class ldw_test_main_path extends ldw_test;
  function new(ldw_env env);
    super.new(env, "main_path");
  endfunction

  task body();
    env.send(f.add(1, 1, SIDE_BUY, 100, 10, 1));
    env.send(f.add(1, 2, SIDE_BUY, 101, 5, 2));
    env.send(f.add(1, 3, SIDE_BUY, 101, 7, 3));
    env.send(f.cancel(1, 1));
    env.send(f.modify(1, 3, 101, 4));
    env.send(f.modify(1, 2, 99, 5));

    // Sell 6 at 100 meets order 3 (4 lots at 101) and rests 2 at 100
    env.send(f.add(1, 4, SIDE_SELL, 100, 6, 4));

    env.send(f.add(1, 5, SIDE_BUY, 0, 1, 5, OT_MARKET));
    env.send(f.add(1, 6, SIDE_BUY, 100, 5, 5, OT_IOC));
    env.send(f.add(1, 7, SIDE_SELL, 120, 3, 6, OT_POST_ONLY));
    env.send(f.add(1, 8, SIDE_BUY, 125, 10, 7, OT_FOK));
    env.send(f.add(1, 9, SIDE_BUY, 125, 3, 7, OT_FOK));
    env.send(f.add(1, 10, SIDE_SELL, 99, 2, 8, OT_POST_ONLY));
    env.send(f.add(1, 13, SIDE_SELL, 130, 2, 8, OT_IOC));
    env.send(f.add(1, 14, SIDE_SELL, 0, 2, 8, OT_MARKET));

    // Usual rejects
    env.send(f.add(1, 2, SIDE_BUY, 50, 1, 9));
    env.send(f.cancel(1, 1));
    env.send(f.modify(1, 1, 50, 1));
    env.send(f.add(1, 11, SIDE_BUY, 3000, 1, 9));
    env.send(f.add(1, 12, SIDE_BUY, 5, 1, 16'(env.part_count)));

    // A second instrument in parallel, then a quiet check of the result
    for (int i = 0; i < 6; i++) env.send(f.add(2, 100 + i, i % 2, 500 + 2 * i, 10 + i, 10 + i));
    env.send(f.add(2, 110, SIDE_BUY, 511, 30, 20));
    env.send(f.cancel(2, 103));
    env.settle();
    env.check_counters();
  endtask
endclass

// Random adds, cancels, modifies and small crosses with egress backpressure
class ldw_test_random_mix extends ldw_test;
  int        messages          = 3000;
  int        instruments;
  bit        mass_cancels;
  bit [63:0] issued[int]  [$];
  bit [63:0] next_order_id     = 1;

  function new(ldw_env env, string name = "random_mix");
    super.new(env, name);
    instruments = env.instr_count;
  endfunction

  function bit [15:0] participant_pick();
    return 16'($urandom_range(7));
  endfunction

  function ldw_msg random_add(int instrument);
    bit     [15:0] p = participant_pick();
    bit     [ 7:0] side = 8'($urandom_range(1));
    bit     [ 7:0] order_type;
    bit     [31:0] price;
    int            roll = $urandom_range(99);
    ldw_msg        m;
    if (roll < 80) order_type = OT_LIMIT;
    else if (roll < 85) order_type = OT_IOC;
    else if (roll < 90) order_type = OT_POST_ONLY;
    else if (roll < 95) order_type = OT_FOK;
    else order_type = OT_MARKET;
    price = side == SIDE_BUY ? 32'(990 + $urandom_range(14)) : 32'(996 + $urandom_range(14));
    if (order_type == OT_MARKET) price = 0;
    m = f.add(
        8'(instrument),
        next_order_id++,
        side,
        price,
        32'(1 + $urandom_range(
            19
        )),
        p,
        order_type,
        8'($urandom_range(
            5
        )),
        16'(p / 2),
        16'(p % 3)
    );
    if (order_type == OT_LIMIT || order_type == OT_POST_ONLY) begin
      issued[instrument].push_back(m.order_id);
      if (issued[instrument].size() > 64) void'(issued[instrument].pop_front());
    end
    return m;
  endfunction

  // Cancelled picks leave the list, so most cancels and modifies find their order
  function bit [63:0] pick_order(int instrument, bit forget = 1'b0);
    int        position;
    bit [63:0] order_id;
    if (!issued.exists(instrument) || issued[instrument].size() == 0) return 64'hdead;
    position = $urandom_range(issued[instrument].size() - 1);
    order_id = issued[instrument][position];
    if (forget) issued[instrument].delete(position);
    return order_id;
  endfunction

  function ldw_msg random_message();
    int        instrument = $urandom_range(instruments - 1);
    int        roll = $urandom_range(99);
    bit [63:0] order_id;
    bit [31:0] price;
    bit [31:0] quantity;
    bit [ 7:0] order_type;
    bit [ 7:0] policy;
    if (roll < 55) return random_add(instrument);
    if (roll < 75) return f.cancel(8'(instrument), pick_order(instrument, 1'b1));
    if (roll < 76 && mass_cancels)
      return f.mass_cancel(8'(instrument), 8'($urandom_range(3)), 16'($urandom_range(7)));
    if (roll < 95) begin
      order_id   = pick_order(instrument);
      price      = 32'(990 + $urandom_range(20));
      quantity   = 32'(1 + $urandom_range(19));
      order_type = $urandom_range(3) == 0 ? OT_POST_ONLY : OT_LIMIT;
      policy     = 8'($urandom_range(5));
      return f.modify(8'(instrument), order_id, price, quantity, order_type, policy);
    end
    if (roll < 97) return f.broken(8'(instrument), frame_defect_e'(1 + $urandom_range(2)));
    return f.add(8'(instrument), next_order_id++, 8'($urandom_range(1)), 1000, 0, 1);
  endfunction

  task setup_tables();
    int latency;
    for (int i = 0; i < instruments; i++) env.write_instrument(i, STATE_OPEN, 2'(i % 3));
    for (int p = 0; p < 8; p++) env.write_participant(p, 1'b1, 3'(1 + (p % 5)));
    env.commit(latency);
  endtask

  task body();
    env.reports.ready.set(70, 5, 40);
    env.deltas.ready.set(70, 5, 40);
    env.ingress.gap_max = 6;
    setup_tables();
    for (int n = 0; n < messages; n++) begin
      env.send(random_message());
      while (env.ingress.pending.size() > 16) @(posedge env.ctrl.clk);
    end
    env.settle();
    env.check_counters();
  endtask
endclass


// Malformed messages, every field reject, sequence rules, states and band
class ldw_test_errors extends ldw_test;
  function new(ldw_env env);
    super.new(env, "errors");
  endfunction

  task body();
    ldw_msg    m;
    bit [31:0] data;

    env.write_reg(REG_INT_ENABLE, 32'h3f);

    // Framing, with good messages between the broken ones
    env.send(f.add(1, 1, SIDE_BUY, 100, 5, 1));
    env.send(f.broken(1, FRAME_BAD_TKEEP));
    env.send(f.add(1, 2, SIDE_BUY, 101, 5, 1));
    env.send(f.broken(2, FRAME_EARLY_TLAST));
    env.send(f.add(1, 3, SIDE_BUY, 102, 5, 1));
    env.send(f.broken(3, FRAME_LATE_TLAST));
    env.send(f.add(1, 4, SIDE_BUY, 103, 5, 1));

    // Field checks in precedence order
    m = f.add(1, 10, SIDE_BUY, 100, 5, 1);
    m.msg_type = 9;
    m.instrument = 200;
    env.send(m);
    m = f.add(1, 11, SIDE_BUY, 100, 5, 1);
    m.msg_type = 0;
    env.send(m);
    env.send(f.add(8'(env.instr_count), 12, SIDE_BUY, 100, 5, 1));
    env.send(f.cancel(8'(env.instr_count + 3), 12));
    m = f.add(1, 13, 2, 100, 5, 16'(env.part_count + 1));
    env.send(m);
    env.send(f.add(1, 14, 2, 100, 5, 1));
    env.send(f.add(1, 15, SIDE_BUY, 100, 5, 1, 5));
    env.send(f.add(1, 16, SIDE_BUY, 100, 5, 1, OT_LIMIT, 6));
    env.send(f.add(1, 17, SIDE_BUY, 100, 0, 1, OT_LIMIT, 6));
    env.send(f.add(1, 18, SIDE_BUY, 100, 0, 1));
    env.send(f.modify(1, 1, 100, 5, OT_IOC));
    env.send(f.modify(1, 1, 100, 5, OT_LIMIT, 7));
    env.send(f.modify(1, 1, 100, 0));
    env.send(f.mass_cancel(1, 4, 1));
    env.send(f.mass_cancel(1, 9, 1));

    // Stale, repeated and gapped sequence numbers
    m = f.cancel(1, 1);
    m.seq_num -= 5;
    env.send(m);
    m = f.add(1, 19, SIDE_BUY, 100, 5, 1);
    m.seq_num = f.next_sequence - 2;
    env.send(m);
    m = f.cancel(8'(env.instr_count + 1), 1);
    m.seq_num = 5;
    env.send(m);
    f.next_sequence += 10;
    env.send(f.add(1, 20, SIDE_BUY, 99, 5, 1));
    f.next_sequence += 1;
    env.send(f.cancel(1, 20));

    // Reserved bytes are ignored
    m = f.add(1, 21, SIDE_SELL, 150, 5, 2);
    m.reserved_head = 16'hffff;
    m.reserved_tail = '1;
    env.send(m);

    // Band edges
    env.send(f.add(1, 22, SIDE_SELL, 2047, 1, 2));
    env.send(f.add(1, 23, SIDE_SELL, 2048, 1, 2));
    env.send(f.add(1, 24, SIDE_BUY, 32'hffff_ffff, 1, 2));
    env.send(f.add(1, 25, SIDE_BUY, 0, 1, 2));
    env.settle();

    // Halted: no crossing, cancels and passive orders still accepted
    env.write_instrument(1, STATE_HALTED, SCOPE_PARTICIPANT);
    env.write_participant(3, 1'b0, POL_CANCEL_NEWEST);
    commit_now();
    env.send(f.add(1, 30, SIDE_SELL, 100, 5, 2));
    env.send(f.add(1, 31, SIDE_SELL, 0, 5, 2, OT_MARKET));
    env.send(f.add(1, 32, SIDE_SELL, 160, 5, 2));
    env.send(f.add(1, 33, SIDE_BUY, 90, 5, 3));
    env.send(f.modify(1, 32, 160, 4));
    env.send(f.modify(1, 32, 99, 4));
    env.send(f.modify(1, 32, 170, 4));
    env.send(f.cancel(1, 2));
    env.send(f.add(1, 34, SIDE_BUY, 200, 5, 2, OT_IOC));
    env.send(f.add(1, 35, SIDE_BUY, 140, 5, 2, OT_IOC));

    // Closed: only cancels and mass cancels
    env.settle();
    env.write_instrument(1, STATE_CLOSED, SCOPE_PARTICIPANT);
    env.write_participant(3, 1'b1, POL_CANCEL_NEWEST);
    commit_now();
    env.send(f.add(1, 40, SIDE_SELL, 300, 5, 2));
    env.send(f.modify(1, 32, 170, 4));
    env.send(f.modify(1, 32, 170, 2));
    env.send(f.cancel(1, 3));
    env.send(f.mass_cancel(1, SCOPE_INSTRUMENT, 0));
    env.settle();
    env.write_instrument(1, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
    env.send(f.add(1, 41, SIDE_SELL, 300, 5, 2));
    env.settle();

    // Status, interrupt and error log
    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback && (data[3:2] != 2'b11))
      env.error($sformatf("INT_STATUS 0x%08h: expected FRAMING and SEQ_GAP set", data));
    if (!env.loopback && !env.ctrl.irq_error) env.error("irq_error low with enabled status set");
    env.write_reg(REG_INT_STATUS, 32'h3f);
    env.expect_reg(REG_INT_STATUS, 0, "after clearing");
    env.wait_cycles(2);
    if (env.ctrl.irq_error) env.error("irq_error still high after INT_STATUS was cleared");
    env.expect_reg(REG_LAST_SEQ_LO, 32'(f.next_sequence - 1), "LAST_SEQ_LO");
    env.expect_reg(REG_LAST_SEQ_HI, 0, "LAST_SEQ_HI");
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.expect_reg(REG_EPOCH, 32'(env.model.epoch), "EPOCH");
    env.expect_reg(REG_ERRLOG_COUNT, 5, "ERRLOG_COUNT");
    for (int i = 0; i < 5; i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      if (!env.loopback && data[7:0] != (i < 3 ? 8'd4 : 8'd3))
        env.error($sformatf("error log entry %0d: kind %0d", i, data[7:0]));
      env.write_reg(REG_ERRLOG_POP, 0);
    end
    env.expect_reg(REG_ERRLOG_COUNT, 0, "ERRLOG_COUNT after pops");
    env.check_counters();
  endtask
endclass

// Register map access rules
class ldw_test_registers extends ldw_test;
  function new(ldw_env env);
    super.new(env, "registers");
  endfunction

  task body();
    bit [31:0] data;
    env.expect_reg(REG_ID, ID_VALUE, "ID");
    env.expect_reg(REG_STATUS, 1, "STATUS after the clear");
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 3), 0, "INST_ACTIVE reset");
    env.expect_reg(REG_PART_ACTIVE + 16'(4 * 5), 3, "PART_ACTIVE reset");
    env.write_reg(REG_ID, 0, RESP_SLVERR);
    env.write_reg(REG_INST_ACTIVE, 0, RESP_SLVERR);
    env.write_reg(16'h0ffc, 0, RESP_SLVERR);
    env.read_reg(16'h0ffc, data, RESP_SLVERR);
    if (data != 0) env.error("unmapped read returned data");
    env.read_reg(REG_INST_SHADOW + 16'(4 * env.instr_count), data, RESP_SLVERR);
    env.read_reg(REG_PART_SHADOW + 16'(4 * env.part_count), data, RESP_SLVERR);
    env.write_reg(REG_INST_SHADOW + 16'(4 * 2), 32'h3, RESP_SLVERR);
    env.write_reg(REG_INST_SHADOW + 16'(4 * 2), 32'hc, RESP_SLVERR);
    env.expect_reg(REG_INST_SHADOW + 16'(4 * 2), 0, "after refused writes");
    env.write_reg(REG_PART_SHADOW + 16'(4 * 2), 32'h1, RESP_SLVERR);
    env.write_reg(REG_PART_SHADOW + 16'(4 * 2), 32'hd, RESP_SLVERR);
    env.expect_reg(REG_PART_SHADOW + 16'(4 * 2), 3, "after refused writes");
    env.write_instrument(2, STATE_HALTED, SCOPE_FIRM);
    env.write_participant(2, 1'b1, POL_SKIP);
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 2), 0, "active before commit");
    commit_now();
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 2), 32'h5, "active after commit");
    env.expect_reg(REG_PART_ACTIVE + 16'(4 * 2), 32'hb, "active after commit");
    env.expect_reg(REG_EPOCH, 1, "EPOCH");
    env.write_reg(REG_INT_ENABLE, 32'h0000_0a05, RESP_OKAY, 4'b0001);
    env.expect_reg(REG_INT_ENABLE, 32'h05, "byte strobe");
    env.write_reg(REG_REANCHOR_PRICE, 32'h1234_5678);
    env.write_reg(REG_REANCHOR_PRICE, 32'haaaa_aaaa, RESP_OKAY, 4'b0100);
    env.expect_reg(REG_REANCHOR_PRICE, 32'h12aa_5678, "byte strobe");
    env.expect_reg(REG_CTRL, 0, "CTRL idle");
    env.expect_reg(REG_FAULT_HALT, 0, "FAULT_HALT");
  endtask
endclass

// Non-crossing limit add on an idle engine, last ingress beat to first report beat
class ldw_test_add_latency extends ldw_test;
  function new(ldw_env env);
    super.new(env, "add_latency");
  endfunction

  task body();
    longint accepted;
    longint first_beat;
    longint worst = 0;
    longint beats;
    for (int i = 0; i < 4; i++) begin
      env.settle();
      env.wait_cycles(50);
      beats = env.reports.beats;
      env.send_now(f.add(8'(1 + i), 64'(500 + i), 8'(i % 2), 32'(1000 + i), 10, 1), accepted);
      while (env.reports.beats == beats) @(posedge env.ctrl.clk);
      first_beat = env.reports.last_beat_cycle;
      $display("add latency: %0d cycles (the specification's limit is 36)", first_beat - accepted);
      if (first_beat - accepted > worst) worst = first_beat - accepted;
    end
    if (worst > 36) env.error($sformatf("add latency %0d cycles is above 36", worst));
  endtask
endclass

// Reset in mid-traffic, then accesses on every port in the first cycle after it
class ldw_test_reset_traffic extends ldw_test_random_mix;
  function new(ldw_env env);
    super.new(env, "reset_traffic");
    messages = 400;
  endfunction

  task first_cycle_accesses();
    bit [31:0] id;
    bit [ 1:0] resp_read;
    bit [ 1:0] resp_write;
    int        skew = env.axil.max_skew;
    env.axil.max_skew = 0;
    fork
      env.axil.read(REG_ID, id, resp_read);
      env.axil.write(REG_INST_SHADOW + 16'(4 * 5), 32'h6, resp_write);
      begin
        @(negedge env.ctrl.clk);
        env.ctrl.rst_n = 1'b1;
      end
    join
    env.axil.max_skew = skew;
    if (id != ID_VALUE || resp_read != RESP_OKAY)
      env.error($sformatf("first-cycle read of ID: 0x%08h resp %0d", id, resp_read));
    if (resp_write != RESP_OKAY) env.error("first-cycle shadow write refused");
  endtask

  task body();
    env.reports.ready.set(60, 5, 30);
    env.deltas.ready.set(60, 5, 30);
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < messages; n++) env.send(random_message());
      env.wait_cycles(400 + 300 * round);

      // Reset lands with the ingress busy and records waiting on both streams.
      // The model is cleared one edge later, after the agents have seen the
      // last transfers taken before reset.
      @(negedge env.ctrl.clk);
      env.ctrl.rst_n = 1'b0;
      @(negedge env.ctrl.clk);
      env.ingress.pending.delete();
      env.on_reset();
      issued.delete();
      env.send(f.add(2, next_order_id++, SIDE_BUY, 500, 7, 1));
      env.send(f.add(2, next_order_id++, SIDE_SELL, 500, 3, 2));
      env.reports.ready.set(100);
      env.deltas.ready.set(100);
      repeat (3 + round) @(negedge env.ctrl.clk);
      first_cycle_accesses();
      env.wait_clear_done();
      env.expect_reg(REG_INST_SHADOW + 16'(4 * 5), 32'h6, "written in the first cycle");
      env.model.write_inst_shadow(5, STATE_CLOSED, SCOPE_FIRM);
      env.expect_reg(REG_EPOCH, 0, "EPOCH after reset");
      env.expect_reg(REG_INST_ACTIVE + 16'(4 * 5), 0, "INST_ACTIVE after reset");
      env.settle();
      env.write_instrument(5, STATE_OPEN, SCOPE_PARTICIPANT);
      env.check_counters();
      env.reports.ready.set(60, 5, 30);
      env.deltas.ready.set(60, 5, 30);
    end
    for (int n = 0; n < messages; n++) env.send(random_message());
    env.settle();
  endtask
endclass

// A sweep frees whole buckets, another instrument reuses them, then a cross
class ldw_test_bucket_reuse extends ldw_test;
  function new(ldw_env env);
    super.new(env, "bucket_reuse");
  endfunction

  task body();
    // Cross on fresh buckets from random initial RAM contents
    env.send(f.add(3, 1, SIDE_SELL, 700, 5, 4));
    env.send(f.add(3, 2, SIDE_BUY, 700, 9, 5, OT_IOC));

    for (int i = 0; i < 12; i++) env.send(f.add(1, 64'(10 + i), SIDE_SELL, 100, 5, 2));
    env.send(f.add(1, 30, SIDE_BUY, 100, 60, 3));
    env.settle();
    for (int i = 0; i < 3; i++) env.send(f.add(2, 64'(40 + i), SIDE_SELL, 200, 5, 4));
    env.send(f.add(2, 50, SIDE_BUY, 200, 40, 5, OT_IOC));
    env.send(f.add(2, 51, SIDE_SELL, 201, 5, 4));
    env.send(f.add(2, 52, SIDE_BUY, 201, 40, 5, OT_IOC));
    env.settle();

    // An all-hole tail bucket met by a skip sweep, then reused by adds
    for (int i = 0; i < 4; i++) env.send(f.add(4, 64'(60 + i), SIDE_SELL, 300, 5, 1));
    for (int i = 0; i < 4; i++) env.send(f.add(4, 64'(70 + i), SIDE_SELL, 300, 5, 2));
    for (int i = 0; i < 4; i++) env.send(f.cancel(4, 64'(70 + i)));
    env.send(f.add(4, 80, SIDE_BUY, 300, 10, 1, OT_IOC, POL_SKIP));
    for (int i = 0; i < 3; i++) env.send(f.add(4, 64'(90 + i), SIDE_SELL, 300, 5, 3));
    env.send(f.add(4, 95, SIDE_BUY, 300, 100, 6));
    env.settle();
  endtask
endclass

// Cancels of orders whose buckets and order-ID entries were recycled
class ldw_test_stale_oid extends ldw_test;
  function new(ldw_env env);
    super.new(env, "stale_oid");
  endfunction

  task body();
    for (int i = 0; i < 40; i++)
      env.send(f.add(1, 64'(100 + i), SIDE_SELL, 32'(100 + i % 5), 5, 7));
    env.settle();
    env.send(f.mass_cancel(1, SCOPE_PARTICIPANT, 7));
    for (int i = 0; i < 40; i++) begin
      env.send(f.add(2, 64'(100 + i), SIDE_SELL, 32'(100 + i % 5), 6, 8));
      env.send(f.cancel(1, 64'(100 + i)));
    end
    env.settle();

    // Plain cancel, reuse on another instrument, cancel again
    for (int i = 0; i < 10; i++) begin
      env.send(f.add(3, 64'(300 + i), SIDE_BUY, 400, 3, 9));
      env.send(f.cancel(3, 64'(300 + i)));
      env.send(f.add(4, 64'(300 + i), SIDE_BUY, 400, 4, 10));
      env.send(f.cancel(3, 64'(300 + i)));
      env.send(f.modify(3, 64'(300 + i), 401, 2));
    end
    env.send(f.add(4, 400, SIDE_SELL, 400, 100, 11, OT_IOC));
    env.settle();
  endtask
endclass

// Cancel and modify at every position of multi-bucket levels
class ldw_test_cancel_modify extends ldw_test;
  function new(ldw_env env);
    super.new(env, "cancel_modify");
  endfunction

  task body();
    for (int lvl = 0; lvl < 3; lvl++)
      for (int i = 0; i < 9; i++) begin
        env.send(f.add(1, 64'(100 * (lvl + 1) + i), SIDE_BUY, 32'(500 - lvl), 32'(1 + i), 16'(i)));
        env.send(f.add(1, 64'(1000 + 100 * lvl + i), SIDE_SELL, 32'(510 + lvl), 32'(1 + i), 16'(i)
                 ));
      end
    env.settle();
    env.send(f.cancel(1, 100));
    env.send(f.cancel(1, 104));
    env.send(f.cancel(1, 108));
    env.send(f.modify(1, 105, 500, 2));
    env.send(f.modify(1, 105, 500, 2));
    env.send(f.modify(1, 106, 500, 9));
    env.send(f.modify(1, 203, 500, 4));
    env.send(f.modify(1, 1004, 512, 5));
    env.send(f.modify(1, 1005, 505, 5));
    for (int i = 0; i < 9; i++) env.send(f.cancel(1, 64'(1100 + i)));
    env.send(f.add(1, 2000, SIDE_SELL, 511, 7, 20));
    env.send(f.modify(1, 2000, 511, 3, OT_POST_ONLY));
    env.send(f.modify(1, 1201, 499, 10, OT_POST_ONLY));
    env.send(f.modify(1, 1201, 505, 10, OT_POST_ONLY));
    env.send(f.modify(1, 301, 520, 30));
    env.send(f.add(1, 2001, SIDE_SELL, 490, 100, 21, OT_IOC));
    env.send(f.add(1, 2002, SIDE_BUY, 600, 100, 22, OT_IOC));
    env.settle();
  endtask
endclass

// Each policy in each scope, with resting orders that collide in one scope only
class ldw_test_stp_policies extends ldw_test;
  function new(ldw_env env);
    super.new(env, "stp_policies");
  endfunction

  task body();
    int        instrument;
    bit [63:0] id = 1;
    for (int scope = 0; scope < 3; scope++)
      for (int policy = 1; policy <= 5; policy++)
        env.write_instrument(1 + scope * 5 + policy - 1, STATE_OPEN, 2'(scope));
    env.write_participant(1, 1'b1, POL_SKIP);
    commit_now();

    for (int scope = 0; scope < 3; scope++) begin
      for (int policy = 1; policy <= 5; policy++) begin
        instrument = 1 + scope * 5 + policy - 1;
        // Aggressor is participant 1, firm 10, key 20. Own orders share only
        // the attribute of the scope, the others share everything else.
        for (int lvl = 0; lvl < 2; lvl++) begin
          for (int k = 0; k < 3; k++) begin
            bit [15:0] own_part = scope == 0 ? 1 : 2;
            bit [15:0] own_firm = scope == 1 ? 10 : 11;
            bit [15:0] own_key = scope == 2 ? 20 : 21;
            env.send(f.add(
                     8'(instrument),
                     id++,
                     SIDE_SELL,
                     32'(100 + lvl),
                     32'(4 + k),
                     own_part,
                     OT_LIMIT,
                     0,
                     own_firm,
                     own_key
                     ));
            env.send(f.add(
                     8'(instrument),
                     id++,
                     SIDE_SELL,
                     32'(100 + lvl),
                     32'(3 + k),
                     scope == 0 ? 3 : 1,
                     OT_LIMIT,
                     0,
                     scope == 1 ? 12 : 10,
                     scope == 2 ? 22 : 20
                     ));
          end
        end
        env.send(f.add(8'(instrument), id++, SIDE_BUY, 101, 20, 1, OT_LIMIT, 8'(policy), 10, 20));
        env.send(f.add(8'(instrument), id++, SIDE_BUY, 101, 7, 1, OT_IOC, 0, 10, 20));
      end
    end

    // STP group scope: key 0 never collides
    env.send(f.add(11, id++, SIDE_SELL, 300, 5, 1, OT_LIMIT, 0, 10, 0));
    env.send(f.add(11, id++, SIDE_BUY, 300, 5, 1, OT_LIMIT, POL_CANCEL_BOTH, 10, 0));
    env.settle();
  endtask
endclass

// Cancel-oldest chain of own orders over several buckets and two levels
class ldw_test_stp_chain extends ldw_test;
  function new(ldw_env env);
    super.new(env, "stp_chain");
  endfunction

  task body();
    for (int i = 0; i < 9; i++) env.send(f.add(1, 64'(10 + i), SIDE_SELL, 100, 2, 1));
    for (int i = 0; i < 6; i++) env.send(f.add(1, 64'(30 + i), SIDE_SELL, 101, 3, 1));
    for (int i = 0; i < 3; i++) env.send(f.add(1, 64'(40 + i), SIDE_SELL, 101, 4, 2));
    env.send(f.add(1, 50, SIDE_BUY, 101, 20, 1, OT_LIMIT, POL_CANCEL_OLDEST));
    env.send(f.add(1, 51, SIDE_SELL, 100, 30, 3));

    // Decrement and cancel with equal, smaller and larger aggressors
    env.send(f.add(2, 1, SIDE_SELL, 100, 10, 1));
    env.send(f.add(2, 2, SIDE_BUY, 100, 10, 1, OT_LIMIT, POL_DECREMENT));
    env.send(f.add(2, 3, SIDE_SELL, 100, 10, 1));
    env.send(f.add(2, 4, SIDE_SELL, 100, 10, 2));
    env.send(f.add(2, 5, SIDE_BUY, 100, 4, 1, OT_LIMIT, POL_DECREMENT));
    env.send(f.add(2, 6, SIDE_BUY, 100, 12, 1, OT_LIMIT, POL_DECREMENT));
    env.send(f.add(2, 7, SIDE_SELL, 100, 5, 1));
    env.send(f.add(2, 8, SIDE_SELL, 100, 5, 1));
    env.send(f.add(2, 9, SIDE_BUY, 100, 10, 1, OT_IOC, POL_DECREMENT));
    env.settle();
  endtask
endclass

// FOK that only the aggressor's own orders could fill must be rejected
class ldw_test_fok_own extends ldw_test;
  function new(ldw_env env);
    super.new(env, "fok_own");
  endfunction

  task body();
    env.send(f.add(1, 1, SIDE_SELL, 100, 10, 1));
    env.send(f.add(1, 2, SIDE_SELL, 100, 5, 2));
    env.send(f.add(1, 3, SIDE_SELL, 101, 10, 1));
    env.send(f.add(1, 4, SIDE_BUY, 101, 12, 1, OT_FOK, POL_SKIP));
    env.send(f.add(1, 5, SIDE_BUY, 101, 12, 1, OT_FOK, POL_CANCEL_OLDEST));
    env.send(f.add(1, 6, SIDE_BUY, 101, 5, 1, OT_FOK, POL_SKIP));
    env.send(f.add(1, 7, SIDE_SELL, 102, 8, 3));
    env.send(f.add(1, 8, SIDE_BUY, 101, 8, 1, OT_FOK, POL_SKIP));
    env.send(f.add(1, 9, SIDE_BUY, 102, 8, 1, OT_FOK, POL_CANCEL_NEWEST));
    env.send(f.add(1, 10, SIDE_BUY, 0, 30, 4, OT_MARKET));

    // Policies met after the fill is complete do not matter, before it they do
    env.send(f.add(2, 1, SIDE_SELL, 100, 5, 2));
    env.send(f.add(2, 2, SIDE_SELL, 101, 5, 1));
    env.send(f.add(2, 3, SIDE_SELL, 101, 5, 3));
    env.send(f.add(2, 4, SIDE_BUY, 101, 6, 1, OT_FOK, POL_DECREMENT));
    env.send(f.add(2, 5, SIDE_BUY, 101, 6, 1, OT_FOK, POL_CANCEL_BOTH));
    env.send(f.add(2, 6, SIDE_BUY, 101, 8, 1, OT_FOK, POL_CANCEL_OLDEST));
    env.send(f.add(2, 8, SIDE_SELL, 101, 5, 1));
    env.send(f.add(2, 9, SIDE_BUY, 101, 3, 1, OT_FOK, POL_DECREMENT));
    env.send(f.add(2, 7, SIDE_BUY, 101, 2, 1, OT_FOK, POL_DECREMENT));
    env.settle();
  endtask
endclass

// A commit lands while a long sweep is in flight
class ldw_test_commit_mid_sweep extends ldw_test;
  function new(ldw_env env);
    super.new(env, "commit_mid_sweep");
  endfunction

  task body();
    longint accepted;
    int     latency;
    for (int i = 0; i < 400; i++)
      env.send(f.add(
               2,
               64'(i + 1),
               SIDE_SELL,
               32'(100 + i / 100),
               5,
               16'(i % 4 == 0 ? 1 : 2 + i % 3),
               OT_LIMIT,
               0,
               16'(i % 4 == 1 ? 10 : 11)
               ));
    env.settle();

    // New tables: firm scope on instrument 2, so the next sweep skips firm 10
    env.write_instrument(2, STATE_OPEN, SCOPE_FIRM);
    env.write_participant(1, 1'b1, POL_SKIP);
    env.send_now(f.add(2, 1000, SIDE_BUY, 101, 600, 1, OT_LIMIT, POL_CANCEL_OLDEST, 10), accepted);
    env.wait_cycles(env.snapshot_bound + 8);
    env.commit(latency);
    $display("commit during the sweep took effect within %0d cycles", latency);
    if (latency > 64) env.error($sformatf("commit latency %0d cycles is above 64", latency));
    env.send(f.add(2, 1001, SIDE_BUY, 103, 900, 1, OT_LIMIT, 0, 10));
    env.settle();
  endtask
endclass

// A mass cancel sequenced just ahead of an aggressor that would hit its orders
class ldw_test_mass_cancel_race extends ldw_test;
  function new(ldw_env env);
    super.new(env, "mass_cancel_race");
  endfunction

  task body();
    for (int i = 0; i < 6; i++)
      env.send(f.add(3, 64'(10 + i), SIDE_SELL, 100, 5, 7, OT_LIMIT, 0, 70));
    for (int i = 0; i < 6; i++) env.send(f.add(3, 64'(20 + i), SIDE_SELL, 101, 5, 8));
    for (int i = 0; i < 4; i++)
      env.send(f.add(3, 64'(30 + i), SIDE_SELL, 102, 5, 7, OT_LIMIT, 0, 70));
    for (int i = 0; i < 4; i++)
      env.send(f.add(5, 64'(30 + i), SIDE_BUY, 50, 5, 7, OT_LIMIT, 0, 70));
    env.settle();
    env.send(f.mass_cancel(9, SCOPE_PARTICIPANT, 7));
    env.send(f.add(3, 40, SIDE_BUY, 102, 50, 9));
    env.send(f.add(3, 41, SIDE_SELL, 100, 5, 7));
    env.send(f.cancel(3, 12));
    env.send(f.modify(3, 13, 100, 1));
    env.send(f.add(3, 14, SIDE_SELL, 100, 5, 6));
    env.send(f.add(5, 42, SIDE_SELL, 50, 5, 9, OT_POST_ONLY));
    env.settle();

    // Older add, cancel and aggressor queued on a busy instrument ahead of the
    // mass cancel, which must not overtake them
    for (int i = 0; i < 200; i++) begin
      env.send(f.add(6, 64'(500 + i), SIDE_SELL, 32'(200 + i / 50), 5, 2));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    env.send(f.add(6, 800, SIDE_BUY, 201, 500, 3));
    env.send(f.add(6, 801, SIDE_SELL, 202, 5, 2));
    env.send(f.cancel(6, 650));
    env.send(f.add(6, 802, SIDE_BUY, 202, 60, 4, OT_IOC));
    env.send(f.mass_cancel(0, SCOPE_PARTICIPANT, 2));
    env.send(f.add(6, 803, SIDE_BUY, 210, 60, 4, OT_IOC));
    env.send(f.cancel(6, 700));
    env.settle();

    // Every scope, and five mass cancels back to back
    for (int i = 0; i < 8; i++) begin
      env.send(f.add(
               8'(i % 4),
               64'(100 + i),
               SIDE_BUY,
               32'(90 - i),
               5,
               16'(20 + i % 2),
               OT_LIMIT,
               0,
               16'(30 + i % 3),
               16'(40 + i % 4)
               ));
    end
    env.send(f.mass_cancel(0, SCOPE_FIRM, 31));
    env.send(f.mass_cancel(0, SCOPE_STP_GROUP, 43));
    env.send(f.mass_cancel(2, SCOPE_INSTRUMENT, 0));
    env.send(f.mass_cancel(0, SCOPE_PARTICIPANT, 20));
    env.send(f.mass_cancel(0, SCOPE_PARTICIPANT, 21));
    env.send(f.add(1, 200, SIDE_BUY, 95, 5, 21));
    env.settle();
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
  endtask
endclass

// Band re-anchor while open and halted, in band and out of band
class ldw_test_reanchor extends ldw_test;
  function new(ldw_env env);
    super.new(env, "reanchor");
  endfunction

  task body();
    for (int i = 0; i < 5; i++) env.send(f.add(4, 64'(1 + i), SIDE_SELL, 32'(1000 + 25 * i), 5, 1));
    env.settle();
    env.reanchor(4, 1, 500);
    env.write_instrument(4, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();
    env.reanchor(4, 1, 1050);
    env.reanchor(4, 1, 500);
    env.reanchor(4, 0, 3000);
    env.send(f.add(4, 10, SIDE_SELL, 2500, 5, 1));
    env.send(f.add(4, 11, SIDE_SELL, 400, 5, 1));
    env.send(f.add(4, 12, SIDE_BUY, 3100, 5, 1));
    env.send(f.add(4, 13, SIDE_BUY, 900, 5, 1));
    env.settle();
    env.write_instrument(4, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
    env.send(f.add(4, 14, SIDE_BUY, 3100, 30, 2));
    env.settle();
  endtask
endclass

// One message every 8 cycles with egress always ready must see no backpressure
class ldw_test_sustained_rate extends ldw_test;
  int        messages            = 20000;
  int        live_limit          = 800;
  bit [63:0] live           [$];
  bit [ 7:0] live_instrument[$];
  bit [63:0] next_order_id       = 1;

  function new(ldw_env env, string name = "sustained_rate");
    super.new(env, name);
    void'($value$plusargs("messages=%d", messages));
  endfunction

  task body();
    longint stalls_before;
    int     position;
    ldw_msg m;
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    env.ingress.period = 8;
    stalls_before = env.ingress.stall_cycles;
    for (int n = 0; n < messages; n++) begin
      bit [7:0] instrument = 8'($urandom_range(env.instr_count - 1));
      bit       side = 1'($urandom_range(1));
      if (live.size() > 0 && ($urandom_range(99) < 40 || live.size() >= live_limit)) begin
        position = $urandom_range(live.size() - 1);
        m = f.cancel(live_instrument[position], live[position]);
        live.delete(position);
        live_instrument.delete(position);
      end else begin
        m = f.add(
            instrument,
            next_order_id,
            side,
            side ? 32'(1001 + $urandom_range(
                899
            )) : 32'(100 + $urandom_range(
                899
            )),
            32'(1 + $urandom_range(
                99
            )),
            16'($urandom_range(
                env.part_count - 1
            )),
            $urandom_range(
                9) == 0 ? OT_IOC : OT_LIMIT
        );
        if (m.order_type == OT_LIMIT) begin
          live.push_back(next_order_id);
          live_instrument.push_back(instrument);
        end
        next_order_id++;
      end
      env.send(m);
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    $display("%0d messages at one per 8 cycles: %0d cycles of ingress backpressure", messages,
             env.ingress.stall_cycles - stalls_before);
    if (env.ingress.stall_cycles != stalls_before)
      env.error($sformatf(
                "%0d cycles of ingress backpressure", env.ingress.stall_cycles - stalls_before));
  endtask
endclass

// Sweep of 1,000 resting orders over four levels, a quarter own under skip
class ldw_test_sweep_target extends ldw_test;
  function new(ldw_env env);
    super.new(env, "sweep_target");
  endfunction

  task build(bit [7:0] instrument);
    for (int i = 0; i < 1000; i++) begin
      env.send(
          f.add(
          instrument, 64'(i + 1), SIDE_SELL, 32'(100 + i / 250), 10, 16'(i % 4 == 3 ? 1 : 2 + i % 5)
          ));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
  endtask

  task measure(ldw_msg m, string what, output longint cycles);
    longint accepted;
    env.watch(m.instrument, m.order_id);
    env.send_now(m, accepted);

    // A cancel right behind the sweep must wait for it and still find its order
    env.send(f.cancel(m.instrument, 4));
    while (env.watch_cycle == 0) @(posedge env.ctrl.clk);
    cycles = env.watch_cycle - accepted;
    $display("%s: %0d cycles from the last ingress beat to the aggressor's terminal record", what,
             cycles);
  endtask

  task body();
    longint cycles;
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    build(1);
    measure(f.add(1, 5000, SIDE_BUY, 103, 7500, 1, OT_LIMIT, POL_SKIP), "skip sweep", cycles);
    if (cycles > 700) env.error($sformatf("sweep took %0d cycles, above 700", cycles));
    env.settle();
    build(2);
    measure(f.add(2, 5000, SIDE_BUY, 103, 7500, 1, OT_FOK, POL_SKIP), "FOK skip sweep", cycles);
    env.settle();
  endtask
endclass

// Commits under full load, each within 64 cycles and with no mixed epochs
class ldw_test_commit_load extends ldw_test_random_mix;
  function new(ldw_env env);
    super.new(env, "commit_load");
    instruments = env.instr_count - 1;
    messages    = 600;
  endfunction

  task body();
    int latency;
    int worst = 0;
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    env.ingress.period = 8;
    setup_tables();
    for (int round = 0; round < 5; round++) begin
      for (int n = 0; n < messages; n++) env.send(random_message());
      env.wait_cycles(1000);
      env.write_instrument(env.instr_count - 1, STATE_OPEN, 2'(round % 3));
      env.commit(latency);
      $display("commit under load took effect within %0d cycles", latency);
      if (latency > worst) worst = latency;
      while (env.ingress.busy()) @(posedge env.ctrl.clk);
    end
    if (worst > 64) env.error($sformatf("commit latency %0d cycles is above 64", worst));
    env.settle();
    env.check_counters();
  endtask
endclass

// Fill the book until adds are refused, then churn, with every capacity
// reject checked against the specification's thresholds
class ldw_test_capacity extends ldw_test;
  function new(ldw_env env);
    super.new(env, "capacity");
  endfunction

  function ldw_msg fill_add(int n);
    bit [ 7:0] instrument = 8'(n % 16);
    bit [ 7:0] side = 8'((n / 16) % 2);
    bit [31:0] price = side == SIDE_BUY ? 32'(100 + (n / 32) % 8) : 32'(200 + (n / 32) % 8);
    return f.add(instrument, 64'(10000 + n), side, price, 32'(1 + n % 7), 16'(n % 8));
  endfunction

  task body();
    int n;
    int refused = 0;
    int first_refusal = -1;
    int rejects_before;
    int position;
    bit [71:0] keys[$];

    // Below every threshold nothing may be refused
    for (n = 0; n < int'(env.model.bucket_count) * 8 / 10; n++) begin
      env.send(fill_add(n));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();

    // In the band a refused add is undone in the model, so the adds go in
    // small batches on distinct instruments and each batch settles first
    while (refused < 32 && n < 4 * int'(env.model.bucket_count)) begin
      rejects_before = env.sb.capacity_rejects;
      for (int i = 0; i < 8; i++) env.send(fill_add(n++));
      env.settle();
      if (env.sb.capacity_rejects != rejects_before && first_refusal < 0)
        first_refusal = env.model.orders.num();
      refused += env.sb.capacity_rejects - rejects_before;
    end
    $display("capacity: first refusal at %0d resting orders, %0d resting after %0d adds",
             first_refusal, env.model.orders.num(), n);

    // Churn: cancel a random quarter, then fill again
    foreach (env.model.orders[k]) keys.push_back(k);
    keys.shuffle();
    for (int i = 0; i < keys.size() / 4; i++) begin
      env.send(f.cancel(keys[i][71:64], keys[i][63:0]));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    for (int round = 0; round < 40; round++) begin
      for (int i = 0; i < 8; i++) env.send(fill_add(n++));
      env.settle();
    end
    $display("capacity: %0d adds refused in all, %0d resting at the end", env.sb.capacity_rejects,
             env.model.orders.num());
    env.check_counters();
  endtask
endclass

// A requeued modify that crosses takes the resting order's participant for its
// default policy, whatever the message's participant field holds
class ldw_test_modify_stp extends ldw_test;
  function new(ldw_env env);
    super.new(env, "modify_stp");
  endfunction

  task body();
    ldw_msg m;
    env.write_participant(1, 1'b1, POL_CANCEL_OLDEST);
    env.write_participant(3, 1'b1, POL_SKIP);
    commit_now();
    env.send(f.add(1, 1, SIDE_SELL, 100, 5, 1));
    env.send(f.add(1, 2, SIDE_SELL, 101, 5, 2));
    env.send(f.add(1, 3, SIDE_BUY, 90, 8, 1));
    m             = f.modify(1, 3, 101, 8);
    m.participant = 3;
    m.firm        = 7;
    m.stp_key     = 9;
    env.send(m);
    env.send(f.add(1, 4, SIDE_SELL, 100, 5, 1));
    env.send(f.add(1, 5, SIDE_BUY, 95, 6, 1));
    env.send(f.modify(1, 5, 100, 6, OT_LIMIT, POL_DECREMENT));
    env.settle();
  endtask
endclass

function automatic ldw_test make_test(string name, ldw_env env);
  ldw_test_main_path        main_path;
  ldw_test_random_mix       random_mix;
  ldw_test_random_mix       random_mass;
  ldw_test_errors           errors;
  ldw_test_registers        registers;
  ldw_test_add_latency      add_latency;
  ldw_test_reset_traffic    reset_traffic;
  ldw_test_bucket_reuse     bucket_reuse;
  ldw_test_stale_oid        stale_oid;
  ldw_test_cancel_modify    cancel_modify;
  ldw_test_stp_policies     stp_policies;
  ldw_test_stp_chain        stp_chain;
  ldw_test_fok_own          fok_own;
  ldw_test_commit_mid_sweep commit_mid_sweep;
  ldw_test_mass_cancel_race mass_cancel_race;
  ldw_test_reanchor         reanchor;
  ldw_test_sustained_rate   sustained_rate;
  ldw_test_sweep_target     sweep_target;
  ldw_test_commit_load      commit_load;
  ldw_test_capacity         capacity;
  ldw_test_modify_stp       modify_stp;
  case (name)
    "main_path": begin
      main_path = new(env);
      return main_path;
    end
    "random_mix": begin
      random_mix = new(env);
      void'($value$plusargs("messages=%d", random_mix.messages));
      return random_mix;
    end
    "random_mass": begin
      random_mass = new(env, "random_mass");
      random_mass.mass_cancels = 1'b1;
      void'($value$plusargs("messages=%d", random_mass.messages));
      return random_mass;
    end
    "errors": begin
      errors = new(env);
      return errors;
    end
    "registers": begin
      registers = new(env);
      return registers;
    end
    "add_latency": begin
      add_latency = new(env);
      return add_latency;
    end
    "reset_traffic": begin
      reset_traffic = new(env);
      return reset_traffic;
    end
    "bucket_reuse": begin
      bucket_reuse = new(env);
      return bucket_reuse;
    end
    "stale_oid": begin
      stale_oid = new(env);
      return stale_oid;
    end
    "cancel_modify": begin
      cancel_modify = new(env);
      return cancel_modify;
    end
    "stp_policies": begin
      stp_policies = new(env);
      return stp_policies;
    end
    "stp_chain": begin
      stp_chain = new(env);
      return stp_chain;
    end
    "fok_own": begin
      fok_own = new(env);
      return fok_own;
    end
    "commit_mid_sweep": begin
      commit_mid_sweep = new(env);
      return commit_mid_sweep;
    end
    "mass_cancel_race": begin
      mass_cancel_race = new(env);
      return mass_cancel_race;
    end
    "reanchor": begin
      reanchor = new(env);
      return reanchor;
    end
    "sustained_rate": begin
      sustained_rate = new(env);
      return sustained_rate;
    end
    "sweep_target": begin
      sweep_target = new(env);
      return sweep_target;
    end
    "commit_load": begin
      commit_load = new(env);
      return commit_load;
    end
    "modify_stp": begin
      modify_stp = new(env);
      return modify_stp;
    end
    "capacity": begin
      capacity = new(env);
      return capacity;
    end
    default: return null;
  endcase
endfunction
