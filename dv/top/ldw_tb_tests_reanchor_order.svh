// Re-anchor order against messages held in the ingress

// Instrument 3 is halted with sells of participant 1 below the new sell band
// (100). A participant mass cancel sequenced ahead of the re-anchor removes
// them, so the re-anchor is applied, and one sequenced behind it leaves them
// in the way, so it is refused as out of band.
virtual class ldw_test_reanchor_order extends ldw_test_ports;
  localparam bit [7:0] Instrument = 3;
  localparam bit [31:0] NewAnchor = 100;

  bit [63:0] next_id = 1;

  function new(ldw_env env, string name);
    super.new(env, name);
  endfunction

  task halt_instrument();
    int latency;
    env.write_instrument(Instrument, STATE_HALTED, SCOPE_PARTICIPANT);
    env.commit(latency);
    env.wait_cycles(env.lag + 1);
  endtask

  task add_sells(int count);
    for (int i = 0; i < count; i++) begin
      env.send(builder.add(Instrument, next_id, SIDE_SELL, 32'(10 + i % 50), 5, 1));
      next_id++;
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
  endtask

  function ldw_msg covering_cancel();
    return builder.mass_cancel(Instrument, SCOPE_PARTICIPANT, 1);
  endfunction

  // Five mass cancels on the empty instrument 0 hold the four filters and the
  // dispatch input, and the cancel behind them waits in the message skid
  task back_up_dispatch();
    for (int i = 0; i < 5; i++) env.send(builder.mass_cancel(0, SCOPE_INSTRUMENT, 0));
    env.send(builder.cancel(1, 999));
  endtask

  task read_result(output bit [1:0] result);
    bit [31:0] data;
    int        polls = 0;
    do begin
      env.read_reg(REG_REANCHOR_CTRL, data);
      polls++;
      if (polls > 20000) begin
        env.error("re-anchor never finished");
        break;
      end
    end while (data[0] || !data[1]);
    result = data[5:4];
  endtask

  // A re-anchor the model does not see. The caller keeps the model's band
  // unchanged by moving the band back the same way.
  task hidden_reanchor(bit [31:0] price, output bit [1:0] result);
    env.write_reg(REG_REANCHOR_TARGET, {23'b0, 1'b1, Instrument});
    env.write_reg(REG_REANCHOR_PRICE, price);
    env.write_reg(REG_REANCHOR_CTRL, 32'h1);
    read_result(result);
  endtask
endclass

// A covering mass cancel whose last beat is taken from two cycles after to
// four cycles before the GO write is accepted on AW and W. The write is driven
// by hand so that both handshakes fall in one known cycle (accept). The write
// takes effect in the next cycle, while the message can be in beat assembly,
// in either ingress stage, in the FIFO or already in dispatch.
class ldw_test_reanchor_order_offsets extends ldw_test_reanchor_order;
  // A message whose last beat is taken in the cycle in which the GO write
  // takes effect (offset -1) is behind the re-anchor
  localparam bit SameCycleAhead = 1'b0;

  function new(ldw_env env);
    super.new(env, "reanchor_order_offsets");
  endfunction

  task go_at(int delay, output longint accept_cycle, output bit [1:0] resp);
    virtual ldw_tb_axil_if vif = env.axil.vif;
    virtual ldw_tb_axis_if msg = env.ingress.vif;

    // First beat of the message
    do @(posedge vif.clk); while (!(msg.tvalid && msg.tready));
    repeat (delay - 1) @(posedge vif.clk);

    env.axil.write_lock.get();
    @(negedge vif.clk);
    vif.awaddr  = REG_REANCHOR_CTRL;
    vif.awprot  = '0;
    vif.awvalid = 1'b1;
    vif.wdata   = 32'h1;
    vif.wstrb   = 4'hf;
    vif.wvalid  = 1'b1;
    @(posedge vif.clk);
    accept_cycle = env.ctrl.cycle;
    if (!(vif.awready && vif.wready)) env.error("GO write not taken in one cycle");
    while (!(vif.awvalid && vif.awready && vif.wvalid && vif.wready)) begin
      @(negedge vif.clk);
      @(posedge vif.clk);
    end

    @(negedge vif.clk);
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b1;
    do @(posedge vif.clk); while (!vif.bvalid);
    resp = vif.bresp;
    @(negedge vif.clk);
    vif.bready = 1'b0;
    env.axil.write_lock.put();
  endtask

  task body();
    ldw_msg       mc;
    longint       accept_cycle;
    bit     [1:0] resp;
    bit     [1:0] result;
    bit     [1:0] restored;
    bit     [1:0] expected;
    int           offset;
    bit           seen         [int];
    halt_instrument();

    for (int delay = 1; delay <= 7; delay++) begin
      add_sells(2);
      while (env.ingress.busy()) @(posedge env.ctrl.clk);
      env.wait_cycles(8);
      env.write_reg(REG_REANCHOR_TARGET, {23'b0, 1'b1, Instrument});
      env.write_reg(REG_REANCHOR_PRICE, NewAnchor);

      mc = covering_cancel();
      fork
        env.send(mc);
        go_at(delay, accept_cycle, resp);
      join
      if (resp != RESP_OKAY) env.error($sformatf("GO write answered %0d", resp));
      read_result(result);

      // Offset of the last beat from the write's accept cycle
      offset = int'(accept_cycle - mc.accept_cycle);
      seen[offset] = 1'b1;
      if (offset >= 0) expected = REANCHOR_APPLIED;
      else if (offset == -1 && SameCycleAhead) expected = REANCHOR_APPLIED;
      else expected = REANCHOR_OUT_OF_BAND;
      $display("offset %0d: last beat at %0d, GO accepted at %0d, result %0d, expected %0d",
               offset, mc.accept_cycle, accept_cycle, result, expected);
      if (result != expected)
        env.error($sformatf(
                  "GO accepted %0d cycles after the last beat: result %0d, expected %0d",
                  offset,
                  result,
                  expected
                  ));
      env.settle();

      if (result == REANCHOR_APPLIED) begin
        hidden_reanchor(0, restored);
        if (restored != REANCHOR_APPLIED)
          env.error($sformatf("band not restored, result %0d", restored));
      end
    end

    for (int offset = -2; offset <= 4; offset++)
      if (!seen.exists(offset)) env.error($sformatf("offset %0d not reached", offset));
  endtask
endclass

// Framing and unknown-instrument rejects and the covering mass cancel wait in
// the ingress behind a backed-up dispatch when GO is written. A second GO
// while the first waits gets SLVERR and changes nothing.
class ldw_test_reanchor_order_rejects extends ldw_test_reanchor_order;
  function new(ldw_env env);
    super.new(env, "reanchor_order_rejects");
  endfunction

  task body();
    ldw_event        ev;
    bit       [31:0] data;
    longint          start;
    halt_instrument();
    add_sells(50);

    back_up_dispatch();
    env.send(builder.broken(Instrument, FRAME_EARLY_TLAST));
    env.send(builder.add(8'(env.instr_count), 77, SIDE_BUY, 100, 1, 1));
    env.send(covering_cancel());
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
    reanchor_start(Instrument, SIDE_SELL, NewAnchor, ev);
    start = env.ctrl.cycle;
    env.read_reg(REG_REANCHOR_CTRL, data);
    if (!data[0])
      env.error($sformatf("REANCHOR_CTRL 0x%08h behind the ingress, expected BUSY", data));
    env.write_reg(REG_REANCHOR_CTRL, 32'h1, RESP_SLVERR);
    reanchor_finish(ev);
    $display("re-anchor behind the ingress done %0d cycles after GO", env.ctrl.cycle - start);
    env.settle();

    // One more re-anchor with nothing ahead of it
    env.reanchor(Instrument, SIDE_SELL, 0);
  endtask
endclass

// Reset while a re-anchor waits for messages in the ingress. After the clear
// a re-anchor with nothing ahead of it must finish, and one behind a covering
// mass cancel must be applied.
class ldw_test_reanchor_order_reset extends ldw_test_reanchor_order;
  function new(ldw_env env);
    super.new(env, "reanchor_order_reset");
  endfunction

  task body();
    ldw_event ev;
    bit [31:0] data;
    halt_instrument();
    add_sells(50);

    back_up_dispatch();
    env.send(covering_cancel());
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
    env.write_reg(REG_REANCHOR_TARGET, {23'b0, 1'b1, Instrument});
    env.write_reg(REG_REANCHOR_PRICE, NewAnchor);
    env.write_reg(REG_REANCHOR_CTRL, 32'h1);
    env.read_reg(REG_REANCHOR_CTRL, data);
    if (!data[0])
      env.error($sformatf("REANCHOR_CTRL 0x%08h behind the ingress, expected BUSY", data));

    env.ingress.pending.delete();
    env.pulse_reset(8);
    env.wait_clear_done();
    env.expect_reg(REG_REANCHOR_CTRL, 0, "REANCHOR_CTRL after reset");

    // Open after reset, so refused as not halted without waiting
    env.reanchor(Instrument, SIDE_SELL, NewAnchor);

    halt_instrument();
    add_sells(20);
    back_up_dispatch();
    env.send(covering_cancel());
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
    env.reanchor(Instrument, SIDE_SELL, NewAnchor);
    env.settle();
  endtask
endclass

function automatic ldw_test make_reanchor_order_test(string name, ldw_env env);
  ldw_test_reanchor_order_offsets offsets;
  ldw_test_reanchor_order_rejects rejects;
  ldw_test_reanchor_order_reset   reset_test;
  case (name)
    "reanchor_order_offsets": begin
      offsets = new(env);
      return offsets;
    end
    "reanchor_order_rejects": begin
      rejects = new(env);
      return rejects;
    end
    "reanchor_order_reset": begin
      reset_test = new(env);
      return reset_test;
    end
    default: return null;
  endcase
endfunction
