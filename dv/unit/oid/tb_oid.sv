// ldw_oid unit testbench, scenario chosen with +test=<name>

module tb_oid;
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
  import ldw_secded_pkg::*;
  import oid_tb_pkg::*;

  /* verilator lint_off VARHIDDEN */
  parameter int INSTR_COUNT = 8;
  parameter int OID_ROWS = 64;
  parameter int OID_DELETE_ROWS = ldw_pkg::OID_DELETE_ROWS;
  /* verilator lint_on VARHIDDEN */

  localparam int CODE_W = OID_ENTRY_W + ldw_secded_check_bits(OID_ENTRY_W);

  logic                   clk;
  longint                 cycle;
  longint                 watchdog_limit;
  string                  test_name;
  string                  scenario;
  oid_env                 env;
  bit                     stepping;

  logic   [OID_KEY_W-1:0] hash_masks     [OID_WAYS][OID_ROW_W];

  oid_tb_if bus (.clk(clk));
  ldw_oid_if upd ();
  ldw_oid_if prg ();
  ldw_oid_del_if walk_del ();
  ldw_oid_del_if prg_del ();

  // A row waits at a port while the queue is full
  logic row_held;
  oid_delete_row_t held_port_row;
  assign row_held = ((walk_del.valid && !walk_del.ready) || (prg_del.valid && !prg_del.ready))
      && !u_dut.u_delq.queue_ready;
  assign held_port_row = (walk_del.valid && !walk_del.ready) ? walk_del.row : prg_del.row;
  ldw_ecc_if ecc ();
  ldw_sweep_if sweep ();

  assign upd.req_valid = bus.req_valid[PORT_UPD];
  assign upd.req = bus.req[PORT_UPD];
  assign upd.rsp_ready = bus.rsp_ready[PORT_UPD];
  assign bus.req_ready[PORT_UPD] = upd.req_ready;
  assign bus.rsp_valid[PORT_UPD] = upd.rsp_valid;
  assign bus.rsp[PORT_UPD] = upd.rsp;
  assign prg.req_valid = bus.req_valid[PORT_PRG];
  assign prg.req = bus.req[PORT_PRG];
  assign prg.rsp_ready = bus.rsp_ready[PORT_PRG];
  assign bus.req_ready[PORT_PRG] = prg.req_ready;
  assign bus.rsp_valid[PORT_PRG] = prg.rsp_valid;
  assign bus.rsp[PORT_PRG] = prg.rsp;
  assign walk_del.valid = bus.del_valid[0];
  assign walk_del.row = bus.del_row[0];
  assign bus.del_ready[0] = walk_del.ready;
  assign prg_del.valid = bus.del_valid[1];
  assign prg_del.row = bus.del_row[1];
  assign bus.del_ready[1] = prg_del.ready;
  assign bus.ecc_valid = ecc.valid;
  assign bus.ecc = ecc.ecc;

  ldw_oid #(
      .INSTR_COUNT    (INSTR_COUNT),
      .OID_ROWS       (OID_ROWS),
      .OID_DELETE_ROWS(OID_DELETE_ROWS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (bus.rst_n),
      .upd                (upd),
      .prg                (prg),
      .walk_del           (walk_del),
      .prg_del            (prg_del),
      .sweep              (sweep),
      .ecc                (ecc),
      .clear_done         (bus.clear_done),
      .oid_lost           (bus.oid_lost),
      .oid_lost_background(bus.oid_lost_background)
  );

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle);
    end
  end

  // Pipeline trace with +trace
  bit trace;

  always @(posedge clk) begin
    if (trace && bus.clear_done) begin
      if (u_dut.issue_valid) begin
        $display("%0d issue source %0d op %0d key %0d/%h rows %h", cycle, u_dut.issue_work.source,
                 u_dut.issue_work.op, u_dut.issue_work.key.instrument,
                 u_dut.issue_work.key.order_id, u_dut.issue_work.rows);
      end
      if (u_dut.d_valid) begin
        $display("%0d decide source %0d op %0d status %0d found %0d", cycle, u_dut.d_work.source,
                 u_dut.d_work.op, u_dut.d_status, u_dut.d_found);
      end
    end
  end

  always @(negedge clk) begin
    if (stepping) begin
      env.step();
    end
  end

  // -------------------------------------------------------------------------
  // Helpers

  function automatic oid_rows_t rows_of(oid_key_t key);
    oid_rows_t rows;
    for (int w = 0; w < OID_WAYS; w++) begin
      for (int b = 0; b < OID_ROW_W; b++) begin
        rows[w][b] = ^(key & hash_masks[w][b]);
      end
      rows[w] = rows[w] & oid_row_t'(OID_ROWS - 1);
    end
    return rows;
  endfunction

  function automatic logic [CODE_W-1:0] read_codeword(int way, int entry, int row);
    case (way * OID_ENTRIES + entry)
      0: return u_dut.u_ways.g_way[0].g_entry[0].u_ram.backdoor_read_codeword(row);
      1: return u_dut.u_ways.g_way[0].g_entry[1].u_ram.backdoor_read_codeword(row);
      2: return u_dut.u_ways.g_way[0].g_entry[2].u_ram.backdoor_read_codeword(row);
      3: return u_dut.u_ways.g_way[0].g_entry[3].u_ram.backdoor_read_codeword(row);
      4: return u_dut.u_ways.g_way[1].g_entry[0].u_ram.backdoor_read_codeword(row);
      5: return u_dut.u_ways.g_way[1].g_entry[1].u_ram.backdoor_read_codeword(row);
      6: return u_dut.u_ways.g_way[1].g_entry[2].u_ram.backdoor_read_codeword(row);
      default: return u_dut.u_ways.g_way[1].g_entry[3].u_ram.backdoor_read_codeword(row);
    endcase
  endfunction

  task automatic flip_bit(int way, int entry, int row, int bit_index);
    case (way * OID_ENTRIES + entry)
      0: u_dut.u_ways.g_way[0].g_entry[0].u_ram.flip_bit(row, bit_index);
      1: u_dut.u_ways.g_way[0].g_entry[1].u_ram.flip_bit(row, bit_index);
      2: u_dut.u_ways.g_way[0].g_entry[2].u_ram.flip_bit(row, bit_index);
      3: u_dut.u_ways.g_way[0].g_entry[3].u_ram.flip_bit(row, bit_index);
      4: u_dut.u_ways.g_way[1].g_entry[0].u_ram.flip_bit(row, bit_index);
      5: u_dut.u_ways.g_way[1].g_entry[1].u_ram.flip_bit(row, bit_index);
      6: u_dut.u_ways.g_way[1].g_entry[2].u_ram.flip_bit(row, bit_index);
      default: u_dut.u_ways.g_way[1].g_entry[3].u_ram.flip_bit(row, bit_index);
    endcase
  endtask

  // Location of a key in the ways through the backdoor, for fault injection
  function automatic bit locate(oid_key_t key, output int way, output int entry, output int row);
    oid_rows_t rows;
    rows = rows_of(key);
    for (int w = 0; w < OID_WAYS; w++) begin
      for (int e = 0; e < OID_ENTRIES; e++) begin
        oid_entry_t stored;
        stored = read_codeword(w, e, int'(rows[w])) [OID_ENTRY_W-1:0];
        if (stored.valid && stored.key == key) begin
          way   = w;
          entry = e;
          row   = int'(rows[w]);
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic oid_entry_t stored_entry(int way, int entry, int row);
    return read_codeword(way, entry, row) [OID_ENTRY_W-1:0];
  endfunction

  // A key difference that leaves both rows unchanged, so base ^ d collides
  // with base. The instrument part stays inside INSTR_COUNT.
  function automatic oid_key_t kernel_vector();
    oid_key_t d;
    do begin
      d.instrument = instr_t'($urandom() % INSTR_COUNT);
      d.order_id   = {$urandom(), $urandom()};
    end while (rows_of(
        d
    ) != '0 || d == '0);
    return d;
  endfunction

  function automatic oid_key_t random_key(int instruments);
    oid_key_t key;
    key.instrument = instr_t'($urandom() % instruments);
    key.order_id   = {$urandom(), $urandom()};
    return key;
  endfunction

  // Random keys inserted on alternate ports, or all on the update port
  function automatic void insert_random(int count, bit alternate, ref oid_key_t keys[$]);
    for (int i = 0; i < count; i++) begin
      keys.push_back(random_key(INSTR_COUNT));
      env.send(alternate ? i % 2 : PORT_UPD, OID_INSERT, keys[$], '0);
    end
  endfunction

  function automatic oid_delete_t delete_of(oid_key_t key);
    oid_delete_t entry;
    entry = '{
        valid: 1'b1,
        instrument: key.instrument,
        order_id: key.order_id,
        handle: env.model.handle_of(key)
    };
    return entry;
  endfunction

  // A delete row of the SLOT_COUNT keys from keys[first] on
  function automatic oid_delete_row_t delete_row(oid_key_t keys[$], int first);
    oid_delete_row_t row;
    for (int s = 0; s < SLOT_COUNT; s++) row[s] = delete_of(keys[first+s]);
    return row;
  endfunction

  task automatic cycles_wait(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle(int limit = 200000);
    int waited;
    waited = 0;
    @(negedge clk);
    while (!env.idle()) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $display("outstanding: to send %0d/%0d, responses %0d/%0d, busy %b", env.to_send[0].size(),
                 env.to_send[1].size(), env.expected[0].size(), env.expected[1].size(), u_dut.busy);
        $fatal(1, "FAIL %s: traffic did not drain", test_name);
      end
    end
    // Let queued deletes and kicks settle
    cycles_wait(64);
    while (u_dut.u_delq.held_valid || u_dut.u_delq.head_valid || u_dut.u_delq.a_valid ||
           u_dut.u_delq.pop_valid || u_dut.victim.valid || u_dut.r_valid || u_dut.c_valid ||
           u_dut.d_valid) begin
      @(posedge clk);
    end
  endtask

  task automatic reset_dut(int hold_cycles);
    bus.rst_n = 1'b0;
    env.reset_state();
    env.drive_idle();
    cycles_wait(hold_cycles);
    @(negedge clk);
    bus.rst_n = 1'b1;
  endtask

  task automatic wait_clear();
    while (!bus.clear_done) @(posedge clk);
    @(negedge clk);
  endtask

  // Every pool key and every extra key is looked up and checked
  task automatic check_all_keys(oid_key_t extra[$]);
    foreach (env.pool[i]) begin
      env.send(i % 2, OID_LOOKUP, env.pool[i], '0);
    end
    foreach (extra[i]) begin
      env.send(i % 2, OID_LOOKUP, extra[i], '0);
    end
    wait_idle();
  endtask

  task automatic finish();
    if (env.errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, env.errors);
    end
    $finish;
  endtask

  // -------------------------------------------------------------------------
  // Tests

  // Contract walk-through and an operation in the first cycle after the clear
  task automatic test_basic();
    oid_key_t a;
    oid_key_t b;
    handle_t h;
    handle_t pending;
    longint clear_cycle;
    longint accept_cycle;
    longint sent_cycle;
    oid_delete_row_t row;
    oid_key_t none[$];

    a = random_key(INSTR_COUNT);
    b = random_key(INSTR_COUNT);
    h = random_handle();

    // Offered from reset on, taken in the first ready cycle
    env.send(PORT_UPD, OID_INSERT, a, '0);
    @(posedge bus.clear_done);
    clear_cycle = cycle;
    while (!bus.req_fire[PORT_UPD]) @(posedge clk);
    accept_cycle = cycle - 1;
    if (accept_cycle != clear_cycle) begin
      env.error($sformatf(
                "first operation taken at cycle %0d, clear done at %0d", accept_cycle, clear_cycle
                ));
    end
    wait_idle();

    env.send(PORT_UPD, OID_INSERT, a, h);
    env.send(PORT_UPD, OID_LOOKUP, a, '0);
    env.send(PORT_PRG, OID_LOOKUP, b, '0);
    env.send(PORT_UPD, OID_SET_HANDLE, a, h);
    env.send(PORT_UPD, OID_LOOKUP, a, '0);
    env.send(PORT_UPD, OID_SET_HANDLE, b, h);
    pending = h;
    pending.slot = pending.slot + 1'b1;
    env.send(PORT_UPD, OID_DELETE, a, pending);
    env.send(PORT_UPD, OID_LOOKUP, a, '0);
    env.send(PORT_UPD, OID_DELETE, a, h);
    env.send(PORT_UPD, OID_LOOKUP, a, '0);
    env.send(PORT_UPD, OID_DELETE, a, h);
    wait_idle();

    // A queued delete is seen by the next lookup of its instrument
    env.send(PORT_PRG, OID_INSERT, b, '0);
    env.send(PORT_PRG, OID_SET_HANDLE, b, h);
    wait_idle();
    row = '0;
    row[2] = '{valid: 1'b1, instrument: b.instrument, order_id: b.order_id, handle: h};
    env.send_delete_row(0, row);
    @(negedge clk);
    env.send(PORT_UPD, OID_LOOKUP, b, '0);
    wait_idle();

    // Latency of one lookup on an idle server
    env.send(PORT_UPD, OID_LOOKUP, b, '0);
    while (!bus.req_fire[PORT_UPD]) @(posedge clk);
    sent_cycle = cycle - 1;
    while (!bus.rsp_fire[PORT_UPD]) @(posedge clk);
    $display("lookup latency: %0d cycles from request to response", cycle - 1 - sent_cycle);
    wait_idle();
    check_all_keys(none);
  endtask

  // Random operations on all four ports with response backpressure
  task automatic test_random(int run_cycles, int keys, int instruments);
    oid_key_t none[$];
    longint start_cycle;
    longint start_accepted;
    env.make_pool(keys, instruments, 0);
    env.p_req[PORT_UPD] = 70;
    env.p_req[PORT_PRG] = 40;
    env.p_del[0] = (OID_ROWS > 8) ? 8 : 1;
    env.p_del[1] = (OID_ROWS > 8) ? 4 : 1;
    env.p_rsp_ready[PORT_UPD] = 70;
    env.p_rsp_ready[PORT_PRG] = 50;
    env.p_gap = 20;
    start_cycle = cycle;
    start_accepted = env.accepted;
    env.random_on = 1'b1;
    cycles_wait(run_cycles);
    env.random_on = 1'b0;
    $display("random: %0d operations and %0d queued deletes in %0d cycles (%.3f per cycle)",
             env.accepted - start_accepted, env.deletes_pushed, cycle - start_cycle,
             real'(env.accepted - start_accepted) / real'(cycle - start_cycle));
    wait_idle();
    env.p_rsp_ready[PORT_UPD] = 100;
    env.p_rsp_ready[PORT_PRG] = 100;
    env.p_gap = 0;
    check_all_keys(none);
    $display("random: %0d keys live at the end", env.model.size());
  endtask

  // Keys that share both rows, from several instruments
  task automatic test_collide();
    oid_key_t d[5];
    oid_key_t base;
    oid_key_t keys[$];
    oid_key_t none[$];
    oid_delete_row_t row;
    handle_t handles[$];

    base = random_key(INSTR_COUNT);
    foreach (d[i]) d[i] = kernel_vector();
    for (int m = 0; m < 32; m++) begin
      oid_key_t key;
      key = base;
      for (int i = 0; i < 5; i++) begin
        if (m[i]) key = key ^ d[i];
      end
      keys.push_back(key);
    end
    env.pool = keys;
    env.pool_state.delete();
    foreach (keys[i]) env.pool_state.push_back(KEY_IDLE);
    env.full_floor = 2 * OID_ENTRIES + OID_STASH;

    // Two inserts racing for the last free entry of the pair
    for (int i = 0; i < 7; i++) env.send(PORT_UPD, OID_INSERT, keys[i], '0);
    wait_idle();
    env.send(PORT_UPD, OID_INSERT, keys[7], '0);
    env.send(PORT_PRG, OID_INSERT, keys[8], '0);
    wait_idle();

    // Kick chain in flight against deletes and lookups of the same rows
    for (int i = 0; i < 9; i++) begin
      handle_t h;
      h = random_handle();
      handles.push_back(h);
      env.send(PORT_UPD, OID_SET_HANDLE, keys[i], h);
    end
    wait_idle();
    env.send(PORT_UPD, OID_INSERT, keys[9], '0);
    for (int i = 0; i < 9; i++) env.send(PORT_PRG, OID_LOOKUP, keys[i], '0);
    env.send(PORT_PRG, OID_DELETE, keys[3], handles[3]);
    env.send(PORT_PRG, OID_DELETE, keys[5], handles[5]);
    wait_idle();
    for (int i = 0; i < 10; i++) env.send(PORT_UPD, OID_LOOKUP, keys[i], '0);
    wait_idle();

    // Fill both rows and the stash, then every further insert is full
    for (int i = 10; i < 24; i++) env.send(i % 2, OID_INSERT, keys[i], '0);
    wait_idle();
    if (env.full_count == 0) begin
      env.error("no OID_FULL with both rows and the stash full");
    end
    $display("collide: %0d of 24 inserts refused as full, %0d keys live", env.full_count,
             env.model.size());
    check_all_keys(none);

    // Queued deletes from both ports and a waiting lookup behind them
    row = '0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      row[s] = '{
          valid: 1'b1,
          instrument: keys[s].instrument,
          order_id: keys[s].order_id,
          handle: env.model.present(keys[s]) ? env.model.handle_of(keys[s]) : '0
      };
    end
    env.send_delete_row(0, row);
    for (int s = 0; s < SLOT_COUNT; s++) begin
      row[s] = '{
          valid: 1'b1,
          instrument: keys[4+s].instrument,
          order_id: keys[4+s].order_id,
          handle: env.model.present(keys[4+s]) ? env.model.handle_of(keys[4+s]) : '0
      };
    end
    env.send_delete_row(1, row);
    cycles_wait(2);
    for (int i = 0; i < 8; i++) env.send(PORT_UPD, OID_LOOKUP, keys[i], '0);
    wait_idle();

    // A delete that meets the key in the victim register ends the chain
    begin
      oid_key_t victim_key;
      int live_before;
      live_before = env.model.size();
      for (int i = 8; i < 24 && env.model.size() < live_before + 2; i++) begin
        if (!env.model.present(keys[i])) begin
          env.send(PORT_UPD, OID_INSERT, keys[i], '0);
          wait_idle();
        end
      end
      for (int i = 24; i < 32; i++) begin
        if (!u_dut.victim.valid) begin
          env.send(PORT_UPD, OID_INSERT, keys[i], '0);
          while (!u_dut.victim.valid && !env.idle()) @(negedge clk);
        end
      end
      if (!u_dut.victim.valid) begin
        env.error("no kick chain to cancel");
      end else begin
        victim_key = u_dut.victim.key;
        env.send(PORT_PRG, OID_DELETE, victim_key, env.model.handle_of(victim_key));
        while (!bus.rsp_fire[PORT_PRG]) @(posedge clk);
        @(negedge clk);
        if (u_dut.victim.valid && u_dut.victim.key == victim_key) begin
          env.error("victim still held after its delete");
        end
      end
      wait_idle();
      check_all_keys(none);
    end

    // Refill, the stash drains back into the rows as space appears
    for (int i = 24; i < 32; i++) env.send(PORT_PRG, OID_INSERT, keys[i], '0);
    wait_idle();
    check_all_keys(none);
    $display("collide: %0d keys live at the end", env.model.size());
  endtask

  // Full size: 65,536 keys, then churn with no full reject
  task automatic test_fill(int churn);
    oid_key_t live[$];
    oid_key_t none[$];
    longint start_cycle;
    env.p_rsp_ready[PORT_UPD] = 100;
    env.p_rsp_ready[PORT_PRG] = 100;
    env.full_floor = -1;
    start_cycle = cycle;
    for (int i = 0; i < SLOT_COUNT * BUCKET_COUNT; i++) begin
      oid_key_t key;
      key = random_key(INSTR_COUNT);
      live.push_back(key);
      env.send(i % 2, OID_INSERT, key, '0);
      if (i % 64 == 63) begin
        while (env.to_send[0].size() + env.to_send[1].size() > 16) @(negedge clk);
      end
    end
    wait_idle();
    $display("fill: %0d keys in %0d cycles, %0d live, %0d in the stash", live.size(),
             cycle - start_cycle, env.model.size(), 8 - u_dut.stash_free_count);
    start_cycle = cycle;
    for (int i = 0; i < churn; i++) begin
      int index;
      oid_key_t key;
      index = $urandom() % live.size();
      env.send(i % 2, OID_DELETE, live[index], '0);
      key = random_key(INSTR_COUNT);
      live[index] = key;
      env.send(i % 2, OID_INSERT, key, '0);
      if (i % 32 == 31) begin
        while (env.to_send[0].size() + env.to_send[1].size() > 16) @(negedge clk);
      end
    end
    wait_idle();
    $display("fill: %0d deletes and inserts in %0d cycles, %0d live", churn, cycle - start_cycle,
             env.model.size());
    for (int i = 0; i < live.size(); i += 7) begin
      env.send(i % 2, OID_LOOKUP, live[i], '0);
      if (i % 448 == 0) begin
        while (env.to_send[0].size() + env.to_send[1].size() > 16) @(negedge clk);
      end
    end
    wait_idle();
  endtask

  // Tiny table filled past capacity, then emptied and refilled
  task automatic test_capacity();
    oid_key_t keys[$];
    oid_key_t none[$];
    int peak;
    env.full_floor = 2 * OID_ENTRIES + OID_STASH;
    insert_random(80, 1'b1, keys);
    wait_idle();
    peak = env.model.size();
    $display("capacity: %0d of %0d entries used, %0d inserts refused", peak,
             2 * OID_ROWS * OID_ENTRIES + OID_STASH, env.full_count);
    if (env.full_count == 0) env.error("no OID_FULL past capacity");
    foreach (keys[i]) env.send(i % 2, OID_LOOKUP, keys[i], '0);
    wait_idle();

    // Delete half of the live keys, the stash moves back and refills
    foreach (keys[i]) begin
      if (i % 2 == 0 && env.model.present(keys[i])) begin
        env.send(PORT_UPD, OID_DELETE, keys[i], env.model.handle_of(keys[i]));
      end
    end
    wait_idle();
    insert_random(40, 1'b1, keys);
    wait_idle();
    foreach (keys[i]) env.send(i % 2, OID_LOOKUP, keys[i], '0);
    wait_idle();
    $display("capacity: %0d keys live after refill, %0d refused in all", env.model.size(),
             env.full_count);
  endtask

  // Expect exactly one ECC event with the given fields
  function automatic void expect_event(bit uncorrectable, instr_t instrument, string what);
    if (env.events.size() != 1) begin
      env.error($sformatf("%s: %0d ECC events, expected 1", what, env.events.size()));
    end else if (env.events[0].uncorrectable != uncorrectable ||
                 env.events[0].ram_id != RAM_OID_ENTRY || !env.events[0].instrument_valid ||
                 env.events[0].instrument != instrument) begin
      env.error($sformatf("%s: wrong ECC event %p", what, env.events[0]));
    end
    env.events.delete();
  endfunction

  // Single flips corrected, double flips in foreground and background work
  task automatic test_ecc();
    oid_key_t keys[$];
    oid_key_t none[$];
    oid_key_t twin;
    oid_key_t victim_key;
    oid_delete_row_t row;
    int way;
    int entry;
    int row_index;

    insert_random(16, 1'b0, keys);
    wait_idle();

    // Corrected: data used, event sent
    void'(locate(keys[0], way, entry, row_index));
    flip_bit(way, entry, row_index, 17);
    env.send(PORT_UPD, OID_LOOKUP, keys[0], '0);
    wait_idle();
    expect_event(1'b0, keys[0].instrument, "single flip");

    // A corrected entry is not rewritten, so we flip the bit back. Otherwise
    // a later read of a key that shares the row reports it again.
    flip_bit(way, entry, row_index, 17);

    // Background uncorrectable: the queued delete rewrites the row invalid
    void'(locate(keys[1], way, entry, row_index));
    flip_bit(way, entry, row_index, 3);
    flip_bit(way, entry, row_index, 40);
    row = '0;
    row[1] = delete_of(keys[1]);
    env.send_delete_row(1, row);
    wait_idle();
    expect_event(1'b1, keys[1].instrument, "double flip, queued delete");
    if (!bus.oid_lost) env.error("oid_lost not set by background loss");
    if (!bus.oid_lost_background) env.error("queued delete loss not taken as background");
    env.send(PORT_UPD, OID_LOOKUP, keys[1], '0);
    wait_idle();
    if (env.events.size() != 0) env.error("row still damaged after the rewrite");

    // Foreground uncorrectable: fault response, and the entry is lost
    void'(locate(keys[4], way, entry, row_index));
    flip_bit(way, entry, row_index, 3);
    flip_bit(way, entry, row_index, 40);
    env.send(PORT_PRG, OID_LOOKUP, keys[4], '0, 1'b1);
    wait_idle();
    expect_event(1'b1, keys[4].instrument, "double flip, lookup");
    env.model.table_.delete(keys[4]);
    env.send(PORT_UPD, OID_LOOKUP, keys[4], '0);
    wait_idle();
    if (env.events.size() != 0) env.error("row still damaged after the lookup");

    // A queued delete of one key loses a damaged neighbour in the same row
    twin = keys[2] ^ kernel_vector();
    env.send(PORT_UPD, OID_INSERT, twin, '0);
    wait_idle();
    void'(locate(keys[2], way, entry, row_index));
    flip_bit(way, entry, row_index, 5);
    flip_bit(way, entry, row_index, 6);
    row = '0;
    row[0] = delete_of(twin);
    env.send_delete_row(0, row);
    wait_idle();
    env.model.table_.delete(keys[2]);
    expect_event(1'b1, twin.instrument, "double flip, neighbour of a queued delete");
    env.send(PORT_UPD, OID_LOOKUP, keys[2], '0);
    wait_idle();

    // A kick step meets a damaged entry: it takes the place, the old key is lost
    begin
      oid_key_t d[3];
      oid_key_t group[$];
      oid_entry_t damaged;
      foreach (d[i]) d[i] = kernel_vector();
      for (int m = 0; m < 8; m++) begin
        oid_key_t key;
        key = keys[3];
        for (int i = 0; i < 3; i++) if (m[i]) key = key ^ d[i];
        if (m != 0) group.push_back(key);
      end
      group.push_back(keys[3] ^ d[0] ^ kernel_vector());
      foreach (group[i]) env.send(PORT_UPD, OID_INSERT, group[i], '0);
      wait_idle();
      env.events.delete();
      victim_key = keys[3] ^ kernel_vector();
      env.send(PORT_UPD, OID_INSERT, victim_key, '0);
      while (!bus.req_fire[PORT_UPD]) @(posedge clk);
      // After the insert has written its row and before the kick step reads
      while (!u_dut.victim.valid) @(posedge clk);
      #0.5;
      way = 0;
      row_index = int'(rows_of(victim_key) [0]);
      entry = -1;
      for (int e = 0; e < OID_ENTRIES; e++) begin
        damaged = stored_entry(way, e, row_index);
        if (entry < 0 && damaged.valid && damaged.key != victim_key) entry = e;
      end
      damaged = stored_entry(way, entry, row_index);
      flip_bit(way, entry, row_index, 9);
      flip_bit(way, entry, row_index, 10);
      wait_idle();
      env.model.table_.delete(damaged.key);
      if (!bus.oid_lost) env.error("kick step loss did not set oid_lost");
      if (env.events.size() == 0 || !env.events[0].uncorrectable) begin
        env.error("kick step did not report the damaged entry");
      end
      env.events.delete();
      group.push_back(victim_key);
      group.push_back(damaged.key);
      check_all_keys(group);
    end
    check_all_keys(keys);
  endtask

  // A damaged entry found by a lookup is rewritten invalid at once, so keys
  // of other instruments on the same rows keep working
  task automatic test_ecc_contain();
    oid_key_t keys[$];
    oid_key_t damaged;
    oid_key_t neighbour;
    oid_key_t newcomer;
    oid_key_t d;
    int way;
    int entry;
    int row_index;

    insert_random(16, 1'b0, keys);
    damaged = keys[0];
    do d = kernel_vector(); while (d.instrument == '0);
    neighbour = damaged ^ d;
    do d = kernel_vector(); while (d.instrument == '0 || (damaged ^ d) == neighbour);
    newcomer = damaged ^ d;
    env.send(PORT_UPD, OID_INSERT, neighbour, '0);
    wait_idle();

    void'(locate(damaged, way, entry, row_index));
    flip_bit(way, entry, row_index, 4);
    flip_bit(way, entry, row_index, 33);
    env.send(PORT_UPD, OID_LOOKUP, damaged, '0, 1'b1);
    wait_idle();
    expect_event(1'b1, damaged.instrument, "damaged entry, lookup");
    if (!bus.oid_lost) env.error("oid_lost not set by a foreground loss");
    if (bus.oid_lost_background) env.error("foreground loss taken as background");
    if (errlog_read_data != 32'd1) begin
      env.error($sformatf("foreground loss: %0d error log entries, expected 1", errlog_read_data));
    end
    if (stored_entry(way, entry, row_index).valid) env.error("damaged entry not rewritten invalid");
    env.model.table_.delete(damaged);

    // Same rows, other instruments
    env.send(PORT_UPD, OID_LOOKUP, neighbour, '0);
    env.send(PORT_PRG, OID_INSERT, newcomer, '0);
    wait_idle();
    env.send(PORT_UPD, OID_LOOKUP, newcomer, '0);
    env.send(PORT_PRG, OID_SET_HANDLE, neighbour, random_handle());
    env.send(PORT_UPD, OID_LOOKUP, damaged, '0);
    wait_idle();
    if (env.events.size() != 0) env.error("rows still damaged after the lookup");
    keys.push_back(neighbour);
    keys.push_back(newcomer);
    check_all_keys(keys);
    if (env.events.size() != 0) env.error("ECC events after the rewrite");

    // A handle move of compaction sends no record, so its loss is background
    damaged = keys[1];
    void'(locate(damaged, way, entry, row_index));
    flip_bit(way, entry, row_index, 7);
    flip_bit(way, entry, row_index, 21);
    env.send(PORT_PRG, OID_SET_HANDLE, damaged, random_handle(), 1'b1);
    wait_idle();
    expect_event(1'b1, damaged.instrument, "damaged entry, handle move");
    if (!bus.oid_lost_background) env.error("handle move loss not taken as background");
    if (errlog_read_data != 32'd3) begin
      env.error($sformatf("background loss: %0d error log entries, expected 3", errlog_read_data));
    end
    env.model.table_.delete(damaged);
    keys.delete(1);
    check_all_keys(keys);
  endtask

  // Error log of the register map, fed by the server's events and the rising
  // edge of its background loss as in the configuration block
  logic errlog_overflow;
  logic lost_seen;
  logic [AXIL_DATA_W-1:0] errlog_read_data;

  always @(posedge clk) lost_seen <= bus.oid_lost_background;

  ldw_cfg_errlog #(
      .ECC_PORTS(1)
  ) u_errlog (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .ecc_valid    (ecc.valid),
      .ecc_event    (ecc.ecc),
      .sequence_gap (1'b0),
      .gap_sequence ('0),
      .framing_error(1'b0),
      .loss_event   (bus.oid_lost_background && !lost_seen),
      .overflow     (errlog_overflow),
      .write_enable (1'b0),
      .write_address('0),
      .write_hit    (),
      .write_error  (),
      .read_address (16'h0040),
      .read_hit     (),
      .read_data    (errlog_read_data)
  );

  int overflow_cycles;

  always @(posedge clk) begin
    if (!bus.rst_n) overflow_cycles <= 0;
    else if (errlog_overflow) overflow_cycles <= overflow_cycles + 1;
  end

  // Cycles in which a waiting operation was held for event buffer room
  int held_cycles;

  always @(posedge clk) begin
    if (bus.clear_done && !u_dut.u_issue.event_room && (u_dut.upd_head_valid || u_dut.prg_head_valid)) begin
      held_cycles++;
    end
  end

  // Rows of the keys, none shared with another picked key in either way
  function automatic bit rows_apart(oid_key_t key, oid_key_t picked[$]);
    foreach (picked[i]) begin
      for (int w = 0; w < OID_WAYS; w++) begin
        if (rows_of(key) [w] == rows_of(picked[i]) [w]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Damages every word of a key's rows, single flips on odd entries. Keys
  // in the uncorrectable words leave the model.
  task automatic damage_rows(oid_key_t key, int ways, int entries, output int uncorrectable,
                             output int corrected);
    oid_rows_t rows;
    rows = rows_of(key);
    uncorrectable = 0;
    corrected = 0;
    for (int w = 0; w < ways; w++) begin
      for (int e = 0; e < entries; e++) begin
        flip_bit(w, e, int'(rows[w]), 7);
        if (e % 2 == 0) begin
          oid_entry_t stored;
          stored = stored_entry(w, e, int'(rows[w]));
          if (stored.valid) env.model.table_.delete(stored.key);
          flip_bit(w, e, int'(rows[w]), 21);
          uncorrectable++;
        end else begin
          corrected++;
        end
      end
    end
  endtask

  // Bursts of damaged reads back to back on both ports. Every damaged word
  // is one event and one count, and the log overflows only past its 16
  // entries.
  task automatic test_ecc_burst();
    oid_key_t keys[$];
    oid_key_t picked[$];
    int expected_errors;
    int seen_errors;
    int burst_sizes[3];
    int start;

    insert_random(48, 1'b1, keys);
    wait_idle();
    foreach (keys[i]) begin
      if (picked.size() < 11 && rows_apart(keys[i], picked)) picked.push_back(keys[i]);
    end
    if (picked.size() < 11) $fatal(1, "FAIL %s: not enough keys on separate rows", test_name);

    // One key, then two, every word of their rows damaged, then eight keys
    // with their way-0 rows damaged
    burst_sizes = '{1, 2, 8};
    start = 0;
    seen_errors = 0;
    expected_errors = 0;
    held_cycles = 0;
    for (int b = 0; b < 3; b++) begin
      for (int k = start; k < start + burst_sizes[b]; k++) begin
        int uncorrectable;
        int corrected;
        if (b < 2) damage_rows(picked[k], OID_WAYS, OID_ENTRIES, uncorrectable, corrected);
        else damage_rows(picked[k], 1, OID_ENTRIES, uncorrectable, corrected);
        expected_errors += uncorrectable + corrected;
      end
      for (int k = start; k < start + burst_sizes[b]; k++) begin
        env.send(k % 2, OID_LOOKUP, picked[k], '0, 1'b1);
      end
      wait_idle();
      foreach (env.events[i]) begin
        if (env.events[i].ram_id != RAM_OID_ENTRY) env.error("event from another RAM");
      end
      seen_errors += env.events.size();
      env.events.delete();
      if (seen_errors != expected_errors) begin
        env.error($sformatf(
                  "burst %0d: %0d events, %0d damaged words", b, seen_errors, expected_errors));
      end

      // A lookup's loss is reported by its fault, so it adds no log entry
      if (b == 0) begin
        if (errlog_read_data != AXIL_DATA_W'(expected_errors)) begin
          env.error($sformatf(
                    "error log holds %0d entries, expected %0d", errlog_read_data, expected_errors
                    ));
        end
        if (overflow_cycles != 0) env.error("error log overflow below 16 entries");
      end else begin
        if (errlog_read_data != 32'd16) env.error("error log not full after a burst");
        if (overflow_cycles == 0) env.error("no error log overflow past 16 entries");
      end
      start += burst_sizes[b];
    end
    $display(
        "ecc_burst: %0d events for %0d damaged words, log overflow for %0d cycles, %0d cycles held",
        seen_errors, expected_errors, overflow_cycles, held_cycles);
    if (held_cycles == 0) env.error("no operation was held for event buffer room");
    check_all_keys(keys);
  endtask

  // Delete-queue scoreboard, on with +watch or in the queue tests. Rows must
  // leave stage A in the order the ports took them, numbered by that order,
  // and an instrument must read as queued exactly while one of its rows is
  // between the port and stage A.
  localparam int QUEUE_SEQ_W = $clog2(OID_DELETE_ROWS) + 1;

  bit queue_watch;
  oid_delete_row_t taken_rows[$];
  longint taken_count;
  longint drained_count;
  int outstanding[INSTR_COUNT];
  int watch_errors;
  longint first_take;
  longint last_take;
  int hold_length;
  int longest_hold;
  int hold_turns;
  int full_cycles;
  int held_drains;
  logic last_owner;

  function automatic logic [INSTR_COUNT-1:0] row_instruments(oid_delete_row_t row);
    logic [INSTR_COUNT-1:0] found;
    found = '0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (row[s].valid && 32'(row[s].instrument) < INSTR_COUNT) found[row[s].instrument] = 1'b1;
    end
    return found;
  endfunction

  function automatic void watch_error(string text);
    watch_errors++;
    env.error($sformatf("cycle %0d: %s", cycle, text));
  endfunction

  function automatic void watch_clear();
    taken_rows.delete();
    taken_count   = 0;
    drained_count = 0;
    foreach (outstanding[i]) outstanding[i] = 0;
    first_take  = -1;
    last_take   = -1;
    hold_length = 0;
  endfunction

  always @(posedge clk) begin
    if (!bus.rst_n) begin
      watch_clear();
    end else if (queue_watch && bus.clear_done) begin
      logic take;
      oid_delete_row_t taken;
      logic [INSTR_COUNT-1:0] held_set;
      logic [INSTR_COUNT-1:0] drained_set;

      // Markers against the rows on the way
      for (int i = 0; i < INSTR_COUNT; i++) begin
        if (u_dut.u_delq.queued[i] != (outstanding[i] != 0)) begin
          watch_error($sformatf(
                      "instrument %0d queued %0b with %0d rows on the way",
                      i,
                      u_dut.u_delq.queued[i],
                      outstanding[i]
                      ));
        end
      end

      // Held port row, full queue and owner turns
      if (row_held) begin
        full_cycles++;
        if (hold_length > 0 && u_dut.u_delq.owner_prg != last_owner) hold_turns++;
        hold_length++;
        if (hold_length > longest_hold) longest_hold = hold_length;
      end else begin
        hold_length = 0;
      end
      last_owner  = u_dut.u_delq.owner_prg;

      // Row drained from stage A
      drained_set = '0;
      if (u_dut.u_delq.a_new) begin
        if (taken_rows.size() == 0) begin
          watch_error("row drained that no port gave");
        end else begin
          oid_delete_row_t expected;
          expected = taken_rows.pop_front();
          if (u_dut.u_delq.a_seq != QUEUE_SEQ_W'(drained_count)) begin
            watch_error(
                $sformatf(
                "row %0d drained with sequence number %0d", drained_count, u_dut.u_delq.a_seq));
          end
          for (int s = 0; s < SLOT_COUNT; s++) begin
            if (!u_dut.u_delq.a_uncorrectable[s] && u_dut.u_delq.a_delete[s] != expected[s]) begin
              watch_error($sformatf(
                          "row %0d slot %0d drained as %p, taken as %p",
                          drained_count,
                          s,
                          u_dut.u_delq.a_delete[s],
                          expected[s]
                          ));
            end
          end
          drained_set = row_instruments(expected);
          drained_count++;
        end
      end

      // Previous row of an instrument drains while its next row is held at
      // a port or already taken
      held_set = row_held ? row_instruments(held_port_row) : '0;
      for (int i = 0; i < INSTR_COUNT; i++) begin
        if (outstanding[i] > 1) held_set[i] = 1'b1;
      end
      if ((held_set & drained_set) != '0) held_drains++;

      // Row taken at a port
      take = 1'b0;
      if (walk_del.valid && walk_del.ready) begin
        take  = 1'b1;
        taken = walk_del.row;
      end
      if (prg_del.valid && prg_del.ready) begin
        if (take) watch_error("rows taken from both ports in one cycle");
        take  = 1'b1;
        taken = prg_del.row;
      end
      if (take) begin
        taken_rows.push_back(taken);
        taken_count++;
        if (first_take < 0) first_take = cycle;
        last_take = cycle;
      end

      for (int i = 0; i < INSTR_COUNT; i++) begin
        if (drained_set[i]) outstanding[i]--;
        if (take && row_instruments(taken) [i]) outstanding[i]++;
      end
    end
  end

  // Queued rows damaged in the delete queue RAM: a corrected delete still
  // runs, a lost one leaves its key and never holds its instrument busy
  localparam int DELETE_W = $bits(oid_delete_t);
  localparam int DELETE_CODE_W = DELETE_W + ldw_secded_check_bits(DELETE_W);
  localparam int QUEUE_BANK_ROWS = OID_DELETE_ROWS / 2;

  function automatic logic [SLOT_COUNT*DELETE_CODE_W-1:0] queue_word(int bank, int row);
    if (bank == 0) begin
      return u_dut.u_delq.u_queue.g_bank[0].u_ram.backdoor_read(row);
    end
    return u_dut.u_delq.u_queue.g_bank[1].u_ram.backdoor_read(row);
  endfunction

  task automatic queue_flip(int bank, int row, int bit_index);
    if (bank == 0) begin
      u_dut.u_delq.u_queue.g_bank[0].u_ram.flip_bit(row, bit_index);
    end else begin
      u_dut.u_delq.u_queue.g_bank[1].u_ram.flip_bit(row, bit_index);
    end
  endtask

  function automatic bit find_queued(oid_delete_t target, int slot, output int bank,
                                     output int row);
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < QUEUE_BANK_ROWS; r++) begin
        if (queue_word(b, r) [slot*DELETE_CODE_W+:DELETE_W] == target) begin
          bank = b;
          row  = r;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // The simulator ignores the scope of $assertoff and turns every assertion
  // off, so we keep them off only while a damaged word is in the queue
  int damaged_drains;

  always @(posedge clk) begin
    if (u_dut.u_delq.a_new &&
        (u_dut.u_delq.a_corrected != '0 || u_dut.u_delq.a_uncorrectable != '0)) begin
      damaged_drains++;
    end
  end

  task automatic checks_on_after_drain(int count);
    while (damaged_drains < count && (u_dut.u_delq.pop_valid || u_dut.u_delq.a_valid ||
                                      !env.idle())) begin
      @(negedge clk);
    end
    $asserton(0, u_dut.u_delq.u_queue);
  endtask

  task automatic test_queue_ecc();
    oid_key_t keys[$];
    oid_delete_row_t rows[$];
    oid_key_t none[$];
    int bank;
    int row_index;
    int corrected_events;
    int lost_events;
    insert_random(48, 1'b1, keys);
    wait_idle();

    for (int r = 0; r < 12; r++) begin
      rows.push_back(delete_row(keys, r * SLOT_COUNT));
      env.send_delete_row(0, rows[r]);
    end
    while (env.del_to_send[0].size() != 0 || env.del_offering[0]) @(negedge clk);

    // The FIFO checker compares data bit for bit
    damaged_drains = 0;
    $assertoff(0, u_dut.u_delq.u_queue);
    if (!find_queued(rows[11][0], 0, bank, row_index)) begin
      env.error("last queued row not found in the queue RAM");
    end else begin
      queue_flip(bank, row_index, 2);
      queue_flip(bank, row_index, 30);
      env.model.table_[{rows[11][0].instrument, rows[11][0].order_id}] = rows[11][0].handle;
    end
    if (!find_queued(rows[10][1], 1, bank, row_index)) begin
      env.error("row before the last not found in the queue RAM");
    end else begin
      queue_flip(bank, row_index, DELETE_CODE_W + 7);
    end

    // The instrument of the lost delete must not stay busy
    env.send(PORT_UPD, OID_LOOKUP, {rows[11][0].instrument, rows[11][0].order_id}, '0);
    checks_on_after_drain(2);
    wait_idle();

    corrected_events = 0;
    lost_events = 0;
    foreach (env.events[i]) begin
      if (env.events[i].ram_id == RAM_OID_DELETE && env.events[i].uncorrectable &&
          !env.events[i].instrument_valid) begin
        lost_events++;
      end
      if (env.events[i].ram_id == RAM_OID_DELETE && !env.events[i].uncorrectable &&
          env.events[i].instrument_valid && env.events[i].instrument == rows[10][1].instrument) begin
        corrected_events++;
      end
    end
    if (lost_events != 1 || corrected_events != 1 || env.events.size() != 2) begin
      env.error($sformatf(
                "queue ECC events: %0d lost, %0d corrected, %0d in all",
                lost_events,
                corrected_events,
                env.events.size()
                ));
    end
    if (!bus.oid_lost) env.error("oid_lost not set by a lost queued delete");
    env.events.delete();
    check_all_keys(keys);
  endtask

  // A run of damaged queue rows behind live deletes. The empty rows drain one
  // per cycle with four damaged deletes each, so the queue holds its pops
  // while the events go out, and every damaged delete is one event.
  task automatic test_queue_burst();
    oid_key_t keys[$];
    oid_delete_row_t filler[$];
    int bank;
    int row_index;
    int flipped;
    int damaged_rows;
    int queue_events;
    int held;

    insert_random(64, 1'b1, keys);
    wait_idle();

    for (int r = 0; r < 16; r++) env.send_delete_row(0, delete_row(keys, r * SLOT_COUNT));
    for (int r = 0; r < 16; r++) begin
      oid_delete_row_t row;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        row[s] = '0;
        row[s].order_id = {32'hfeed_0000, 16'(r), 16'(s)};
      end
      filler.push_back(row);
      env.send_delete_row(0, row);
    end
    while (env.del_to_send[0].size() != 0 || env.del_offering[0] ||
           env.del_to_send[1].size() != 0 || env.del_offering[1]) begin
      @(negedge clk);
    end

    flipped = 0;
    damaged_rows = 0;
    damaged_drains = 0;
    $assertoff(0, u_dut.u_delq.u_queue);
    foreach (filler[r]) begin
      bit row_damaged = 1'b0;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (find_queued(filler[r][s], s, bank, row_index)) begin
          queue_flip(bank, row_index, s * DELETE_CODE_W + 11);
          flipped++;
          row_damaged = 1'b1;
        end
      end
      if (row_damaged) damaged_rows++;
    end
    if (flipped != 64) env.error($sformatf("only %0d damaged deletes still queued", flipped));

    held = 0;
    while (u_dut.u_delq.held_valid || u_dut.u_delq.pop_valid || u_dut.u_delq.a_valid ||
           u_dut.u_delq.head_valid) begin
      @(posedge clk);
      if (u_dut.u_delq.pop_valid && !u_dut.delq_event_room) held++;
    end
    checks_on_after_drain(damaged_rows);
    wait_idle();

    queue_events = 0;
    foreach (env.events[i]) begin
      if (env.events[i].ram_id == RAM_OID_DELETE && !env.events[i].uncorrectable) queue_events++;
    end
    $display("queue_burst: %0d events for %0d damaged deletes, pops held %0d cycles", queue_events,
             flipped, held);
    if (queue_events != flipped || env.events.size() != flipped) begin
      env.error($sformatf(
                "%0d queue events and %0d in all for %0d damaged deletes",
                queue_events,
                env.events.size(),
                flipped
                ));
    end
    if (held == 0) env.error("no pop was held for event buffer room");
    env.events.delete();
    check_all_keys(keys);
  endtask

  // Reset in the middle of traffic, then the table is empty
  task automatic test_reset();
    oid_key_t old_keys[$];
    env.make_pool(200, INSTR_COUNT, 0);
    env.p_req[PORT_UPD] = 80;
    env.p_req[PORT_PRG] = 50;
    env.p_del[0] = 10;
    env.p_del[1] = 5;
    env.p_rsp_ready[PORT_UPD] = 60;
    env.p_rsp_ready[PORT_PRG] = 60;
    env.random_on = 1'b1;
    cycles_wait(3000);
    old_keys = env.pool;
    reset_dut(3);
    env.send(PORT_UPD, OID_LOOKUP, old_keys[0], '0);
    wait_clear();
    env.p_rsp_ready[PORT_UPD] = 100;
    env.p_rsp_ready[PORT_PRG] = 100;
    check_all_keys(old_keys);
    env.make_pool(200, INSTR_COUNT, 0);
    env.p_rsp_ready[PORT_UPD] = 60;
    env.p_rsp_ready[PORT_PRG] = 60;
    env.random_on = 1'b1;
    cycles_wait(3000);
    env.random_on = 1'b0;
    wait_idle();
    env.p_rsp_ready[PORT_UPD] = 100;
    env.p_rsp_ready[PORT_PRG] = 100;
    check_all_keys(old_keys);
  endtask

  // Accepted operations per cycle, both ports streaming, no backpressure
  task automatic test_rate();
    oid_key_t keys[$];
    longint start_cycle;
    longint start_accepted;
    for (int i = 0; i < 3 * OID_ROWS; i++) keys.push_back(random_key(INSTR_COUNT));
    foreach (keys[i]) env.send(i % 2, OID_INSERT, keys[i], '0);
    wait_idle();

    // Lookups alternate instruments so none waits for its own count
    start_cycle = cycle;
    start_accepted = env.accepted;
    for (int i = 0; i < 2000; i++) begin
      oid_key_t key;
      key = keys[i%keys.size()];
      key.instrument = instr_t'(i % INSTR_COUNT);
      env.send(i % 2, OID_LOOKUP, key, '0);
    end
    wait_idle();
    $display("rate: lookups %.3f per cycle",
             real'(env.accepted - start_accepted) / real'(cycle - start_cycle - 64));

    start_cycle = cycle;
    start_accepted = env.accepted;
    for (int i = 0; i < 2000; i++) begin
      env.send(i % 2, OID_SET_HANDLE, keys[i%keys.size()], random_handle());
    end
    wait_idle();
    $display("rate: handle writes %.3f per cycle",
             real'(env.accepted - start_accepted) / real'(cycle - start_cycle - 64));
  endtask

  // Rows of four deletes of keys taken in turn from keys[first] on
  function automatic oid_delete_row_t cycle_row(oid_key_t keys[$], int first);
    oid_delete_row_t row;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      oid_key_t key;
      key = keys[(first+s)%keys.size()];
      row[s] = '{
          valid: 1'b1,
          instrument: key.instrument,
          order_id: key.order_id,
          handle: env.model.present(key) ? env.model.handle_of(key) : '0
      };
    end
    return row;
  endfunction

  function automatic void watch_report(string what);
    $display(
        "%s: %0d rows taken, %0d drained, longest hold %0d cycles, %0d full cycles, %0d turns in a hold, %0d drains behind a held row",
        what, taken_count, drained_count, longest_hold, full_cycles, hold_turns, held_drains);
    if (drained_count != taken_count) begin
      env.error($sformatf("%0d rows taken, %0d drained", taken_count, drained_count));
    end
  endfunction

  // Both delete ports stream rows into a full queue while both operation
  // ports keep the pipeline busy with handle writes on other instruments, so
  // a row waits at its port for many cycles and the turn moves meanwhile
  task automatic test_queue_hold();
    oid_key_t deleted[$];
    oid_key_t other[$];
    oid_key_t none[$];
    int rows_per_port;

    for (int i = 0; i < 48; i++) begin
      oid_key_t key;
      key = random_key(INSTR_COUNT / 2);
      deleted.push_back(key);
      env.send(i % 2, OID_INSERT, key, '0);
      key = random_key(INSTR_COUNT / 2);
      key.instrument = instr_t'(INSTR_COUNT / 2 + key.instrument);
      other.push_back(key);
      env.send(i % 2, OID_INSERT, key, '0);
    end
    wait_idle();

    rows_per_port = OID_DELETE_ROWS + 64;
    for (int r = 0; r < rows_per_port; r++) begin
      env.send_delete_row(0, cycle_row(deleted, 8 * r));
      env.send_delete_row(1, cycle_row(deleted, 8 * r + 4));
    end
    for (int i = 0; i < 3000; i++) begin
      env.send(i % 2, OID_SET_HANDLE, other[i%other.size()], random_handle());
    end
    wait_idle();
    watch_report("queue_hold");
    if (longest_hold < 8)
      env.error($sformatf("longest hold %0d cycles, expected 8 or more", longest_hold));
    if (hold_turns == 0) env.error("the turn never moved while a row was held");
    foreach (other[i]) none.push_back(other[i]);
    check_all_keys(deleted);
    check_all_keys(none);
  endtask

  // Two rows of one instrument a few cycles apart, so the first drains while
  // the second waits at its port or has just been taken. A lookup sent right
  // after the second row must not find its key.
  task automatic test_queue_marker();
    oid_key_t keys[$];
    oid_key_t filler[$];
    oid_delete_row_t row;
    instr_t instrument;

    instrument = instr_t'(1);
    for (int i = 0; i < 32; i++) begin
      oid_key_t key;
      key = random_key(INSTR_COUNT);
      key.instrument = instrument;
      keys.push_back(key);
      env.send(PORT_UPD, OID_INSERT, key, '0);
      key.instrument = instr_t'(2);
      filler.push_back(key);
      env.send(PORT_PRG, OID_INSERT, key, '0);
    end
    wait_idle();

    for (int gap = 0; gap < 8; gap++) begin
      row = '0;
      row[0] = delete_of(keys[2*gap]);
      env.send_delete_row(gap % 2, row);
      for (int f = 0; f < gap; f++) begin
        row = '0;
        row[f%SLOT_COUNT] = delete_of(filler[(4*gap+f)%filler.size()]);
        env.send_delete_row(gap % 2, row);
      end
      row = '0;
      row[3] = delete_of(keys[2*gap+1]);
      env.send_delete_row(gap % 2, row);
      while (env.del_to_send[gap%2].size() != 0 || env.del_offering[gap%2]) @(negedge clk);
      env.send(PORT_UPD, OID_LOOKUP, keys[2*gap+1], '0);
      env.send(PORT_PRG, OID_LOOKUP, keys[2*gap], '0);
      wait_idle();
    end
    watch_report("queue_marker");
    if (held_drains == 0)
      env.error("no row drained while the next row of its instrument was on the way");
    check_all_keys(keys);
  endtask

  // Reset while a row waits at a port in front of a full queue. After
  // the clear no instrument is queued and new rows number from zero.
  task automatic test_queue_reset();
    oid_key_t keys[$];
    oid_key_t none[$];

    insert_random(32, 1'b1, keys);
    wait_idle();
    for (int r = 0; r < OID_DELETE_ROWS + 64; r++) begin
      env.send_delete_row(0, cycle_row(keys, 8 * r));
      env.send_delete_row(1, cycle_row(keys, 8 * r + 4));
    end
    while (!row_held) @(negedge clk);
    cycles_wait(5);
    if (!row_held) env.error("no row held at reset");
    reset_dut(3);

    if (u_dut.u_delq.queued != '0) env.error("instruments still queued after reset");

    // A row offered during the clear waits for it
    env.send_delete_row(0, cycle_row(keys, 0));
    wait_clear();
    wait_idle();
    check_all_keys(keys);

    insert_random(32, 1'b1, keys);
    wait_idle();
    for (int r = 0; r < 64; r++) env.send_delete_row(r % 2, cycle_row(keys, 4 * r));
    wait_idle();
    watch_report("queue_reset");
    check_all_keys(keys);
  endtask

  // Rows into a queue that never fills are taken one per cycle, from one
  // port and from both
  task automatic test_queue_rate();
    oid_key_t keys [$];
    longint   span;

    insert_random(32, 1'b1, keys);
    wait_idle();
    for (int pass = 0; pass < 2; pass++) begin
      oid_delete_row_t row;
      first_take = -1;
      for (int r = 0; r < 200; r++) begin
        row = '0;
        row[r%SLOT_COUNT] = delete_of(keys[r%keys.size()]);
        env.send_delete_row(pass == 0 ? 0 : r % 2, row);
      end
      wait_idle();
      span = last_take - first_take + 1;
      $display("queue_rate: %s, 200 rows taken in %0d cycles",
               pass == 0 ? "walk alone" : "both ports", span);
      if (span != 200) env.error($sformatf("200 rows took %0d cycles", span));
    end
    watch_report("queue_rate");
  endtask

  // A single flip in the first queued word that goes to a RAM bank. Rows
  // that find the banks empty skip them, so this word is stored at bank 0,
  // row 0, and its event must give address 0.
  task automatic test_queue_address();
    oid_key_t keys[$];
    oid_delete_row_t rows[$];
    oid_delete_t flipped;
    bit found;

    insert_random(64, 1'b1, keys);
    wait_idle();
    for (int r = 0; r < 16; r++) begin
      rows.push_back(delete_row(keys, r * SLOT_COUNT));
      env.send_delete_row(0, rows[r]);
    end
    while (u_dut.u_delq.u_queue.write_pointer == '0) @(negedge clk);
    if (u_dut.u_delq.u_queue.read_pointer != '0) begin
      env.error("first banked word fetched before it could be damaged");
    end
    flipped = queue_word(0, 0) [0+:DELETE_W];
    found   = 1'b0;
    foreach (rows[r]) begin
      if (rows[r][0] == flipped) begin
        found = 1'b1;
        $display("queue_address: row %0d of 16 is the first in a bank", r);
      end
    end
    if (!found) env.error("the word at bank 0, row 0 is none of the rows sent");
    damaged_drains = 0;
    $assertoff(0, u_dut.u_delq.u_queue);
    queue_flip(0, 0, 9);
    checks_on_after_drain(1);
    wait_idle();

    foreach (env.events[i]) begin
      $display("queue_address: event RAM %0d address %0d uncorrectable %0b", env.events[i].ram_id,
               env.events[i].address, env.events[i].uncorrectable);
    end
    if (env.events.size() != 1) begin
      env.error($sformatf("%0d ECC events, expected 1", env.events.size()));
    end else if (env.events[0].ram_id != RAM_OID_DELETE || env.events[0].uncorrectable ||
                 env.events[0].instrument != flipped.instrument) begin
      env.error($sformatf("wrong ECC event %p", env.events[0]));
    end else if (env.events[0].address != '0) begin
      env.error($sformatf(
                "damaged word at bank 0, row 0 logged at address %0d", env.events[0].address));
    end
    env.events.delete();
    check_all_keys(keys);
  endtask

  // Rows sent one at a time into an empty queue skip the banks, so the bank
  // pointers fall behind the row count. A word damaged in bank 1 above row 0
  // must then be logged at 2 * row + 1, not at its sequence number.
  task automatic test_queue_address_skip();
    oid_key_t keys[$];
    oid_delete_row_t single[$];
    oid_delete_row_t burst[$];
    oid_delete_t flipped;
    int bank;
    int row_index;
    int target;
    int target_row;
    int expected_address;

    insert_random(128, 1'b1, keys);
    wait_idle();

    // Lone rows
    for (int r = 0; r < 4; r++) begin
      single.push_back(delete_row(keys, r * SLOT_COUNT));
      env.send_delete_row(0, single[r]);
      wait_idle();
    end
    foreach (single[r]) begin
      if (find_queued(single[r][0], 0, bank, row_index)) begin
        env.error($sformatf("lone row %0d was written to bank %0d, row %0d", r, bank, row_index));
      end
    end

    // Burst that backs up into the banks
    for (int r = 0; r < 24; r++) begin
      burst.push_back(delete_row(keys, (single.size() + r) * SLOT_COUNT));
      env.send_delete_row(0, burst[r]);
    end
    while (env.del_to_send[0].size() != 0 || env.del_offering[0]) @(negedge clk);

    // Damage the latest burst row in bank 1 above row 0, which has not been
    // fetched yet. If it had been, no event would come and the test fails.
    target = -1;
    target_row = 0;
    for (int r = burst.size() - 1; r >= 0 && target < 0; r--) begin
      if (find_queued(burst[r][0], 0, bank, row_index) && bank == 1 && row_index > 0) begin
        target = r;
        target_row = row_index;
      end
    end

    if (target < 0) begin
      env.error("no burst row found in bank 1 above row 0");
      expected_address = -1;
    end else begin
      flipped = burst[target][0];
      expected_address = 2 * target_row + 1;
      $display("queue_address_skip: burst row %0d (row %0d since reset) damaged at bank 1, row %0d",
               target, single.size() + target, target_row);
      damaged_drains = 0;
      $assertoff(0, u_dut.u_delq.u_queue);
      queue_flip(1, target_row, 9);
      checks_on_after_drain(1);
    end
    wait_idle();

    foreach (env.events[i]) begin
      $display("queue_address_skip: event RAM %0d address %0d uncorrectable %0b",
               env.events[i].ram_id, env.events[i].address, env.events[i].uncorrectable);
    end
    if (env.events.size() != 1) begin
      env.error($sformatf("%0d ECC events, expected 1", env.events.size()));
    end else if (env.events[0].ram_id != RAM_OID_DELETE || env.events[0].uncorrectable ||
                 env.events[0].instrument != flipped.instrument) begin
      env.error($sformatf("wrong ECC event %p", env.events[0]));
    end else if (32'(env.events[0].address) != expected_address) begin
      env.error($sformatf(
                "damaged word at bank 1, row %0d logged at address %0d, expected %0d",
                target_row,
                env.events[0].address,
                expected_address
                ));
    end
    env.events.delete();
    check_all_keys(keys);
  endtask

  // A corrected entry is left as it is, so every read reports it again
  task automatic test_ecc_repeat();
    oid_key_t keys[$];
    logic [CODE_W-1:0] damaged;
    int way;
    int entry;
    int row_index;

    insert_random(16, 1'b0, keys);
    wait_idle();

    void'(locate(keys[0], way, entry, row_index));
    flip_bit(way, entry, row_index, 17);
    damaged = read_codeword(way, entry, row_index);
    for (int n = 0; n < 3; n++) begin
      env.send(n % 2, OID_LOOKUP, keys[0], '0);
      wait_idle();
      expect_event(1'b0, keys[0].instrument, $sformatf("read %0d of a corrected entry", n + 1));
      if (read_codeword(way, entry, row_index) != damaged) begin
        env.error($sformatf("corrected entry written back after read %0d", n + 1));
      end
    end

    // Clean again
    flip_bit(way, entry, row_index, 17);
    env.send(PORT_UPD, OID_LOOKUP, keys[0], '0);
    wait_idle();
    if (env.events.size() != 0) env.error("ECC event after the flip was undone");
    check_all_keys(keys);
  endtask

  // Events of the delete queue, each checked against the word that was damaged
  function automatic void expect_queue_events(string what, int addresses[$], oid_delete_t words[$]);
    foreach (env.events[i]) begin
      $display("%s: event RAM %0d address %0d uncorrectable %0b instrument %0d", what,
               env.events[i].ram_id, env.events[i].address, env.events[i].uncorrectable,
               env.events[i].instrument);
    end
    if (env.events.size() != addresses.size()) begin
      env.error($sformatf(
                "%s: %0d ECC events, expected %0d", what, env.events.size(), addresses.size()));
    end else begin
      foreach (addresses[i]) begin
        if (env.events[i].ram_id != RAM_OID_DELETE || env.events[i].uncorrectable ||
            !env.events[i].instrument_valid || env.events[i].instrument != words[i].instrument) begin
          env.error($sformatf("%s: wrong ECC event %p", what, env.events[i]));
        end else if (32'(env.events[i].address) != addresses[i]) begin
          env.error($sformatf(
                    "%s: word at bank %0d, row %0d logged at address %0d, expected %0d",
                    what,
                    addresses[i] % 2,
                    addresses[i] / 2,
                    env.events[i].address,
                    addresses[i]
                    ));
        end
      end
    end
    env.events.delete();
  endfunction

  // Words on both sides of the pointer wrap. We wait until entry 0 has been
  // written again while the last entry is still in its bank, then damage
  // both (bank 1, last row and bank 0, row 0).
  task automatic test_queue_address_wrap();
    oid_key_t keys[$];
    oid_delete_t words[$];
    int addresses[$];
    bit wrapped;

    insert_random(32, 1'b1, keys);
    wait_idle();
    for (int r = 0; r < OID_DELETE_ROWS + 64; r++) env.send_delete_row(0, cycle_row(keys, 4 * r));

    wrapped = 1'b0;
    while (!wrapped) begin
      @(negedge clk);
      wrapped = u_dut.u_delq.u_queue.stored_count != '0 &&
          u_dut.u_delq.u_queue.write_pointer != '0 &&
          u_dut.u_delq.u_queue.read_pointer >= u_dut.u_delq.u_queue.write_pointer;
    end
    $display("queue_address_wrap: write pointer %0d, read pointer %0d",
             u_dut.u_delq.u_queue.write_pointer, u_dut.u_delq.u_queue.read_pointer);

    damaged_drains = 0;
    $assertoff(0, u_dut.u_delq.u_queue);
    words.push_back(queue_word(1, QUEUE_BANK_ROWS - 1) [0+:DELETE_W]);
    addresses.push_back(OID_DELETE_ROWS - 1);
    queue_flip(1, QUEUE_BANK_ROWS - 1, 9);
    words.push_back(queue_word(0, 0) [DELETE_CODE_W+:DELETE_W]);
    addresses.push_back(0);
    queue_flip(0, 0, DELETE_CODE_W + 9);
    checks_on_after_drain(2);
    wait_idle();

    expect_queue_events("queue_address_wrap", addresses, words);
    watch_report("queue_address_wrap");
    check_all_keys(keys);
  endtask

  // Fetch held back by a push to the same bank, sampled before the edge
  bit conflict_armed;
  bit conflict_seen;
  int conflict_pointer;

  always @(posedge clk) begin
    if (conflict_armed && !conflict_seen && u_dut.u_delq.u_queue.bank_push &&
        u_dut.u_delq.u_queue.stored_count != '0 && u_dut.u_delq.u_queue.stage_room &&
        u_dut.u_delq.u_queue.write_pointer[0] == u_dut.u_delq.u_queue.read_pointer[0]) begin
      conflict_seen <= 1'b1;
      conflict_pointer <= int'(u_dut.u_delq.u_queue.read_pointer);
    end
  end

  // The word whose fetch lost its bank to a push is damaged in the cycle it
  // waits, and must be logged at its own entry
  task automatic test_queue_address_conflict();
    oid_key_t keys[$];
    logic [SLOT_COUNT*DELETE_CODE_W-1:0] word;
    oid_delete_t words[$];
    int addresses[$];

    insert_random(32, 1'b1, keys);
    wait_idle();
    for (int r = 0; r < 96; r++) env.send_delete_row(0, cycle_row(keys, 4 * r));

    // Past the first rows, so the entry differs from the row count
    while (u_dut.u_delq.u_queue.write_pointer < 16) @(negedge clk);
    conflict_seen  = 1'b0;
    conflict_armed = 1'b1;
    while (!conflict_seen && !env.idle()) @(negedge clk);
    conflict_armed = 1'b0;

    if (!conflict_seen) begin
      env.error("no fetch was held back by a push to the same bank");
    end else if (int'(u_dut.u_delq.u_queue.read_pointer) != conflict_pointer) begin
      env.error($sformatf("held fetch of entry %0d went ahead", conflict_pointer));
    end else begin
      $display("queue_address_conflict: fetch of entry %0d held, write pointer %0d",
               conflict_pointer, u_dut.u_delq.u_queue.write_pointer);
      word = queue_word(conflict_pointer % 2, conflict_pointer / 2);
      words.push_back(word[2*DELETE_CODE_W+:DELETE_W]);
      addresses.push_back(conflict_pointer);
      damaged_drains = 0;
      $assertoff(0, u_dut.u_delq.u_queue);
      queue_flip(conflict_pointer % 2, conflict_pointer / 2, 2 * DELETE_CODE_W + 9);
      checks_on_after_drain(1);
    end
    wait_idle();

    expect_queue_events("queue_address_conflict", addresses, words);
    watch_report("queue_address_conflict");
    check_all_keys(keys);
  endtask

  // A reset in front of a full queue leaves the pointers and the output
  // stage mid-burst. The first banked word after it is again bank 0, row 0.
  task automatic test_queue_address_reset();
    oid_key_t keys[$];

    insert_random(32, 1'b1, keys);
    wait_idle();
    for (int r = 0; r < OID_DELETE_ROWS + 64; r++) env.send_delete_row(0, cycle_row(keys, 4 * r));
    while (!row_held) @(negedge clk);
    $display("queue_address_reset: reset at write pointer %0d, read pointer %0d",
             u_dut.u_delq.u_queue.write_pointer, u_dut.u_delq.u_queue.read_pointer);
    if (u_dut.u_delq.u_queue.write_pointer == '0 && u_dut.u_delq.u_queue.read_pointer == '0) begin
      env.error("bank pointers still at 0 before the reset");
    end
    reset_dut(3);
    wait_clear();
    env.events.delete();

    test_queue_address();
  endtask

  // -------------------------------------------------------------------------
  // Recovery sweep

  typedef logic [(1 << INSTR_W)-1:0] sweep_mask_t;

  longint sweep_first_row;
  longint sweep_last_masked_delete;
  bit     sweep_watch;
  int     sweep_victim_drops;

  // Issue order of sweep rows and queued deletes of masked instruments
  always @(posedge clk) begin
    if (sweep_watch && u_dut.issue_valid) begin
      if (u_dut.issue_work.source == WORK_SWEEP && sweep_first_row < 0) begin
        sweep_first_row = cycle;
      end
      if (u_dut.issue_work.source == WORK_DELQ && sweep.mask[u_dut.issue_work.key.instrument]) begin
        sweep_last_masked_delete = cycle;
      end
    end
    if (sweep_watch && u_dut.d_valid && u_dut.d_work.source == WORK_KICK &&
        u_dut.d_key_masked) begin
      sweep_victim_drops++;
    end
  end

  function automatic bit masked_key(sweep_mask_t mask, oid_key_t key);
    return mask[key.instrument];
  endfunction

  // Raise active, wait for done, hold active a while longer and end the
  // handshake. Masked keys then leave the model.
  task automatic run_sweep(sweep_mask_t mask, output longint cycles);
    longint start;
    key_bits_t gone[$];
    @(negedge clk);
    sweep.mask = mask;
    sweep.active = 1'b1;
    start = cycle;
    @(posedge clk);
    while (!sweep.done) begin
      @(posedge clk);
      if (cycle - start > 100000) $fatal(1, "FAIL %s: sweep never done", test_name);
    end
    cycles = cycle - start;
    repeat (8) begin
      @(negedge clk);
      if (!sweep.done) env.error("done dropped while active was high");
    end
    sweep.active = 1'b0;
    cycles_wait(2);
    @(negedge clk);
    if (sweep.done) env.error("done still high two cycles after active fell");
    foreach (env.model.table_[k]) begin
      if (masked_key(mask, oid_key_t'(k))) gone.push_back(k);
    end
    foreach (gone[i]) env.model.table_.delete(gone[i]);
  endtask

  // Backdoor scan of both ways, the stash and the victim for masked keys
  function automatic int masked_left(sweep_mask_t mask);
    int count;
    count = 0;
    for (int w = 0; w < OID_WAYS; w++) begin
      for (int e = 0; e < OID_ENTRIES; e++) begin
        for (int r = 0; r < OID_ROWS; r++) begin
          oid_entry_t stored;
          stored = stored_entry(w, e, r);
          if (stored.valid && masked_key(mask, stored.key)) count++;
        end
      end
    end
    for (int s = 0; s < OID_STASH; s++) begin
      if (u_dut.stash_entries[s].valid && masked_key(mask, u_dut.stash_entries[s].key)) count++;
    end
    if (u_dut.victim.valid && masked_key(mask, u_dut.victim.key)) count++;
    return count;
  endfunction

  function automatic int stash_masked(sweep_mask_t mask, bit want_masked);
    int count;
    count = 0;
    for (int s = 0; s < OID_STASH; s++) begin
      if (u_dut.stash_entries[s].valid && masked_key(
              mask, u_dut.stash_entries[s].key
          ) == want_masked) begin
        count++;
      end
    end
    return count;
  endfunction

  // Looks up every key, present or not, against the model
  task automatic check_keys(oid_key_t keys[$]);
    foreach (keys[i]) env.send(i % 2, OID_LOOKUP, keys[i], '0);
    wait_idle();
  endtask

  task automatic expect_clean(sweep_mask_t mask, string what);
    int left;
    left = masked_left(mask);
    if (left != 0) env.error($sformatf("%s: %0d masked entries left", what, left));
    if (env.events.size() != 0) env.error($sformatf("%s: %0d ECC events", what, env.events.size()));
    if (bus.oid_lost || bus.oid_lost_background) env.error($sformatf("%s: loss flagged", what));
  endtask

  // Rows of mixed instruments and a stash holding masked and other keys
  task automatic test_sweep();
    oid_key_t keys[$];
    oid_key_t d[5];
    oid_key_t base;
    sweep_mask_t mask;
    longint cycles;

    mask = '0;
    mask[1] = 1'b1;
    mask[3] = 1'b1;
    mask[6] = 1'b1;

    // One row pair overfilled, so the stash takes the rest
    base = random_key(INSTR_COUNT);
    foreach (d[i]) d[i] = kernel_vector();
    for (int m = 0; m < 18; m++) begin
      oid_key_t key;
      key = base;
      for (int i = 0; i < 5; i++) begin
        if (m[i]) key = key ^ d[i];
      end
      keys.push_back(key);
      env.send(PORT_UPD, OID_INSERT, key, '0);
    end
    env.full_floor = 2 * OID_ENTRIES + OID_STASH;
    wait_idle();
    insert_random(200, 1'b1, keys);
    wait_idle();
    $display("sweep: %0d keys live, stash %0d masked and %0d other", env.model.size(),
             stash_masked(mask, 1'b1), stash_masked(mask, 1'b0));
    if (stash_masked(mask, 1'b1) == 0 || stash_masked(mask, 1'b0) == 0) begin
      env.error("the stash does not hold both masked and other keys");
    end

    sweep_watch = 1'b1;
    run_sweep(mask, cycles);
    $display("sweep: %0d cycles from active to done with no other work, %0d rows", cycles,
             OID_ROWS);
    wait_idle();
    expect_clean(mask, "sweep");
    check_keys(keys);

    // The table takes masked keys again once the sweep is over
    for (int i = 0; i < 8; i++) begin
      oid_key_t key;
      key = random_key(INSTR_COUNT);
      key.instrument = 3;
      keys.push_back(key);
      env.send(PORT_PRG, OID_INSERT, key, '0);
    end
    wait_idle();
    check_keys(keys);
    $display("sweep: %0d keys live at the end", env.model.size());
  endtask

  // The sweep starts while a kick chain carries a masked victim, and inserts
  // of other instruments go on every cycle
  task automatic test_sweep_kick();
    oid_key_t keys[$];
    oid_key_t victim_key;
    sweep_mask_t mask;
    longint cycles;
    int waited;

    mask = '0;
    mask[0] = 1'b1;
    mask[1] = 1'b1;

    // Masked keys on instruments 0 and 1 fill most of the table
    for (int i = 0; i < 300; i++) begin
      oid_key_t key;
      key = random_key(2);
      keys.push_back(key);
      env.send(i % 2, OID_INSERT, key, '0);
    end
    wait_idle();

    // Traffic of instruments 2 to 7, mostly inserts, on both ports
    env.make_pool(300, INSTR_COUNT - 2, 2);
    env.full_floor = 400;
    env.w_insert = 80;
    env.w_lookup = 10;
    env.w_set_handle = 5;
    env.p_req[PORT_UPD] = 100;
    env.p_req[PORT_PRG] = 100;
    env.random_on = 1'b1;

    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(u_dut.victim.valid && masked_key(
        mask, u_dut.victim.key
    )) && waited < 50000);
    if (!(u_dut.victim.valid && masked_key(mask, u_dut.victim.key))) begin
      env.error("no kick chain with a masked victim");
    end
    victim_key = u_dut.victim.key;
    $display("sweep_kick: victim %0d/%016h held after %0d cycles, %0d kicks",
             victim_key.instrument, victim_key.order_id, waited, u_dut.kick_request_kicks);

    // The sweep is raised in the same cycle
    sweep.mask = mask;
    sweep.active = 1'b1;
    sweep_watch = 1'b1;
    sweep_victim_drops = 0;
    begin
      longint start;
      start = cycle;
      while (!sweep.done) begin
        @(posedge clk);
        if (cycle - start > 100000) $fatal(1, "FAIL %s: sweep never done", test_name);
      end
      cycles = cycle - start;
    end
    $display("sweep_kick: %0d cycles from active to done under traffic, %0d requests taken",
             cycles, env.accepted);
    if (sweep_victim_drops == 0) env.error("no kick step dropped a masked victim");
    env.random_on = 1'b0;
    wait_idle();
    // Ends the handshake and drops the masked keys from the model
    run_sweep(mask, cycles);
    expect_clean(mask, "sweep_kick");
    if (env.model.present(victim_key)) env.error("victim still in the model");
    keys.push_back(victim_key);
    check_all_keys(keys);
    $display("sweep_kick: %0d keys live at the end", env.model.size());
  endtask

  // Deletes of a masked instrument are still queued when the sweep is raised
  task automatic test_sweep_queued();
    oid_key_t masked[$];
    oid_key_t other[$];
    oid_key_t all[$];
    sweep_mask_t mask;
    longint cycles;
    bit pending_seen;

    mask = '0;
    mask[2] = 1'b1;
    for (int i = 0; i < 160; i++) begin
      oid_key_t key;
      key = random_key(INSTR_COUNT);
      if (key.instrument == 2) key.instrument = 5;
      other.push_back(key);
      key = random_key(INSTR_COUNT);
      key.instrument = 2;
      masked.push_back(key);
      env.send(i % 2, OID_INSERT, masked[$], '0);
      env.send(i % 2, OID_INSERT, other[$], '0);
    end
    wait_idle();

    // 40 rows of masked deletes on the walk port, other deletes behind them
    // on the purge port
    for (int r = 0; r < 40; r++) env.send_delete_row(0, delete_row(masked, 4 * r));
    for (int r = 0; r < 20; r++) env.send_delete_row(1, delete_row(other, 4 * r));
    sweep_first_row = -1;
    sweep_last_masked_delete = -1;
    sweep_watch = 1'b1;
    cycles_wait(6);
    @(negedge clk);
    sweep.mask   = mask;
    pending_seen = (u_dut.busy & mask[INSTR_COUNT-1:0]) != '0;
    run_sweep(mask, cycles);
    if (!pending_seen) env.error("no masked delete queued when the sweep was raised");
    $display("sweep_queued: last masked delete issued at %0d, first sweep row at %0d",
             sweep_last_masked_delete, sweep_first_row);
    if (sweep_first_row < 0 || sweep_last_masked_delete < 0) begin
      env.error("sweep rows or masked deletes not seen");
    end else if (sweep_last_masked_delete >= sweep_first_row) begin
      env.error("a masked delete was issued after the sweep had started");
    end
    wait_idle();
    expect_clean(mask, "sweep_queued");
    all = masked;
    foreach (other[i]) all.push_back(other[i]);
    check_keys(all);
    $display("sweep_queued: %0d cycles, %0d keys live at the end", cycles, env.model.size());
  endtask

  // Damaged words met by the sweep: uncorrectable ones are logged and
  // rewritten empty, a corrected one is reported and kept
  task automatic test_sweep_ecc();
    oid_key_t keys[$];
    oid_key_t picked[$];
    sweep_mask_t mask;
    longint cycles;
    int way[3];
    int entry[3];
    int row_index[3];
    logic [RAM_ADDR_W-1:0] address[3];
    bit uncorrectable[3];
    bit matched[3];

    mask = '0;
    mask[4] = 1'b1;
    insert_random(120, 1'b1, keys);
    wait_idle();

    // An unmasked key and a masked key each with a double flip, an unmasked
    // key with a single flip, all in distinct rows
    foreach (keys[i]) begin
      int w;
      int e;
      int r;
      bit want_masked;
      want_masked = picked.size() == 1;
      if (picked.size() < 3 && masked_key(
              mask, keys[i]
          ) == want_masked && locate(
              keys[i], w, e, r
          )) begin
        bit apart;
        apart = 1'b1;
        foreach (picked[p]) if (row_index[p] == r) apart = 1'b0;
        if (apart) begin
          way[picked.size()] = w;
          entry[picked.size()] = e;
          row_index[picked.size()] = r;
          picked.push_back(keys[i]);
        end
      end
    end
    if (picked.size() != 3) $fatal(1, "FAIL %s: no keys to damage", test_name);
    for (int p = 0; p < 3; p++) begin
      uncorrectable[p] = p < 2;
      address[p] = RAM_ADDR_W'({ENTRY_INDEX_W'(entry[p]), oid_row_t'(row_index[p])});
      flip_bit(way[p], entry[p], row_index[p], 5);
      if (uncorrectable[p]) flip_bit(way[p], entry[p], row_index[p], 30);
    end

    run_sweep(mask, cycles);
    wait_idle();

    // One event per damaged word, with no instrument
    foreach (env.events[i]) begin
      bit found;
      found = 1'b0;
      for (int p = 0; p < 3; p++) begin
        if (!matched[p] && env.events[i].ram_id == RAM_OID_ENTRY &&
            env.events[i].address == address[p] &&
            env.events[i].uncorrectable == uncorrectable[p] && !env.events[i].instrument_valid) begin
          matched[p] = 1'b1;
          found = 1'b1;
        end
      end
      if (!found) env.error($sformatf("unexpected ECC event %p", env.events[i]));
    end
    for (int p = 0; p < 3; p++) begin
      if (!matched[p]) env.error($sformatf("no ECC event for damaged word %0d", p));
    end
    env.events.delete();
    if (!bus.oid_lost || !bus.oid_lost_background)
      env.error("sweep loss not flagged as background");
    for (int p = 0; p < 2; p++) begin
      if (stored_entry(way[p], entry[p], row_index[p]) != '0) begin
        env.error($sformatf("damaged word %0d not rewritten empty", p));
      end
    end

    // The unmasked double flip is lost, the single flip is kept
    env.model.table_.delete(picked[0]);
    flip_bit(way[2], entry[2], row_index[2], 5);
    if (masked_left(mask) != 0) env.error("masked entries left");
    check_keys(keys);
    if (env.events.size() != 0) env.error("ECC events after the sweep rewrote the rows");
  endtask

  // -------------------------------------------------------------------------

  initial begin
    int seed;
    cycle = 0;
    watchdog_limit = 400000;
    stepping = 1'b0;
    if (!$value$plusargs("test=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("test_name=%s", test_name)) test_name = {"oid_", scenario};
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int w = 0; w < OID_WAYS; w++) begin
      for (int b = 0; b < OID_ROW_W; b++) begin
        hash_masks[w][b] = oid_hash_mask(w, b);
      end
    end
    trace = $test$plusargs("trace");
    queue_watch = $test$plusargs("watch");
    env = new(bus);
    env.drive_idle();
    sweep.active = 1'b0;
    sweep.mask = '0;
    sweep_watch = 1'b0;
    sweep_first_row = -1;
    sweep_last_masked_delete = -1;
    bus.rst_n = 1'b0;
    cycles_wait(4);
    @(negedge clk);
    stepping  = 1'b1;
    bus.rst_n = 1'b1;
    if (scenario != "basic") wait_clear();

    case (scenario)
      "basic": test_basic();
      "random": begin
        watchdog_limit = 600000;
        test_random(200000, 400, 6);
      end
      "collide": test_collide();
      "fill": begin
        watchdog_limit = 2000000;
        test_fill(65536);
      end
      "capacity": test_capacity();
      "ecc": test_ecc();
      "random_tiny": begin
        env.full_floor = 2 * OID_ENTRIES + OID_STASH;
        env.w_insert = 55;
        env.w_lookup = 25;
        env.w_set_handle = 5;
        test_random(100000, 48, 4);
        $display("random_tiny: %0d inserts refused as full", env.full_count);
      end
      "reset": test_reset();
      "queue_ecc": test_queue_ecc();
      "ecc_contain": test_ecc_contain();
      "ecc_burst": test_ecc_burst();
      "queue_burst": test_queue_burst();
      "rate": test_rate();
      "queue_hold": begin
        queue_watch = 1'b1;
        test_queue_hold();
      end
      "queue_marker": begin
        queue_watch = 1'b1;
        test_queue_marker();
      end
      "queue_reset": begin
        queue_watch = 1'b1;
        test_queue_reset();
      end
      "queue_rate": begin
        queue_watch = 1'b1;
        test_queue_rate();
      end
      "queue_address": begin
        queue_watch = 1'b1;
        test_queue_address();
      end
      "queue_address_skip": begin
        queue_watch = 1'b1;
        test_queue_address_skip();
      end
      "ecc_repeat": test_ecc_repeat();
      "queue_address_wrap": begin
        queue_watch = 1'b1;
        test_queue_address_wrap();
      end
      "queue_address_conflict": begin
        queue_watch = 1'b1;
        test_queue_address_conflict();
      end
      "queue_address_reset": begin
        queue_watch = 1'b1;
        test_queue_address_reset();
      end
      "sweep": test_sweep();
      "sweep_kick": test_sweep_kick();
      "sweep_queued": test_sweep_queued();
      "sweep_ecc": test_sweep_ecc();
      default: $fatal(1, "FAIL unknown test %s", scenario);
    endcase
    finish();
  end

endmodule
