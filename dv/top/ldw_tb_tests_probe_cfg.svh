// Registers, epochs, configuration and the ports at their limits

// Shared steps of the tests below
virtual class ldw_test_ports extends ldw_test;
  localparam int Unmapped = 0;
  localparam int ReadOnly = 1;
  localparam int ReadWrite = 2;
  localparam int WriteOneClear = 3;
  localparam int WriteOnly = 4;
  localparam int MapEnd = 'h4000;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  // Access of a word address in the register map, at the built sizes
  function int access_of(int address);
    int instruments = int'(env.instr_count);
    int participants = int'(env.part_count);
    if (address >= 'h1000 && address < 'h1000 + 4 * instruments) return ReadWrite;
    if (address >= 'h1400 && address < 'h1400 + 4 * instruments) return ReadOnly;
    if (address >= 'h2000 && address < 'h2000 + 4 * participants) return ReadWrite;
    if (address >= 'h3000 && address < 'h3000 + 4 * participants) return ReadOnly;
    if (address >= 'h0100 && address < 'h0120) return WriteOneClear;
    if (address >= 'h0200 && address <= 'h0220) return ReadOnly;
    if (address >= 'h0280 && address < 'h0320) return ReadOnly;
    if (address >= 'h0380 && address < 'h0400) return ReadOnly;
    case (address)
      'h0000, 'h0008, 'h000c, 'h0018, 'h001c, 'h0020, 'h0040, 'h0044, 'h0048, 'h0050, 'h0054,
          'h0058, 'h005c:
      return ReadOnly;
      'h0004, 'h0014, 'h0030, 'h0034, 'h0038: return ReadWrite;
      'h0010: return WriteOneClear;
      'h004c: return WriteOnly;
      default: return Unmapped;
    endcase
  endfunction

  function bit is_counter(int address);
    return address >= 'h0200 && address < 'h0400 && access_of(address) == ReadOnly;
  endfunction

  // Every readable register, in address order
  function void readable(ref bit [15:0] addresses[$]);
    addresses.delete();
    for (int a = 0; a < MapEnd; a += 4) begin
      int access = access_of(a);
      if (access != Unmapped && access != WriteOnly) addresses.push_back(16'(a));
    end
  endfunction

  task snapshot(ref bit [15:0] addresses[$], ref bit [31:0] values[$]);
    bit [31:0] data;
    values.delete();
    foreach (addresses[i]) begin
      env.read_reg(addresses[i], data);
      values.push_back(data);
    end
  endtask

  task expect_snapshot(ref bit [15:0] addresses[$], ref bit [31:0] values[$], input string what);
    bit [31:0] data;
    int        changed = 0;
    foreach (addresses[i]) begin
      env.read_reg(addresses[i], data);
      if (!env.loopback && data != values[i]) begin
        changed++;
        if (changed <= 8)
          env.error(
              $sformatf(
              "register 0x%04h changed %s: 0x%08h, was 0x%08h", addresses[i], what, data, values[i]
              ));
      end
    end
    if (changed > 8) env.error($sformatf("%0d registers changed %s", changed, what));
  endtask

  task drop_error_log();
    bit [31:0] count;
    env.read_reg(REG_ERRLOG_COUNT, count);
    repeat (count) env.write_reg(REG_ERRLOG_POP, 0);
  endtask

  // A commit with any value of CTRL, kept in step with the model as env.commit does
  task commit_write(bit [31:0] value, output ldw_commit_window window);
    window = new();
    window.old_epoch = env.model.request_commit();
    window.write_cycle = env.ctrl.cycle;
    env.commits.push_back(window);
    env.commit_pending = 1'b1;
    env.write_reg(REG_CTRL, value);
  endtask

  task commit_wait(ldw_commit_window window, output int latency);
    bit [31:0] status;
    int        polls = 0;
    if (env.loopback) begin
      env.wait_cycles(8);
      latency = 8;
    end else begin
      do begin
        env.read_reg(REG_STATUS, status);
        polls++;
        if (polls > 4000) begin
          env.error("commit never completed");
          break;
        end
      end while (status[1]);
      latency = int'((env.axil.last_read_time - env.axil.last_write_time) / CLOCK_PERIOD);
    end
    window.clear_cycle = env.ctrl.cycle;
    env.commit_pending = 1'b0;
  endtask

  task commit_with(bit [31:0] value, output int latency);
    ldw_commit_window window;
    commit_write(value, window);
    commit_wait(window, latency);
  endtask

  // A re-anchor request placed among the model's events as env.reanchor does,
  // without waiting for it
  task reanchor_start(int instrument, bit side, bit [31:0] price, output ldw_event ev,
                      input bit [1:0] expected_resp = RESP_OKAY);
    ev = new();
    env.write_reg(REG_REANCHOR_TARGET, {23'b0, side, 8'(instrument)});
    env.write_reg(REG_REANCHOR_PRICE, price);
    ev.is_reanchor = 1'b1;
    ev.instrument  = instrument;
    ev.side        = side;
    ev.price       = price;
    ev.stamp       = env.ctrl.cycle;
    env.events.push_back(ev);
    env.write_reg(REG_REANCHOR_CTRL, 32'h1, expected_resp);
  endtask

  task reanchor_finish(ldw_event ev);
    bit [31:0] data;
    int        polls = 0;
    if (env.loopback) begin
      while (!ev.done) @(posedge env.ctrl.clk);
      return;
    end
    do begin
      env.read_reg(REG_REANCHOR_CTRL, data);
      polls++;
      if (polls > 20000) begin
        env.error("re-anchor never finished");
        return;
      end
    end while (data[0] || !data[1]);
    while (!ev.done) @(posedge env.ctrl.clk);
    if (data[5:4] != ev.result)
      env.error($sformatf(
                "re-anchor i%0d side %0d to %0d: result %0d, expected %0d",
                ev.instrument,
                ev.side,
                ev.price,
                data[5:4],
                ev.result
                ));
  endtask

  // Trades, an STP action, rejects of several codes, a framing error, a
  // sequence gap, a modify of each kind and a mass cancel on one instrument
  task counted_traffic(bit [7:0] instrument, bit [63:0] first_id);
    bit [63:0] id = first_id;
    env.send(builder.add(instrument, id + 0, SIDE_SELL, 100, 10, 1));
    env.send(builder.add(instrument, id + 1, SIDE_SELL, 101, 10, 2));
    env.send(builder.add(instrument, id + 2, SIDE_BUY, 101, 15, 3));
    env.send(builder.add(instrument, id + 3, SIDE_SELL, 102, 5, 4));
    env.send(builder.add(instrument, id + 4, SIDE_BUY, 102, 8, 4, OT_LIMIT, POL_CANCEL_OLDEST));
    env.send(builder.cancel(instrument, id + 100));
    env.send(builder.add(instrument, id + 5, SIDE_BUY, 5000, 1, 1));
    env.send(builder.add(instrument, id + 6, SIDE_BUY, 90, 0, 1));
    env.send(builder.broken(instrument, FRAME_BAD_TKEEP));
    builder.next_sequence += 3;
    env.send(builder.add(instrument, id + 7, SIDE_BUY, 95, 6, 5));
    env.send(builder.modify(instrument, id + 7, 95, 4));
    env.send(builder.modify(instrument, id + 7, 96, 4));
    env.send(builder.add(instrument, id + 8, SIDE_SELL, 0, 3, 6, OT_MARKET));
    env.send(builder.mass_cancel(instrument, SCOPE_INSTRUMENT, 0));
  endtask
endclass

// COUNTER_CLEAR zeroes every counter from 0x0200 up and nothing else, honours
// the byte strobes of CTRL, and counting starts again from zero
class ldw_test_counter_clear extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "counter_clear");
  endfunction

  task expect_counters_zero(string what);
    for (int a = 'h0200; a < 'h0400; a += 4) if (is_counter(a)) env.expect_reg(16'(a), 0, what);
  endtask

  task body();
    bit [15:0] others      [$];
    bit [31:0] other_values[$];
    bit [31:0] zeros       [$];
    bit [31:0] model_base  [$];
    int        latency;

    env.write_reg(REG_INT_ENABLE, 32'h0c);
    counted_traffic(1, 100);
    counted_traffic(2, 200);
    env.settle();
    env.check_counters();

    // Registers outside the counter space must not move
    readable(others);
    others = others.find(a) with (!is_counter(int'(a)));
    snapshot(others, other_values);

    // Without byte 0 enabled the write does nothing
    env.write_reg(REG_CTRL, 32'h2, RESP_OKAY, 4'b1110);
    env.wait_cycles(8);
    env.check_counters();

    env.write_reg(REG_CTRL, 32'h2);
    env.expect_reg(REG_CTRL, 0, "CTRL after COUNTER_CLEAR");
    expect_counters_zero("after COUNTER_CLEAR");
    expect_snapshot(others, other_values, "by COUNTER_CLEAR");

    // Counting from zero again
    env.model_counters(model_base);
    foreach (model_base[i]) zeros.push_back(0);
    counted_traffic(3, 300);
    counted_traffic(4, 400);
    env.settle();
    env.check_counters_since(zeros, model_base);

    // COMMIT and COUNTER_CLEAR in one write, on a table no traffic uses
    env.write_instrument(9, STATE_HALTED, SCOPE_FIRM);
    commit_with(32'h3, latency);
    env.expect_reg(REG_EPOCH, 32'(env.model.latest_epoch()),
                   "EPOCH after COMMIT with COUNTER_CLEAR");
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 9), 32'h5, "INST_ACTIVE[9]");
    expect_counters_zero("after COMMIT with COUNTER_CLEAR");
    env.model_counters(model_base);
    counted_traffic(5, 500);
    env.settle();
    env.check_counters_since(zeros, model_base);
  endtask
endclass

// Every word address of the map: reads of unmapped addresses and writes to
// unmapped and read-only addresses get SLVERR and change no register
class ldw_test_register_map extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "register_map");
  endfunction

  // Every word below 0x1000 and the first eight past each end of the map,
  // then every seventh word, so that a decode that drops high address or
  // index bits lands on a mapped register
  function bit walked(int address);
    int word = address / 4;
    if (address < 'h1000) return 1'b1;
    for (int start = 'h1000; start < MapEnd; start += 'h400) begin
      if (access_of(start) == Unmapped) continue;
      for (int a = start; a < start + 'h400; a += 4) begin
        if (access_of(a) != Unmapped) continue;
        if (address >= a && address < a + 32) return 1'b1;
        break;
      end
    end
    if (address >= 'h1800 && address < 'h1820) return 1'b1;
    return word % 7 == 0;
  endfunction

  task body();
    bit [15:0] addresses[$];
    bit [31:0] values   [$];
    bit [31:0] data;
    int        latency;

    // Distinct values in every table entry, active and shadow apart
    for (int i = 0; i < int'(env.instr_count); i++)
      env.write_instrument(i, 2'(i % 3), 2'((i / 3) % 3));
    for (int p = 0; p < int'(env.part_count); p++)
      env.write_participant(p, 1'(p % 2 == 0 || p < 8), 3'(1 + p % 5));
    commit_now();
    for (int i = 0; i < int'(env.instr_count); i++)
      env.write_instrument(i, 2'((i + 1) % 3), 2'((i / 2) % 3));
    for (int p = 0; p < int'(env.part_count); p++)
      env.write_participant(p, 1'(p % 3 != 0), 3'(1 + (p + 2) % 5));

    // Counters, sequence, generation and the error log away from their reset values
    for (int i = 0; i < int'(env.instr_count); i++)
      env.write_instrument(i, STATE_OPEN, 2'((i / 2) % 3));
    for (int p = 0; p < 8; p++) env.write_participant(p, 1'b1, 3'(1 + p % 5));
    commit_now();
    counted_traffic(1, 100);
    counted_traffic(6, 600);
    env.settle();
    for (int i = 0; i < int'(env.instr_count); i++)
      env.write_instrument(i, 2'((i + 2) % 3), 2'(i % 3));
    env.write_reg(REG_INT_ENABLE, 32'h2a);
    env.write_reg(REG_REANCHOR_TARGET, 32'h10c);
    env.write_reg(REG_REANCHOR_PRICE, 32'h0000_4321);

    readable(addresses);
    snapshot(addresses, values);

    // Reads
    for (int a = 0; a < MapEnd; a += 4) begin
      int access = access_of(a);
      if (access == WriteOnly || !walked(a)) continue;
      env.read_reg(16'(a), data, access == Unmapped ? RESP_SLVERR : RESP_OKAY);
    end
    env.read_reg(16'h8000, data, RESP_SLVERR);
    env.read_reg(16'hfffc, data, RESP_SLVERR);

    // Writes of all ones to the unmapped and read-only addresses
    for (int a = 0; a < MapEnd; a += 4) begin
      int access = access_of(a);
      if ((access == Unmapped || access == ReadOnly) && walked(a))
        env.write_reg(16'(a), '1, RESP_SLVERR);
    end
    env.write_reg(16'h4000, '1, RESP_SLVERR);
    env.write_reg(16'h8000, '1, RESP_SLVERR);
    env.write_reg(16'hfffc, '1, RESP_SLVERR);
    env.wait_cycles(env.lag);
    expect_snapshot(addresses, values, "by refused writes");

    // The tables still commit as written
    commit_with(32'h1, latency);
    for (int i = 0; i < int'(env.instr_count); i++)
      env.expect_reg(REG_INST_ACTIVE + 16'(4 * i), {28'b0, 2'(i % 3), 2'((i + 2) % 3)}, $sformatf(
                     "INST_ACTIVE[%0d]", i));
    counted_traffic(3, 300);
    env.settle();
    env.check_counters();
  endtask
endclass

// Byte strobes on the read-write registers, command bits included
class ldw_test_write_strobes extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "write_strobes");
  endfunction

  task body();
    bit [31:0] data;
    bit [31:0] epoch;
    counted_traffic(1, 100);
    env.settle();

    // A commit request without byte 0 is no request
    env.write_instrument(12, STATE_CLOSED, SCOPE_STP_GROUP);
    env.read_reg(REG_EPOCH, epoch);
    env.write_reg(REG_CTRL, 32'h1, RESP_OKAY, 4'b1110);
    env.write_reg(REG_CTRL, 32'hffff_ffff, RESP_OKAY, 4'b0000);
    env.wait_cycles(100);
    env.expect_reg(REG_EPOCH, epoch, "EPOCH after CTRL writes without byte 0");
    env.expect_reg(REG_STATUS, 32'h1, "STATUS after CTRL writes without byte 0");
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 12), 0, "INST_ACTIVE[12] with no commit");
    env.check_counters();

    // Table entries take only the enabled bytes
    env.write_reg(REG_INST_SHADOW + 16'(4 * 3), 32'h6, RESP_OKAY, 4'b0001);
    env.expect_reg(REG_INST_SHADOW + 16'(4 * 3), 32'h6, "INST_SHADOW[3] byte 0");
    env.write_reg(REG_INST_SHADOW + 16'(4 * 3), 32'h0, RESP_OKAY, 4'b1110);
    env.expect_reg(REG_INST_SHADOW + 16'(4 * 3), 32'h6, "INST_SHADOW[3] after upper bytes");
    env.write_reg(REG_INST_SHADOW + 16'(4 * 3), 32'h0, RESP_OKAY, 4'b0000);
    env.expect_reg(REG_INST_SHADOW + 16'(4 * 3), 32'h6, "INST_SHADOW[3] after no bytes");
    env.model.write_inst_shadow(3, STATE_CLOSED, SCOPE_FIRM);
    env.write_reg(REG_PART_SHADOW + 16'(4 * 5), 32'h9, RESP_OKAY, 4'b0001);
    env.expect_reg(REG_PART_SHADOW + 16'(4 * 5), 32'h9, "PART_SHADOW[5] byte 0");
    env.write_reg(REG_PART_SHADOW + 16'(4 * 5), 32'h0, RESP_OKAY, 4'b1110);
    env.expect_reg(REG_PART_SHADOW + 16'(4 * 5), 32'h9, "PART_SHADOW[5] after upper bytes");
    env.model.write_part_shadow(5, 1'b1, POL_DECREMENT);

    // Each byte of the re-anchor price on its own, then the side alone
    env.write_reg(REG_REANCHOR_PRICE, 32'h0);
    for (int b = 0; b < 4; b++) begin
      env.write_reg(REG_REANCHOR_PRICE, 32'h8877_6655 + 32'(b), RESP_OKAY, 4'(1 << b));
      data = 0;
      for (int k = 0; k <= b; k++) data[8*k+:8] = 8'(((32'h8877_6655 + 32'(k)) >> (8 * k)));
      env.expect_reg(REG_REANCHOR_PRICE, data, $sformatf("REANCHOR_PRICE after byte %0d", b));
    end
    env.write_reg(REG_REANCHOR_TARGET, 32'h0000_0007);
    env.write_reg(REG_REANCHOR_TARGET, 32'h0000_01ff, RESP_OKAY, 4'b0010);
    env.expect_reg(REG_REANCHOR_TARGET, 32'h0000_0107, "REANCHOR_TARGET side byte");
    for (int b = 0; b < 4; b++) begin
      env.write_reg(REG_INT_ENABLE, 32'h0);
      env.write_reg(REG_INT_ENABLE, 32'h3f3f_3f3f, RESP_OKAY, 4'(1 << b));
      env.read_reg(REG_INT_ENABLE, data);
      if (!env.loopback && data != (b == 0 ? 32'h3f : 32'h0))
        env.error($sformatf("INT_ENABLE 0x%08h after 0x3f in byte %0d alone", data, b));
    end
    env.write_reg(REG_INT_ENABLE, 32'h0);

    // The committed tables are what the shadow held, byte by byte
    commit_now();
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 3), 32'h6, "INST_ACTIVE[3]");
    env.expect_reg(REG_PART_ACTIVE + 16'(4 * 5), 32'h9, "PART_ACTIVE[5]");
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 12), 32'hA, "INST_ACTIVE[12]");

    // A refused re-anchor leaves DONE and RESULT, and GO without byte 0 starts nothing
    env.reanchor(4, 1, 900);
    env.write_instrument(7, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();
    env.write_reg(REG_REANCHOR_TARGET, 32'h107);
    env.write_reg(REG_REANCHOR_PRICE, 32'd600);
    env.write_reg(REG_REANCHOR_CTRL, 32'h1, RESP_OKAY, 4'b1110);
    env.wait_cycles(200);
    env.read_reg(REG_REANCHOR_CTRL, data);
    if (!env.loopback && (data[0] || !data[1] || data[5:4] != REANCHOR_NOT_HALTED))
      env.error($sformatf(
                "REANCHOR_CTRL 0x%08h after GO without byte 0, expected DONE with result 2", data));

    // Instrument 7's ask band is still at 0, instrument 5 is modify and STP ground
    env.send(builder.add(7, 1, SIDE_SELL, 500, 5, 1));
    env.send(builder.add(7, 2, SIDE_SELL, 2047, 5, 1));
    env.send(builder.add(7, 3, SIDE_SELL, 2600, 5, 1));
    env.send(builder.add(5, 1, SIDE_SELL, 300, 5, 5, OT_LIMIT, 0, 3));
    env.send(builder.add(5, 2, SIDE_BUY, 300, 8, 5, OT_LIMIT, 0, 3));
    env.send(builder.add(3, 1, SIDE_BUY, 300, 8, 5));
    env.settle();
    env.check_counters();
  endtask
endclass

// Error log order and contents, overflow after 16 entries, INT_STATUS and
// INT_ENABLE masking of irq_error, pops on an empty log
class ldw_test_error_log extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "error_log");
  endfunction

  task expect_irq(bit level, string what);
    env.wait_cycles(3);
    if (!env.loopback && env.ctrl.irq_error !== level)
      env.error($sformatf("irq_error %0b %s, expected %0b", env.ctrl.irq_error, what, level));
  endtask

  task body();
    bit     [31:0] kinds           [$];
    bit     [63:0] sequences       [$];
    bit     [31:0] data;
    bit     [31:0] low;
    bit     [63:0] last;
    int            high_cycles = 0;
    bit            watching = 1'b1;
    ldw_msg        m;

    // Nothing is enabled, so irq_error must stay low throughout
    env.write_reg(REG_INT_ENABLE, 0);
    fork
      while (watching) begin
        @(posedge env.ctrl.clk);
        if (env.ctrl.irq_error === 1'b1) high_cycles++;
      end
    join_none

    // Gaps and broken messages in turn, 20 events, with sequence numbers above 32 bits
    builder.next_sequence = 64'h0000_0007_ffff_fff0;
    env.send(builder.add(1, 1, SIDE_BUY, 100, 5, 1));
    for (int n = 0; n < 20; n++) begin
      if (n % 2 == 0) begin
        builder.next_sequence += 64'(2 + n);
        m = builder.add(1, 64'(10 + n), SIDE_BUY, 32'(100 + n), 5, 1);
        kinds.push_back(3);
        sequences.push_back(m.seq_num);
        env.send(m);
      end else begin
        env.send(builder.broken(8'(n % 4), frame_defect_e'(1 + n % 3)));
        kinds.push_back(4);
        sequences.push_back(0);
      end
      env.send(builder.add(2, 64'(100 + n), SIDE_SELL, 32'(300 + n), 5, 2));
    end
    env.settle();
    watching = 1'b0;
    if (!env.loopback && high_cycles != 0)
      env.error($sformatf("irq_error high for %0d cycles with INT_ENABLE 0", high_cycles));

    env.expect_reg(REG_ERRLOG_COUNT, 16, "ERRLOG_COUNT after 20 events");
    env.read_reg(REG_STATUS, data);
    if (!env.loopback && !data[3]) env.error("STATUS.ERRLOG_OVERFLOW not set");
    env.expect_reg(REG_INT_STATUS, 32'h1c, "INT_STATUS after gaps, framing and overflow");
    last = builder.next_sequence - 1;
    env.expect_reg(REG_LAST_SEQ_HI, last[63:32], "LAST_SEQ_HI");
    env.expect_reg(REG_LAST_SEQ_LO, last[31:0], "LAST_SEQ_LO");

    // irq_error follows the enabled bits only
    env.write_reg(REG_INT_ENABLE, 32'h21);
    expect_irq(1'b0, "with only unset bits enabled");
    env.write_reg(REG_INT_ENABLE, 32'h10);
    expect_irq(1'b1, "with ERRLOG_OVERFLOW enabled and set");
    env.write_reg(REG_INT_STATUS, 32'h0);
    env.expect_reg(REG_INT_STATUS, 32'h1c, "INT_STATUS after writing 0");
    env.write_reg(REG_INT_STATUS, 32'h23);
    env.expect_reg(REG_INT_STATUS, 32'h1c, "INT_STATUS after clearing unset bits");
    env.write_reg(REG_INT_STATUS, 32'h10);
    env.expect_reg(REG_INT_STATUS, 32'h0c, "INT_STATUS after clearing ERRLOG_OVERFLOW");
    expect_irq(1'b0, "after its one enabled bit was cleared");
    env.write_reg(REG_INT_ENABLE, 32'h3f);
    expect_irq(1'b1, "with every bit enabled");
    env.write_reg(REG_INT_STATUS, 32'h0c);
    expect_irq(1'b0, "with INT_STATUS clear");

    // The first 16 events, oldest first
    for (int i = 0; i < 16; i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, low);
      if (!env.loopback && data[7:0] != kinds[i][7:0])
        env.error($sformatf("error log entry %0d: kind %0d, expected %0d", i, data[7:0], kinds[i]));
      else if (!env.loopback && kinds[i] == 4 && data[24])
        env.error($sformatf(
                  "error log entry %0d: framing entry 0x%08h marks its instrument valid", i, data));
      else if (!env.loopback && kinds[i] == 3 && low != sequences[i][31:0])
        env.error($sformatf(
                  "error log entry %0d: gap at 0x%08h, expected 0x%08h", i, low, sequences[i][31:0]
                  ));
      env.write_reg(REG_ERRLOG_POP, 0);
      env.expect_reg(REG_ERRLOG_COUNT, 32'(15 - i), "ERRLOG_COUNT after a pop");
    end
    env.expect_reg(REG_ERRLOG_DATA0, 0, "ERRLOG_DATA0 when empty");
    env.write_reg(REG_ERRLOG_POP, 0);
    env.expect_reg(REG_ERRLOG_COUNT, 0, "ERRLOG_COUNT after a pop of the empty log");

    // The log takes entries again
    builder.next_sequence += 5;
    m = builder.add(1, 99, SIDE_BUY, 99, 5, 1);
    env.send(m);
    env.settle();
    env.expect_reg(REG_ERRLOG_COUNT, 1, "ERRLOG_COUNT after a new gap");
    env.expect_reg(REG_ERRLOG_DATA1, m.seq_num[31:0], "ERRLOG_DATA1 of the new gap");
    env.read_reg(REG_ERRLOG_DATA0, data);
    if (!env.loopback && data[7:0] != 8'd3)
      env.error($sformatf("new error log entry: kind %0d, expected 3", data[7:0]));
    expect_irq(1'b1, "after a new gap with SEQ_GAP enabled");
    env.write_reg(REG_INT_STATUS, 32'h3f);
    expect_irq(1'b0, "after clearing INT_STATUS");
    env.check_counters();
  endtask
endclass

// Sequence numbers across the 32-bit boundary and at the top of the range,
// stale messages of every type, and the baseline after a reset
class ldw_test_sequence_limits extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "sequence_limits");
  endfunction

  function ldw_msg at(ldw_msg m, bit [63:0] sequence_number);
    m.seq_num = sequence_number;
    return m;
  endfunction

  task expect_last(bit [63:0] sequence_number, string what);
    env.expect_reg(REG_LAST_SEQ_LO, sequence_number[31:0], {"LAST_SEQ_LO ", what});
    env.expect_reg(REG_LAST_SEQ_HI, sequence_number[63:32], {"LAST_SEQ_HI ", what});
  endtask

  task body();
    ldw_msg m;
    env.send(at(builder.add(1, 1, SIDE_SELL, 100, 5, 1), 64'hffff_fffe));
    env.send(at(builder.add(1, 2, SIDE_SELL, 101, 5, 1), 64'hffff_ffff));
    env.send(at(builder.add(1, 3, SIDE_BUY, 90, 5, 2), 64'h1_0000_0000));
    env.settle();
    expect_last(64'h1_0000_0000, "across the 32-bit carry");
    env.check_counters();

    // Higher low word, lower high word: stale
    env.send(at(builder.cancel(1, 1), 64'h0_0000_0005));
    env.send(at(builder.add(1, 4, SIDE_BUY, 100, 5, 2), 64'h0_ffff_ffff));
    env.send(at(builder.mass_cancel(1, SCOPE_INSTRUMENT, 0), 64'h1_0000_0000));
    env.send(at(builder.modify(1, 2, 101, 1), 64'h0_8000_0000));
    env.send(at(builder.mass_cancel(1, 7, 0), 64'h0_0000_0001));
    env.send(at(builder.cancel(200, 1), 64'h0_0000_0002));
    env.send(at(builder.add(1, 5, SIDE_BUY, 101, 1, 2), 64'h1_0000_0001));
    env.send(at(builder.add(1, 6, SIDE_BUY, 100, 1, 2), 64'h1_0000_0003));
    env.send(at(builder.add(1, 7, SIDE_BUY, 100, 1, 2), 64'h2_0000_0001));
    env.send(at(builder.cancel(1, 7), 64'h2_0000_0001));
    env.settle();
    expect_last(64'h2_0000_0001, "after stale messages and gaps");
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION after stale mass cancels");
    env.check_counters();

    // Gaps on messages that a later check rejects still count and move the baseline
    m = at(builder.add(1, 12, SIDE_BUY, 100, 1, 2), 64'h2_0000_0005);
    m.msg_type = 9;
    env.send(m);
    env.send(at(builder.add(200, 13, SIDE_BUY, 100, 1, 2), 64'h2_0000_0009));
    env.send(at(builder.mass_cancel(1, 6, 0), 64'h2_0000_000c));
    env.send(at(builder.add(1, 14, SIDE_BUY, 100, 0, 2), 64'h2_0000_0010));
    env.send(at(builder.add(1, 15, SIDE_BUY, 100, 1, 16'(env.part_count)), 64'h2_0000_0011));
    env.send(at(builder.add(1, 16, SIDE_BUY, 100, 1, 2), 64'h2_0000_0010));
    env.settle();
    expect_last(64'h2_0000_0011, "after gaps on rejected messages");
    env.check_counters();

    // The top of the range, and nothing after it
    env.send(at(builder.add(1, 8, SIDE_BUY, 99, 2, 2), 64'hffff_ffff_ffff_fffe));
    env.send(at(builder.add(1, 9, SIDE_BUY, 98, 2, 2), 64'hffff_ffff_ffff_ffff));
    env.send(at(builder.add(1, 10, SIDE_BUY, 97, 2, 2), 64'h0));
    env.send(at(builder.cancel(1, 9), 64'hffff_ffff_ffff_ffff));
    env.send(at(builder.add(8'(env.instr_count), 11, SIDE_BUY, 97, 2, 2), 64'h1));
    env.settle();
    expect_last(64'hffff_ffff_ffff_ffff, "at the top of the range");
    env.check_counters();

    // After a reset the first message sets the baseline, however low
    drop_error_log();
    env.drain();
    audit_storage(env);
    env.pulse_reset(8);
    env.wait_clear_done();
    expect_last(64'h0, "after reset");
    env.send(at(builder.add(1, 20, SIDE_SELL, 100, 5, 1), 64'h0));
    env.send(at(builder.add(1, 21, SIDE_SELL, 100, 5, 1), 64'h0));
    env.send(at(builder.add(1, 22, SIDE_BUY, 100, 2, 2), 64'h1));
    env.send(at(builder.add(1, 23, SIDE_BUY, 100, 2, 2), 64'h3));
    env.settle();
    expect_last(64'h3, "after the new baseline");
    env.check_counters();
  endtask
endclass

// Every framing defect at every beat, packed between good messages on the
// same instrument with no idle cycle, under both epochs and with gaps
// inside messages and a stalled report stream
class ldw_test_framing_positions extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "framing_positions");
  endfunction

  task defects(bit [63:0] first_id);
    bit     [63:0] id = first_id;
    ldw_msg        m;
    for (int beat = 0; beat < 4; beat++) begin
      m = builder.broken(1, FRAME_BAD_TKEEP);
      m.defect_beat = beat;
      env.send(m);
      env.send(builder.add(1, id++, SIDE_BUY, 32'(100 + beat), 5, 1));
    end
    for (int beat = 0; beat < 3; beat++) begin
      m = builder.broken(1, FRAME_EARLY_TLAST);
      m.defect_beat = beat;
      env.send(m);
      env.send(builder.add(1, id++, SIDE_SELL, 32'(200 + beat), 5, 2));
    end
    for (int extra = 1; extra <= 3; extra++) begin
      m = builder.broken(1, FRAME_LATE_TLAST);
      m.extra_beats = extra;
      env.send(m);
      env.send(builder.cancel(1, id - 64'(extra)));
    end

    // Broken messages back to back, then a crossing add right behind them
    m = builder.broken(2, FRAME_EARLY_TLAST);
    m.defect_beat = 0;
    env.send(m);
    m = builder.broken(2, FRAME_EARLY_TLAST);
    m.defect_beat = 0;
    env.send(m);
    m = builder.broken(2, FRAME_LATE_TLAST);
    m.extra_beats = 1;
    env.send(m);
    m = builder.broken(2, FRAME_BAD_TKEEP);
    m.defect_beat = 3;
    env.send(m);
    env.send(builder.add(1, id++, SIDE_BUY, 200, 4, 3));
  endtask

  task body();
    bit [31:0] data;
    env.ingress.gap_max = 0;
    defects(100);
    env.settle();
    env.check_counters();

    // New epoch: framing rejects carry it too
    env.write_instrument(14, STATE_CLOSED, SCOPE_PARTICIPANT);
    commit_now();
    defects(200);
    env.settle();

    // Idle cycles inside messages
    env.ingress.beat_gap_percent = 30;
    defects(300);
    env.settle();
    env.ingress.beat_gap_percent = 0;

    // Report stream held while broken and good messages arrive
    env.reports.ready.set(0);
    defects(400);
    env.wait_cycles(2000);
    env.reports.ready.set(100);
    env.settle();

    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback && !data[3]) env.error("INT_STATUS.FRAMING not set");
    env.write_reg(REG_INT_STATUS, 32'h3f);
    drop_error_log();
    env.check_counters();
  endtask
endclass

// Messages for instruments that do not exist, mass cancels that must not
// open a filter, message types out of range, and participants at the limit
class ldw_test_unknown_instrument extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "unknown_instrument");
  endfunction

  task body();
    bit     [ 7:0] last = 8'(env.instr_count - 1);
    bit     [ 7:0] beyond = 8'(env.instr_count);
    bit     [15:0] top_part = 16'(env.part_count - 1);
    bit     [ 7:0] unknown                            [3];
    bit     [ 7:0] bad_types                          [3] = '{8'd0, 8'd5, 8'd255};
    ldw_msg        m;
    unknown = '{beyond, 8'd200, 8'd255};

    // Participant 7 rests on the last instrument and on instrument 2
    env.send(builder.add(last, 1, SIDE_SELL, 100, 5, 7, OT_LIMIT, 0, 70, 700));
    env.send(builder.add(last, 2, SIDE_SELL, 101, 5, 7, OT_LIMIT, 0, 70, 700));
    env.send(builder.add(2, 1, SIDE_SELL, 100, 5, 7, OT_LIMIT, 0, 70, 700));
    env.send(builder.add(last, 3, SIDE_BUY, 90, 5, top_part));
    env.settle();

    // Every type on instruments that do not exist
    foreach (unknown[j]) begin
      bit [7:0] i = unknown[j];
      env.send(builder.add(i, 1, SIDE_BUY, 100, 5, 1));
      env.send(builder.cancel(i, 1));
      env.send(builder.modify(i, 1, 100, 2));
      env.send(builder.mass_cancel(i, SCOPE_PARTICIPANT, 7));
      env.send(builder.mass_cancel(i, SCOPE_INSTRUMENT, 0));
    end

    // Mass cancels that are refused: scope out of range, and stale
    env.send(builder.mass_cancel(last, 5, 7));
    env.send(builder.mass_cancel(last, 8'hff, 70));
    m = builder.mass_cancel(last, SCOPE_FIRM, 70);
    m.seq_num = 5;
    env.send(m);
    env.settle();
    env.expect_reg(REG_GENERATION, 0, "GENERATION after refused mass cancels");

    // Participant 7's orders are all still there
    env.send(builder.add(last, 10, SIDE_BUY, 100, 3, 8));
    env.send(builder.add(2, 10, SIDE_BUY, 100, 3, 8));

    // Types out of range, on a known and on an unknown instrument
    foreach (bad_types[j]) begin
      bit [7:0] t = bad_types[j];
      m = builder.add(last, 20, SIDE_BUY, 100, 5, 1);
      m.msg_type = t;
      env.send(m);
      m = builder.add(8'd250, 20, SIDE_BUY, 100, 5, 1);
      m.msg_type = t;
      env.send(m);
    end

    // The last participant in the table, then taken out of it
    env.send(builder.add(last, 30, SIDE_BUY, 95, 4, top_part, OT_LIMIT, 0, 16'hffff, 16'hffff));
    env.send(builder.add(last, 31, SIDE_BUY, 95, 4, 16'(env.part_count)));
    env.send(builder.add(last, 32, SIDE_BUY, 95, 4, 16'hffff));
    env.settle();
    env.write_participant(int'(top_part), 1'b0, POL_DECREMENT);
    commit_now();
    env.send(builder.add(last, 33, SIDE_BUY, 95, 4, top_part));
    env.send(builder.modify(last, 30, 96, 4, OT_LIMIT, 0, top_part));
    env.send(builder.modify(last, 30, 96, 4, OT_LIMIT, 0, 8));
    env.send(builder.modify(last, 3, 90, 2, OT_LIMIT, 0, 9));
    env.send(builder.cancel(last, 30));

    // A valid mass cancel of participant 7, sent on a third instrument
    env.send(builder.mass_cancel(4, SCOPE_PARTICIPANT, 7));
    env.send(builder.add(last, 40, SIDE_BUY, 101, 20, 8, OT_IOC));
    env.send(builder.add(2, 40, SIDE_BUY, 101, 20, 8, OT_IOC));
    env.settle();
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
  endtask
endclass

// Fields at their limits: 32-bit quantities summed past 32 bits, order IDs
// 0 and all ones, firm and STP key 0xffff, and bands at the top of the price range
class ldw_test_field_limits extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "field_limits");
  endfunction

  task body();
    bit [31:0] most = 32'hffff_ffff;
    bit [63:0] top_id = 64'hffff_ffff_ffff_ffff;

    // Three orders of 2^32 - 1 lots at one level
    env.send(builder.add(2, 0, SIDE_SELL, 500, most, 1));
    env.send(builder.add(2, top_id, SIDE_SELL, 500, most, 2));
    env.send(builder.add(2, 1, SIDE_SELL, 500, most, 3));
    env.send(builder.add(2, 2, SIDE_BUY, 500, most, 4));
    env.send(builder.modify(2, 1, 500, 32'h8000_0000));
    env.send(builder.modify(2, 1, 500, most));
    env.send(builder.add(2, 3, SIDE_BUY, 0, most, 5, OT_MARKET));
    env.send(builder.add(2, 4, SIDE_SELL, 499, most, 6));
    env.send(builder.add(2, 5, SIDE_BUY, 2047, most - 1, 7, OT_IOC));
    env.send(builder.cancel(2, 0));
    env.send(builder.cancel(2, top_id));
    env.settle();

    // Firm and STP key 0xffff in their scopes
    env.write_instrument(4, STATE_OPEN, SCOPE_STP_GROUP);
    env.write_instrument(6, STATE_OPEN, SCOPE_FIRM);
    commit_now();
    env.send(builder.add(4, top_id, SIDE_SELL, 300, 5, 1, OT_LIMIT, 0, 1, 16'hffff));
    env.send(builder.add(4, 1, SIDE_SELL, 300, 5, 2, OT_LIMIT, 0, 2, 16'hfffe));
    env.send(builder.add(4, 2, SIDE_BUY, 300, 12, 3, OT_LIMIT, POL_CANCEL_OLDEST, 3, 16'hffff));
    env.send(builder.add(6, top_id, SIDE_BUY, 300, 5, 1, OT_LIMIT, 0, 16'hffff, 1));
    env.send(builder.add(6, 1, SIDE_SELL, 300, 7, 2, OT_LIMIT, POL_DECREMENT, 16'hffff, 2));
    env.send(builder.mass_cancel(6, SCOPE_FIRM, 16'hffff));
    env.send(builder.mass_cancel(4, SCOPE_STP_GROUP, 16'hffff));
    env.settle();

    // Bands at the top of the price range: the ask band ends at 2^32 - 1 and
    // the bid band would end above it
    env.write_instrument(5, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();
    env.reanchor(5, 1, 32'hffff_f800);
    env.reanchor(5, 0, 32'hffff_f801);
    env.send(builder.add(5, 1, SIDE_SELL, most, 5, 1));
    env.send(builder.add(5, 2, SIDE_SELL, most - 1, 5, 1));
    env.send(builder.add(5, 3, SIDE_SELL, 32'hffff_f7ff, 5, 1));
    env.send(builder.add(5, 4, SIDE_BUY, 32'hffff_f801, 5, 2));
    env.send(builder.add(5, 5, SIDE_BUY, most - 2, 5, 2));
    env.send(builder.add(5, 6, SIDE_BUY, 32'hffff_f800, 5, 2));
    env.send(builder.add(5, 7, SIDE_BUY, most - 1, 5, 2));
    env.send(builder.add(5, 8, SIDE_BUY, 100, 5, 2));
    env.settle();

    // Moves that would leave a resting order outside the band are refused
    env.reanchor(5, 0, 32'hffff_f802);
    env.reanchor(5, 0, 32'hffff_f000);
    env.reanchor(5, 1, 32'hffff_f801);
    env.reanchor(5, 1, most - 1);
    env.send(builder.add(5, 9, SIDE_SELL, most - 2, 5, 1));
    env.send(builder.modify(5, 4, most - 3, 5));
    env.settle();

    // Open again: a buy at the top price sweeps both asks and rests, a
    // market sell takes the bids from the top down
    env.write_instrument(5, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
    env.send(builder.add(5, 12, SIDE_BUY, most, 14, 3));
    env.send(builder.add(5, 13, SIDE_SELL, 0, 30, 4, OT_MARKET));
    env.settle();
    env.check_counters();
  endtask
endclass

// A commit requested while both output streams are stalled and the ingress
// is backed up, with traffic on the changed tables
class ldw_test_commit_stalled extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "commit_stalled");
    env.epoch_timeout = 40000;
  endfunction

  task body();
    bit     [63:0] id = 1000;
    longint        stalls;
    int            latency;
    int            worst = 0;

    // Deep books, so every crossing add below produces a long sweep
    for (int n = 0; n < 120; n++)
      env.send(builder.add(8'(1 + n % 4), 64'(n), SIDE_SELL, 32'(100 + n % 3), 3, 16'(1 + n % 5)));
    env.send(builder.add(8, 1, SIDE_SELL, 100, 1000, 1));
    env.settle();

    for (int round = 0; round < 3; round++) begin
      env.reports.ready.set(0);
      env.deltas.ready.set(0);
      stalls = env.ingress.stall_cycles;
      for (int n = 0; n < 60; n++) begin
        case (n % 4)
          0: env.send(builder.add(8'(1 + n % 4), id++, SIDE_BUY, 101, 4, 9));
          1: env.send(builder.add(8, id++, SIDE_BUY, 100, 2, 2));
          2: env.send(builder.add(8'(1 + n % 4), id++, SIDE_SELL, 120, 2, 9));
          default: env.send(builder.cancel(8'(1 + n % 4), id - 1));
        endcase
      end
      for (int w = 0; w < 5000 && env.ingress.stall_cycles < stalls + 500; w++)
      @(posedge env.ctrl.clk);
      $display("commit_stalled: %0d cycles of ingress backpressure before the commit",
               env.ingress.stall_cycles - stalls);

      // Instrument 8 halts or opens, so its crossing adds trade or are refused
      env.write_instrument(8, round % 2 == 0 ? STATE_HALTED : STATE_OPEN, SCOPE_PARTICIPANT);
      env.write_participant(2, 1'b1, round % 2 == 0 ? POL_SKIP : POL_CANCEL_NEWEST);
      env.commit(latency);
      $display("commit with both streams stalled took effect within %0d cycles", latency);
      if (latency > worst) worst = latency;
      env.wait_cycles(1000);
      env.reports.ready.set(100);
      env.deltas.ready.set(100);
      env.settle();
    end
    if (worst > 64) env.error($sformatf("commit latency %0d cycles is above 64", worst));
    env.expect_reg(REG_EPOCH, 32'(env.model.latest_epoch()), "EPOCH");
    env.check_counters();
  endtask
endclass

// Long stalls of one output stream at a time, with sweeps, background
// removal and traffic on other instruments behind them
class ldw_test_long_backpressure extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "long_backpressure");
  endfunction

  task side_traffic(bit [63:0] first_id, int count);
    for (int n = 0; n < count; n++) begin
      bit [7:0] i = 8'(3 + n % 6);
      if (n % 3 == 2) env.send(builder.cancel(8'(3 + (n - 2) % 6), first_id + 64'(n - 2)));
      else
        env.send(builder.add(i, first_id + 64'(n), 8'(n % 2), 32'(n % 2 ? 700 + n : 600 - n), 5, 3
                 ));
    end
  endtask

  task body();
    for (int n = 0; n < 300; n++) begin
      env.send(builder.add(1, 64'(n), SIDE_SELL, 32'(100 + n / 100), 32'(1 + n % 3), 16'(2 + n % 4)
               ));
      env.send(builder.add(2, 64'(n), SIDE_BUY, 32'(50 + n % 4), 2, 7));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();

    // Records held: one sweep of 300 orders, and traffic behind it
    env.reports.ready.set(0);
    env.send(builder.add(1, 1000, SIDE_BUY, 102, 10000, 1));
    side_traffic(2000, 60);
    env.wait_cycles(3000);
    env.reports.ready.set(100);
    env.settle();

    // Deltas held: background removal of 300 orders, and traffic behind it
    env.deltas.ready.set(0);
    env.send(builder.mass_cancel(2, SCOPE_PARTICIPANT, 7));
    side_traffic(3000, 60);
    env.wait_cycles(3000);
    env.deltas.ready.set(100);
    env.settle();

    // Both held, then released a little at a time
    env.reports.ready.set(0);
    env.deltas.ready.set(0);
    for (int n = 0; n < 100; n++)
      env.send(builder.add(
               1, 64'(4000 + n), 8'(n % 2), n % 2 ? 32'(102) : 32'(98), 2, 16'(2 + n % 5)));
    side_traffic(5000, 40);
    env.wait_cycles(3000);
    env.reports.ready.set(5, 20, 400);
    env.deltas.ready.set(5, 20, 400);
    env.wait_cycles(3000);
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    env.settle();
    env.check_counters();
  endtask
endclass

// Every register at its reset value after a reset that follows traffic and
// configuration, and a commit written during the clear held until it is done
class ldw_test_reset_values extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "reset_values");
  endfunction

  function bit [31:0] reset_value(int address);
    if (address == 'h0000) return ID_VALUE;
    if (address == 'h0008) return 32'h1;
    if (address >= 'h2000 && address < 'h4000) return 32'h3;
    return 0;
  endfunction

  task body();
    bit               [15:0] addresses           [$];
    bit               [31:0] data;
    bit               [31:0] status;
    int                      latency;
    int                      early = 0;
    int                      busy_low = 0;
    bit                      during_clear = 1'b0;
    ldw_commit_window        window;
    ldw_event                ev;
    bit               [31:0] after;
    bit               [31:0] held                [4];

    // Everything away from its reset value
    for (int i = 0; i < int'(env.instr_count); i++)
      env.write_instrument(i, STATE_HALTED, SCOPE_FIRM);
    for (int p = 0; p < int'(env.part_count); p++) env.write_participant(p, 1'b1, POL_SKIP);
    commit_now();
    env.reanchor(6, 0, 1000);
    env.write_instrument(6, STATE_OPEN, SCOPE_STP_GROUP);
    env.write_participant(3, 1'b0, POL_DECREMENT);
    env.write_reg(REG_INT_ENABLE, 32'h3f);
    counted_traffic(1, 100);
    env.send(builder.add(6, 1, SIDE_BUY, 1500, 5, 1));
    env.settle();
    env.write_reg(REG_REANCHOR_PRICE, 32'h1234);
    env.write_reg(REG_REANCHOR_TARGET, 32'h105);
    env.drain();

    // Reset, then a table write and a commit during the clear
    env.pulse_reset(8);
    env.read_reg(REG_STATUS, status);
    if (!env.loopback && status[0]) begin
      env.error("STATUS.CLEAR_DONE set in the first access after reset");
    end else begin
      during_clear = 1'b1;
    end
    env.write_instrument(7, STATE_CLOSED, SCOPE_FIRM);
    commit_write(32'h1, window);
    reanchor_start(7, 0, 300, ev);
    // The reads between two status reads that both show the clear running
    // were made during the clear
    do begin
      env.read_reg(REG_STATUS, status);
      if (!env.loopback && !status[0]) begin
        env.read_reg(REG_CTRL, held[0]);
        env.read_reg(REG_EPOCH, held[1]);
        env.read_reg(REG_INST_ACTIVE + 16'(4 * 7), held[2]);
        env.read_reg(REG_REANCHOR_CTRL, held[3]);
        env.read_reg(REG_STATUS, after);
        if (!after[0]) begin
          early++;
          if (!status[1]) env.error("STATUS.COMMIT_PENDING clear before CLEAR_DONE");
          if (!held[0][0]) env.error("CTRL.COMMIT reads 0 before CLEAR_DONE");
          if (held[1] != 0) env.error("EPOCH moved before CLEAR_DONE");
          if (held[2] != 0) env.error("INST_ACTIVE[7] moved before CLEAR_DONE");
          if (held[3][1]) env.error("REANCHOR_CTRL.DONE set before CLEAR_DONE");
          if (!held[3][0]) busy_low++;
        end
      end
    end while (!env.loopback && !status[0]);
    commit_wait(window, latency);
    reanchor_finish(ev);
    $display("reset_values: %0d status reads during the clear after the writes, BUSY low in %0d",
             early, busy_low);
    if (!env.loopback && during_clear && early == 0)
      env.error("the clear ended before the commit write, so the hold was not seen");
    env.expect_reg(REG_EPOCH, 1, "EPOCH after the held commit");
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 7), 32'h6, "INST_ACTIVE[7] after the held commit");

    // Reset values of the whole map
    readable(addresses);
    foreach (addresses[i]) begin
      int a = int'(addresses[i]);
      bit [31:0] expected = reset_value(a);
      if (a == 'h000c) expected = 1;
      if (a == 'h0030) expected = 32'h7;
      if (a == 'h0034) expected = 32'd300;
      if (a == 'h0038) expected = {26'b0, REANCHOR_NOT_HALTED, 4'b0010};
      if (a == 'h1000 + 4 * 7 || a == 'h1400 + 4 * 7) expected = 32'h6;
      env.expect_reg(addresses[i], expected, "after reset");
    end
    if (!env.loopback && env.ctrl.irq_error) env.error("irq_error high after reset");

    // Bands back at 0: a bid at 100 on instrument 6 is in band again
    builder.next_sequence = 10;
    env.send(builder.add(6, 1, SIDE_BUY, 100, 5, 1));
    env.send(builder.add(6, 2, SIDE_SELL, 2047, 5, 3));
    env.send(builder.add(6, 3, SIDE_SELL, 100, 2, 1));
    env.send(builder.add(7, 1, SIDE_SELL, 100, 2, 1));
    env.settle();
    env.check_counters();
  endtask
endclass

// Order types on halted and closed instruments with a resting book, and a
// scope change under resting orders
class ldw_test_halted_closed extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "halted_closed");
  endfunction

  task body();
    bit [7:0] i = 3;
    for (int n = 0; n < 4; n++) begin
      env.send(builder.add(i, 64'(n), SIDE_BUY, 32'(100 - n), 5, 1, OT_LIMIT, 0, 10));
      env.send(builder.add(i, 64'(10 + n), SIDE_SELL, 32'(110 + n), 5, 2, OT_LIMIT, 0, 10));
    end
    env.send(builder.add(9, 1, SIDE_SELL, 100, 5, 2));
    env.settle();

    // Halted
    env.write_instrument(i, STATE_HALTED, SCOPE_PARTICIPANT);
    env.write_instrument(9, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();
    env.send(builder.add(i, 20, SIDE_BUY, 110, 5, 3, OT_FOK));
    env.send(builder.add(i, 21, SIDE_BUY, 105, 5, 3, OT_FOK));
    env.send(builder.add(i, 22, SIDE_BUY, 110, 5, 3, OT_POST_ONLY));
    env.send(builder.add(i, 23, SIDE_BUY, 105, 5, 3, OT_POST_ONLY));
    env.send(builder.add(i, 24, SIDE_BUY, 0, 5, 3, OT_MARKET));
    env.send(builder.add(9, 2, SIDE_SELL, 0, 5, 3, OT_MARKET));
    env.send(builder.add(9, 3, SIDE_SELL, 90, 5, 3, OT_IOC));
    env.send(builder.modify(i, 1, 99, 3));
    env.send(builder.modify(i, 2, 110, 5));
    env.send(builder.modify(i, 2, 106, 5));
    env.send(builder.modify(i, 12, 111, 5, OT_POST_ONLY));
    env.send(builder.mass_cancel(i, SCOPE_PARTICIPANT, 3));
    env.settle();

    // Closed
    env.write_instrument(i, STATE_CLOSED, SCOPE_PARTICIPANT);
    commit_now();
    env.send(builder.modify(i, 1, 99, 2));
    env.send(builder.modify(i, 1, 99, 9));
    env.send(builder.modify(i, 77, 99, 2));
    env.send(builder.add(i, 30, SIDE_BUY, 0, 5, 3, OT_MARKET));
    env.send(builder.add(i, 31, SIDE_BUY, 110, 5, 3, OT_FOK));
    env.send(builder.add(i, 1, SIDE_BUY, 95, 5, 3));
    env.send(builder.cancel(i, 3));
    env.settle();

    // Open in firm scope: the resting orders share firm 10, so a sweep by
    // participant 2 meets participant 1's bids as its own
    env.write_instrument(i, STATE_OPEN, SCOPE_FIRM);
    env.write_instrument(9, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
    env.send(builder.add(i, 40, SIDE_SELL, 98, 20, 2, OT_LIMIT, POL_DECREMENT, 10));
    env.send(builder.add(i, 41, SIDE_SELL, 90, 20, 4, OT_IOC, 0, 11));
    env.send(builder.add(i, 42, SIDE_BUY, 120, 40, 5, OT_IOC, POL_SKIP, 10));
    env.send(builder.add(9, 4, SIDE_BUY, 100, 5, 3));
    env.settle();
    env.check_counters();
  endtask
endclass

// AXI4-Lite handshakes driven cycle by cycle: address and data far apart in
// either order, responses held by bready and rready, and a second write
// offered while the first one's response waits
class ldw_test_axil_handshakes extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "axil_handshakes");
  endfunction

  task drive_aw(bit [15:0] address, int delay);
    repeat (delay) @(negedge env.axil.vif.clk);
    @(negedge env.axil.vif.clk);
    env.axil.vif.awaddr  = address;
    env.axil.vif.awvalid = 1'b1;
    do @(posedge env.axil.vif.clk); while (!env.axil.vif.awready);
    @(negedge env.axil.vif.clk);
    env.axil.vif.awvalid = 1'b0;
    env.axil.vif.awaddr  = '0;
  endtask

  task drive_w(bit [31:0] data, int delay);
    repeat (delay) @(negedge env.axil.vif.clk);
    @(negedge env.axil.vif.clk);
    env.axil.vif.wdata  = data;
    env.axil.vif.wstrb  = 4'hf;
    env.axil.vif.wvalid = 1'b1;
    do @(posedge env.axil.vif.clk); while (!env.axil.vif.wready);
    @(negedge env.axil.vif.clk);
    env.axil.vif.wvalid = 1'b0;
    env.axil.vif.wdata  = '0;
  endtask

  // Takes count responses, holding bready low for hold cycles after each
  // bvalid, which must keep its response until taken
  task take_b(int count, int hold, ref bit [1:0] responses[$]);
    bit [1:0] first;
    int       waited;
    repeat (count) begin
      waited = 0;
      do begin
        @(posedge env.axil.vif.clk);
        waited++;
      end while (!env.axil.vif.bvalid && waited < 2000);
      if (waited >= 2000) begin
        env.error("no write response");
        return;
      end
      first = env.axil.vif.bresp;
      repeat (hold) begin
        @(posedge env.axil.vif.clk);
        if (!env.axil.vif.bvalid || env.axil.vif.bresp != first)
          env.error("write response dropped or changed while bready was low");
      end
      @(negedge env.axil.vif.clk);
      env.axil.vif.bready = 1'b1;
      @(posedge env.axil.vif.clk);
      responses.push_back(first);
      @(negedge env.axil.vif.clk);
      env.axil.vif.bready = 1'b0;
    end
  endtask

  task raw_write(bit [15:0] address, bit [31:0] data, int aw_delay, int w_delay, int hold,
                 bit [1:0] expected);
    bit [1:0] responses[$];
    env.axil.write_lock.get();
    fork
      drive_aw(address, aw_delay);
      drive_w(data, w_delay);
      take_b(1, hold, responses);
    join
    env.axil.write_lock.put();
    if (responses.size() == 1 && responses[0] != expected)
      env.error($sformatf("write 0x%04h: resp %0d, expected %0d", address, responses[0], expected));
  endtask

  task raw_read(bit [15:0] address, int hold, output bit [31:0] data, output bit [1:0] resp);
    bit [31:0] first;
    int        waited = 0;
    env.axil.read_lock.get();
    @(negedge env.axil.vif.clk);
    env.axil.vif.araddr  = address;
    env.axil.vif.arvalid = 1'b1;
    do @(posedge env.axil.vif.clk); while (!env.axil.vif.arready);
    @(negedge env.axil.vif.clk);
    env.axil.vif.arvalid = 1'b0;
    do begin
      @(posedge env.axil.vif.clk);
      waited++;
    end while (!env.axil.vif.rvalid && waited < 2000);
    if (waited >= 2000) env.error($sformatf("read 0x%04h: no response", address));
    first = env.axil.vif.rdata;
    resp  = env.axil.vif.rresp;
    repeat (hold) begin
      @(posedge env.axil.vif.clk);
      if (!env.axil.vif.rvalid || env.axil.vif.rdata != first || env.axil.vif.rresp != resp)
        env.error($sformatf("read 0x%04h: response dropped or changed while rready was low", address
                  ));
    end
    @(negedge env.axil.vif.clk);
    env.axil.vif.rready = 1'b1;
    @(posedge env.axil.vif.clk);
    data = first;
    @(negedge env.axil.vif.clk);
    env.axil.vif.rready = 1'b0;
    env.axil.read_lock.put();
  endtask

  task body();
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [ 1:0] responses[$];
    if (env.loopback) return;

    // Address first, data 40 cycles later, and the other way round
    raw_write(REG_INST_SHADOW + 16'(4 * 2), 32'h5, 0, 40, 0, RESP_OKAY);
    env.model.write_inst_shadow(2, STATE_HALTED, SCOPE_FIRM);
    raw_write(REG_INST_SHADOW + 16'(4 * 4), 32'h2, 40, 0, 0, RESP_OKAY);
    env.model.write_inst_shadow(4, STATE_CLOSED, SCOPE_PARTICIPANT);
    raw_write(16'h0ff0, 32'h1, 30, 0, 0, RESP_SLVERR);
    raw_write(REG_ID, 32'h1, 0, 30, 0, RESP_SLVERR);
    env.expect_reg(REG_INST_SHADOW + 16'(4 * 2), 32'h5, "INST_SHADOW[2]");
    env.expect_reg(REG_INST_SHADOW + 16'(4 * 4), 32'h2, "INST_SHADOW[4]");

    // Responses held by bready and rready
    raw_write(REG_INT_ENABLE, 32'h15, 0, 0, 50, RESP_OKAY);
    raw_write(16'h0ff4, 32'h15, 0, 0, 50, RESP_SLVERR);
    raw_read(REG_INT_ENABLE, 50, data, resp);
    if (data != 32'h15 || resp != RESP_OKAY)
      env.error($sformatf("INT_ENABLE read 0x%08h resp %0d while held", data, resp));
    raw_read(16'h0ff8, 50, data, resp);
    if (resp != RESP_SLVERR) env.error($sformatf("unmapped read resp %0d while held", resp));

    // A refused write, then a good one offered while the first response waits
    env.axil.write_lock.get();
    fork
      begin
        drive_aw(16'h0ffc, 0);
        drive_aw(REG_PART_SHADOW + 16'(4 * 6), 0);
      end
      begin
        drive_w(32'h1, 0);
        drive_w(32'h7, 0);
      end
      take_b(2, 30, responses);
    join
    env.axil.write_lock.put();
    env.model.write_part_shadow(6, 1'b1, POL_CANCEL_BOTH);
    if (responses.size() != 2 || responses[0] != RESP_SLVERR || responses[1] != RESP_OKAY)
      env.error(
          $sformatf(
          "two writes: %0d responses %p, expected SLVERR then OKAY", responses.size(), responses));
    env.expect_reg(REG_PART_SHADOW + 16'(4 * 6), 32'h7, "PART_SHADOW[6]");

    // Reads and writes at once on both channels
    fork
      for (int n = 0; n < 20; n++) env.write_reg(REG_REANCHOR_PRICE, 32'(n * 1000 + 7));
      for (int n = 0; n < 20; n++) env.expect_reg(REG_ID, ID_VALUE, "ID beside writes");
    join
    env.expect_reg(REG_REANCHOR_PRICE, 32'(19 * 1000 + 7), "REANCHOR_PRICE after the writes");

    // The tables written above still commit, and traffic runs on them
    commit_now();
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 2), 32'h5, "INST_ACTIVE[2]");
    env.expect_reg(REG_PART_ACTIVE + 16'(4 * 6), 32'h7, "PART_ACTIVE[6]");
    env.send(builder.add(2, 1, SIDE_SELL, 100, 5, 6));
    env.send(builder.add(2, 2, SIDE_BUY, 100, 5, 1));
    env.send(builder.add(4, 1, SIDE_BUY, 100, 5, 6));
    env.send(builder.add(1, 1, SIDE_SELL, 100, 5, 6));
    env.send(builder.add(1, 2, SIDE_BUY, 100, 7, 6, OT_LIMIT, 0));
    env.settle();
    env.check_counters();
  endtask
endclass

// The epoch through its wrap from 255 to 0, with records, deltas and framing
// rejects checked on both sides of it
class ldw_test_epoch_wrap extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "epoch_wrap");
  endfunction

  task traffic(bit [63:0] id);
    env.send(builder.add(1, id, SIDE_SELL, 100, 5, 1));
    env.send(builder.add(1, id + 1, SIDE_BUY, 100, 3, 2));
    env.send(builder.broken(1, FRAME_EARLY_TLAST));
    env.send(builder.cancel(1, id));
    env.send(builder.mass_cancel(2, SCOPE_INSTRUMENT, 0));
    env.settle();
  endtask

  task body();
    int        latency;
    bit [ 7:0] epoch;
    bit [63:0] id = 10;
    for (int n = 0; n < 260; n++) begin
      env.write_instrument(15, n % 2 ? STATE_OPEN : STATE_HALTED, 2'(n % 3));
      env.commit(latency);
      epoch = env.model.latest_epoch();
      if (epoch < 2 || epoch == 127 || epoch == 128 || epoch >= 254) begin
        env.expect_reg(REG_EPOCH, 32'(epoch), "EPOCH");
        traffic(id);
        id += 2;
      end
    end
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 15), 32'h4, "INST_ACTIVE[15]");
    env.check_counters();
  endtask
endclass

// A re-anchor held behind a sweep that the report stream stalls: BUSY and
// DONE while it waits, GO refused while busy, and the result once it runs
class ldw_test_reanchor_busy extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "reanchor_busy");
  endfunction

  task body();
    ldw_event        ev;
    bit       [31:0] data;
    longint          accepted;
    int              latency;
    for (int n = 0; n < 200; n++) begin
      env.send(builder.add(4, 64'(n), SIDE_SELL, 32'(100 + n / 50), 2, 16'(2 + n % 3)));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    env.reanchor(4, 0, 20);

    // The sweep is held by the report stream, then the instrument halts
    env.reports.ready.set(0);
    env.send_now(builder.add(4, 1000, SIDE_BUY, 103, 300, 1, OT_IOC), accepted);
    env.wait_cycles(24);
    env.write_instrument(4, STATE_HALTED, SCOPE_PARTICIPANT);
    env.commit(latency);
    reanchor_start(4, 0, 40, ev);
    env.wait_cycles(300);
    env.read_reg(REG_REANCHOR_CTRL, data);
    if (!env.loopback && (!data[0] || data[1]))
      env.error($sformatf(
                "REANCHOR_CTRL 0x%08h behind a stalled sweep, expected BUSY and not DONE", data));
    env.write_reg(REG_REANCHOR_CTRL, 32'h1, RESP_SLVERR);
    env.wait_cycles(300);
    env.reports.ready.set(100);
    reanchor_finish(ev);

    // The bid band now starts at 40
    env.send(builder.add(4, 2000, SIDE_BUY, 30, 5, 1));
    env.send(builder.add(4, 2001, SIDE_BUY, 40, 5, 1));
    env.send(builder.add(4, 2002, SIDE_BUY, 2087, 5, 1));
    env.send(builder.add(4, 2003, SIDE_BUY, 2088, 5, 1));
    env.settle();

    // Refused behind a stalled sweep too, and DONE comes back with the new result
    env.write_instrument(4, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
    env.reports.ready.set(0);
    env.send(builder.add(4, 1001, SIDE_BUY, 103, 100, 1, OT_IOC));
    env.wait_cycles(200);
    reanchor_start(4, 1, 50, ev);
    env.wait_cycles(300);
    env.read_reg(REG_REANCHOR_CTRL, data);
    if (!env.loopback && data[1])
      env.error($sformatf("REANCHOR_CTRL 0x%08h: DONE not cleared by GO", data));
    env.reports.ready.set(100);
    reanchor_finish(ev);
    env.check_counters();
  endtask
endclass

// Fields that a message type does not use may hold anything, and a market
// order's price is not checked
class ldw_test_unused_fields extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "unused_fields");
  endfunction

  function ldw_msg junk(ldw_msg m);
    if (m.msg_type != MSG_ADD && m.msg_type != MSG_MODIFY) begin
      m.order_type  = 8'hff;
      m.policy      = 8'hff;
      m.price       = 32'hffff_ffff;
      m.quantity    = 0;
      m.participant = 16'hffff;
    end
    if (m.msg_type != MSG_ADD) begin
      m.side    = 8'hff;
      m.firm    = 16'hfffe;
      m.stp_key = 16'hfffd;
    end
    if (m.msg_type != MSG_MASS_CANCEL) begin
      m.mc_scope = 8'hff;
      m.mc_value = 16'hfffc;
    end
    if (m.msg_type == MSG_MASS_CANCEL) m.order_id = 64'hdead_beef_0000_0001;
    return m;
  endfunction

  task body();
    env.send(junk(builder.add(1, 1, SIDE_SELL, 100, 5, 1, OT_LIMIT, 0, 7, 8)));
    env.send(junk(builder.add(1, 2, SIDE_SELL, 101, 5, 2, OT_LIMIT, 0, 7, 8)));
    env.send(junk(builder.add(1, 3, SIDE_BUY, 90, 5, 3)));
    env.send(junk(builder.modify(1, 1, 100, 3)));
    env.send(junk(builder.modify(1, 3, 95, 6, OT_POST_ONLY, 0, 4)));
    env.send(junk(builder.cancel(1, 2)));
    env.send(junk(builder.cancel(1, 2)));
    env.send(junk(builder.mass_cancel(1, SCOPE_FIRM, 7)));
    env.send(junk(builder.mass_cancel(2, SCOPE_INSTRUMENT, 16'h1234)));
    env.send(junk(builder.mass_cancel(2, SCOPE_INSTRUMENT, 16'hffff)));

    // Market orders with prices far outside the band
    env.send(builder.add(3, 1, SIDE_SELL, 500, 5, 1));
    env.send(builder.add(3, 2, SIDE_BUY, 400, 5, 1));
    env.send(builder.add(3, 3, SIDE_BUY, 32'hffff_ffff, 2, 2, OT_MARKET));
    env.send(builder.add(3, 4, SIDE_SELL, 5000, 2, 2, OT_MARKET));
    env.send(builder.add(3, 5, SIDE_SELL, 32'h8000_0000, 10, 2, OT_MARKET));
    env.send(builder.add(3, 6, SIDE_BUY, 2048, 2, 2, OT_IOC));
    env.send(builder.add(3, 7, SIDE_BUY, 2048, 2, 2, OT_FOK));
    env.send(builder.add(3, 8, SIDE_BUY, 2048, 2, 2, OT_POST_ONLY));
    env.settle();
    env.check_counters();
  endtask
endclass

// Records are counted when they leave the report port and messages when
// their last beat is taken, so a stalled report stream holds the record
// counters, and COUNTER_CLEAR in the stall leaves only the held records counted
class ldw_test_counters_at_output extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "counters_at_output");
  endfunction

  function bit counted_at_output(int index);
    bit [15:0] address = env.counter_addresses[index];
    return address == REG_CNT_TRADES || address == REG_CNT_MASS_REMOVED ||
        address == REG_CNT_ACKS || address >= REG_CNT_REJECT;
  endfunction

  task body();
    bit [31:0] model_base [$];
    bit [31:0] model_now  [$];
    bit [31:0] block_base [$];
    bit [31:0] block_now  [$];
    int        waited = 0;
    counted_traffic(1, 100);
    env.settle();
    env.check_counters();
    env.model_counters(model_base);
    env.read_counters(block_base);

    // Trades, acks, rejects, a framing error and a gap behind a stalled report stream
    env.reports.ready.set(0);
    for (int n = 0; n < 8; n++) begin
      env.send(builder.add(2, 64'(200 + 2 * n), SIDE_SELL, 300, 5, 1));
      env.send(builder.add(2, 64'(201 + 2 * n), SIDE_BUY, 300, 5, 2));
    end
    env.send(builder.add(2, 300, SIDE_BUY, 3000, 5, 2));
    env.send(builder.broken(2, FRAME_BAD_TKEEP));
    builder.next_sequence += 4;
    env.send(builder.cancel(2, 999));
    env.send(builder.mass_cancel(2, SCOPE_INSTRUMENT, 0));
    while (env.ingress.busy() && waited < 5000) begin
      @(posedge env.ctrl.clk);
      waited++;
    end
    if (env.ingress.busy()) env.error("the block did not take the stalled traffic");
    env.wait_cycles(500);

    env.read_counters(block_now);
    foreach (block_now[i]) begin
      bit [15:0] address = env.counter_addresses[i];
      bit [31:0] expected = block_base[i];
      if (address == REG_CNT_MSG_ADD) expected += 17;
      if (address == REG_CNT_MSG_CANCEL || address == REG_CNT_MSG_MASS_CANCEL) expected += 1;
      if (address == REG_CNT_SEQ_GAPS || address == REG_CNT_FRAMING) expected += 1;
      if (!env.loopback && block_now[i] != expected)
        env.error(
            $sformatf(
            "counter 0x%04h is %0d with nothing sent, expected %0d", address, block_now[i], expected
            ));
    end

    // Cleared in the stall: the held records are counted once they leave
    env.write_reg(REG_CTRL, 32'h2);
    env.reports.ready.set(100);
    env.settle();
    env.model_counters(model_now);
    env.read_counters(block_now);
    foreach (block_now[i]) begin
      bit [31:0] expected = counted_at_output(i) ? model_now[i] - model_base[i] : 0;
      if (!env.loopback && block_now[i] != expected)
        env.error($sformatf(
                  "counter 0x%04h is %0d after COUNTER_CLEAR in the stall, expected %0d",
                  env.counter_addresses[i],
                  block_now[i],
                  expected
                  ));
    end
  endtask
endclass

// A re-anchor naming an instrument at or above INSTR_COUNT. The
// specification does not say whether such a target is refused, so either
// response is taken, but a refused write must leave the target as it was,
// and an accepted command must end and move no band. The halted last
// instrument is what a target of 31 or 255 would reach if the instrument
// field were cut to its low bits.
class ldw_test_reanchor_unknown extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "reanchor_unknown");
  endfunction

  task body();
    bit [ 7:0] last = 8'(env.instr_count - 1);
    bit [ 7:0] targets                        [3];
    bit [31:0] data;
    bit [ 1:0] resp;
    int        polls;
    targets = '{8'(env.instr_count), 8'(2 * env.instr_count - 1), 8'd255};
    env.write_instrument(int'(last), STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();

    // A known target first, on an open instrument, so a refused write leaves
    // a command that changes nothing
    env.reanchor(1, 0, 1000);
    foreach (targets[t]) begin
      for (int side = 0; side < 2; side++) begin
        resp = RESP_OKAY;
        if (!env.loopback) env.axil.write(REG_REANCHOR_TARGET, {23'b0, 1'(side), targets[t]}, resp);
        // A target beyond the built instruments is refused
        if (!env.loopback && resp != RESP_SLVERR)
          env.error($sformatf("re-anchor target %0d: resp %0d, not SLVERR", targets[t], resp));
        if (!env.loopback) env.expect_reg(REG_REANCHOR_TARGET, 32'h1, "after a refused target");
        env.write_reg(REG_REANCHOR_PRICE, 32'd1000);
        env.write_reg(REG_REANCHOR_CTRL, 32'h1);
        polls = 0;
        do begin
          env.read_reg(REG_REANCHOR_CTRL, data);
          polls++;
        end while (!env.loopback && data[0] && polls < 2000);
        $display("re-anchor of instrument %0d side %0d: target resp %0d, REANCHOR_CTRL 0x%08h",
                 targets[t], side, resp, data);
        if (!env.loopback && data[0])
          env.error($sformatf(
                    "re-anchor of instrument %0d still busy after %0d polls", targets[t], polls));
        if (!env.loopback && data[5:4] == REANCHOR_APPLIED)
          env.error($sformatf("re-anchor of instrument %0d applied", targets[t]));
        env.write_reg(REG_REANCHOR_TARGET, 32'h1);
      end
    end

    // Both bands of the last instrument are where they were
    env.send(builder.add(last, 1, SIDE_BUY, 100, 5, 1));
    env.send(builder.add(last, 2, SIDE_SELL, 2000, 5, 1));
    env.send(builder.add(last, 3, SIDE_SELL, 2900, 5, 1));
    env.send(builder.add(1, 1, SIDE_SELL, 100, 5, 1));
    env.send(builder.add(1, 2, SIDE_BUY, 100, 5, 2));
    env.settle();
    env.reanchor(int'(last), 0, 50);
    env.send(builder.add(last, 4, SIDE_BUY, 2097, 5, 1));
    env.settle();
    env.check_counters();
  endtask
endclass

// A reset while a re-anchor waits behind a sweep that the stalled report
// stream holds. The command dies with the reset, so it never reports DONE,
// and the band is back at 0.
class ldw_test_reset_busy extends ldw_test_ports;
  function new(ldw_env env);
    super.new(env, "reset_busy");
  endfunction

  task body();
    ldw_event        ev;
    bit       [31:0] data;
    int              latency;
    for (int n = 0; n < 200; n++) begin
      env.send(builder.add(4, 64'(n), SIDE_SELL, 32'(100 + n / 50), 2, 16'(2 + n % 3)));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
    env.write_instrument(4, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_now();
    env.write_instrument(4, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();

    env.reports.ready.set(0);
    env.deltas.ready.set(0);
    env.send(builder.add(4, 1000, SIDE_BUY, 103, 300, 1, OT_IOC));
    env.wait_cycles(24);
    env.write_instrument(4, STATE_HALTED, SCOPE_PARTICIPANT);
    env.commit(latency);
    env.write_reg(REG_REANCHOR_TARGET, 32'h4);
    env.write_reg(REG_REANCHOR_PRICE, 32'd500);
    env.write_reg(REG_REANCHOR_CTRL, 32'h1);
    env.wait_cycles(200);
    env.read_reg(REG_REANCHOR_CTRL, data);
    if (!env.loopback && !data[0])
      env.error($sformatf("REANCHOR_CTRL 0x%08h behind a stalled sweep, expected BUSY", data));
    for (int n = 0; n < 6; n++) env.send(builder.add(5, 64'(n), 8'(n % 2), 32'(200 + n), 3, 1));
    env.wait_cycles(200);

    // Reset with both streams held, then both streams free
    env.ingress.pending.delete();
    env.pulse_reset(8);
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    env.wait_clear_done();
    env.wait_cycles(500);
    env.expect_reg(REG_REANCHOR_CTRL, 0, "REANCHOR_CTRL after reset");
    env.expect_reg(REG_CTRL, 0, "CTRL after reset");
    env.expect_reg(REG_EPOCH, 0, "EPOCH after reset");
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 4), 0, "INST_ACTIVE[4] after reset");
    env.check_counters();

    // The book is empty and the bands are at 0
    env.send(builder.add(4, 1, SIDE_BUY, 100, 5, 1));
    env.send(builder.add(4, 2, SIDE_SELL, 100, 3, 2));
    env.send(builder.add(4, 3, SIDE_SELL, 2047, 3, 2));
    env.send(builder.add(5, 1, SIDE_SELL, 200, 3, 2));
    env.settle();
    env.expect_reg(REG_REANCHOR_CTRL, 0, "REANCHOR_CTRL after traffic");
    reanchor_start(4, 1, 1000, ev);
    reanchor_finish(ev);
    env.check_counters();
  endtask
endclass

// A commit written while a fifth mass cancel waits at the sequence point,
// because stalled output streams keep the four open filters from closing.
// The boundary in front of the waiting mass cancel is a message boundary,
// so the commit must land there within 64 cycles.
class ldw_test_commit_filters_full extends ldw_test_ports;
  localparam int OrdersPerFilter = 250;

  function new(ldw_env env);
    super.new(env, "commit_filters_full");
    env.epoch_timeout = 40000;
  endfunction

  task body();
    ldw_commit_window        window;
    bit               [31:0] status;
    longint                  written;
    longint                  landed = -1;
    longint                  stalls;
    int                      latency;
    for (int n = 0; n < 5 * OrdersPerFilter; n++) begin
      int f = n % 5;
      env.send(builder.add(8'(1 + f), 64'(n), SIDE_SELL, 32'(100 + n % 20), 2, 16'(10 + f)));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();

    env.reports.ready.set(0);
    env.deltas.ready.set(0);
    for (int f = 0; f < 5; f++)
      env.send(builder.mass_cancel(8'(1 + f), SCOPE_PARTICIPANT, 16'(10 + f)));
    env.send(builder.add(7, 1, SIDE_BUY, 100, 5, 3));
    env.wait_cycles(1000);
    stalls = env.ingress.stall_cycles;
    env.wait_cycles(100);
    $display("commit_filters_full: ingress %0s before the commit",
             env.ingress.stall_cycles > stalls ? "backpressured" : "idle");

    // Four filters open and the fifth mass cancel not yet sequenced, or the
    // case is not reached
    env.read_reg(REG_GENERATION, status);
    $display("commit_filters_full: GENERATION %0d before the commit", status);
    if (!env.loopback && status != 4)
      env.error($sformatf("GENERATION %0d before the commit, so no mass cancel was waiting", status
                ));

    env.write_instrument(9, STATE_HALTED, SCOPE_FIRM);
    commit_write(32'h1, window);
    written = env.ctrl.cycle;
    for (int polls = 0; polls < 600 && landed < 0; polls++) begin
      env.read_reg(REG_STATUS, status);
      if (env.loopback || !status[1]) landed = env.ctrl.cycle;
    end
    if (landed < 0)
      env.error($sformatf(
                "commit still pending %0d cycles after it was written, behind a waiting mass cancel",
                env.ctrl.cycle - written
                ));
    else $display("commit_filters_full: commit landed within %0d cycles", landed - written);
    if (landed >= 0 && landed - written > 64)
      env.error($sformatf("commit took %0d cycles, above 64", landed - written));

    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    commit_wait(window, latency);
    env.settle();
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.expect_reg(REG_INST_ACTIVE + 16'(4 * 9), 32'h5, "INST_ACTIVE[9]");
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_probe_cfg_test(string name, ldw_env env);
  ldw_test_counter_clear       counter_clear;
  ldw_test_register_map        register_map;
  ldw_test_write_strobes       write_strobes;
  ldw_test_error_log           error_log;
  ldw_test_sequence_limits     sequence_limits;
  ldw_test_framing_positions   framing_positions;
  ldw_test_unknown_instrument  unknown_instrument;
  ldw_test_field_limits        field_limits;
  ldw_test_commit_stalled      commit_stalled;
  ldw_test_long_backpressure   long_backpressure;
  ldw_test_reset_values        reset_values;
  ldw_test_halted_closed       halted_closed;
  ldw_test_axil_handshakes     axil_handshakes;
  ldw_test_epoch_wrap          epoch_wrap;
  ldw_test_reanchor_busy       reanchor_busy;
  ldw_test_unused_fields       unused_fields;
  ldw_test_counters_at_output  counters_at_output;
  ldw_test_reanchor_unknown    reanchor_unknown;
  ldw_test_reset_busy          reset_busy;
  ldw_test_commit_filters_full commit_filters_full;
  case (name)
    "counter_clear": begin
      counter_clear = new(env);
      return counter_clear;
    end
    "register_map": begin
      register_map = new(env);
      return register_map;
    end
    "write_strobes": begin
      write_strobes = new(env);
      return write_strobes;
    end
    "error_log": begin
      error_log = new(env);
      return error_log;
    end
    "sequence_limits": begin
      sequence_limits = new(env);
      return sequence_limits;
    end
    "framing_positions": begin
      framing_positions = new(env);
      return framing_positions;
    end
    "unknown_instrument": begin
      unknown_instrument = new(env);
      return unknown_instrument;
    end
    "field_limits": begin
      field_limits = new(env);
      return field_limits;
    end
    "commit_stalled": begin
      commit_stalled = new(env);
      return commit_stalled;
    end
    "long_backpressure": begin
      long_backpressure = new(env);
      return long_backpressure;
    end
    "reset_values": begin
      reset_values = new(env);
      return reset_values;
    end
    "halted_closed": begin
      halted_closed = new(env);
      return halted_closed;
    end
    "axil_handshakes": begin
      axil_handshakes = new(env);
      return axil_handshakes;
    end
    "epoch_wrap": begin
      epoch_wrap = new(env);
      return epoch_wrap;
    end
    "reanchor_busy": begin
      reanchor_busy = new(env);
      return reanchor_busy;
    end
    "unused_fields": begin
      unused_fields = new(env);
      return unused_fields;
    end
    "counters_at_output": begin
      counters_at_output = new(env);
      return counters_at_output;
    end
    "reanchor_unknown": begin
      reanchor_unknown = new(env);
      return reanchor_unknown;
    end
    "reset_busy": begin
      reset_busy = new(env);
      return reset_busy;
    end
    "commit_filters_full": begin
      commit_filters_full = new(env);
      return commit_filters_full;
    end
    default: return null;
  endcase
endfunction
