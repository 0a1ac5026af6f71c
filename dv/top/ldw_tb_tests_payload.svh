// Bit flips in the dispatch payload store while messages wait for their instrument

// Instrument 3 sweeps a deep book while the reports are held, so the messages
// behind it wait in the payload store. The words the last of them wrote are
// found by reading the whole RAM before and after it arrived, and one of them
// is flipped. The model is told which message faults, so every instrument
// stays under exact checking.
virtual class ldw_test_payload extends ldw_test;
  // One RAM word per payload slot
  localparam int PayloadSlots = 16;
  localparam int PayloadSlotWords = 1;
  localparam int PayloadCopy = 0;

  localparam int WalkLevels = 60;
  localparam int WalkDepth = 4;
  localparam bit [31:0] WalkPrice = 200;

  bit   [  7:0] target                                           = 3;
  bit   [  7:0] other                                            = 6;
  logic [511:0] stored        [PayloadSlots * PayloadSlotWords];
  int           written       [                              $];
  int           slot;
  int           faults_before;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  // Books: a deep ask ladder to sweep, one bid and one far ask that stay
  task books();
    bit [63:0] id = 100;
    for (int level = 0; level < WalkLevels; level++)
      for (int n = 0; n < WalkDepth; n++)
        env.send(builder.add(
                 target, id++, SIDE_SELL, WalkPrice + 32'(level), 32'(2 + n % 3), 16'(1 + n % 4)));
    env.send(builder.add(target, 900, SIDE_BUY, 150, 7, 5));
    env.send(builder.add(target, 901, SIDE_SELL, 400, 9, 6));
    env.send(builder.add(other, 950, SIDE_BUY, 500, 4, 7));
    env.send(builder.add(other, 951, SIDE_SELL, 510, 6, 8));
    env.settle();
    clear_log();
  endtask

  // The sweep stalls on the held reports with most of its trades to go. Two
  // passive asks wait behind it, so the message under test takes slot 2.
  task hold_behind_sweep();
    longint accepted;
    env.reports.ready.set(0);
    env.send_now(builder.add(target, 990, SIDE_BUY, WalkPrice + WalkLevels - 1, 1_000_000, 9, OT_IOC
                 ), accepted);
    env.send(builder.add(target, 991, SIDE_SELL, 500, 3, 9));
    env.send(builder.add(target, 992, SIDE_SELL, 501, 4, 9));
    env.wait_cycles(300);
  endtask

  task release_reports();
    env.reports.ready.set(100);
    env.settle();
    env.wait_cycles(4 * env.lag);
    env.settle();
  endtask

  task snapshot();
    foreach (stored[a]) env.peek(RAM_DISPATCH_PAYLOAD, PayloadCopy, a, stored[a]);
    faults_before = env.sb.type_seen[REC_FAULT[3:0]];
  endtask

  // The words that changed since the snapshot must lie in one slot
  task find_written();
    logic [511:0] word;
    written.delete();
    if (env.loopback) return;
    foreach (stored[a]) begin
      env.peek(RAM_DISPATCH_PAYLOAD, PayloadCopy, a, word);
      if (word !== stored[a]) written.push_back(a);
    end
    $display("%s: payload words written %p", name, written);
    if (written.size() == 0) begin
      env.error("the waiting message wrote no payload word");
      return;
    end
    slot = written[0] / PayloadSlotWords;
    foreach (written[i])
      if (written[i] / PayloadSlotWords != slot)
        env.error($sformatf("payload words of more than one slot changed: %p", written));
  endtask

  // A RAM word holds two codewords, the payload in bits 303:0 and the copy
  // of its sequence number, order ID and epoch in bits 448:304
  task flip_written(bit key_copy, bit twice);
    int    first = key_copy ? 304 : 0;
    string word = "payload";
    if (key_copy) word = "key copy";
    if (written.size() == 0) return;
    $display("%s: %0d-bit error in the %s word of payload slot %0d", name, twice ? 2 : 1, word,
             slot);
    env.flip(RAM_DISPATCH_PAYLOAD, PayloadCopy, written[0], 1, first, twice ? first + 1 : -1);
  endtask

  task clear_log();
    bit [31:0] count;
    if (env.loopback) return;
    env.read_reg(REG_ERRLOG_COUNT, count);
    repeat (count) env.write_reg(REG_ERRLOG_POP, 0);
    env.write_reg(REG_INT_STATUS, 32'h3f);
  endtask

  // One log entry for the slot, named by the waiting message's instrument
  task check_log(bit [7:0] kind);
    bit [31:0] count;
    bit [31:0] data;
    bit [31:0] address;
    if (env.loopback) return;
    env.expect_reg(REG_ERRLOG_COUNT, 1, "ERRLOG_COUNT");
    env.read_reg(REG_ERRLOG_DATA0, data);
    env.read_reg(REG_ERRLOG_DATA1, address);
    $display("%s: error log kind %0d RAM %0d instrument %0d (valid %0d) address %0d", name,
             data[7:0], data[15:8], data[23:16], data[24], address);
    if (data[7:0] != kind || data[15:8] != 8'(RAM_DISPATCH_PAYLOAD) || !data[24] ||
        data[23:16] != target || address != 32'(slot))
      env.error($sformatf(
                "error log entry 0x%08h address %0d, expected kind %0d RAM %0d instrument %0d slot %0d",
                data,
                address,
                kind,
                RAM_DISPATCH_PAYLOAD,
                target,
                slot
                ));
    env.write_reg(REG_ERRLOG_POP, 0);
  endtask

  task check_ecc(bit uncorrectable, int fault_records);
    bit [31:0] data;
    env.expect_reg(REG_CNT_ECC_CORRECTED + 16'(4 * RAM_DISPATCH_PAYLOAD), uncorrectable ? 0 : 1,
                   "CNT_ECC_CORRECTED[12]");
    env.expect_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * RAM_DISPATCH_PAYLOAD), uncorrectable ? 1 : 0,
                   "CNT_ECC_UNCORRECTABLE[12]");
    check_log(uncorrectable ? ERRLOG_ECC_UNCORRECTABLE : ERRLOG_ECC_CORRECTED);
    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback && data[1:0] != (uncorrectable ? 2'b01 : 2'b10))
      env.error($sformatf(
                "INT_STATUS 0x%02h after a %s payload error",
                data[5:0],
                uncorrectable ? "uncorrectable" : "corrected"
                ));
    for (int k = 0; k < 8; k++)
      env.expect_reg(REG_FAULT_HALT + 16'(4 * k),
                     uncorrectable && k == target / 32 ? 32'(1) << (target % 32) : 0, $sformatf(
                     "FAULT_HALT[%0d]", k));
    if (!env.loopback && env.sb.type_seen[REC_FAULT[3:0]] - faults_before != fault_records)
      env.error($sformatf(
                "%0d FAULT records, expected %0d",
                env.sb.type_seen[REC_FAULT[3:0]] - faults_before,
                fault_records
                ));
  endtask

  task clear_fault_halt();
    env.write_reg(REG_FAULT_HALT + 16'(4 * (target / 32)), 32'(1) << (target % 32));
    env.model.fault_halt[target] = 1'b0;
    env.write_reg(REG_INT_STATUS, 32'h3f);
  endtask

  // Trades on both instruments, then nothing left over
  task trade_again();
    env.send(builder.add(target, 910, SIDE_SELL, 150, 3, 10));
    env.send(builder.add(target, 911, SIDE_BUY, 400, 12, 11));
    env.send(builder.add(other, 960, SIDE_SELL, 500, 10, 12));
    env.send(builder.add(other, 961, SIDE_BUY, 510, 2, 13, OT_IOC));
    env.settle();
    env.send(builder.mass_cancel(target, SCOPE_INSTRUMENT, 0));
    env.send(builder.mass_cancel(other, SCOPE_INSTRUMENT, 0));
    env.settle();
    env.check_counters();
  endtask
endclass

// A waiting add whose payload does not decode ends with a terminal FAULT
class ldw_test_payload_add extends ldw_test_payload;
  function new(ldw_env env);
    super.new(env, "payload_add");
  endfunction

  task body();
    ldw_msg m;
    books();
    hold_behind_sweep();
    snapshot();
    m = builder.add(target, 920, SIDE_SELL, 300, 5, 3);
    env.model.expect_payload_fault(m.seq_num);
    env.send(m);
    env.wait_cycles(100);
    find_written();
    flip_written(1'b0, 1'b1);
    release_reports();
    check_ecc(1'b1, 1);

    // Halted: a cross is refused, a cancel and a passive add are taken
    env.send(builder.add(target, 921, SIDE_BUY, 400, 2, 3));
    env.send(builder.add(target, 922, SIDE_SELL, 150, 2, 4, OT_IOC));
    env.send(builder.cancel(target, 901));
    env.send(builder.add(target, 923, SIDE_SELL, 420, 8, 4));
    env.send(builder.add(target, 920, SIDE_SELL, 410, 5, 3));
    env.settle();
    clear_fault_halt();
    env.send(builder.add(target, 924, SIDE_BUY, 410, 6, 5));
    env.settle();
    trade_again();
  endtask
endclass

// A waiting cancel whose payload does not decode leaves its order resting
class ldw_test_payload_cancel extends ldw_test_payload;
  function new(ldw_env env);
    super.new(env, "payload_cancel");
  endfunction

  task body();
    ldw_msg m;
    books();
    hold_behind_sweep();
    snapshot();
    m = builder.cancel(target, 900);
    env.model.expect_payload_fault(m.seq_num);
    env.send(m);
    env.wait_cycles(100);
    find_written();
    flip_written(1'b1, 1'b1);
    release_reports();
    check_ecc(1'b1, 1);

    env.send(builder.add(target, 930, SIDE_SELL, 150, 2, 3));
    env.settle();
    clear_fault_halt();
    env.send(builder.cancel(target, 900));
    env.send(builder.add(target, 931, SIDE_BUY, 150, 4, 4));
    env.settle();
    trade_again();
  endtask
endclass

// A single-bit error in a waiting add is corrected and the add runs as usual
class ldw_test_payload_corrected extends ldw_test_payload;
  function new(ldw_env env);
    super.new(env, "payload_corrected");
  endfunction

  task body();
    books();
    hold_behind_sweep();
    snapshot();
    env.send(builder.add(target, 940, SIDE_SELL, 300, 5, 3));
    env.wait_cycles(100);
    find_written();
    flip_written(1'b0, 1'b0);
    release_reports();
    check_ecc(1'b0, 0);
    env.write_reg(REG_INT_STATUS, 32'h3f);
    env.send(builder.add(target, 941, SIDE_BUY, 300, 2, 4));
    env.settle();
    trade_again();
  endtask
endclass

// A re-anchor whose payload does not decode changes nothing and fault-halts
// its instrument. The instrument is halted by a commit after the sweep was
// sequenced, so the re-anchor meets a halted instrument and waits for the
// sweep to finish.
class ldw_test_payload_reanchor extends ldw_test_payload;
  function new(ldw_env env);
    super.new(env, "payload_reanchor");
  endfunction

  task body();
    bit done = 1'b0;
    books();
    hold_behind_sweep();
    env.write_instrument(target, STATE_HALTED, SCOPE_PARTICIPANT);
    commit_held();
    snapshot();
    env.model.expect_reanchor_fault(target);
    fork
      begin
        env.reanchor(target, 1'b0, 100);
        done = 1'b1;
      end
    join_none
    env.wait_cycles(100);
    find_written();
    flip_written(1'b0, 1'b1);
    release_reports();
    while (!done) @(posedge env.ctrl.clk);
    check_ecc(1'b1, 0);

    // The old band still holds: a bid below the new anchor is taken
    env.send(builder.add(target, 970, SIDE_BUY, 60, 3, 4));
    env.settle();
    env.send(builder.cancel(target, 970));
    env.settle();

    // Again, without the fault, then the new band refuses that bid
    env.reanchor(target, 1'b0, 100);
    env.send(builder.add(target, 971, SIDE_BUY, 60, 3, 4));
    env.settle();
    clear_fault_halt();
    env.write_instrument(target, STATE_OPEN, SCOPE_PARTICIPANT);
    commit_now();
    trade_again();
  endtask

  // The commit lands at a message boundary of the sequencer, which the
  // held reports do not stop
  task commit_held();
    int latency;
    env.commit(latency);
  endtask
endclass

function automatic ldw_test make_payload_test(string name, ldw_env env);
  ldw_test_payload_add       payload_add;
  ldw_test_payload_cancel    payload_cancel;
  ldw_test_payload_corrected payload_corrected;
  ldw_test_payload_reanchor  payload_reanchor;
  case (name)
    "payload_add": begin
      payload_add = new(env);
      return payload_add;
    end
    "payload_cancel": begin
      payload_cancel = new(env);
      return payload_cancel;
    end
    "payload_corrected": begin
      payload_corrected = new(env);
      return payload_corrected;
    end
    "payload_reanchor": begin
      payload_reanchor = new(env);
      return payload_reanchor;
    end
    default: return null;
  endcase
endfunction
