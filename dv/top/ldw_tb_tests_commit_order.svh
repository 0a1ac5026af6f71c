// Commits written around a re-anchor GO, with messages held in the ingress

// Instrument 3 starts halted with a resting sell at 200 (participant 4) and
// a resting buy at 150, both inside the old and the new sell band (anchor
// 100). The held messages and the messages behind the re-anchor are adds
// whose outcome tells the two epochs apart, so the scoreboard sees which one
// each ran in.
virtual class ldw_test_commit_order extends ldw_test_reanchor_order;
  int rounds = 0;
  int probe_count = 0;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  function bit [63:0] new_id();
    new_id  = next_id;
    next_id = next_id + 1;
  endfunction

  task rest_book();
    env.send(builder.add(Instrument, new_id(), SIDE_SELL, 200, 500, 4));
    env.send(builder.add(Instrument, new_id(), SIDE_BUY, 150, 500, 2));
    env.settle();
  endtask

  // In turn: a buy and a sell that cross on an open instrument, are rejected
  // with HALTED on a halted one and with CLOSED on a closed one, and an add
  // on another instrument
  function ldw_msg probe();
    probe_count++;
    case (probe_count % 3)
      0: return builder.add(Instrument, new_id(), SIDE_BUY, 200, 1, 2);
      1: return builder.add(Instrument, new_id(), SIDE_SELL, 150, 1, 3);
      default: return builder.add(5, new_id(), SIDE_BUY, 32'(300 + probe_count % 50), 1, 2);
    endcase
  endfunction

  task send_probes(int count);
    repeat (count) env.send(probe());
  endtask

  // Sells that only the new band takes, and one that only the old band takes
  task send_band_probes();
    env.send(builder.add(Instrument, new_id(), SIDE_SELL, 2100, 1, 3));
    env.send(builder.add(Instrument, new_id(), SIDE_SELL, 50, 1, 3));
  endtask

  // Both output streams stop, and probes go in until the ingress takes no
  // more. The probe left in the driver is taken only after the release, so
  // no message can be taken during a register write that follows.
  task hold_messages();
    int waited;
    env.reports.ready.set(0);
    env.deltas.ready.set(0);
    for (int n = 0; n < 400; n++) begin
      env.send(probe());
      waited = 0;
      while (env.ingress.busy() && waited < 64) begin
        @(posedge env.ctrl.clk);
        waited++;
      end
      if (env.ingress.busy()) break;
    end
    if (!env.loopback && !env.ingress.busy()) env.error("the ingress never filled");
  endtask

  task release_messages();
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
  endtask

  task go(output ldw_event ev);
    ev             = new();
    ev.is_reanchor = 1'b1;
    ev.instrument  = Instrument;
    ev.side        = SIDE_SELL;
    ev.price       = NewAnchor;
    ev.stamp       = env.ctrl.cycle;
    env.events.push_back(ev);
    env.write_reg(REG_REANCHOR_CTRL, 32'h1);
  endtask

  // The commit may land only once the re-anchor is sequenced, and that waits
  // for the messages held in the ingress at GO
  task expect_commit_held();
    bit [31:0] status;
    if (env.loopback) return;
    env.wait_cycles(300);
    if (!env.ingress.busy()) env.error("the ingress drained while both streams were stopped");
    env.read_reg(REG_STATUS, status);
    if (!status[1]) env.error("commit written after GO landed ahead of the messages held at GO");
  endtask

  // GO and then a commit, with no wait for DONE in between
  task go_then_commit(bit [1:0] new_state, bit held, bit [1:0] expected);
    ldw_event         ev;
    ldw_commit_window window;
    int               latency;
    env.write_instrument(Instrument, new_state, SCOPE_PARTICIPANT);
    env.write_reg(REG_REANCHOR_TARGET, {23'b0, SIDE_SELL, Instrument});
    env.write_reg(REG_REANCHOR_PRICE, NewAnchor);
    if (held) hold_messages();
    go(ev);
    commit_write(32'h1, window);
    if (held) begin
      expect_commit_held();
      release_messages();
    end
    send_probes(6);
    commit_wait(window, latency);
    reanchor_finish(ev);
    check_result(ev, expected);
    report("GO, then commit", new_state, held, ev, latency);
    if (!held) check_latency(latency);

    // Behind the commit the new state and the new band hold
    send_probes(3);
    send_band_probes();
    env.settle();
    check_epoch();
    rounds++;
  endtask

  // A commit and then GO, with no wait for the commit in between
  task commit_then_go(bit [1:0] new_state, bit held, bit [1:0] expected);
    ldw_event         ev;
    ldw_commit_window window;
    int               latency;
    env.write_instrument(Instrument, new_state, SCOPE_PARTICIPANT);
    env.write_reg(REG_REANCHOR_TARGET, {23'b0, SIDE_SELL, Instrument});
    env.write_reg(REG_REANCHOR_PRICE, NewAnchor);
    if (held) hold_messages();
    commit_write(32'h1, window);
    go(ev);
    if (held) begin
      env.wait_cycles(300);
      release_messages();
    end
    send_probes(6);
    commit_wait(window, latency);
    reanchor_finish(ev);
    check_result(ev, expected);
    report("commit, then GO", new_state, held, ev, latency);
    send_probes(3);
    send_band_probes();
    env.settle();
    check_epoch();
    rounds++;
  endtask

  // With nothing held in the ingress the re-anchor is sequenced at once, so
  // the commit behind it lands within the usual 64 cycles
  function void check_latency(int latency);
    if (latency > 64)
      env.error($sformatf(
                "commit written after GO with nothing held took %0d cycles, above 64", latency));
  endfunction

  function void report(string order, bit [1:0] new_state, bit held, ldw_event ev, int latency);
    string messages = held ? "messages held" : "nothing held";
    $display("%s to state %0d, %s: result %0d, commit seen applied %0d cycles after its write",
             order, new_state, messages, ev.result, latency);
  endfunction

  // The model's result must also be the one the rule gives, so that a model
  // that reorders the commit cannot agree with a block that does the same
  function void check_result(ldw_event ev, bit [1:0] expected);
    if (ev.result != expected)
      env.error($sformatf("model re-anchor result %0d, the rule gives %0d", ev.result, expected));
  endfunction

  task check_epoch();
    if (env.model.latest_epoch() != env.model.epoch) env.error("commit still pending in the model");
    env.expect_reg(REG_EPOCH, 32'(env.model.epoch), "EPOCH");
  endtask

  // Back to halted at anchor 0 with the book of rest_book, as the model
  // knows it
  task restore();
    int latency;
    env.send(builder.mass_cancel(Instrument, SCOPE_INSTRUMENT, 0));
    env.settle();
    env.write_instrument(Instrument, STATE_HALTED, SCOPE_PARTICIPANT);
    env.commit(latency);
    env.wait_cycles(env.lag + 1);
    env.reanchor(Instrument, SIDE_SELL, 0);
    rest_book();
  endtask

  task finish_rounds(int expected);
    env.settle();
    env.check_counters();
    if (rounds != expected) env.error($sformatf("%0d rounds run, expected %0d", rounds, expected));
  endtask
endclass

// Halted, GO, then a commit that opens the instrument: the re-anchor is
// checked against the halted state and applied, and the probes behind the
// commit trade
class ldw_test_commit_order_open extends ldw_test_commit_order;
  function new(ldw_env env);
    super.new(env, "commit_order_open");
  endfunction

  task body();
    halt_instrument();
    rest_book();
    go_then_commit(STATE_OPEN, 1'b1, REANCHOR_APPLIED);
    restore();
    go_then_commit(STATE_OPEN, 1'b0, REANCHOR_APPLIED);
    finish_rounds(2);
  endtask
endclass

// Halted, GO, then a commit that closes the instrument: applied, and the
// probes behind the commit are rejected with CLOSED. Open, GO, then a commit
// that halts it: refused as not halted.
class ldw_test_commit_order_close extends ldw_test_commit_order;
  function new(ldw_env env);
    super.new(env, "commit_order_close");
  endfunction

  task body();
    int latency;
    halt_instrument();
    rest_book();
    go_then_commit(STATE_CLOSED, 1'b1, REANCHOR_APPLIED);
    restore();

    env.write_instrument(Instrument, STATE_OPEN, SCOPE_PARTICIPANT);
    env.commit(latency);
    env.wait_cycles(env.lag + 1);
    go_then_commit(STATE_HALTED, 1'b1, REANCHOR_NOT_HALTED);
    finish_rounds(2);
  endtask
endclass

// A commit written before GO lands first: one that opens the halted
// instrument makes the re-anchor refused as not halted, and one that halts
// the open instrument lets it be applied
class ldw_test_commit_order_before extends ldw_test_commit_order;
  function new(ldw_env env);
    super.new(env, "commit_order_before");
  endfunction

  task body();
    halt_instrument();
    rest_book();
    commit_then_go(STATE_OPEN, 1'b1, REANCHOR_NOT_HALTED);
    commit_then_go(STATE_HALTED, 1'b1, REANCHOR_APPLIED);
    restore();
    commit_then_go(STATE_OPEN, 1'b0, REANCHOR_NOT_HALTED);
    finish_rounds(3);
  endtask
endclass

// The re-anchor is sequenced behind a mass cancel that covers the sells
// below the new band and then waits for its filter to close. The commit
// that opens the instrument must land in that wait, within 64 cycles, and
// the re-anchor is still applied against the halted state.
class ldw_test_commit_order_waiting extends ldw_test_commit_order;
  function new(ldw_env env);
    super.new(env, "commit_order_waiting");
  endfunction

  task body();
    ldw_event         ev;
    ldw_commit_window window;
    int               latency;
    halt_instrument();
    add_sells(300);
    env.send(builder.add(Instrument, new_id(), SIDE_SELL, 200, 50, 4));
    env.settle();

    env.write_instrument(Instrument, STATE_OPEN, SCOPE_PARTICIPANT);
    env.send(covering_cancel());
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
    reanchor_start(Instrument, SIDE_SELL, NewAnchor, ev);
    commit_write(32'h1, window);
    for (int i = 0; i < 8; i++) env.send(builder.add(Instrument, new_id(), SIDE_BUY, 200, 1, 2));
    commit_wait(window, latency);
    reanchor_finish(ev);
    check_result(ev, REANCHOR_APPLIED);
    $display("GO behind a covering mass cancel, then commit: result %0d, commit in %0d cycles",
             ev.result, latency);
    check_latency(latency);
    send_band_probes();
    env.settle();
    check_epoch();
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_commit_order_test(string name, ldw_env env);
  ldw_test_commit_order_open    open_test;
  ldw_test_commit_order_close   close_test;
  ldw_test_commit_order_before  before_test;
  ldw_test_commit_order_waiting waiting_test;
  case (name)
    "commit_order_open": begin
      open_test = new(env);
      return open_test;
    end
    "commit_order_close": begin
      close_test = new(env);
      return close_test;
    end
    "commit_order_before": begin
      before_test = new(env);
      return before_test;
    end
    "commit_order_waiting": begin
      waiting_test = new(env);
      return waiting_test;
    end
    default: return null;
  endcase
endfunction
