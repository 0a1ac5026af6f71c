// Counter lag, read cycle by cycle at the ports

// A counter includes a message or a record from the third cycle after it.
// Each trial reads one counter with its AR handshake a different number of
// cycles after the message's last beat or the record's beat, so a counter
// that moves one cycle early or late returns the wrong count in one of them.
class ldw_test_counter_lag extends ldw_test;
  localparam int Lag = 3;
  localparam int WaitLimit = 2000;

  bit [63:0] next_id               = 64'd1;
  bit        message_offsets[int];
  bit        record_offsets[int];

  function new(ldw_env env);
    super.new(env, "counter_lag");
  endfunction

  function ldw_msg resting_add();
    ldw_msg m = builder.add(1, next_id, SIDE_BUY, 32'(100 + next_id % 50), 2, 1);
    next_id++;
    return m;
  endfunction

  // A register read, with the cycle of its AR handshake
  task read_at(bit [15:0] address, output bit [31:0] value, output longint ar_cycle);
    fork
      begin
        do @(posedge env.ctrl.clk); while (!(env.axil.vif.arvalid && env.axil.vif.arready));
        ar_cycle = env.ctrl.cycle;
      end
      env.read_reg(address, value);
    join
  endtask

  // The count that a read this many cycles after the event must return
  task check_read(string counter, int offset, bit [31:0] base, bit [31:0] step, bit [31:0] value);
    bit [31:0] expected = offset >= Lag ? base + step : base;
    $display("%s: %s read %0d cycles after the event: %0d, expected %0d", name, counter, offset,
             value, expected);
    if (value != expected)
      env.error($sformatf(
                "%s read %0d cycles after the event returned %0d, expected %0d",
                counter,
                offset,
                value,
                expected
                ));
  endtask

  // One add, and a read of CNT_MSG_ADD started some cycles after it is sent
  task message_trial(int delay);
    ldw_msg        m = resting_add();
    bit     [31:0] base;
    bit     [31:0] value;
    bit     [31:0] model_base = env.model.cnt_msg[1];
    longint        ar_cycle;
    int            offset;
    env.read_reg(REG_CNT_MSG_ADD, base);
    env.send(m);
    env.wait_cycles(delay);
    read_at(REG_CNT_MSG_ADD, value, ar_cycle);
    env.settle();
    offset = int'(ar_cycle - m.accept_cycle);
    message_offsets[offset] = 1'b1;
    check_read("CNT_MSG_ADD", offset, base, env.model.cnt_msg[1] - model_base, value);
  endtask

  // One add whose ACK_ADD is held behind a stalled report stream, then let
  // go with a read of CNT_ACKS started some cycles later
  task record_trial(int delay);
    bit     [31:0] base;
    bit     [31:0] value;
    bit     [31:0] model_base = env.model.cnt_acks;
    longint        beats;
    longint        ar_cycle;
    int            waited = 0;
    int            offset;
    env.reports.ready.set(0);
    env.send(resting_add());
    while (!env.reports.vif.tvalid && waited < WaitLimit) begin
      @(posedge env.ctrl.clk);
      waited++;
    end
    if (!env.reports.vif.tvalid) begin
      env.error("no record came out behind the stalled report stream");
      env.reports.ready.set(100);
      env.settle();
      return;
    end
    env.wait_cycles(4);
    env.read_reg(REG_CNT_ACKS, base);
    beats = env.reports.beats;

    @(posedge env.ctrl.clk);
    env.reports.ready.set(100);
    env.wait_cycles(delay);
    read_at(REG_CNT_ACKS, value, ar_cycle);
    env.settle();
    if (env.reports.beats != beats + 1) begin
      env.error($sformatf(
                "%0d report beats after the release, expected 1", env.reports.beats - beats));
      return;
    end
    offset = int'(ar_cycle - env.reports.last_beat_cycle);
    record_offsets[offset] = 1'b1;
    check_read("CNT_ACKS", offset, base, env.model.cnt_acks - model_base, value);
  endtask

  // Both sides of the lag must have been read, or the test proves nothing
  function void expect_offsets(string counter, bit offsets[int]);
    for (int offset = Lag - 1; offset <= Lag; offset++) begin
      if (!offsets.exists(offset))
        env.error($sformatf("no read of %s came %0d cycles after the event", counter, offset));
    end
  endfunction

  task body();
    if (skipped_in_loopback(env, $sformatf("%s: counter reads", name))) return;
    for (int delay = 0; delay < 12; delay++) message_trial(delay);
    for (int delay = 0; delay < 8; delay++) record_trial(delay);
    expect_offsets("CNT_MSG_ADD", message_offsets);
    expect_offsets("CNT_ACKS", record_offsets);
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_counters_test(string name, ldw_env env);
  ldw_test_counter_lag counter_lag;
  case (name)
    "counter_lag": begin
      counter_lag = new(env);
      return counter_lag;
    end
    default: return null;
  endcase
endfunction
