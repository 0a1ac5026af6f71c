// Top-level tests

virtual class ldw_test;
  ldw_env         env;
  ldw_msg_builder builder;
  string          name;

  function new(ldw_env env, string name);
    this.env = env;
    this.builder = env.builder;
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
    audit_storage(env);
    void'(env.finish(name));
  endtask
endclass

// Add, cancel, both kinds of modify, a partial fill and every order type
class ldw_test_main_path extends ldw_test;
  function new(ldw_env env);
    super.new(env, "main_path");
  endfunction

  task body();
    env.send(builder.add(1, 1, SIDE_BUY, 100, 10, 1));
    env.send(builder.add(1, 2, SIDE_BUY, 101, 5, 2));
    env.send(builder.add(1, 3, SIDE_BUY, 101, 7, 3));
    env.send(builder.cancel(1, 1));
    env.send(builder.modify(1, 3, 101, 4));
    env.send(builder.modify(1, 2, 99, 5));

    // Sell 6 at 100 meets order 3 (4 lots at 101) and rests 2 at 100
    env.send(builder.add(1, 4, SIDE_SELL, 100, 6, 4));

    env.send(builder.add(1, 5, SIDE_BUY, 0, 1, 5, OT_MARKET));
    env.send(builder.add(1, 6, SIDE_BUY, 100, 5, 5, OT_IOC));
    env.send(builder.add(1, 7, SIDE_SELL, 120, 3, 6, OT_POST_ONLY));
    env.send(builder.add(1, 8, SIDE_BUY, 125, 10, 7, OT_FOK));
    env.send(builder.add(1, 9, SIDE_BUY, 125, 3, 7, OT_FOK));
    env.send(builder.add(1, 10, SIDE_SELL, 99, 2, 8, OT_POST_ONLY));
    env.send(builder.add(1, 13, SIDE_SELL, 130, 2, 8, OT_IOC));
    env.send(builder.add(1, 14, SIDE_SELL, 0, 2, 8, OT_MARKET));

    // Usual rejects
    env.send(builder.add(1, 2, SIDE_BUY, 50, 1, 9));
    env.send(builder.cancel(1, 1));
    env.send(builder.modify(1, 1, 50, 1));
    env.send(builder.add(1, 11, SIDE_BUY, 3000, 1, 9));
    env.send(builder.add(1, 12, SIDE_BUY, 5, 1, 16'(env.part_count)));

    // A second instrument in parallel, then a quiet check of the result
    for (int i = 0; i < 6; i++)
      env.send(builder.add(2, 100 + i, i % 2, 500 + 2 * i, 10 + i, 10 + i));
    env.send(builder.add(2, 110, SIDE_BUY, 511, 30, 20));
    env.send(builder.cancel(2, 103));
    env.settle();
    env.check_counters();
  endtask
endclass

// Random adds, cancels, modifies and small crosses with egress backpressure
class ldw_test_random_mix extends ldw_test;
  int        messages            = 3000;
  int        instruments;
  bit        mass_cancels;
  int        skip_instrument     = -1;
  bit        broken_messages     = 1'b1;
  bit [63:0] issued[int]    [$];
  bit [63:0] next_order_id       = 1;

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
    m = builder.add(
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
    bit [15:0] participant;
    while (instrument == skip_instrument) instrument = $urandom_range(instruments - 1);
    if (roll < 55) return random_add(instrument);
    if (roll < 75) return builder.cancel(8'(instrument), pick_order(instrument, 1'b1));
    if (roll < 76 && mass_cancels)
      return builder.mass_cancel(8'(instrument), 8'($urandom_range(3)), 16'($urandom_range(7)));
    if (roll < 95) begin
      order_id    = pick_order(instrument);
      price       = 32'(990 + $urandom_range(20));
      quantity    = 32'(1 + $urandom_range(19));
      order_type  = $urandom_range(3) == 0 ? OT_POST_ONLY : OT_LIMIT;
      policy      = 8'($urandom_range(5));

      // Now and then a participant outside the table, for the PARTICIPANT reject
      participant = $urandom_range(49) == 0 ? 16'(env.part_count) : participant_pick();
      return builder.modify(
          8'(instrument), order_id, price, quantity, order_type, policy, participant
      );
    end
    if (roll < 97 && broken_messages)
      return builder.broken(8'(instrument), frame_defect_e'(1 + $urandom_range(2)));
    return builder.add(8'(instrument), next_order_id++, 8'($urandom_range(1)), 1000, 0, 1);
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
    env.send(builder.add(1, 1, SIDE_BUY, 100, 5, 1));
    env.send(builder.broken(1, FRAME_BAD_TKEEP));
    env.send(builder.add(1, 2, SIDE_BUY, 101, 5, 1));
    env.send(builder.broken(2, FRAME_EARLY_TLAST));
    env.send(builder.add(1, 3, SIDE_BUY, 102, 5, 1));
    env.send(builder.broken(3, FRAME_LATE_TLAST));
    env.send(builder.add(1, 4, SIDE_BUY, 103, 5, 1));

    // Field checks in precedence order
    m = builder.add(1, 10, SIDE_BUY, 100, 5, 1);
    m.msg_type = 9;
    m.instrument = 200;
    env.send(m);
    m = builder.add(1, 11, SIDE_BUY, 100, 5, 1);
    m.msg_type = 0;
    env.send(m);
    env.send(builder.add(8'(env.instr_count), 12, SIDE_BUY, 100, 5, 1));
    env.send(builder.cancel(8'(env.instr_count + 3), 12));
    m = builder.add(1, 13, 2, 100, 5, 16'(env.part_count + 1));
    env.send(m);
    env.send(builder.add(1, 14, 2, 100, 5, 1));
    env.send(builder.add(1, 15, SIDE_BUY, 100, 5, 1, 5));
    env.send(builder.add(1, 16, SIDE_BUY, 100, 5, 1, OT_LIMIT, 6));
    env.send(builder.add(1, 17, SIDE_BUY, 100, 0, 1, OT_LIMIT, 6));
    env.send(builder.add(1, 18, SIDE_BUY, 100, 0, 1));
    env.send(builder.modify(1, 1, 100, 5, OT_IOC, 0, 16'(env.part_count)));
    env.send(builder.modify(1, 1, 100, 5, OT_IOC));
    env.send(builder.modify(1, 1, 100, 5, OT_LIMIT, 7));
    env.send(builder.modify(1, 1, 100, 0));
    env.send(builder.mass_cancel(1, 4, 1));
    env.send(builder.mass_cancel(1, 9, 1));

    // Stale, repeated and gapped sequence numbers
    m = builder.cancel(1, 1);
    m.seq_num -= 5;
    env.send(m);
    m = builder.add(1, 19, SIDE_BUY, 100, 5, 1);
    m.seq_num = builder.next_sequence - 2;
    env.send(m);
    m = builder.cancel(8'(env.instr_count + 1), 1);
    m.seq_num = 5;
    env.send(m);
    builder.next_sequence += 10;
    env.send(builder.add(1, 20, SIDE_BUY, 99, 5, 1));
    builder.next_sequence += 1;
    env.send(builder.cancel(1, 20));

    // Reserved bytes are ignored
    m = builder.add(1, 21, SIDE_SELL, 150, 5, 2);
    m.reserved_head = 16'hffff;
    m.reserved_tail = '1;
    env.send(m);

    // Band edges
    env.send(builder.add(1, 22, SIDE_SELL, 2047, 1, 2));
    env.send(builder.add(1, 23, SIDE_SELL, 2048, 1, 2));
    env.send(builder.add(1, 24, SIDE_BUY, 32'hffff_ffff, 1, 2));
    env.send(builder.add(1, 25, SIDE_BUY, 0, 1, 2));
    env.settle();

    // Halted: no crossing, cancels and passive orders still accepted
    env.write_instrument(1, STATE_HALTED, SCOPE_PARTICIPANT);
    env.write_participant(3, 1'b0, POL_CANCEL_NEWEST);
    commit_now();
    env.send(builder.add(1, 30, SIDE_SELL, 100, 5, 2));
    env.send(builder.add(1, 31, SIDE_SELL, 0, 5, 2, OT_MARKET));
    env.send(builder.add(1, 32, SIDE_SELL, 160, 5, 2));
    env.send(builder.add(1, 33, SIDE_BUY, 90, 5, 3));
    env.send(builder.modify(1, 32, 160, 4));
    env.send(builder.modify(1, 32, 161, 4, OT_LIMIT, 0, 3));
    env.send(builder.modify(1, 32, 99, 4));
    env.send(builder.modify(1, 32, 170, 4));
    env.send(builder.cancel(1, 2));
    env.send(builder.add(1, 34, SIDE_BUY, 200, 5, 2, OT_IOC));
    env.send(builder.add(1, 35, SIDE_BUY, 140, 5, 2, OT_IOC));

    // Closed: only cancels and mass cancels
    env.settle();
    env.write_instrument(1, STATE_CLOSED, SCOPE_PARTICIPANT);
    env.write_participant(3, 1'b1, POL_CANCEL_NEWEST);
    commit_now();
    env.send(builder.add(1, 40, SIDE_SELL, 300, 5, 2));
    env.send(builder.modify(1, 32, 170, 4));
    env.send(builder.modify(1, 32, 170, 2));
    env.send(builder.modify(1, 999, 170, 2));
    env.send(builder.modify(1, 999, 5000, 2, OT_POST_ONLY));
    env.send(builder.cancel(1, 3));
    env.send(builder.mass_cancel(1, SCOPE_INSTRUMENT, 0));
    env.settle();
    env.write_instrument(1, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
    env.send(builder.add(1, 41, SIDE_SELL, 300, 5, 2));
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
    env.expect_reg(REG_LAST_SEQ_LO, 32'(builder.next_sequence - 1), "LAST_SEQ_LO");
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
      env.send_now(builder.add(8'(1 + i), 64'(500 + i), 8'(i % 2), 32'(1000 + i), 10, 1), accepted);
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
      env.send(builder.add(2, next_order_id++, SIDE_BUY, 500, 7, 1));
      env.send(builder.add(2, next_order_id++, SIDE_SELL, 500, 3, 2));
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
    env.send(builder.add(3, 1, SIDE_SELL, 700, 5, 4));
    env.send(builder.add(3, 2, SIDE_BUY, 700, 9, 5, OT_IOC));

    for (int i = 0; i < 12; i++) env.send(builder.add(1, 64'(10 + i), SIDE_SELL, 100, 5, 2));
    env.send(builder.add(1, 30, SIDE_BUY, 100, 60, 3));
    env.settle();
    for (int i = 0; i < 3; i++) env.send(builder.add(2, 64'(40 + i), SIDE_SELL, 200, 5, 4));
    env.send(builder.add(2, 50, SIDE_BUY, 200, 40, 5, OT_IOC));
    env.send(builder.add(2, 51, SIDE_SELL, 201, 5, 4));
    env.send(builder.add(2, 52, SIDE_BUY, 201, 40, 5, OT_IOC));
    env.settle();

    // An all-hole tail bucket met by a skip sweep, then reused by adds
    for (int i = 0; i < 4; i++) env.send(builder.add(4, 64'(60 + i), SIDE_SELL, 300, 5, 1));
    for (int i = 0; i < 4; i++) env.send(builder.add(4, 64'(70 + i), SIDE_SELL, 300, 5, 2));
    for (int i = 0; i < 4; i++) env.send(builder.cancel(4, 64'(70 + i)));
    env.send(builder.add(4, 80, SIDE_BUY, 300, 10, 1, OT_IOC, POL_SKIP));
    for (int i = 0; i < 3; i++) env.send(builder.add(4, 64'(90 + i), SIDE_SELL, 300, 5, 3));
    env.send(builder.add(4, 95, SIDE_BUY, 300, 100, 6));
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
      env.send(builder.add(1, 64'(100 + i), SIDE_SELL, 32'(100 + i % 5), 5, 7));
    env.settle();
    env.send(builder.mass_cancel(1, SCOPE_PARTICIPANT, 7));
    for (int i = 0; i < 40; i++) begin
      env.send(builder.add(2, 64'(100 + i), SIDE_SELL, 32'(100 + i % 5), 6, 8));
      env.send(builder.cancel(1, 64'(100 + i)));
    end
    env.settle();

    // Plain cancel, reuse on another instrument, cancel again
    for (int i = 0; i < 10; i++) begin
      env.send(builder.add(3, 64'(300 + i), SIDE_BUY, 400, 3, 9));
      env.send(builder.cancel(3, 64'(300 + i)));
      env.send(builder.add(4, 64'(300 + i), SIDE_BUY, 400, 4, 10));
      env.send(builder.cancel(3, 64'(300 + i)));
      env.send(builder.modify(3, 64'(300 + i), 401, 2));
    end
    env.send(builder.add(4, 400, SIDE_SELL, 400, 100, 11, OT_IOC));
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
        env.send(builder.add(
                 1, 64'(100 * (lvl + 1) + i), SIDE_BUY, 32'(500 - lvl), 32'(1 + i), 16'(i)));
        env.send(builder.add(
                 1, 64'(1000 + 100 * lvl + i), SIDE_SELL, 32'(510 + lvl), 32'(1 + i), 16'(i)));
      end
    env.settle();
    env.send(builder.cancel(1, 100));
    env.send(builder.cancel(1, 104));
    env.send(builder.cancel(1, 108));
    env.send(builder.modify(1, 105, 500, 2));
    env.send(builder.modify(1, 105, 500, 2));
    env.send(builder.modify(1, 106, 500, 9));
    env.send(builder.modify(1, 203, 500, 4));
    env.send(builder.modify(1, 1004, 512, 5));
    env.send(builder.modify(1, 1005, 505, 5));
    for (int i = 0; i < 9; i++) env.send(builder.cancel(1, 64'(1100 + i)));
    env.send(builder.add(1, 2000, SIDE_SELL, 511, 7, 20));
    env.send(builder.modify(1, 2000, 511, 3, OT_POST_ONLY));
    env.send(builder.modify(1, 1201, 499, 10, OT_POST_ONLY));
    env.send(builder.modify(1, 1201, 505, 10, OT_POST_ONLY));
    env.send(builder.modify(1, 301, 520, 30));
    env.send(builder.add(1, 2001, SIDE_SELL, 490, 100, 21, OT_IOC));
    env.send(builder.add(1, 2002, SIDE_BUY, 600, 100, 22, OT_IOC));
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
            env.send(builder.add(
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
            env.send(builder.add(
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
        env.send(builder.add(
                 8'(instrument), id++, SIDE_BUY, 101, 20, 1, OT_LIMIT, 8'(policy), 10, 20));
        env.send(builder.add(8'(instrument), id++, SIDE_BUY, 101, 7, 1, OT_IOC, 0, 10, 20));
      end
    end

    // STP group scope: key 0 never collides
    env.send(builder.add(11, id++, SIDE_SELL, 300, 5, 1, OT_LIMIT, 0, 10, 0));
    env.send(builder.add(11, id++, SIDE_BUY, 300, 5, 1, OT_LIMIT, POL_CANCEL_BOTH, 10, 0));
    env.settle();
  endtask
endclass

// Cancel-oldest chain of own orders over several buckets and two levels
class ldw_test_stp_chain extends ldw_test;
  function new(ldw_env env);
    super.new(env, "stp_chain");
  endfunction

  task body();
    for (int i = 0; i < 9; i++) env.send(builder.add(1, 64'(10 + i), SIDE_SELL, 100, 2, 1));
    for (int i = 0; i < 6; i++) env.send(builder.add(1, 64'(30 + i), SIDE_SELL, 101, 3, 1));
    for (int i = 0; i < 3; i++) env.send(builder.add(1, 64'(40 + i), SIDE_SELL, 101, 4, 2));
    env.send(builder.add(1, 50, SIDE_BUY, 101, 20, 1, OT_LIMIT, POL_CANCEL_OLDEST));
    env.send(builder.add(1, 51, SIDE_SELL, 100, 30, 3));

    // Decrement and cancel with equal, smaller and larger aggressors
    env.send(builder.add(2, 1, SIDE_SELL, 100, 10, 1));
    env.send(builder.add(2, 2, SIDE_BUY, 100, 10, 1, OT_LIMIT, POL_DECREMENT));
    env.send(builder.add(2, 3, SIDE_SELL, 100, 10, 1));
    env.send(builder.add(2, 4, SIDE_SELL, 100, 10, 2));
    env.send(builder.add(2, 5, SIDE_BUY, 100, 4, 1, OT_LIMIT, POL_DECREMENT));
    env.send(builder.add(2, 6, SIDE_BUY, 100, 12, 1, OT_LIMIT, POL_DECREMENT));
    env.send(builder.add(2, 7, SIDE_SELL, 100, 5, 1));
    env.send(builder.add(2, 8, SIDE_SELL, 100, 5, 1));
    env.send(builder.add(2, 9, SIDE_BUY, 100, 10, 1, OT_IOC, POL_DECREMENT));
    env.settle();
  endtask
endclass

// FOK that only the aggressor's own orders could fill must be rejected
class ldw_test_fok_own extends ldw_test;
  function new(ldw_env env);
    super.new(env, "fok_own");
  endfunction

  task body();
    env.send(builder.add(1, 1, SIDE_SELL, 100, 10, 1));
    env.send(builder.add(1, 2, SIDE_SELL, 100, 5, 2));
    env.send(builder.add(1, 3, SIDE_SELL, 101, 10, 1));
    env.send(builder.add(1, 4, SIDE_BUY, 101, 12, 1, OT_FOK, POL_SKIP));
    env.send(builder.add(1, 5, SIDE_BUY, 101, 12, 1, OT_FOK, POL_CANCEL_OLDEST));
    env.send(builder.add(1, 6, SIDE_BUY, 101, 5, 1, OT_FOK, POL_SKIP));
    env.send(builder.add(1, 7, SIDE_SELL, 102, 8, 3));
    env.send(builder.add(1, 8, SIDE_BUY, 101, 8, 1, OT_FOK, POL_SKIP));
    env.send(builder.add(1, 9, SIDE_BUY, 102, 8, 1, OT_FOK, POL_CANCEL_NEWEST));
    env.send(builder.add(1, 10, SIDE_BUY, 0, 30, 4, OT_MARKET));

    // Policies met after the fill is complete do not matter, before it they do
    env.send(builder.add(2, 1, SIDE_SELL, 100, 5, 2));
    env.send(builder.add(2, 2, SIDE_SELL, 101, 5, 1));
    env.send(builder.add(2, 3, SIDE_SELL, 101, 5, 3));
    env.send(builder.add(2, 4, SIDE_BUY, 101, 6, 1, OT_FOK, POL_DECREMENT));
    env.send(builder.add(2, 5, SIDE_BUY, 101, 6, 1, OT_FOK, POL_CANCEL_BOTH));
    env.send(builder.add(2, 6, SIDE_BUY, 101, 8, 1, OT_FOK, POL_CANCEL_OLDEST));
    env.send(builder.add(2, 8, SIDE_SELL, 101, 5, 1));
    env.send(builder.add(2, 9, SIDE_BUY, 101, 3, 1, OT_FOK, POL_DECREMENT));
    env.send(builder.add(2, 7, SIDE_BUY, 101, 2, 1, OT_FOK, POL_DECREMENT));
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
      env.send(builder.add(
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
    env.send_now(builder.add(2, 1000, SIDE_BUY, 101, 600, 1, OT_LIMIT, POL_CANCEL_OLDEST, 10),
                 accepted);
    env.wait_cycles(24);
    env.commit(latency);
    $display("commit during the sweep took effect within %0d cycles", latency);
    if (latency > 64) env.error($sformatf("commit latency %0d cycles is above 64", latency));
    env.send(builder.add(2, 1001, SIDE_BUY, 103, 900, 1, OT_LIMIT, 0, 10));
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
      env.send(builder.add(3, 64'(10 + i), SIDE_SELL, 100, 5, 7, OT_LIMIT, 0, 70));
    for (int i = 0; i < 6; i++) env.send(builder.add(3, 64'(20 + i), SIDE_SELL, 101, 5, 8));
    for (int i = 0; i < 4; i++)
      env.send(builder.add(3, 64'(30 + i), SIDE_SELL, 102, 5, 7, OT_LIMIT, 0, 70));
    for (int i = 0; i < 4; i++)
      env.send(builder.add(5, 64'(30 + i), SIDE_BUY, 50, 5, 7, OT_LIMIT, 0, 70));
    env.settle();
    env.send(builder.mass_cancel(9, SCOPE_PARTICIPANT, 7));
    env.send(builder.add(3, 40, SIDE_BUY, 102, 50, 9));
    env.send(builder.add(3, 41, SIDE_SELL, 100, 5, 7));
    env.send(builder.cancel(3, 12));
    env.send(builder.modify(3, 13, 100, 1));
    env.send(builder.add(3, 14, SIDE_SELL, 100, 5, 6));
    env.send(builder.add(5, 42, SIDE_SELL, 50, 5, 9, OT_POST_ONLY));
    env.settle();

    // Older add, cancel and aggressor queued on a busy instrument ahead of the
    // mass cancel, which must not overtake them
    for (int i = 0; i < 200; i++) begin
      env.send(builder.add(6, 64'(500 + i), SIDE_SELL, 32'(200 + i / 50), 5, 2));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    env.send(builder.add(6, 800, SIDE_BUY, 201, 500, 3));
    env.send(builder.add(6, 801, SIDE_SELL, 202, 5, 2));
    env.send(builder.cancel(6, 650));
    env.send(builder.add(6, 802, SIDE_BUY, 202, 60, 4, OT_IOC));
    env.send(builder.mass_cancel(0, SCOPE_PARTICIPANT, 2));
    env.send(builder.add(6, 803, SIDE_BUY, 210, 60, 4, OT_IOC));
    env.send(builder.cancel(6, 700));
    env.settle();

    // Every scope, and five mass cancels back to back
    for (int i = 0; i < 8; i++) begin
      env.send(builder.add(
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
    env.send(builder.mass_cancel(0, SCOPE_FIRM, 31));
    env.send(builder.mass_cancel(0, SCOPE_STP_GROUP, 43));
    env.send(builder.mass_cancel(2, SCOPE_INSTRUMENT, 0));
    env.send(builder.mass_cancel(0, SCOPE_PARTICIPANT, 20));
    env.send(builder.mass_cancel(0, SCOPE_PARTICIPANT, 21));
    env.send(builder.add(1, 200, SIDE_BUY, 95, 5, 21));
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
    for (int i = 0; i < 5; i++)
      env.send(builder.add(4, 64'(1 + i), SIDE_SELL, 32'(1000 + 25 * i), 5, 1));
    env.settle();
    env.reanchor(4, 1, 500);
    env.write_instrument(4, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();
    env.reanchor(4, 1, 1050);
    env.reanchor(4, 1, 500);
    env.reanchor(4, 0, 3000);
    env.send(builder.add(4, 10, SIDE_SELL, 2500, 5, 1));
    env.send(builder.add(4, 11, SIDE_SELL, 400, 5, 1));
    env.send(builder.add(4, 12, SIDE_BUY, 3100, 5, 1));
    env.send(builder.add(4, 13, SIDE_BUY, 900, 5, 1));
    env.settle();
    env.write_instrument(4, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
    env.send(builder.add(4, 14, SIDE_BUY, 3100, 30, 2));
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
        m = builder.cancel(live_instrument[position], live[position]);
        live.delete(position);
        live_instrument.delete(position);
      end else begin
        m = builder.add(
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
          builder.add(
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
    env.send(builder.cancel(m.instrument, 4));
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
    measure(builder.add(1, 5000, SIDE_BUY, 103, 7500, 1, OT_LIMIT, POL_SKIP), "skip sweep", cycles);
    if (cycles > 700) env.error($sformatf("sweep took %0d cycles, above 700", cycles));
    env.settle();
    build(2);
    measure(builder.add(2, 5000, SIDE_BUY, 103, 7500, 1, OT_FOK, POL_SKIP), "FOK skip sweep",
            cycles);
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
    return builder.add(instrument, 64'(10000 + n), side, price, 32'(1 + n % 7), 16'(n % 8));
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
      env.send(builder.cancel(keys[i][71:64], keys[i][63:0]));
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

// A requeued modify that crosses takes the default policy of the participant
// named in the modify, while the order keeps its own participant for STP
class ldw_test_modify_stp extends ldw_test;
  function new(ldw_env env);
    super.new(env, "modify_stp");
  endfunction

  task body();
    ldw_msg m;
    env.write_participant(1, 1'b1, POL_CANCEL_OLDEST);
    env.write_participant(3, 1'b1, POL_SKIP);
    env.write_participant(4, 1'b0, POL_CANCEL_BOTH);
    commit_now();
    env.send(builder.add(1, 1, SIDE_SELL, 100, 5, 1));
    env.send(builder.add(1, 2, SIDE_SELL, 101, 5, 2));
    env.send(builder.add(1, 3, SIDE_BUY, 90, 8, 1));
    m             = builder.modify(1, 3, 101, 8);
    m.participant = 3;
    m.firm        = 7;
    m.stp_key     = 9;
    env.send(m);
    env.send(builder.add(1, 4, SIDE_SELL, 100, 5, 1));
    env.send(builder.add(1, 5, SIDE_BUY, 95, 6, 1));
    env.send(builder.modify(1, 5, 100, 6, OT_LIMIT, POL_DECREMENT));

    // The participant is checked as for an add, and a refused modify changes nothing
    env.send(builder.add(1, 6, SIDE_SELL, 110, 5, 3));
    env.send(builder.add(1, 7, SIDE_BUY, 105, 5, 3));
    env.send(builder.modify(1, 7, 110, 5, OT_LIMIT, 0, 4));
    env.send(builder.modify(1, 7, 110, 5, OT_LIMIT, 0, 16'(env.part_count)));
    env.send(builder.modify(1, 7, 110, 5, OT_LIMIT, 0, 1));
    env.send(builder.add(1, 8, SIDE_SELL, 111, 5, 3));
    env.send(builder.add(1, 9, SIDE_BUY, 106, 5, 3));
    env.send(builder.modify(1, 9, 111, 5, OT_LIMIT, 0, 3));
    env.settle();
  endtask
endclass

// Single-bit errors in every word of every RAM, before and during traffic,
// must be corrected without a trace on the streams
class ldw_test_ecc_corrected extends ldw_test_random_mix;
  function new(ldw_env env);
    super.new(env, "ecc_corrected");
    messages        = 800;
    broken_messages = 1'b0;
  endfunction

  task traffic();
    for (int n = 0; n < messages; n++) begin
      env.send(random_message());
      while (env.ingress.pending.size() > 16) @(posedge env.ctrl.clk);
    end
  endtask

  function int row_bits(bit [31:0] address, int words);
    return int'(address % (1 << $clog2(words)));
  endfunction

  task flip_all(backdoor_ram_t rams[$]);
    foreach (rams[i])
      for (int copy = 0; copy < rams[i].copies; copy++)
        env.flip(rams[i].ram, copy, 0, rams[i].words, 0);
  endtask

  task body();
    backdoor_ram_t        rams      [$];
    bit            [31:0] data;
    bit            [31:0] low;
    bit            [31:0] total = 0;
    bit                   flipped   [int];
    int                   words     [int];
    int                   entries;
    int                   only;

    env.reports.ready.set(70, 5, 40);
    env.deltas.ready.set(70, 5, 40);
    env.write_reg(REG_INT_ENABLE, 32'h2);
    setup_tables();
    env.backdoor_rams(rams);

    // +flip_ram=<id> narrows the flips to one RAM, to find which one upsets the block
    if ($value$plusargs("flip_ram=%d", only)) rams = rams.find(x) with (x.ram == only);
    // The log may place the way and entry of a RAM copy above the row bits,
    // so only the row bits are held against the words flipped
    foreach (rams[i]) begin
      flipped[rams[i].ram] = 1'b1;
      words[rams[i].ram]   = rams[i].words;
    end

    // A book to read from, then bit 0 of every word
    traffic();
    env.settle();
    env.read_reg(REG_ERRLOG_COUNT, data);
    repeat (data) env.write_reg(REG_ERRLOG_POP, 0);
    flip_all(rams);
    traffic();
    env.settle();

    // The same bit again while traffic runs. Words that were not written
    // since are clean again, the others carry a fresh single-bit error.
    fork
      traffic();
      begin
        env.wait_cycles(200);
        flip_all(rams);
      end
    join
    env.settle();
    $display("ecc_corrected: %0d words flipped", env.flip_words);

    // Counted, logged and flagged as corrected, and nothing else
    for (int r = 0; r < 16; r++) begin
      env.read_reg(REG_CNT_ECC_CORRECTED + 16'(4 * r), data);
      if (data != 0) $display("CNT_ECC_CORRECTED[%0d] = %0d", r, data);
      if (data != 0 && !flipped.exists(r))
        env.error($sformatf("%0d corrected errors in RAM %0d, which was never flipped", data, r));
      total += data;
      env.expect_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * r), 0, $sformatf(
                     "CNT_ECC_UNCORRECTABLE[%0d]", r));
    end
    foreach (rams[i]) begin
      if (rams[i].ram != RAM_OID_ENTRY && rams[i].ram != RAM_BUCKET_ATTR &&
          rams[i].ram != RAM_BUCKET_STATUS)
        continue;
      env.read_reg(REG_CNT_ECC_CORRECTED + 16'(4 * rams[i].ram), data);
      if (!env.loopback && data == 0)
        env.error($sformatf("no corrected error counted in RAM %0d", rams[i].ram));
    end
    if (!env.loopback && total == 0) env.error("no corrected error counted");

    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback && data[1:0] != 2'b10)
      env.error($sformatf("INT_STATUS 0x%08h: expected ECC_CORRECTED alone of the ECC bits", data));
    if (!env.loopback && data[5]) env.error("INT_STATUS.OID_LOST set by corrected errors");
    if (!env.loopback && !env.ctrl.irq_error) env.error("irq_error low with ECC_CORRECTED enabled");
    env.read_reg(REG_STATUS, data);
    if (!env.loopback && data[2]) env.error("STATUS.OID_LOST set by corrected errors");
    for (int k = 0; k < 8; k++) env.expect_reg(REG_FAULT_HALT + 16'(4 * k), 0, "FAULT_HALT");

    env.read_reg(REG_ERRLOG_COUNT, data);
    entries = int'(data);
    if (!env.loopback && entries == 0) env.error("error log empty after corrected errors");
    for (int i = 0; i < entries; i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, low);
      if (data[7:0] != ERRLOG_ECC_CORRECTED)
        env.error($sformatf("error log entry %0d: kind %0d, expected 1", i, data[7:0]));
      else if (!flipped.exists(data[15:8]) || row_bits(low, words[data[15:8]]) >= words[data[15:8]])
        env.error($sformatf(
                  "error log entry %0d: RAM %0d address %0d was never flipped", i, data[15:8], low
                  ));
      env.write_reg(REG_ERRLOG_POP, 0);
    end
    env.write_reg(REG_INT_STATUS, 32'h3f);
    env.check_counters();
  endtask
endclass

// Double-bit errors in the bucket status words while one instrument trades.
// The model cannot know which orders were hit, so that instrument is checked
// by rule from the flip on, and the others exactly.
class ldw_test_ecc_fault extends ldw_test_random_mix;
  int faulted = 3;

  function new(ldw_env env);
    super.new(env, "ecc_fault");
    messages = 600;
  endfunction

  task flip_status(bit restore);
    for (int copy = 0; copy < 4; copy++)
      env.flip(RAM_BUCKET_STATUS, copy, 0, int'(env.model.bucket_count), 0, 1, restore);
  endtask

  task body();
    bit   [31:0] data;
    bit   [31:0] low;
    bit   [31:0] block_base           [$];
    bit   [31:0] model_base           [$];
    int          entries;
    int          uncorrectable = 0;
    int          waited = 0;
    bit          status_bad           [logic [31:0]];
    logic [31:0] attr_bad             [$];
    bit   [ 7:0] target = 8'(faulted);

    env.write_reg(REG_INT_ENABLE, 32'h1);
    setup_tables();

    // Only the faulted instrument has resting orders when the bits go bad
    for (int i = 0; i < 24; i++)
      env.send(builder.add(target, 64'(100 + i), SIDE_SELL, 32'(100 + i % 4), 5, 16'(1 + i % 3)));
    env.settle();
    env.sb.by_rule[faulted] = 1'b1;
    flip_status(1'b0);
    env.send(builder.cancel(target, 105));
    env.send(builder.add(target, 200, SIDE_BUY, 103, 60, 7));
    env.send(builder.add(target, 201, SIDE_SELL, 150, 5, 7));
    env.settle();
    while (env.sb.faults_seen == 0 && waited < 5000) begin
      @(posedge env.ctrl.clk);
      waited++;
    end
    env.wait_cycles(500);

    // Undo the flips in every word the block has not rewritten, so the
    // free buckets are clean again for the other instruments
    flip_status(1'b1);
    $display("ecc_fault: %0d FAULT records, %0d records and %0d deltas checked by rule",
             env.sb.faults_seen, env.sb.rule_records, env.sb.rule_deltas);
    if (!env.loopback && env.sb.faults_seen == 0) env.error("no FAULT record after the flips");

    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback && !data[0]) env.error("INT_STATUS.ECC_UNCORRECTABLE not set");
    if (!env.loopback && !env.ctrl.irq_error)
      env.error("irq_error low with ECC_UNCORRECTABLE enabled");
    for (int k = 0; k < 8; k++)
      env.expect_reg(REG_FAULT_HALT + 16'(4 * k), k == faulted / 32 ? 32'(1) << (faulted % 32) : 0,
                     $sformatf("FAULT_HALT[%0d]", k));
    env.read_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * RAM_BUCKET_STATUS), data);
    if (!env.loopback && data == 0) env.error("CNT_ECC_UNCORRECTABLE of the bucket status is 0");

    env.read_reg(REG_ERRLOG_COUNT, data);
    entries = int'(data);
    for (int i = 0; i < entries; i++) begin
      env.read_reg(REG_ERRLOG_DATA1, low);
      env.read_reg(REG_ERRLOG_DATA0, data);
      $display("error log: kind %0d RAM %0d instrument %0d (valid %0d) address %0d", data[7:0],
               data[15:8], data[23:16], data[24], low);
      if (data[7:0] == ERRLOG_ECC_UNCORRECTABLE) begin
        uncorrectable++;
        if (data[15:8] == RAM_BUCKET_STATUS) status_bad[low] = 1'b1;
        else if (data[15:8] == RAM_BUCKET_ATTR) attr_bad.push_back(low);
        else env.error($sformatf("error log entry %0d: uncorrectable in RAM %0d", i, data[15:8]));
        if (data[24] && data[23:16] != target)
          env.error($sformatf("error log entry %0d: instrument %0d", i, data[23:16]));
      end
      env.write_reg(REG_ERRLOG_POP, 0);
    end

    // An attribute word counts only beside a status word that is itself uncorrectable
    foreach (attr_bad[i])
      if (!status_bad.exists(attr_bad[i]))
        env.error($sformatf("attribute error at %0d without a status error", attr_bad[i]));
    if (!env.loopback && uncorrectable == 0) env.error("no uncorrectable entry in the error log");

    // The other instruments carry on, checked exactly
    env.read_counters(block_base);
    env.model_counters(model_base);
    env.reports.ready.set(70, 5, 40);
    env.deltas.ready.set(70, 5, 40);
    env.ingress.gap_max = 6;
    skip_instrument = faulted;
    for (int n = 0; n < messages; n++) begin
      env.send(random_message());
      while (env.ingress.pending.size() > 16) @(posedge env.ctrl.clk);
    end
    env.settle();
    env.check_counters_since(block_base, model_base);

    // Software clears the fault halt
    env.write_reg(REG_FAULT_HALT + 16'(4 * (faulted / 32)), 32'(1) << (faulted % 32));
    env.expect_reg(REG_FAULT_HALT + 16'(4 * (faulted / 32)), 0, "FAULT_HALT after clearing");
    env.write_reg(REG_INT_STATUS, 32'h3f);
  endtask
endclass

// Orders covered by a mass cancel, met by the messages right behind it
// before the background removal can reach them
class ldw_test_covered_orders extends ldw_test;
  localparam int Cases = 12;

  function new(ldw_env env);
    super.new(env, "covered_orders");
  endfunction

  // Odd cases mirror the book, so both sides are covered
  function bit [7:0] side_of(int c, bit [7:0] side);
    return 8'(side ^ 8'(c % 2));
  endfunction

  function bit [31:0] price_of(int c, int price);
    return 32'(c % 2 ? 200 - price : price);
  endfunction

  function bit [63:0] order_id(int scope, int c, int k);
    return 64'(10000 * (scope + 1) + 100 * c + k);
  endfunction

  // Who 0 is covered, 1 is a resting order outside the scope and 2 the aggressor.
  // The resting order outside the scope shares every other attribute with the
  // covered ones, so only the scope field tells them apart.
  function ldw_msg add_as(int who, int scope, int c, int k, bit [7:0] side, int price,
                          bit [31:0] quantity, bit [7:0] order_type = OT_LIMIT,
                          bit [7:0] policy = 0);
    bit [15:0] participant = 16'(10 + c);
    bit [15:0] firm = 16'(100 + c);
    bit [15:0] stp_key = 16'(200 + c);
    ldw_msg m;
    if (who == 1) begin
      if (scope == SCOPE_PARTICIPANT || scope == SCOPE_INSTRUMENT) participant = 16'(30 + c);
      if (scope == SCOPE_FIRM || scope == SCOPE_INSTRUMENT) firm = 16'(130 + c);
      if (scope == SCOPE_STP_GROUP || scope == SCOPE_INSTRUMENT) stp_key = 16'(230 + c);
    end else if (who == 2) begin
      participant = 16'(50 + c);
      firm        = 16'(160 + c);
      stp_key     = 16'(260 + c);
    end
    m = builder.add(8'(c), order_id(scope, c, k), side_of(c, side), price_of(c, price), quantity,
                    participant);
    m.order_type = order_type;
    m.policy = policy;
    m.firm = firm;
    m.stp_key = stp_key;
    return m;
  endfunction

  function ldw_msg mass_cancel_of(int scope, int c);
    case (scope)
      SCOPE_PARTICIPANT: return builder.mass_cancel(8'(c), SCOPE_PARTICIPANT, 16'(10 + c));
      SCOPE_FIRM: return builder.mass_cancel(8'(c), SCOPE_FIRM, 16'(100 + c));
      SCOPE_STP_GROUP: return builder.mass_cancel(8'(c), SCOPE_STP_GROUP, 16'(200 + c));
      default: return builder.mass_cancel(8'(c), SCOPE_INSTRUMENT, 0);
    endcase
  endfunction

  task rest(int scope, int c);
    env.send(add_as(0, scope, c, 0, SIDE_SELL, 100, 5));
    env.send(add_as(0, scope, c, 1, SIDE_SELL, 100, 6));
    if (c / 2 == 5) env.send(add_as(1, scope, c, 3, SIDE_SELL, 101, 3));
    else env.send(add_as(1, scope, c, 3, SIDE_SELL, 105, 5));
  endtask

  task follow(int scope, int c);
    bit [7:0] i = 8'(c);
    case (c / 2)
      // Post-only that crosses covered orders only, then one that crosses the other ask
      0: begin
        env.send(add_as(2, scope, c, 20, SIDE_BUY, 102, 3, OT_POST_ONLY));
        env.send(add_as(2, scope, c, 21, SIDE_BUY, 106, 2, OT_POST_ONLY));
      end
      // Halted instrument
      1: begin
        env.send(add_as(2, scope, c, 20, SIDE_BUY, 102, 3));
        env.send(add_as(2, scope, c, 21, SIDE_BUY, 105, 2));
      end
      // Order IDs of covered orders are free again, the other one is not
      2: begin
        env.send(add_as(2, scope, c, 0, SIDE_BUY, 90, 4));
        env.send(add_as(2, scope, c, 1, SIDE_SELL, 100, 4));
        env.send(add_as(2, scope, c, 3, SIDE_SELL, 110, 4));
      end
      3: begin
        env.send(builder.cancel(i, order_id(scope, c, 0)));
        env.send(builder.cancel(i, order_id(scope, c, 1)));
        env.send(builder.cancel(i, order_id(scope, c, 0)));
        env.send(builder.cancel(i, order_id(scope, c, 3)));
      end
      4: begin
        env.send(builder.modify(i, order_id(scope, c, 0), price_of(c, 100), 2));
        env.send(builder.modify(i, order_id(scope, c, 1), price_of(c, 98), 6));
        env.send(builder.modify(i, order_id(scope, c, 1), price_of(c, 120), 6, OT_POST_ONLY));
        env.send(builder.modify(i, order_id(scope, c, 3), price_of(c, 105), 2));
      end
      // FOK, a plain limit and an own IOC that meet covered orders first
      default: begin
        env.send(add_as(2, scope, c, 20, SIDE_BUY, 101, 8, OT_FOK));
        env.send(add_as(2, scope, c, 21, SIDE_BUY, 100, 4));
        env.send(add_as(0, scope, c, 22, SIDE_BUY, 101, 2, OT_IOC, POL_CANCEL_NEWEST));
        env.send(add_as(2, scope, c, 23, SIDE_BUY, 101, 1, OT_FOK));
        env.send(add_as(2, scope, c, 24, SIDE_BUY, 101, 3, OT_FOK));
      end
    endcase
  endtask

  task body();
    env.write_instrument(2, STATE_HALTED, SCOPE_PARTICIPANT);
    env.write_instrument(3, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();

    for (int scope = 0; scope < 4; scope++) begin
      for (int c = 0; c < Cases; c++) rest(scope, c);
      env.settle();

      // No idle cycle between a mass cancel and the messages that follow it
      for (int c = 0; c < Cases; c++) begin
        env.send(mass_cancel_of(scope, c));
        follow(scope, c);
      end
      env.settle();

      // Empty book for the next scope
      for (int c = 0; c < Cases; c++) env.send(builder.mass_cancel(8'(c), SCOPE_INSTRUMENT, 0));
      env.settle();
    end
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
  endtask
endclass

// One order per level until the level pool is full, adds at new prices
// refused with LEVEL_FULL, then room again after cancels
class ldw_test_level_full extends ldw_test;
  int        next_price[bit [8:0]];
  bit [63:0] next_order_id          = 1;

  function new(ldw_env env);
    super.new(env, "level_full");
  endfunction

  // Bids climb from 100 and asks from 1000, so nothing crosses
  function ldw_msg new_level(bit [7:0] instrument, bit [7:0] side);
    bit [ 8:0] k = {instrument, side[0]};
    bit [31:0] price;
    if (!next_price.exists(k)) next_price[k] = 0;
    price = 32'((side == SIDE_BUY ? 100 : 1000) + next_price[k]++);
    return builder.add(instrument, next_order_id++, side, price, 32'(1 + k % 5), 16'(k % 8));
  endfunction

  function int levels();
    return env.model.level_count_now();
  endfunction

  function bit in_band();
    return levels() * 10 >= int'(env.model.level_count) * 9;
  endfunction

  // One add per instrument in a batch, settled, so a refusal can be undone in the model
  task batch(int n, ref int slot, ref int refused, ref int first_refusal);
    int rejects_before = env.sb.capacity_rejects;
    int levels_before = levels();
    for (int j = 0; j < n; j++) begin
      env.send(new_level(8'(slot % env.instr_count), 8'((slot / env.instr_count) % 2)));
      slot++;
    end
    env.settle();
    if (env.sb.capacity_rejects != rejects_before && first_refusal < 0)
      first_refusal = levels_before;
    refused += env.sb.capacity_rejects - rejects_before;
  endtask

  task body();
    int        slot = 0;
    int        refused = 0;
    int        first_refusal = -1;
    int        full_rejects;
    int        cancelled = 0;
    int        tries = 0;
    int        level_count = int'(env.model.level_count);
    bit [71:0] keys                                      [$];

    // Below 90% nothing may be refused
    while (slot < level_count * 9 / 10 - 8) begin
      env.send(new_level(8'(slot % env.instr_count), 8'((slot / env.instr_count) % 2)));
      slot++;
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    while (!in_band()) batch(1, slot, refused, first_refusal);

    // Up to the nominal size
    while (levels() < level_count && tries < level_count / 2) begin
      batch(levels() + 8 <= level_count ? 8 : 1, slot, refused, first_refusal);
      tries++;
    end
    $display("level_full: %0d levels in use, %0d adds refused, first refusal at %0d levels",
             levels(), refused, first_refusal);
    if (first_refusal >= 0 && first_refusal * 10 < level_count * 9)
      env.error($sformatf(
                "capacity reject with %0d of %0d levels in use", first_refusal, level_count));

    // Full: new prices are refused, existing levels still take orders. The
    // batches stay at one add unless the model is full, because with room
    // left the block may refuse an earlier add and accept a later one.
    full_rejects = env.sb.reject_seen[RJ_LEVEL_FULL];
    for (int round = 0; round < 32; round += levels() >= level_count ? 8 : 1) begin
      batch(levels() >= level_count ? 8 : 1, slot, refused, first_refusal);
      if (levels() > level_count) env.error($sformatf("%0d levels in use", levels()));
    end
    full_rejects = env.sb.reject_seen[RJ_LEVEL_FULL] - full_rejects;
    $display("level_full: %0d adds at new prices refused with the pool full", full_rejects);
    foreach (env.model.orders[k]) keys.push_back(k);
    for (int j = 0; j < 4; j++) begin
      ldw_order o = env.model.orders[keys[j]];
      env.send(builder.add(o.instrument, next_order_id++, o.side, o.price, 2, 9));
    end
    env.settle();

    // Free a fifth of the pool, then fill up to just below the band again
    keys.delete();
    foreach (env.model.orders[k]) keys.push_back(k);
    keys.shuffle();
    foreach (keys[j]) begin
      ldw_order o = env.model.orders[keys[j]];
      if (cancelled >= level_count / 5) break;
      if (env.model.levels[level_key(o.instrument, o.side, o.price)].orders.size() != 1) continue;
      env.send(builder.cancel(o.instrument, o.order_id));
      cancelled++;
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    $display("level_full: %0d levels in use after %0d cancels", levels(), cancelled);
    refused = 0;
    first_refusal = -1;
    while (!in_band()) batch(1, slot, refused, first_refusal);
    if (refused != 0) env.error($sformatf("%0d adds refused below 90%% of the levels", refused));
    tries = 0;
    while (levels() < level_count && tries < level_count / 2) begin
      batch(levels() + 8 <= level_count ? 8 : 1, slot, refused, first_refusal);
      tries++;
    end
    $display("level_full: %0d levels in use at the end, %0d adds refused after the cancels",
             levels(), refused);
    env.check_counters();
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
  ldw_test_ecc_corrected    ecc_corrected;
  ldw_test_ecc_fault        ecc_fault;
  ldw_test_covered_orders   covered_orders;
  ldw_test_level_full       level_full;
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
    "ecc_corrected": begin
      ecc_corrected = new(env);
      return ecc_corrected;
    end
    "ecc_fault": begin
      ecc_fault = new(env);
      return ecc_fault;
    end
    "covered_orders": begin
      covered_orders = new(env);
      return covered_orders;
    end
    "level_full": begin
      level_full = new(env);
      return level_full;
    end
    default: return make_storage_test(name, env);
  endcase
endfunction
