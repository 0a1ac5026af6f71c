// ldw_level unit testbench, test chosen with +TEST=<name>
`timescale 1ns / 1ps

module tb_level;
  import ldw_pkg::*;
  import tb_level_pkg::*;

  /* verilator lint_off VARHIDDEN */
  parameter int INSTR_COUNT = 8;
  parameter int LEVEL_COUNT = 128;
  parameter int LEVEL_SETS = 16;
  /* verilator lint_on VARHIDDEN */

  localparam int SET_W = $clog2(LEVEL_SETS);

  logic     clk;
  longint   cycle;
  longint   watchdog_limit;
  string    test;
  string    test_name;
  level_env env;

  tb_level_if bus (.clk(clk));
  ldw_level_if upd ();
  ldw_level_if walk ();
  ldw_level_if prg ();
  ldw_ecc_if ecc ();
  ldw_sweep_if sweep ();

  assign upd.req_valid = bus.req_valid[0];
  assign upd.req = bus.req[0];
  assign upd.rsp_ready = bus.rsp_ready[0];
  assign bus.req_ready[0] = upd.req_ready;
  assign bus.rsp_valid[0] = upd.rsp_valid;
  assign bus.rsp[0] = upd.rsp;
  assign walk.req_valid = bus.req_valid[1];
  assign walk.req = bus.req[1];
  assign walk.rsp_ready = bus.rsp_ready[1];
  assign bus.req_ready[1] = walk.req_ready;
  assign bus.rsp_valid[1] = walk.rsp_valid;
  assign bus.rsp[1] = walk.rsp;
  assign prg.req_valid = bus.req_valid[2];
  assign prg.req = bus.req[2];
  assign prg.rsp_ready = bus.rsp_ready[2];
  assign bus.req_ready[2] = prg.req_ready;
  assign bus.rsp_valid[2] = prg.rsp_valid;
  assign bus.rsp[2] = prg.rsp;
  assign bus.ecc_valid = ecc.valid;
  assign bus.ecc = ecc.ecc;

  // Losses reported, checked by the tests that cause them
  logic  level_loss_valid;
  loss_t level_loss;
  loss_t losses_seen      [$];

  ldw_level #(
      .INSTR_COUNT(INSTR_COUNT),
      .LEVEL_COUNT(LEVEL_COUNT),
      .LEVEL_SETS (LEVEL_SETS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (bus.rst_n),
      .upd             (upd.server),
      .walk            (walk.server),
      .prg             (prg.server),
      .clear_done      (bus.clear_done),
      .ecc             (ecc.source),
      .sweep           (sweep.server),
      .level_loss_valid(level_loss_valid),
      .level_loss      (level_loss)
  );

  always @(negedge clk) begin
    if (bus.rst_n && level_loss_valid) losses_seen.push_back(level_loss);
  end

  // Clock, cycle count and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle);
    end
  end

  // Clients and ECC monitor, all at the falling edge
  always @(negedge clk) begin
    if (env != null && bus.rst_n) begin
      foreach (env.clients[p]) env.clients[p].step();
      if (bus.ecc_valid) env.ecc_events.push_back(bus.ecc);
    end
  end

  // Helpers
  task automatic reset_dut(int cycles);
    @(negedge clk);
    bus.rst_n = 1'b0;
    sweep.active = 1'b0;
    sweep.mask = '0;
    bus.req_valid = '0;
    bus.rsp_ready = '0;
    if (env != null) env.reset();
    repeat (cycles) @(negedge clk);
    bus.rst_n = 1'b1;
  endtask

  task automatic wait_clear();
    while (!bus.clear_done) @(negedge clk);
  endtask

  task automatic wait_idle(longint limit = 100000);
    longint start;
    start = cycle;
    do @(negedge clk); while (!env.idle() && cycle - start < limit);
    if (!env.idle()) $fatal(1, "FAIL %s: traffic did not drain", test_name);
  endtask

  task automatic run_op(int port, level_req_t req, output level_rsp_t rsp);
    env.clients[port].send(req);
    wait_idle();
    rsp = env.clients[port].last_rsp;
  endtask

  function automatic level_req_t create_req(int instrument, side_e side, price_t price);
    level_req_t req;
    req = level_env::make_req(LVL_CREATE, instr_t'(instrument), side, price);
    req.record = level_env::random_record(instr_t'(instrument), side, price);
    return req;
  endfunction

  task automatic create(int instrument, side_e side, price_t price, output level_t level);
    level_rsp_t rsp;
    run_op(0, create_req(instrument, side, price), rsp);
    level = rsp.level;
  endtask

  task automatic delete_level(int instrument, side_e side, price_t price);
    level_req_t req;
    level_rsp_t rsp;
    int level;
    int domain;
    domain = level_model::domain_of(instr_t'(instrument), side);
    level = env.model.level_of(domain, int'(price[10:0]));
    req = level_env::make_req(LVL_DELETE, '0, SIDE_BUY, '0, level_t'(level));
    req.record = env.model.pool[level];
    run_op(0, req, rsp);
  endtask

  task automatic simple_op(level_op_e op, int instrument, side_e side, price_t price,
                           output level_rsp_t rsp);
    run_op(0, level_env::make_req(op, instr_t'(instrument), side, price), rsp);
  endtask

  function automatic void expect_price(string what, level_rsp_t rsp, price_t price);
    if (rsp.status != LVL_OK || rsp.price != price) begin
      env.model.error(
          $sformatf(
          "%s: got %s price %0d, expected price %0d", what, rsp.status.name(), rsp.price, price));
    end
  endfunction

  // Unaligned anchor at 1000: prices 1001 and 3010 share word 15, 1100 is in word 17
  task automatic test_basic();
    level_rsp_t rsp;
    level_t level;
    create(1, SIDE_SELL, 10, level);
    create(1, SIDE_SELL, 75, level);
    create(1, SIDE_SELL, 2000, level);
    create(1, SIDE_BUY, 5, level);
    create(1, SIDE_BUY, 100, level);
    simple_op(LVL_BEST, 1, SIDE_SELL, 0, rsp);
    expect_price("best ask", rsp, 10);
    simple_op(LVL_BEST, 1, SIDE_BUY, 0, rsp);
    expect_price("best bid", rsp, 100);
    simple_op(LVL_NEXT, 1, SIDE_SELL, 10, rsp);
    simple_op(LVL_NEXT, 1, SIDE_SELL, 75, rsp);
    simple_op(LVL_NEXT, 1, SIDE_SELL, 2000, rsp);
    simple_op(LVL_NEXT, 1, SIDE_BUY, 100, rsp);
    simple_op(LVL_NEXT, 1, SIDE_BUY, 5, rsp);
    simple_op(LVL_RANGE, 1, SIDE_SELL, 0, rsp);
    simple_op(LVL_RANGE, 1, SIDE_BUY, 0, rsp);
    simple_op(LVL_LOOKUP, 1, SIDE_SELL, 75, rsp);
    simple_op(LVL_LOOKUP, 1, SIDE_SELL, 76, rsp);
    simple_op(LVL_LOOKUP, 1, SIDE_SELL, 75 + 2048, rsp);
    run_op(0, level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, level), rsp);
    delete_level(1, SIDE_SELL, 10);
    simple_op(LVL_BEST, 1, SIDE_SELL, 0, rsp);
    expect_price("best ask after delete", rsp, 75);
    delete_level(1, SIDE_SELL, 2000);
    simple_op(LVL_RANGE, 1, SIDE_SELL, 0, rsp);

    for (int s = 0; s < 2; s++) begin
      side_e side;
      side = side_e'(s);
      simple_op(LVL_SET_ANCHOR, 2, side, 1000, rsp);
      create(2, side, 1001, level);
      create(2, side, 1100, level);
      create(2, side, 3010, level);
    end
    simple_op(LVL_BEST, 2, SIDE_SELL, 0, rsp);
    expect_price("best ask, unaligned anchor", rsp, 1001);
    delete_level(2, SIDE_SELL, 1001);
    simple_op(LVL_BEST, 2, SIDE_SELL, 0, rsp);
    expect_price("best ask after the anchor word's near price left", rsp, 1100);
    simple_op(LVL_NEXT, 2, SIDE_SELL, 1100, rsp);
    expect_price("next ask", rsp, 3010);
    simple_op(LVL_BEST, 2, SIDE_BUY, 0, rsp);
    expect_price("best bid, unaligned anchor", rsp, 3010);
    delete_level(2, SIDE_BUY, 3010);
    simple_op(LVL_BEST, 2, SIDE_BUY, 0, rsp);
    expect_price("best bid after the anchor word's far price left", rsp, 1100);
    simple_op(LVL_NEXT, 2, SIDE_BUY, 1100, rsp);
    expect_price("next bid", rsp, 1001);
    simple_op(LVL_RANGE, 2, SIDE_SELL, 0, rsp);
    simple_op(LVL_RANGE, 2, SIDE_BUY, 0, rsp);
  endtask

  // Random operations from three clients on their own instruments
  task automatic test_random(longint operations, int gap_percent, int ready_percent);
    int instruments[PORTS][$];
    longint issued;
    longint start_cycle;
    longint start_accepted;
    longint accepted;
    real rate;
    env.model.exact = 1'b0;
    for (int i = 0; i < INSTR_COUNT; i++) instruments[i%PORTS].push_back(i);
    foreach (env.clients[p]) begin
      env.clients[p].gap_percent   = gap_percent;
      env.clients[p].ready_percent = ready_percent;
    end
    issued = 0;
    start_cycle = cycle;
    start_accepted = 0;
    foreach (env.clients[p]) start_accepted += env.clients[p].accepted;
    while (issued < operations) begin
      @(negedge clk);
      foreach (env.clients[p]) begin
        if (env.clients[p].send_queue.size() < 2 && env.random_op(
                p, instruments[p], LEVEL_COUNT * 3 / 4
            )) begin
          issued++;
        end
      end
    end
    wait_idle();
    accepted = -start_accepted;
    foreach (env.clients[p]) accepted += env.clients[p].accepted;
    rate = real'(accepted) / real'(cycle - start_cycle);
    $display("%s: %0d operations in %0d cycles, %.3f accepted per cycle", test_name, accepted,
             cycle - start_cycle, rate);
  endtask

  // Read-only operations back to back on every port, after a mixed fill
  task automatic test_stream(longint operations);
    int instruments[PORTS][$];
    longint start_cycle;
    longint accepted;
    test_random(3000, 0, 100);
    for (int i = 0; i < INSTR_COUNT; i++) instruments[i%PORTS].push_back(i);
    accepted = 0;
    foreach (env.clients[p]) accepted -= env.clients[p].accepted;
    start_cycle = cycle;
    for (longint issued = 0; issued < operations;) begin
      @(negedge clk);
      foreach (env.clients[p]) begin
        if (env.clients[p].send_queue.size() < 4) begin
          env.random_read_op(p, instruments[p]);
          issued++;
        end
      end
    end
    wait_idle();
    foreach (env.clients[p]) accepted += env.clients[p].accepted;
    $display("%s: read stream of %0d operations in %0d cycles, %.3f accepted per cycle", test_name,
             accepted, cycle - start_cycle, real'(accepted) / real'(cycle - start_cycle));
  endtask

  // Keys that share both candidate sets, returned in keys
  int keys[$];

  function automatic void same_sets(int set0, int set1, int count);
    keys.delete();
    for (int key = 0; key < INSTR_COUNT * 2 * BAND; key++) begin
      int set0_of_key;
      int set1_of_key;
      set0_of_key = env.model.hash(0, instr_t'(key / 4096), side_e'((key / 2048) % 2), key % 2048);
      set1_of_key = env.model.hash(1, instr_t'(key / 4096), side_e'((key / 2048) % 2), key % 2048);
      if (set0_of_key == set0 && set1_of_key == set1 && keys.size() < count) keys.push_back(key);
    end
  endfunction

  function automatic level_req_t key_create(int key);
    return create_req(key / 4096, side_e'((key / 2048) % 2), price_t'(key % 2048));
  endfunction

  task automatic test_collision();
    level_rsp_t rsp;
    // Pairs of creates into the same sets from different instruments, same cycle
    for (int round = 0; round < 8; round++) begin
      int set0;
      int set1;
      set0 = $urandom_range(LEVEL_SETS - 1);
      set1 = $urandom_range(LEVEL_SETS - 1);
      same_sets(set0, set1, 64);
      keys.shuffle();
      begin
        int picked[$];
        foreach (keys[k]) begin
          bit clash;
          clash = 1'b0;
          foreach (picked[j]) if (picked[j] / 4096 == keys[k] / 4096) clash = 1'b1;
          if (!clash && picked.size() < 3) picked.push_back(keys[k]);
        end
        foreach (picked[j]) env.clients[j].send(key_create(picked[j]));
        wait_idle();
        foreach (picked[j]) begin
          simple_op(LVL_LOOKUP, picked[j] / 4096, side_e'((picked[j] / 2048) % 2),
                    price_t'(picked[j] % 2048), rsp);
        end
      end
    end

    // Fill one pair of candidate sets until both are full
    begin
      int full_count;
      full_count = 0;
      same_sets(3 % LEVEL_SETS, 5 % LEVEL_SETS, 2 * WAYS + 4);
      foreach (keys[k]) begin
        level_rsp_t result;
        int domain;
        domain = level_model::domain_of(instr_t'(keys[k] / 4096), side_e'((keys[k] / 2048) % 2));
        if (!env.model.is_occupied(domain, keys[k] % 2048)) begin
          run_op(k % PORTS, key_create(keys[k]), result);
          if (result.status == LVL_FULL) full_count++;
        end
      end
      if (full_count == 0) env.model.error("both candidate sets never filled");
    end
    // A key sharing only one of the two sets still finds room
    same_sets(3 % LEVEL_SETS, 6 % LEVEL_SETS, 2);
    foreach (keys[k]) run_op(0, key_create(keys[k]), rsp);
  endtask

  task automatic test_pool();
    level_rsp_t rsp;
    int placed;
    int tries;
    run_op(0, level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, level_t'(5)), rsp);
    placed = 0;
    tries  = 0;
    while (env.model.live_count < LEVEL_COUNT && tries < 100000) begin
      int instrument;
      side_e side;
      int band_bit;
      int bank;
      instrument = $urandom_range(INSTR_COUNT - 1);
      side = side_e'($urandom_range(1));
      band_bit = $urandom_range(2047);
      tries++;
      if (!env.model.is_occupied(
              level_model::domain_of(instr_t'(instrument), side), band_bit
          ) && env.model.create_fits(
              instr_t'(instrument), side, band_bit, bank
          )) begin
        env.clients[placed%PORTS].send(create_req(instrument, side, price_t'(band_bit)));
        placed++;
        if (placed % 16 == 0) wait_idle();
      end
    end
    wait_idle();
    if (env.model.live_count != LEVEL_COUNT) begin
      env.model.error($sformatf("pool holds %0d levels", env.model.live_count));
    end
    // Empty pool
    for (int i = 0; i < 4; i++) begin
      int instrument;
      side_e side;
      int band_bit;
      int bank;
      do begin
        instrument = $urandom_range(INSTR_COUNT - 1);
        side = side_e'($urandom_range(1));
        band_bit = $urandom_range(2047);
      end while (env.model.is_occupied(
          level_model::domain_of(instr_t'(instrument), side), band_bit
      ) || !env.model.create_fits(
          instr_t'(instrument), side, band_bit, bank
      ));
      run_op(i % PORTS, create_req(instrument, side, price_t'(band_bit)), rsp);
    end
    // Delete and create back to back while the pool is empty, then reads of freed records
    for (int round = 0; round < 40; round++) begin
      int levels[$];
      int level;
      int instrument;
      side_e side;
      int band_bit;
      int bank;
      level_req_t req;
      foreach (env.model.live_domain[l]) levels.push_back(l);
      level = levels[$urandom_range(levels.size()-1)];
      req = level_env::make_req(LVL_DELETE, '0, SIDE_BUY, '0, level_t'(level));
      req.record = env.model.pool[level];
      env.clients[0].send(req);
      if (round % 2 == 0) begin
        env.clients[0].send(level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, level_t'(level)));
      end
      do begin
        instrument = $urandom_range(INSTR_COUNT - 1);
        side = side_e'($urandom_range(1));
        band_bit = $urandom_range(2047);
      end while (env.model.is_occupied(
          level_model::domain_of(instr_t'(instrument), side), band_bit
      ) || env.model.hash(
          0, instr_t'(instrument), side, band_bit
      ) == env.model.hash(
          0, req.record.instrument, req.record.side, int'(req.record.price[10:0])
      ));
      env.clients[0].send(create_req(instrument, side, price_t'(band_bit)));
      wait_idle();
    end
  endtask

  // Searches over the whole window after re-anchors, most of them unaligned
  task automatic test_band(int rounds);
    level_rsp_t rsp;
    for (int round = 0; round < rounds; round++) begin
      int instrument;
      side_e side;
      int domain;
      int count;
      price_t price;
      instrument = $urandom_range(INSTR_COUNT - 1);
      side = side_e'($urandom_range(1));
      domain = level_model::domain_of(instr_t'(instrument), side);
      // Clear the side, then move its anchor anywhere
      while (env.model.domain_count[domain] != 0) begin
        int level;
        level = env.pick_level(domain);
        delete_level(instrument, side, env.model.pool[level].price);
      end
      simple_op(LVL_SET_ANCHOR, instrument, side, price_t'($urandom_range(100000)), rsp);
      count = $urandom_range(1, 24);
      for (int i = 0; i < count; i++) begin
        int offset;
        int bank;
        // Crowd the ends of the window and the anchor word
        case ($urandom_range(
            3
        ))
          0: offset = $urandom_range(63);
          1: offset = 2047 - $urandom_range(63);
          default: offset = $urandom_range(2047);
        endcase
        price = env.model.anchor[domain] + price_t'(offset);
        if (!env.model.is_occupied(
                domain, int'(price[10:0])
            ) && env.model.live_count < LEVEL_COUNT && env.model.create_fits(
                instr_t'(instrument), side, int'(price[10:0]), bank
            )) begin
          level_t level;
          create(instrument, side, price, level);
        end
      end
      // Walk the side from the best price, then from random prices
      simple_op(LVL_BEST, instrument, side, 0, rsp);
      while (rsp.status == LVL_OK) begin
        simple_op(LVL_NEXT, instrument, side, rsp.price, rsp);
      end
      repeat (8) begin
        simple_op(LVL_NEXT, instrument, side, env.model.anchor[domain] + price_t'($urandom_range(
                  2047)), rsp);
      end
      simple_op(LVL_RANGE, instrument, side, 0, rsp);
      // Delete from the ends and the middle, checking best and range each time
      repeat (4) begin
        int level;
        level = env.pick_level(domain);
        if (level >= 0) begin
          if ($urandom_range(1)) begin
            simple_op(LVL_BEST, instrument, side, 0, rsp);
            if (rsp.status == LVL_OK) level = int'(rsp.level);
          end
          delete_level(instrument, side, env.model.pool[level].price);
          simple_op(LVL_BEST, instrument, side, 0, rsp);
          simple_op(LVL_RANGE, instrument, side, 0, rsp);
        end
      end
      // Move the window while every level stays in it
      simple_op(LVL_SET_ANCHOR, instrument, side, env.legal_anchor(domain), rsp);
      simple_op(LVL_BEST, instrument, side, 0, rsp);
      while (rsp.status == LVL_OK) begin
        simple_op(LVL_NEXT, instrument, side, rsp.price, rsp);
      end
      simple_op(LVL_RANGE, instrument, side, 0, rsp);
    end
  endtask

  // A next on one port, then a write to the same side one to three cycles
  // later from another port. The write names the level the next returns, the
  // level it starts from or one further on, or it creates a level or moves the
  // anchor. The next must answer as if the write came after it.
  task automatic test_next_delete(int rounds);
    int writes_seen;
    env.in_order = 1'b1;
    env.check_count = env.accept_count;
    writes_seen = 0;
    for (int round = 0; round < rounds; round++) begin
      int instrument;
      side_e side;
      int domain;
      int target;
      int start_level;
      int found;
      int found_level;
      int next_port;
      int write_port;
      int gap;
      int choice;
      price_t start;
      level_req_t next_req;
      level_req_t write_req;
      instrument = $urandom_range(INSTR_COUNT - 1);
      side = side_e'($urandom_range(1));
      domain = level_model::domain_of(instr_t'(instrument), side);

      // Fill the side, sparse in some rounds and dense in others
      target = (round % 3 == 0) ? 3 : 12;
      for (
          int tries = 0;
          tries < 40 && env.model.domain_count[domain] < target &&
           env.model.live_count < LEVEL_COUNT - 16;
          tries++
      ) begin
        int offset;
        int bank;
        price_t price;
        offset = (round % 2 == 0) ? $urandom_range(BAND - 1) : $urandom_range(255);
        price  = env.model.price_of_offset(domain, offset);
        if (!env.model.is_occupied(
                domain, int'(price[10:0])
            ) && env.model.create_fits(
                instr_t'(instrument), side, int'(price[10:0]), bank
            )) begin
          level_t level;
          create(instrument, side, price, level);
        end
      end

      // Start at a live level most of the time
      start_level = env.pick_level(domain);
      if (start_level >= 0 && $urandom_range(3) != 0) start = env.model.pool[start_level].price;
      else start = env.model.price_of_offset(domain, $urandom_range(BAND - 1));
      if (!env.model.is_occupied(domain, int'(start[10:0]))) start_level = -1;
      else start_level = env.model.level_of(domain, int'(start[10:0]));
      found = env.model.next_offset(domain, side, env.model.offset_of(domain, int'(start[10:0])));
      found_level = found < 0 ? -1 :
          env.model.level_of(domain, env.model.bit_of_offset(domain, found));
      next_req = level_env::make_req(LVL_NEXT, instr_t'(instrument), side, start);

      // Pick the write
      write_req = level_env::make_req(LVL_BEST, instr_t'(instrument), side);
      choice = $urandom_range(99);
      if (choice < 55 && found_level >= 0) begin
        write_req = delete_req(found_level);
      end else if (choice < 70 && start_level >= 0) begin
        write_req = delete_req(start_level);
      end else if (choice < 78 && found >= 0) begin
        int beyond;
        beyond = env.model.next_offset(domain, side, found);
        if (beyond >= 0) begin
          write_req =
              delete_req(env.model.level_of(domain, env.model.bit_of_offset(domain, beyond)));
        end
      end else if (choice < 92) begin
        int bank;
        int offset;
        price_t price;
        // Prefer a price between the start and the answer
        offset = env.model.offset_of(domain, int'(start[10:0]));
        if (found >= 0 && found != offset && $urandom_range(3) != 0) begin
          offset = (side == SIDE_SELL) ? $urandom_range(found, offset) :
              $urandom_range(offset, found);
        end else begin
          offset = $urandom_range(BAND - 1);
        end
        price = env.model.price_of_offset(domain, offset);
        if (!env.model.is_occupied(
                domain, int'(price[10:0])
            ) && env.model.create_fits(
                instr_t'(instrument), side, int'(price[10:0]), bank
            ) && env.model.live_count < LEVEL_COUNT) begin
          write_req = create_req(instrument, side, price);
        end
      end else begin
        write_req = level_env::make_req(LVL_SET_ANCHOR, instr_t'(instrument), side,
                                        env.legal_anchor(domain));
      end
      if (write_req.op != LVL_BEST) writes_seen++;

      // Issue the pair
      next_port = $urandom_range(PORTS - 1);
      write_port = (next_port + 1 + $urandom_range(1)) % PORTS;
      gap = 1 + round % 3;
      @(negedge clk);
      env.clients[next_port].send(next_req);
      repeat (gap) @(negedge clk);
      env.clients[write_port].send(write_req);
      wait_idle();
    end
    if (writes_seen < rounds / 2) env.model.error($sformatf("only %0d writes", writes_seen));
  endtask

  function automatic level_req_t delete_req(int level);
    level_req_t req;
    req = level_env::make_req(LVL_DELETE, instr_t'($urandom()), SIDE_BUY, price_t'($urandom()),
                              level_t'(level));
    req.record = env.model.pool[level];
    return req;
  endfunction

  // ECC: one flip is corrected and reported, two give LVL_FAULT. Events pass
  // through a queue and an output register, so they can trail the response by
  // a few cycles.
  task automatic expect_event(string what, bit uncorrectable, int ram_id, int address,
                              int instrument);
    repeat (8) @(negedge clk);
    if (env.ecc_events.size() != 1) begin
      env.model.error($sformatf("%s: %0d ECC events", what, env.ecc_events.size()));
    end else begin
      ecc_event_t event_seen;
      event_seen = env.ecc_events.pop_front();
      if (event_seen.uncorrectable != uncorrectable || int'(event_seen.ram_id) != ram_id ||
          int'(event_seen.address) != address || !event_seen.instrument_valid ||
          int'(event_seen.instrument) != instrument) begin
        env.model.error($sformatf("%s: event %p", what, event_seen));
      end
    end
    env.ecc_events.delete();
  endtask

  task automatic flip(int ram, int bank, int address, int bit_index);
    case (ram)
      3: begin
        if (bank == 0) u_dut.g_bank[0].u_hash.flip_bit(address, bit_index);
        else u_dut.g_bank[1].u_hash.flip_bit(address, bit_index);
      end
      4: u_dut.u_records.flip_body_bit(address, bit_index);
      13: u_dut.u_records.flip_identity_bit(address, bit_index);
      5: u_dut.u_bitmap.flip_bit(address, bit_index);
      default: u_dut.u_side.flip_bit(address, bit_index);
    endcase
  endtask

  task automatic expect_fault(level_req_t req);
    env.model.fault_next = 1'b1;
    env.clients[1].send(req);
    wait_idle();
  endtask

  task automatic test_ecc();
    level_rsp_t rsp;
    level_t record_level;
    level_req_t lookup;
    int bank;
    int set_index;
    int side_row;
    int word_row;
    int instrument;
    instrument = 3;
    create(instrument, SIDE_SELL, 500, record_level);
    create(instrument, SIDE_SELL, 700, record_level);
    record_level = env.model.level_of(level_model::domain_of(3, SIDE_SELL), 500);
    env.ecc_events.delete();
    bank = env.model.bank_of(int'(record_level));
    set_index = env.model.hash(bank, 3, SIDE_SELL, 500);
    side_row = instrument * 2 + 1;
    word_row = side_row * 32 + 500 / 64;
    lookup = level_env::make_req(LVL_LOOKUP, 3, SIDE_SELL, 500);

    // Side row
    flip(11, 0, side_row, 70);
    simple_op(LVL_BEST, instrument, SIDE_SELL, 0, rsp);
    expect_event("side single", 0, 11, side_row, instrument);
    flip(11, 0, side_row, 5);
    expect_fault(level_env::make_req(LVL_BEST, 3, SIDE_SELL));
    expect_event("side double", 1, 11, side_row, instrument);
    flip(11, 0, side_row, 70);
    flip(11, 0, side_row, 5);

    // Bitmap word, as the start word and as the second word of a search
    flip(5, 0, word_row, 9);
    simple_op(LVL_NEXT, instrument, SIDE_SELL, 500, rsp);
    expect_event("bitmap start word", 0, 5, word_row, instrument);
    simple_op(LVL_NEXT, instrument, SIDE_SELL, 400, rsp);
    expect_event("bitmap second word", 0, 5, word_row, instrument);
    flip(5, 0, word_row, 30);
    expect_fault(level_env::make_req(LVL_NEXT, 3, SIDE_SELL, 400));
    expect_event("bitmap double", 1, 5, word_row, instrument);
    flip(5, 0, word_row, 9);
    flip(5, 0, word_row, 30);

    // Level record
    flip(4, 0, int'(record_level), 100);
    run_op(0, level_env::make_req(LVL_READ, 3, SIDE_SELL, '0, record_level), rsp);
    expect_event("record single", 0, 4, int'(record_level), instrument);
    flip(4, 0, int'(record_level), 3);
    expect_fault(level_env::make_req(LVL_READ, 3, SIDE_SELL, '0, record_level));
    expect_event("record double", 1, 4, int'(record_level), instrument);
    flip(4, 0, int'(record_level), 100);
    flip(4, 0, int'(record_level), 3);

    // Hash set, last because the lookup writes it back empty and the level
    // at 500 loses its way
    flip(3, bank, set_index, 17);
    run_op(0, lookup, rsp);
    expect_event("hash single", 0, 3, (bank << SET_W) | set_index, instrument);
    flip(3, bank, set_index, 40);
    expect_fault(lookup);
    expect_event("hash double", 1, 3, (bank << SET_W) | set_index, instrument);

    // Everything still works
    simple_op(LVL_BEST, instrument, SIDE_SELL, 0, rsp);
    delete_level(instrument, SIDE_SELL, 500);
    simple_op(LVL_BEST, instrument, SIDE_SELL, 0, rsp);
    repeat (8) @(negedge clk);
    if (env.ecc_events.size() != 0) env.model.error("ECC events after the flips were undone");
  endtask

  // Deletes that meet a damaged word. A faulted delete changes nothing but the
  // word it writes back: a hash bank goes back empty, a side row or start word
  // leaves the side empty. A later delete of the same level then frees its
  // record, and every other level of the side can still be deleted.
  task automatic own_check(level_req_t req, string what, level_status_e want,
                           output level_rsp_t rsp);
    env.model.test_checks_next = 1'b1;
    run_op(0, req, rsp);
    env.model.checks++;
    if (rsp.status != want) begin
      env.model.error($sformatf("%s: status %s, expected %s", what, rsp.status.name(), want.name()
                      ));
    end
  endtask

  function automatic level_req_t live_delete(int level);
    level_req_t req;
    req = level_env::make_req(LVL_DELETE, '0, SIDE_BUY, '0, level_t'(level));
    req.record = env.model.pool[level];
    return req;
  endfunction

  function automatic int free_levels();
    return int'(u_dut.free_count);
  endfunction

  task automatic expect_free(string what, int want);
    repeat (20) @(negedge clk);
    if (free_levels() != want) begin
      env.model.error($sformatf("%s: %0d free levels, expected %0d", what, free_levels(), want));
    end
  endtask

  task automatic expect_no_event(string what);
    repeat (8) @(negedge clk);
    if (env.ecc_events.size() != 0) begin
      env.model.error($sformatf("%s: %0d ECC events", what, env.ecc_events.size()));
    end
    env.ecc_events.delete();
  endtask

  // A price above another, in a given word, whose candidate sets differ from
  // those of the other price
  function automatic price_t apart_price(int instrument, side_e side, price_t from, price_t taken,
                                         int word);
    for (int b = word * 64; b < word * 64 + 64; b++) begin
      if (b > int'(from) && b != int'(taken) && env.model.hash(
              0, instr_t'(instrument), side, b
          ) != env.model.hash(
              0, instr_t'(instrument), side, int'(from)
          ) && env.model.hash(
              1, instr_t'(instrument), side, b
          ) != env.model.hash(
              1, instr_t'(instrument), side, int'(from)
          )) begin
        return price_t'(b);
      end
    end
    $fatal(1, "FAIL %s: no price apart from %0d in word %0d", test_name, from, word);
  endfunction

  task automatic test_delete_fault();
    level_rsp_t rsp;
    level_t level;
    int domain;
    int first;
    int second;
    int third;
    int bank;
    int set_index;
    int side_row;
    int word_row;
    int free_before;
    price_t near_price;
    price_t far_price;

    // Hash bank of the best level. The delete is carried out and the set is
    // written back empty.
    domain = level_model::domain_of(5, SIDE_SELL);
    near_price = apart_price(5, SIDE_SELL, 300, 300, 4);
    far_price = apart_price(5, SIDE_SELL, 300, near_price, 14);
    create(5, SIDE_SELL, 300, level);
    create(5, SIDE_SELL, near_price, level);
    create(5, SIDE_SELL, far_price, level);
    first = env.model.level_of(domain, 300);
    second = env.model.level_of(domain, int'(near_price));
    third = env.model.level_of(domain, int'(far_price));
    bank = env.model.bank_of(first);
    set_index = env.model.hash(bank, 5, SIDE_SELL, 300);
    repeat (20) @(negedge clk);
    free_before = free_levels();
    env.ecc_events.delete();

    flip(3, bank, set_index, 17);
    flip(3, bank, set_index, 40);
    run_op(0, live_delete(first), rsp);
    expect_event("delete, hash bank", 1, 3, (bank << SET_W) | set_index, 5);
    expect_free("delete carried out, hash bank", free_before + 1);
    run_op(0, level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, level_t'(first)), rsp);
    simple_op(LVL_BEST, 5, SIDE_SELL, 0, rsp);
    expect_price("best after the delete with a lost set", rsp, near_price);
    simple_op(LVL_RANGE, 5, SIDE_SELL, 0, rsp);
    simple_op(LVL_LOOKUP, 5, SIDE_SELL, 300, rsp);
    simple_op(LVL_LOOKUP, 5, SIDE_SELL, near_price, rsp);
    expect_no_event("hash bank written back");

    // Side row. The side goes back empty with anchor 0, and its levels are
    // then deleted one by one.
    side_row = domain;
    flip(11, 0, side_row, 70);
    flip(11, 0, side_row, 5);
    expect_fault(live_delete(second));
    expect_event("delete, side row", 1, 11, side_row, 5);
    expect_free("faulted delete, side row", free_before + 1);
    run_op(0, level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, level_t'(second)), rsp);
    simple_op(LVL_LOOKUP, 5, SIDE_SELL, near_price, rsp);
    own_check(level_env::make_req(LVL_BEST, 5, SIDE_SELL), "best of the emptied side",
              LVL_NOT_FOUND, rsp);
    own_check(level_env::make_req(LVL_RANGE, 5, SIDE_SELL), "range of the emptied side",
              LVL_NOT_FOUND, rsp);

    run_op(0, live_delete(second), rsp);
    expect_free("second delete, side row", free_before + 2);
    run_op(0, live_delete(third), rsp);
    expect_free("last level of the emptied side", free_before + 3);
    simple_op(LVL_BEST, 5, SIDE_SELL, 0, rsp);
    expect_no_event("side row written back");

    // Start word. The word goes back zero and the side empty with its anchor.
    domain = level_model::domain_of(6, SIDE_SELL);
    simple_op(LVL_SET_ANCHOR, 6, SIDE_SELL, 100, rsp);
    create(6, SIDE_SELL, 300, level);
    create(6, SIDE_SELL, 310, level);
    create(6, SIDE_SELL, 900, level);
    first = env.model.level_of(domain, 300);
    second = env.model.level_of(domain, 310);
    third = env.model.level_of(domain, 900);
    side_row = domain;
    word_row = side_row * 32 + 300 / 64;
    repeat (20) @(negedge clk);
    free_before = free_levels();
    env.ecc_events.delete();

    flip(5, 0, word_row, 9);
    flip(5, 0, word_row, 30);
    expect_fault(live_delete(first));
    expect_event("delete, start word", 1, 5, word_row, 6);
    expect_free("faulted delete, start word", free_before);
    run_op(0, level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, level_t'(first)), rsp);
    simple_op(LVL_LOOKUP, 6, SIDE_SELL, 300, rsp);
    own_check(level_env::make_req(LVL_BEST, 6, SIDE_SELL), "best after a lost start word",
              LVL_NOT_FOUND, rsp);
    if (rsp.anchor != 100)
      env.model.error($sformatf("anchor %0d after a lost start word", rsp.anchor));

    run_op(0, live_delete(first), rsp);
    run_op(0, live_delete(third), rsp);
    run_op(0, live_delete(second), rsp);
    expect_free("levels of a lost start word", free_before + 3);
    simple_op(LVL_BEST, 6, SIDE_SELL, 0, rsp);
    create(6, SIDE_SELL, 320, level);
    simple_op(LVL_BEST, 6, SIDE_SELL, 0, rsp);
    expect_price("best after the word was written again", rsp, 320);
    expect_no_event("start word written back");

    // Second word of a delete's search. The level is already freed when the
    // search meets the word, so the answer is LVL_OK and the side is left empty.
    domain = level_model::domain_of(7, SIDE_SELL);
    create(7, SIDE_SELL, 300, level);
    create(7, SIDE_SELL, 900, level);
    create(7, SIDE_SELL, 1000, level);
    first = env.model.level_of(domain, 300);
    second = env.model.level_of(domain, 900);
    third = env.model.level_of(domain, 1000);
    word_row = domain * 32 + 900 / 64;
    repeat (20) @(negedge clk);
    free_before = free_levels();
    env.ecc_events.delete();

    flip(5, 0, word_row, 9);
    flip(5, 0, word_row, 30);
    run_op(0, live_delete(first), rsp);
    expect_event("delete search, second word", 1, 5, word_row, 7);
    expect_free("delete with a faulted search", free_before + 1);
    own_check(level_env::make_req(LVL_BEST, 7, SIDE_SELL), "best after a faulted search",
              LVL_NOT_FOUND, rsp);
    run_op(0, live_delete(second), rsp);
    run_op(0, live_delete(third), rsp);
    expect_free("levels after a faulted search", free_before + 3);
    expect_no_event("retired second word");
    create(7, SIDE_SELL, 900, level);
    simple_op(LVL_BEST, 7, SIDE_SELL, 0, rsp);
    expect_price("best after the second word was written again", rsp, 900);
    expect_no_event("second word written again");

    // A way lost to another key's faulted create. An add at the price then
    // makes a second level there, and the delete of the first one frees only
    // its record and hands the best price to the second.
    domain = level_model::domain_of(4, SIDE_SELL);
    create(4, SIDE_SELL, 500, level);
    first = env.model.level_of(domain, 500);
    bank = env.model.bank_of(first);
    set_index = env.model.hash(bank, 4, SIDE_SELL, 500);
    near_price = '0;
    for (int b = 0; b < 2048; b++) begin
      if (b != 500 && near_price == '0 && env.model.hash(bank, 4, SIDE_SELL, b) == set_index) begin
        near_price = price_t'(b);
      end
    end
    repeat (20) @(negedge clk);
    free_before = free_levels();
    env.ecc_events.delete();

    flip(3, bank, set_index, 17);
    flip(3, bank, set_index, 40);
    expect_fault(create_req(4, SIDE_SELL, near_price));
    expect_event("create, hash bank", 1, 3, (bank << SET_W) | set_index, 4);
    expect_free("faulted create", free_before);
    own_check(level_env::make_req(LVL_LOOKUP, 4, SIDE_SELL, 500),
              "lookup after the create lost the way", LVL_NOT_FOUND, rsp);

    begin
      level_req_t again;
      again = create_req(4, SIDE_SELL, 500);
      own_check(again, "second level at the price", LVL_OK, rsp);
      second = int'(rsp.level);
      if (second == first) env.model.error("second level got the first one's index");
      expect_free("second level at the price", free_before - 1);
      own_check(level_env::make_req(LVL_LOOKUP, 4, SIDE_SELL, 500), "lookup of the second level",
                LVL_OK, rsp);
      if (int'(rsp.level) != second)
        env.model.error($sformatf("lookup found level %0d", rsp.level));

      run_op(0, live_delete(first), rsp);
      expect_free("delete of the first level", free_before);
      own_check(level_env::make_req(LVL_BEST, 4, SIDE_SELL), "best after the first level left",
                LVL_OK, rsp);
      if (rsp.price != 500 || int'(rsp.level) != second) begin
        env.model.error(
            $sformatf(
            "best price %0d level %0d, expected 500 level %0d", rsp.price, rsp.level, second));
      end

      again = level_env::make_req(LVL_DELETE, '0, SIDE_BUY, '0, level_t'(second));
      again.record = level_env::random_record(4, SIDE_SELL, 500);
      own_check(again, "delete of the second level", LVL_OK, rsp);
      expect_free("delete of the second level", free_before + 1);
      simple_op(LVL_BEST, 4, SIDE_SELL, 0, rsp);
      expect_no_event("second level at the price");
    end
  endtask

  // Hash sets shared by two instruments. Every operation that reads a set
  // that does not decode writes it back empty: a lookup, a create, a delete
  // and the lookup of a search. The delete is still carried out.
  price_t shared_prices[$];
  instr_t shared_instruments[$];

  task automatic shared_create(int instrument, price_t price);
    level_t level;
    create(instrument, SIDE_SELL, price, level);
    shared_instruments.push_back(instr_t'(instrument));
    shared_prices.push_back(price);
  endtask

  // Level A of instrument 1 and level B of instrument 2 in one set of bank 0.
  // Levels of instrument 3 fill bank 1 until B's key also goes to bank 0.
  task automatic shared_set(output int level_a, output int level_b, output price_t price_b,
                            output int set_index);
    int bank;
    bit found;
    shared_create(1, 100);
    level_a = env.model.level_of(level_model::domain_of(1, SIDE_SELL), 100);
    if (env.model.bank_of(level_a) != 0) $fatal(1, "FAIL %s: level A not in bank 0", test_name);
    set_index = env.model.hash(0, 1, SIDE_SELL, 100);
    found = 1'b0;
    price_b = '0;
    for (int f = 0; f < 40 && !found; f++) begin
      for (int p = 0; p < 2048 && !found; p++) begin
        if (env.model.hash(
                0, 2, SIDE_SELL, p
            ) == set_index && env.model.create_fits(
                2, SIDE_SELL, p, bank
            ) && bank == 0) begin
          found   = 1'b1;
          price_b = price_t'(p);
        end
      end
      if (!found) shared_create(3, price_t'(f * 37 + 5));
    end
    if (!found) $fatal(1, "FAIL %s: no key of instrument 2 shares the set", test_name);
    shared_create(2, price_b);
    level_b = env.model.level_of(level_model::domain_of(2, SIDE_SELL), int'(price_b));
    if (env.model.bank_of(level_b) != 0) $fatal(1, "FAIL %s: level B not in bank 0", test_name);
    repeat (20) @(negedge clk);
    env.ecc_events.delete();
  endtask

  task automatic shared_cleanup();
    while (shared_prices.size() != 0) begin
      instr_t instrument;
      price_t price;
      instrument = shared_instruments.pop_front();
      price = shared_prices.pop_front();
      if (env.model.is_occupied(level_model::domain_of(instrument, SIDE_SELL), int'(price[10:0])))
        delete_level(instrument, SIDE_SELL, price);
    end
    expect_free("every level deleted", LEVEL_COUNT);
    expect_no_event("every level deleted");
  endtask

  task automatic damage_set(int set_index);
    flip(3, 0, set_index, 17);
    flip(3, 0, set_index, 40);
  endtask

  // Both entries are gone and the set decodes
  task automatic expect_set_empty(string what, price_t price_b);
    level_rsp_t rsp;
    own_check(level_env::make_req(LVL_LOOKUP, 1, SIDE_SELL, 100), {what, ", level A"},
              LVL_NOT_FOUND, rsp);
    own_check(level_env::make_req(LVL_LOOKUP, 2, SIDE_SELL, price_b), {what, ", level B"},
              LVL_NOT_FOUND, rsp);
    expect_no_event({what, ", set written back"});
  endtask

  task automatic test_hash_set();
    level_rsp_t rsp;
    int level_a;
    int level_b;
    int set_index;
    price_t price_b;
    price_t price_c;

    // Lookup
    shared_set(level_a, level_b, price_b, set_index);
    damage_set(set_index);
    expect_fault(level_env::make_req(LVL_LOOKUP, 1, SIDE_SELL, 100));
    expect_event("lookup", 1, 3, set_index, 1);
    expect_set_empty("after the lookup", price_b);
    shared_cleanup();

    // Create of a third instrument's key in the same set
    shared_set(level_a, level_b, price_b, set_index);
    price_c = '0;
    for (int p = 2047; p >= 0; p--) begin
      if (env.model.hash(0, 4, SIDE_SELL, p) == set_index) price_c = price_t'(p);
    end
    damage_set(set_index);
    expect_fault(create_req(4, SIDE_SELL, price_c));
    expect_event("create", 1, 3, set_index, 4);
    expect_free("faulted create", LEVEL_COUNT - shared_prices.size());
    expect_set_empty("after the create", price_b);
    own_check(level_env::make_req(LVL_LOOKUP, 4, SIDE_SELL, price_c),
              "lookup of the faulted create", LVL_NOT_FOUND, rsp);
    shared_cleanup();

    // Delete, carried out
    shared_set(level_a, level_b, price_b, set_index);
    damage_set(set_index);
    run_op(0, live_delete(level_a), rsp);
    expect_event("delete", 1, 3, set_index, 1);
    expect_free("delete carried out", LEVEL_COUNT - shared_prices.size() + 1);
    run_op(0, level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, level_t'(level_a)), rsp);
    simple_op(LVL_BEST, 1, SIDE_SELL, 0, rsp);
    own_check(level_env::make_req(LVL_LOOKUP, 2, SIDE_SELL, price_b), "after the delete, level B",
              LVL_NOT_FOUND, rsp);
    expect_no_event("after the delete, set written back");
    shared_cleanup();

    // Lookup of a search, which has no write slot of its own
    shared_set(level_a, level_b, price_b, set_index);
    damage_set(set_index);
    expect_fault(level_env::make_req(LVL_NEXT, 1, SIDE_SELL, 50));
    expect_event("search lookup", 1, 3, set_index, 1);
    expect_set_empty("after the search", price_b);
    shared_cleanup();
  endtask

  // Level record rows. A reader that cannot decode the identity answers a
  // fault with no record and writes nothing. A damaged body still gives the
  // identity and the counts kept with it. Only a mark writes the record lost,
  // reports its loss once, and after it every read answers a fault with no
  // new event.
  task automatic expect_event_owner(string what, bit uncorrectable, int ram_id, int address,
                                    bit instrument_valid, int instrument);
    repeat (8) @(negedge clk);
    if (env.ecc_events.size() != 1) begin
      env.model.error($sformatf("%s: %0d ECC events", what, env.ecc_events.size()));
    end else begin
      ecc_event_t event_seen;
      event_seen = env.ecc_events.pop_front();
      if (event_seen.uncorrectable != uncorrectable || int'(event_seen.ram_id) != ram_id ||
          int'(event_seen.address) != address || event_seen.instrument_valid != instrument_valid ||
          (instrument_valid && int'(event_seen.instrument) != instrument)) begin
        env.model.error($sformatf("%s: event %p", what, event_seen));
      end
    end
    env.ecc_events.delete();
  endtask

  task automatic expect_loss(string what, int orders, int buckets);
    repeat (8) @(negedge clk);
    if (losses_seen.size() != 1) begin
      env.model.error($sformatf("%s: %0d losses reported", what, losses_seen.size()));
    end else if (!losses_seen[0].level || int'(losses_seen[0].orders) != orders ||
                 int'(losses_seen[0].buckets) != buckets) begin
      env.model.error(
          $sformatf(
          "%s: loss %p, expected %0d orders %0d buckets", what, losses_seen[0], orders, buckets));
    end
    losses_seen.delete();
  endtask

  task automatic expect_no_loss(string what);
    repeat (8) @(negedge clk);
    if (losses_seen.size() != 0) begin
      env.model.error($sformatf("%s: %0d losses reported", what, losses_seen.size()));
    end
    losses_seen.delete();
  endtask

  task automatic read_record(int level, string what, level_status_e want, output level_rsp_t rsp);
    own_check(level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, level_t'(level)), what, want, rsp);
  endtask

  task automatic expect_record(string what, level_rec_t got, level_rec_t want);
    if (got != want) env.model.error($sformatf("%s: record %p, expected %p", what, got, want));
  endtask

  task automatic mark_lost(int level, string what);
    level_req_t req;
    level_rsp_t rsp;
    req = level_env::make_req(LVL_HOLD, '0, SIDE_BUY, '0, level_t'(level));
    req.record.valid = 1'b0;
    own_check(req, what, LVL_OK, rsp);
  endtask

  task automatic expect_row_kept(string what, int level, logic [511:0] row_before);
    if (512'(u_dut.u_records.backdoor_read_row(level)) != row_before) begin
      env.model.error($sformatf("%s: row %0d was written", what, level));
    end
  endtask

  task automatic test_records();
    level_rsp_t rsp;
    level_t level;
    level_rec_t live;
    level_rec_t want;
    logic [511:0] row;
    int first;
    int second;
    int third;
    int free;
    int domain;

    domain = level_model::domain_of(3, SIDE_SELL);
    create(3, SIDE_SELL, 500, level);
    create(3, SIDE_SELL, 600, level);
    create(3, SIDE_SELL, 700, level);
    create(3, SIDE_SELL, 800, level);
    first  = env.model.level_of(domain, 500);
    second = env.model.level_of(domain, 600);
    third  = env.model.level_of(domain, 700);
    free   = env.model.level_of(domain, 800);
    delete_level(3, SIDE_SELL, 800);
    repeat (20) @(negedge clk);
    env.ecc_events.delete();
    losses_seen.delete();

    // Single flips are corrected, and a corrected identity still names the owner
    flip(13, 0, first, 20);
    read_record(first, "identity single", LVL_OK, rsp);
    expect_record("identity single", rsp.record, env.model.pool[first]);
    expect_event_owner("identity single", 0, 13, first, 1, 3);
    flip(13, 0, first, 20);
    flip(4, 0, first, 30);
    read_record(first, "body single", LVL_OK, rsp);
    expect_record("body single", rsp.record, env.model.pool[first]);
    expect_event_owner("body single", 0, 4, first, 1, 3);
    flip(4, 0, first, 30);

    // Live record, identity lost: no record, no owner, nothing written
    live = env.model.pool[first];
    flip(13, 0, first, 20);
    flip(13, 0, first, 50);
    row = 512'(u_dut.u_records.backdoor_read_row(first));
    read_record(first, "identity double", LVL_FAULT, rsp);
    expect_record("identity double", rsp.record, '0);
    expect_event_owner("identity double", 1, 13, first, 0, 0);
    own_check(level_env::make_req(LVL_LOOKUP, 3, SIDE_SELL, 500), "lookup, identity double",
              LVL_FAULT, rsp);
    expect_event_owner("lookup, identity double", 1, 13, first, 0, 0);
    expect_row_kept("identity double", first, row);
    expect_no_loss("identity double before the mark");

    // The mark counts the body's orders and buckets once
    mark_lost(first, "mark, identity lost");
    expect_loss("mark, identity lost", int'(live.order_count), int'(live.bucket_count));
    expect_no_event("mark, identity lost");
    read_record(first, "read of a record marked lost", LVL_FAULT, rsp);
    expect_record("read of a record marked lost", rsp.record, '0);
    own_check(level_env::make_req(LVL_LOOKUP, 3, SIDE_SELL, 500), "lookup of a record marked lost",
              LVL_FAULT, rsp);
    expect_no_event("reads of a record marked lost");
    mark_lost(first, "second mark");
    expect_no_loss("second mark");
    expect_no_event("second mark");

    // Live record, body lost: the identity and its count copies come back
    live = env.model.pool[second];
    flip(4, 0, second, 3);
    flip(4, 0, second, 100);
    row = 512'(u_dut.u_records.backdoor_read_row(second));
    read_record(second, "body double", LVL_FAULT, rsp);
    want = '0;
    want.valid = 1'b1;
    want.instrument = live.instrument;
    want.side = live.side;
    want.price = live.price;
    want.order_count = live.order_count;
    want.bucket_count = live.bucket_count;
    expect_record("body double", rsp.record, want);
    expect_event_owner("body double", 1, 4, second, 1, 3);
    expect_row_kept("body double", second, row);
    mark_lost(second, "mark, body lost");
    expect_loss("mark, body lost", int'(live.order_count), int'(live.bucket_count));
    read_record(second, "read after the mark, body lost", LVL_FAULT, rsp);
    expect_record("read after the mark, body lost", rsp.record, '0);
    expect_no_event("mark, body lost");

    // Both codewords lost: the mark counts the record alone
    flip(13, 0, third, 1);
    flip(13, 0, third, 60);
    flip(4, 0, third, 7);
    flip(4, 0, third, 90);
    read_record(third, "both lost", LVL_FAULT, rsp);
    expect_record("both lost", rsp.record, '0);
    repeat (8) @(negedge clk);
    if (env.ecc_events.size() != 2) begin
      env.model.error($sformatf("both lost: %0d ECC events", env.ecc_events.size()));
    end
    env.ecc_events.delete();
    mark_lost(third, "mark, both lost");
    expect_loss("mark, both lost", 0, 0);
    read_record(third, "read after the mark, both lost", LVL_FAULT, rsp);
    expect_no_event("mark, both lost");

    // Free record: a lost identity still answers a fault, a lost body names
    // no owner, and nothing is written
    flip(13, 0, free, 20);
    flip(13, 0, free, 50);
    row = 512'(u_dut.u_records.backdoor_read_row(free));
    read_record(free, "free record, identity double", LVL_FAULT, rsp);
    expect_record("free record, identity double", rsp.record, '0);
    expect_event_owner("free record, identity double", 1, 13, free, 0, 0);
    expect_row_kept("free record, identity double", free, row);
    flip(13, 0, free, 20);
    flip(13, 0, free, 50);
    flip(4, 0, free, 3);
    flip(4, 0, free, 100);
    row = 512'(u_dut.u_records.backdoor_read_row(free));
    read_record(free, "free record, body double", LVL_FAULT, rsp);
    expect_record("free record, body double", rsp.record, '0);
    expect_event_owner("free record, body double", 1, 4, free, 0, 0);
    expect_row_kept("free record, body double", free, row);
    mark_lost(free, "mark of a free record");
    read_record(free, "free record restored", LVL_OK, rsp);
    expect_record("free record restored", rsp.record, '0);
    expect_no_event("free record restored");
    expect_no_loss("free record");
  endtask

  // Held levels, written and deleted with hold from the purge port
  task automatic port_check(int port, level_req_t req, string what, level_status_e want,
                            output level_rsp_t rsp);
    env.model.test_checks_next = 1'b1;
    run_op(port, req, rsp);
    env.model.checks++;
    if (rsp.status != want) begin
      env.model.error($sformatf("%s: status %s, expected %s", what, rsp.status.name(), want.name()
                      ));
    end
  endtask

  task automatic expect_held(string what, level_rsp_t rsp, bit want);
    if (rsp.held != want)
      env.model.error($sformatf("%s: held %0d, expected %0d", what, rsp.held, want));
  endtask

  task automatic test_held();
    level_rsp_t rsp;
    level_req_t req;
    level_t level;
    level_rec_t live;
    level_rec_t want;
    int kept;
    int emptied;
    int plain;
    int damaged;
    int domain;
    int free_before;

    domain = level_model::domain_of(2, SIDE_BUY);
    create(2, SIDE_BUY, 300, level);
    create(2, SIDE_BUY, 301, level);
    create(2, SIDE_BUY, 302, level);
    kept = env.model.level_of(domain, 300);
    emptied = env.model.level_of(domain, 301);
    plain = env.model.level_of(domain, 302);
    env.ecc_events.delete();
    losses_seen.delete();

    // A level that keeps orders: only the purge still reads it
    live = env.model.pool[kept];
    live.order_count = 17'd6;
    live.total_quantity = 48'd600;
    req = level_env::make_req(LVL_WRITE, 2, SIDE_BUY, '0, level_t'(kept));
    req.record = live;
    req.hold = 1'b1;
    port_check(ldw_level_pkg::PORT_PRG, req, "held write", LVL_OK, rsp);
    env.model.pool[kept] = live;
    read_record(kept, "update read of a held level", LVL_FAULT, rsp);
    port_check(ldw_level_pkg::PORT_WALK, level_env::make_req(
               LVL_READ, '0, SIDE_BUY, '0, level_t'(kept)), "walk read of a held level", LVL_FAULT,
               rsp);
    own_check(level_env::make_req(LVL_LOOKUP, 2, SIDE_BUY, 300), "lookup of a held level",
              LVL_FAULT, rsp);
    port_check(ldw_level_pkg::PORT_PRG, level_env::make_req(
               LVL_READ, '0, SIDE_BUY, '0, level_t'(kept)), "purge read of a held level", LVL_OK,
               rsp);
    expect_record("purge read of a held level", rsp.record, live);
    expect_held("purge read of a held level", rsp, 1'b1);
    simple_op(LVL_BEST, 2, SIDE_BUY, 0, rsp);
    expect_price("best bid with a held level", rsp, 302);
    expect_no_event("reads of a held level");
    expect_no_loss("reads of a held level");

    // The update port cannot hold a level
    req = level_env::make_req(LVL_WRITE, 2, SIDE_BUY, '0, level_t'(plain));
    req.record = env.model.pool[plain];
    req.hold = 1'b1;
    run_op(0, req, rsp);
    read_record(plain, "update read after a write with hold from the update port", LVL_OK, rsp);
    expect_held("update read after a write with hold from the update port", rsp, 1'b0);

    // A held level that is emptied leaves the book but keeps its record
    free_before = free_levels();
    req = live_delete(emptied);
    req.hold = 1'b1;
    port_check(ldw_level_pkg::PORT_PRG, req, "held delete", LVL_OK, rsp);
    want = '0;
    want.instrument = 8'd2;
    want.side = SIDE_BUY;
    want.price = 16'd301;
    env.model.remove(emptied);
    env.model.lost_records++;
    expect_free("held delete", free_before);
    simple_op(LVL_LOOKUP, 2, SIDE_BUY, 301, rsp);
    read_record(emptied, "update read of a held record out of the book", LVL_OK, rsp);
    expect_record("update read of a held record out of the book", rsp.record, want);
    port_check(ldw_level_pkg::PORT_PRG, level_env::make_req(
               LVL_READ, '0, SIDE_BUY, '0, level_t'(emptied)),
               "purge read of a held record out of the book", LVL_OK, rsp);
    expect_record("purge read of a held record out of the book", rsp.record, want);
    expect_held("purge read of a held record out of the book", rsp, 1'b1);
    create(2, SIDE_BUY, 301, level);
    if (int'(level) == emptied) env.model.error("a held record was created again");
    simple_op(LVL_BEST, 2, SIDE_BUY, 0, rsp);
    expect_price("best bid after the held delete", rsp, 302);

    // A held record is off the free stack, so a lost identity is counted
    create(2, SIDE_BUY, 303, level);
    damaged = env.model.level_of(domain, 303);
    req = live_delete(damaged);
    req.hold = 1'b1;
    port_check(ldw_level_pkg::PORT_PRG, req, "held delete of the record to damage", LVL_OK, rsp);
    env.model.remove(damaged);
    env.model.lost_records++;
    flip(13, 0, damaged, 20);
    flip(13, 0, damaged, 50);
    read_record(damaged, "held record, identity double", LVL_FAULT, rsp);
    expect_event_owner("held record, identity double", 1, 13, damaged, 0, 0);
    mark_lost(damaged, "mark of a held record");
    expect_loss("mark of a held record", 0, 0);

    // The recovery returns the record to the free stack
    free_before = free_levels();
    port_check(ldw_level_pkg::PORT_PRG, level_env::make_req(
               LVL_RELEASE, '0, SIDE_BUY, '0, level_t'(emptied)), "release", LVL_OK, rsp);
    env.model.lost_records--;
    expect_free("release", free_before + 1);
    read_record(emptied, "read after the release", LVL_OK, rsp);
    expect_record("read after the release", rsp.record, '0);
    expect_held("read after the release", rsp, 1'b0);

    // A held record out of the book with a damaged body still names its
    // instrument, and the release writes both words fresh
    create(2, SIDE_BUY, 304, level);
    damaged = env.model.level_of(domain, 304);
    req = live_delete(damaged);
    req.hold = 1'b1;
    port_check(ldw_level_pkg::PORT_PRG, req, "held delete of the record with a damaged body",
               LVL_OK, rsp);
    env.model.remove(damaged);
    env.model.lost_records++;
    flip(4, 0, damaged, 3);
    flip(4, 0, damaged, 100);
    want = '0;
    want.instrument = 8'd2;
    want.side = SIDE_BUY;
    want.price = 16'd304;
    port_check(ldw_level_pkg::PORT_PRG, level_env::make_req(
               LVL_READ, '0, SIDE_BUY, '0, level_t'(damaged)),
               "purge read of a held record with a damaged body", LVL_FAULT, rsp);
    expect_record("purge read of a held record with a damaged body", rsp.record, want);
    expect_held("purge read of a held record with a damaged body", rsp, 1'b1);
    expect_event_owner("purge read of a held record with a damaged body", 1, 4, damaged, 1, 2);
    free_before = free_levels();
    port_check(ldw_level_pkg::PORT_PRG, level_env::make_req(
               LVL_RELEASE, '0, SIDE_BUY, '0, level_t'(damaged)),
               "release of a record with a damaged body", LVL_OK, rsp);
    env.model.lost_records--;
    expect_free("release of a record with a damaged body", free_before + 1);
    read_record(damaged, "read after the release of a damaged record", LVL_OK, rsp);
    expect_record("read after the release of a damaged record", rsp.record, '0);
    expect_no_event("read after the release of a damaged record");

    // The recovery deletes a held level with hold clear, which frees it
    free_before = free_levels();
    port_check(ldw_level_pkg::PORT_PRG, live_delete(kept), "delete of a held level", LVL_OK, rsp);
    env.model.remove(kept);
    expect_free("delete of a held level", free_before + 1);
    simple_op(LVL_LOOKUP, 2, SIDE_BUY, 300, rsp);
    simple_op(LVL_BEST, 2, SIDE_BUY, 0, rsp);
    expect_price("best bid after the recovery delete", rsp, 302);
    expect_no_event("held levels");
  endtask

  // Free stack entry that does not decode: its record is lost, reported once
  // with no orders or buckets, and the pool is one record short
  task automatic fill_pool();
    int tries;
    tries = 0;
    while (env.model.live_count < LEVEL_COUNT && tries < 100000) begin
      int instrument;
      side_e side;
      int band_bit;
      int bank;
      instrument = $urandom_range(INSTR_COUNT - 1);
      side = side_e'($urandom_range(1));
      band_bit = $urandom_range(2047);
      tries++;
      if (!env.model.is_occupied(
              level_model::domain_of(instr_t'(instrument), side), band_bit
          ) && env.model.create_fits(
              instr_t'(instrument), side, band_bit, bank
          )) begin
        level_rsp_t rsp;
        run_op(0, create_req(instrument, side, price_t'(band_bit)), rsp);
      end
    end
    if (env.model.live_count != LEVEL_COUNT) begin
      env.model.error($sformatf("pool holds %0d levels", env.model.live_count));
    end
  endtask

  task automatic test_free_stack();
    int levels[$];
    fill_pool();
    foreach (env.model.live_domain[l]) levels.push_back(l);
    for (int i = 0; i < 10; i++) begin
      level_rsp_t rsp;
      run_op(0, live_delete(levels[i]), rsp);
    end
    repeat (20) @(negedge clk);
    if (int'(u_dut.u_pool.stack_count) != 6) begin
      env.model.error($sformatf("%0d entries on the free stack", u_dut.u_pool.stack_count));
    end
    env.ecc_events.delete();
    losses_seen.delete();
    u_dut.u_pool.u_stack.flip_bit(0, 2);
    u_dut.u_pool.u_stack.flip_bit(0, 5);
    env.model.lost_records = 1;
    for (int i = 0; i < 10; i++) begin
      int instrument;
      side_e side;
      int band_bit;
      int bank;
      level_rsp_t rsp;
      do begin
        instrument = $urandom_range(INSTR_COUNT - 1);
        side = side_e'($urandom_range(1));
        band_bit = $urandom_range(2047);
      end while (env.model.is_occupied(
          level_model::domain_of(instr_t'(instrument), side), band_bit
      ) || !env.model.create_fits(
          instr_t'(instrument), side, band_bit, bank
      ));
      run_op(0, create_req(instrument, side, price_t'(band_bit)), rsp);
    end
    expect_event_owner("free stack entry", 1, 6, 0, 0, 0);
    expect_loss("free stack entry", 0, 0);
    expect_free("pool after the lost entry", 0);
  endtask

  // Recovery sweep over instruments 1 and 5. Every hash entry of a masked
  // instrument goes, and every side row of one is written empty with its
  // anchor kept when it decoded. Instrument 2 trades on one port and
  // instrument 6 on another while the sweep runs, and a damaged set and a
  // damaged side row are written back on the way.
  function automatic bit swept(int instrument);
    return instrument == 1 || instrument == 5;
  endfunction

  function automatic bit hash_entry_masked(int bank, int set_index);
    ldw_level_pkg::hash_set_t row;
    if (bank == 0) row = u_dut.g_bank[0].u_hash.backdoor_read_codeword(set_index);
    else row = u_dut.g_bank[1].u_hash.backdoor_read_codeword(set_index);
    for (int w = 0; w < 8; w++) begin
      if (row[w].valid && swept(int'(row[w].tag.instrument))) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic test_sweep();
    level_rsp_t rsp;
    level_t level;
    int masked_levels[$];
    int damaged_bank;
    int damaged_set;
    int damaged_row;
    int instruments[4] = '{1, 2, 5, 6};
    longint start;
    longint sweep_cycles;

    simple_op(LVL_SET_ANCHOR, 1, SIDE_SELL, 1000, rsp);
    simple_op(LVL_SET_ANCHOR, 5, SIDE_BUY, 2000, rsp);
    foreach (instruments[i]) begin
      for (int s = 0; s < 2; s++) begin
        for (int n = 0; n < 6; n++) begin
          int band_bit;
          int bank;
          band_bit = 100 + 150 * n + 7 * instruments[i];
          if (env.model.create_fits(instr_t'(instruments[i]), side_e'(s), band_bit, bank)) begin
            create(instruments[i], side_e'(s), price_t'(band_bit), level);
          end
        end
      end
    end

    // A set that holds masked entries alone, damaged
    damaged_set = -1;
    foreach (env.model.live_domain[l]) begin
      if (damaged_set < 0 && swept(env.model.live_domain[l] / 2)) begin
        int bank;
        int set_index;
        bit alone;
        bank = env.model.bank_of(l);
        set_index = env.model.hash(
            bank,
            instr_t'(env.model.live_domain[l] / 2),
            side_e'(env.model.live_domain[l] % 2),
            env.model.live_bit[l]
        );
        alone = 1'b1;
        foreach (env.model.live_domain[m]) begin
          if (!swept(
                  env.model.live_domain[m] / 2
              ) && env.model.bank_of(
                  m
              ) == bank && env.model.hash(
                  bank,
                  instr_t'(env.model.live_domain[m] / 2),
                  side_e'(env.model.live_domain[m] % 2),
                  env.model.live_bit[m]
              ) == set_index)
            alone = 1'b0;
        end
        if (alone) begin
          damaged_bank = bank;
          damaged_set  = set_index;
        end
      end
    end
    if (damaged_set < 0) $fatal(1, "FAIL %s: no set of masked entries alone", test_name);
    damaged_row = level_model::domain_of(5, SIDE_BUY);
    repeat (20) @(negedge clk);
    env.ecc_events.delete();
    flip(3, damaged_bank, damaged_set, 17);
    flip(3, damaged_bank, damaged_set, 40);
    flip(11, 0, damaged_row, 70);
    flip(11, 0, damaged_row, 5);

    // Sweep with trading on two other instruments
    @(negedge clk);
    sweep.mask = '0;
    sweep.mask[1] = 1'b1;
    sweep.mask[5] = 1'b1;
    sweep.active = 1'b1;
    start = cycle;
    for (int n = 0; n < 30; n++) begin
      int band_bit;
      int bank;
      band_bit = 1500 + 11 * n;
      if (env.model.hash(
              damaged_bank, 2, SIDE_SELL, band_bit
          ) != damaged_set && env.model.create_fits(
              2, SIDE_SELL, band_bit, bank
          ))
        env.clients[0].send(create_req(2, SIDE_SELL, price_t'(band_bit)));
      env.clients[0].send(level_env::make_req(LVL_BEST, 2, SIDE_SELL));
      env.clients[1].send(level_env::make_req(LVL_NEXT, 6, SIDE_BUY, 2047));
      env.clients[1].send(level_env::make_req(LVL_RANGE, 6, SIDE_SELL));
    end
    while (!sweep.done) @(negedge clk);
    sweep_cycles = cycle - start;
    sweep.active = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (sweep.done) env.model.error("done still high after active fell");
    wait_idle();
    $display("%s: sweep of %0d sets and 2 masked instruments took %0d cycles", test_name,
             LEVEL_SETS, sweep_cycles);

    // Events of the two damaged words, nothing else
    repeat (8) @(negedge clk);
    if (env.ecc_events.size() != 2) begin
      env.model.error($sformatf("sweep: %0d ECC events", env.ecc_events.size()));
    end
    foreach (env.ecc_events[i]) begin
      ecc_event_t event_seen;
      event_seen = env.ecc_events[i];
      if (!event_seen.uncorrectable ||
          !(event_seen.ram_id == RAM_LEVEL_HASH && !event_seen.instrument_valid &&
            int'(event_seen.address) == ((damaged_bank << SET_W) | damaged_set) ||
            event_seen.ram_id == RAM_LEVEL_SIDE && event_seen.instrument_valid &&
            event_seen.instrument == 5 && int'(event_seen.address) == damaged_row)) begin
        env.model.error($sformatf("sweep: event %p", event_seen));
      end
    end
    env.ecc_events.delete();

    // No hash entry of a masked instrument is left
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < LEVEL_SETS; i++) begin
        if (hash_entry_masked(b, i)) begin
          env.model.error($sformatf("sweep: bank %0d set %0d holds a masked entry", b, i));
        end
      end
    end

    // The masked levels leave the model. Their records stay allocated, as
    // the recovery pass frees them before a real sweep.
    foreach (env.model.live_domain[l]) begin
      if (swept(env.model.live_domain[l] / 2)) masked_levels.push_back(l);
    end
    foreach (masked_levels[i]) begin
      env.model.remove(masked_levels[i]);
      env.model.lost_records++;
    end

    // Masked sides are empty with their anchors, others trade on
    foreach (instruments[i]) begin
      for (int s = 0; s < 2; s++) begin
        simple_op(LVL_BEST, instruments[i], side_e'(s), 0, rsp);
        simple_op(LVL_RANGE, instruments[i], side_e'(s), 0, rsp);
      end
    end
    simple_op(LVL_LOOKUP, 1, SIDE_SELL, 100 + 7, rsp);
    simple_op(LVL_LOOKUP, 2, SIDE_SELL, 100 + 14, rsp);
    own_check(level_env::make_req(LVL_BEST, 5, SIDE_BUY), "anchor of a damaged side row",
              LVL_NOT_FOUND, rsp);
    if (rsp.anchor != 0) env.model.error($sformatf("damaged side row kept anchor %0d", rsp.anchor));
    own_check(level_env::make_req(LVL_BEST, 1, SIDE_SELL), "anchor of a swept side row",
              LVL_NOT_FOUND, rsp);
    if (rsp.anchor != 1000) env.model.error($sformatf("swept side row anchor %0d", rsp.anchor));
    env.model.anchor[damaged_row] = '0;
    create(1, SIDE_SELL, 1005, level);
    create(5, SIDE_BUY, 30, level);
    simple_op(LVL_BEST, 1, SIDE_SELL, 0, rsp);
    expect_price("best after the sweep", rsp, 1005);
    simple_op(LVL_NEXT, 5, SIDE_BUY, 2047, rsp);
    expect_no_event("after the sweep");
  endtask

  // Recovery sweep after a damaged hash set. A lookup meets a damaged set in
  // bank 0 that holds levels of instruments 1, 2 and possibly 3, and the
  // levels that were in it are deleted. The sweep then covers instruments 1
  // and 5 while instruments 2, 3 and 6 read their next prices, and after it
  // every level they have is reached by a next. The checker must keep these
  // nexts under its level-found check outside the damaged set.
  task automatic test_sweep_damaged();
    level_rsp_t rsp;
    level_t level;
    int level_a;
    int level_b;
    int set_index;
    price_t price_b;
    int damaged[$];
    int masked_levels[$];
    int instruments[4] = '{1, 2, 5, 6};
    int readers[3] = '{2, 3, 6};
    longint start;

    shared_set(level_a, level_b, price_b, set_index);
    foreach (instruments[i]) begin
      for (int s = 0; s < 2; s++) begin
        for (int n = 0; n < 6; n++) begin
          int band_bit;
          int bank;
          band_bit = 300 + 150 * n + 7 * instruments[i];
          if (env.model.hash(
                  0, instr_t'(instruments[i]), side_e'(s), band_bit
              ) != set_index && !env.model.is_occupied(
                  level_model::domain_of(instr_t'(instruments[i]), side_e'(s)), band_bit
              ) && env.model.create_fits(
                  instr_t'(instruments[i]), side_e'(s), band_bit, bank
              )) begin
            create(instruments[i], side_e'(s), price_t'(band_bit), level);
          end
        end
      end
    end

    // Damaged set met by a lookup, then every level that was in it deleted
    damage_set(set_index);
    expect_fault(level_env::make_req(LVL_LOOKUP, 1, SIDE_SELL, 100));
    expect_event("lookup", 1, 3, set_index, 1);
    foreach (env.model.live_domain[l]) begin
      if (env.model.bank_of(
              l
          ) == 0 && env.model.hash(
              0,
              instr_t'(env.model.live_domain[l] / 2),
              side_e'(env.model.live_domain[l] % 2),
              env.model.live_bit[l]
          ) == set_index)
        damaged.push_back(l);
    end
    foreach (damaged[i]) run_op(0, live_delete(damaged[i]), rsp);
    expect_no_event("levels of the damaged set deleted");
    $display("%s: set %0d of bank 0 damaged, %0d levels in it deleted", test_name, set_index,
             damaged.size());

    // Sweep while the other instruments read their next prices
    @(negedge clk);
    sweep.mask = '0;
    sweep.mask[1] = 1'b1;
    sweep.mask[5] = 1'b1;
    sweep.active = 1'b1;
    start = cycle;
    while (!sweep.done) begin
      foreach (readers[r]) begin
        side_e  side;
        price_t from;
        side = side_e'($urandom_range(1));
        from = price_t'($urandom_range(2047));
        if (env.clients[1].send_queue.size() < 4) begin
          env.clients[1].send(level_env::make_req(LVL_NEXT, instr_t'(readers[r]), side, from));
        end
      end
      @(negedge clk);
    end
    $display("%s: sweep from cycle %0d to %0d", test_name, start, cycle);
    sweep.active = 1'b0;
    wait_idle();

    foreach (env.model.live_domain[l]) begin
      if (swept(env.model.live_domain[l] / 2)) masked_levels.push_back(l);
    end
    foreach (masked_levels[i]) begin
      env.model.remove(masked_levels[i]);
      env.model.lost_records++;
    end

    // A next from every level left, and from new levels of the swept instruments
    foreach (env.model.live_domain[l]) begin
      env.clients[l%2].send(level_env::make_req(
                            LVL_NEXT,
                            instr_t'(env.model.live_domain[l] / 2),
                            side_e'(env.model.live_domain[l] % 2),
                            price_t'(env.model.live_bit[l])
                            ));
    end
    wait_idle();
    create(1, SIDE_SELL, 500, level);
    create(1, SIDE_SELL, 900, level);
    create(5, SIDE_BUY, 700, level);
    create(5, SIDE_BUY, 200, level);
    simple_op(LVL_NEXT, 1, SIDE_SELL, 0, rsp);
    expect_price("next after the sweep", rsp, 500);
    simple_op(LVL_NEXT, 1, SIDE_SELL, 500, rsp);
    expect_price("next after the sweep", rsp, 900);
    simple_op(LVL_NEXT, 5, SIDE_BUY, 2047, rsp);
    expect_price("next after the sweep", rsp, 700);
    expect_no_event("after the sweep");
  endtask

  // Set sweep at any instrument count, with hash entries whose codes are at
  // or above INSTR_COUNT planted in free ways. Every way whose code has its
  // mask bit set must leave, and every other way must stay as it was.
  localparam int INSTR_SPACE = 1 << INSTR_W;

  typedef logic [INSTR_SPACE-1:0] mask_t;

  int planted;
  int removed_total;

  function automatic ldw_level_pkg::hash_set_t read_set(int bank, int set_index);
    if (bank == 0) return u_dut.g_bank[0].u_hash.backdoor_read_codeword(set_index);
    return u_dut.g_bank[1].u_hash.backdoor_read_codeword(set_index);
  endfunction

  task automatic write_set(int bank, int set_index, ldw_level_pkg::hash_set_t row);
    if (bank == 0) u_dut.g_bank[0].u_hash.backdoor_write(set_index, row);
    else u_dut.g_bank[1].u_hash.backdoor_write(set_index, row);
  endtask

  // Levels on every served instrument, on one side only when the pool has
  // too few for both
  task automatic create_served_levels();
    int per_side;
    bit one_side;
    per_side = LEVEL_COUNT / (4 * INSTR_COUNT);
    if (per_side < 1) per_side = 1;
    one_side = 2 * INSTR_COUNT > LEVEL_COUNT - 8;
    for (int i = 0; i < INSTR_COUNT; i++) begin
      for (int s = 0; s < 2; s++) begin
        if (one_side && s != i % 2) continue;
        for (int n = 0; n < per_side; n++) begin
          int band_bit;
          int bank;
          if (env.model.live_count >= LEVEL_COUNT - 8) break;
          band_bit = 40 + 97 * n + 13 * i + 5 * s;
          if (!env.model.create_fits(instr_t'(i), side_e'(s), band_bit, bank)) continue;
          env.clients[0].send(create_req(i, side_e'(s), price_t'(band_bit)));
          wait_idle();
        end
      end
    end
  endtask

  // The planted codes share their low bits with served instruments, so a pick
  // that drops the high bits would take them for those
  task automatic plant_unserved();
    int code;
    code = INSTR_COUNT;
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      for (int i = 0; i < LEVEL_SETS; i++) begin
        ldw_level_pkg::hash_set_t row;
        row = read_set(b, i);
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          if (!row[w].valid && code < INSTR_SPACE) begin
            row[w].valid = 1'b1;
            row[w].tag.instrument = instr_t'(code);
            row[w].tag.side = side_e'(code % 2);
            row[w].tag.band_bit = BAND_W'($urandom);
            row[w].level = level_t'($urandom_range(LEVEL_COUNT - 1));
            planted++;
            code += (code < 40) ? 1 : 7;
            break;
          end
        end
        write_set(b, i, row);
      end
    end
  endtask

  // One sweep with no other traffic
  task automatic served_sweep(mask_t mask);
    ldw_level_pkg::hash_set_t prior[LEVEL_BANKS][LEVEL_SETS];
    int masked_levels[$];
    int removed;
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      for (int i = 0; i < LEVEL_SETS; i++) prior[b][i] = read_set(b, i);
    end

    @(negedge clk);
    sweep.mask   = mask;
    sweep.active = 1'b1;
    while (!sweep.done) @(negedge clk);
    sweep.active = 1'b0;
    @(negedge clk);
    @(negedge clk);

    removed = 0;
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      for (int i = 0; i < LEVEL_SETS; i++) begin
        ldw_level_pkg::hash_set_t after;
        after = read_set(b, i);
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          ldw_level_pkg::hash_entry_t want;
          want = prior[b][i][w];
          if (mask[int'(want.tag.instrument)]) want = '0;
          if (prior[b][i][w].valid && want != prior[b][i][w]) removed++;
          if (after[w] !== want) begin
            env.model.error($sformatf(
                            "bank %0d set %0d way %0d instrument %0d: %p, expected %p",
                            b,
                            i,
                            w,
                            prior[b][i][w].tag.instrument,
                            after[w],
                            want
                            ));
          end
        end
      end
    end
    removed_total += removed;

    // Masked levels leave the model, their records stay allocated
    foreach (env.model.live_domain[l]) begin
      if (mask[env.model.live_domain[l]/2]) masked_levels.push_back(l);
    end
    foreach (masked_levels[i]) begin
      env.model.remove(masked_levels[i]);
      env.model.lost_records++;
    end
    $display("%s: sweep of %0d masked instruments removed %0d entries, %0d levels", test_name,
             $countones(mask), removed, masked_levels.size());
  endtask

  // Best price and range of every served side, and a lookup of every level
  // that was created, against the model
  task automatic read_book(int created_bits[$], int created_domains[$]);
    for (int i = 0; i < INSTR_COUNT; i++) begin
      for (int s = 0; s < 2; s++) begin
        env.clients[0].send(level_env::make_req(LVL_BEST, instr_t'(i), side_e'(s)));
        env.clients[1].send(level_env::make_req(LVL_RANGE, instr_t'(i), side_e'(s)));
      end
    end
    foreach (created_bits[k]) begin
      env.clients[0].send(level_env::make_req(
                          LVL_LOOKUP,
                          instr_t'(created_domains[k] / 2),
                          side_e'(created_domains[k] % 2),
                          price_t'(created_bits[k])
                          ));
    end
    wait_idle();
  endtask

  // Masks reach the low and the high part of the served codes and always
  // hold the last served instrument
  function automatic mask_t pick_mask(int round);
    mask_t mask;
    mask = '0;
    for (int i = 0; i < INSTR_COUNT; i++) begin
      case (round)
        0: mask[i] = i % 3 == 1;
        1: mask[i] = i % 3 != 1;
        default: mask[i] = $urandom_range(1);
      endcase
    end
    mask[INSTR_COUNT-1] = 1'b1;
    return mask;
  endfunction

  // With unserved set, the first mask also holds the bit of the first planted
  // code, which the checker must refuse as soon as the sweep starts. That run
  // is expected to stop on a_sweep_mask_served and is not in the test list.
  task automatic test_served(bit unserved);
    int created_bits[$];
    int created_domains[$];
    create_served_levels();
    foreach (env.model.live_domain[l]) begin
      created_domains.push_back(env.model.live_domain[l]);
      created_bits.push_back(env.model.live_bit[l]);
    end
    plant_unserved();
    $display("%s: %0d levels on %0d instruments, %0d entries of unserved codes", test_name,
             created_bits.size(), INSTR_COUNT, planted);
    for (int round = 0; round < 3; round++) begin
      mask_t mask;
      mask = pick_mask(round);
      if (unserved && round == 0) mask[INSTR_COUNT] = 1'b1;
      served_sweep(mask);
      read_book(created_bits, created_domains);
    end
    if (removed_total == 0) env.model.error("the sweeps removed no entry");
  endtask

  // ECC burst: bit 0 flipped in every word of every level RAM under full-rate
  // traffic. We follow each RAM port to know which reads still see a flipped
  // word and expect one corrected event for each of them. A start word read
  // by the bitmap is only reported while its summary bit is set, so those
  // reads are decided two cycles later with the side row.
  localparam int SIDE_ROWS = 2 * INSTR_COUNT;
  localparam int BITMAP_ROWS = SIDE_ROWS * 32;

  bit burst_watch;
  bit dirty_hash[2][int];
  bit dirty_side[int];
  bit dirty_bitmap[int];
  bit dirty_pool[int];
  bit dirty_stack[int];
  int burst_expected[longint];
  bit start_word_dirty[$];
  int start_word_address[$];
  longint burst_reads;
  longint hold_cycles;

  function automatic longint event_key(int ram_id, int address);
    return (longint'(ram_id) << 32) | longint'(address);
  endfunction

  function automatic void expect_read(int ram_id, int address);
    longint key;
    key = event_key(ram_id, address);
    if (burst_expected.exists(key)) burst_expected[key]++;
    else burst_expected[key] = 1;
    burst_reads++;
  endfunction

  always @(posedge clk) begin
    if (burst_watch && bus.rst_n) begin
      if (u_dut.ecc_hold) hold_cycles++;

      // Hash banks
      for (int b = 0; b < 2; b++) begin
        if (u_dut.hash_en[b]) begin
          int address;
          address = int'(u_dut.hash_addr[b]);
          if (u_dut.hash_we[b]) dirty_hash[b].delete(address);
          else if (dirty_hash[b].exists(address)) expect_read(3, (b << SET_W) | address);
        end
      end

      // Side rows
      if (u_dut.side_en) begin
        if (u_dut.side_we) dirty_side.delete(int'(u_dut.side_addr));
        else if (dirty_side.exists(int'(u_dut.side_addr))) expect_read(11, int'(u_dut.side_addr));
      end

      // Start word read two cycles ago, now at stage 3
      if (u_dut.u_events.word_read3) begin
        bit dirty;
        int address;
        dirty   = start_word_dirty.pop_front();
        address = start_word_address.pop_front();
        if (dirty && u_dut.word_live3) expect_read(5, address);
      end

      // Bitmap words
      if (u_dut.bitmap_en) begin
        int address;
        address = int'(u_dut.bitmap_addr);
        if (u_dut.bitmap_we) begin
          dirty_bitmap.delete(address);
        end else if (u_dut.second_read3) begin
          if (dirty_bitmap.exists(address)) expect_read(5, address);
        end else begin
          start_word_dirty.push_back(dirty_bitmap.exists(address));
          start_word_address.push_back(address);
        end
      end

      // Level records
      if (u_dut.pool_en) begin
        if (u_dut.pool_we) dirty_pool.delete(int'(u_dut.pool_addr));
        else if (dirty_pool.exists(int'(u_dut.pool_addr))) expect_read(4, int'(u_dut.pool_addr));
      end

      // Free stack
      if (u_dut.u_pool.stack_en) begin
        int address;
        address = int'(u_dut.u_pool.stack_addr);
        if (u_dut.u_pool.stack_we) dirty_stack.delete(address);
        else if (dirty_stack.exists(address)) expect_read(6, address);
      end
    end
  end

  task automatic test_ecc_burst();
    int instruments [PORTS][$];
    int events_seen;
    for (int i = 0; i < INSTR_COUNT; i++) instruments[i%PORTS].push_back(i);
    test_random(1500, 0, 100);
    env.ecc_events.delete();
    burst_reads = 0;
    hold_cycles = 0;

    // Flip every word while the server is idle
    for (int address = 0; address < LEVEL_SETS; address++) begin
      flip(3, 0, address, 0);
      flip(3, 1, address, 0);
      dirty_hash[0][address] = 1'b1;
      dirty_hash[1][address] = 1'b1;
    end
    for (int address = 0; address < SIDE_ROWS; address++) begin
      flip(11, 0, address, 0);
      dirty_side[address] = 1'b1;
    end
    for (int address = 0; address < BITMAP_ROWS; address++) begin
      flip(5, 0, address, 0);
      dirty_bitmap[address] = 1'b1;
    end
    for (int address = 0; address < LEVEL_COUNT; address++) begin
      flip(4, 0, address, 0);
      u_dut.u_pool.u_stack.flip_bit(address, 0);
      dirty_pool[address]  = 1'b1;
      dirty_stack[address] = 1'b1;
    end
    burst_watch = 1'b1;

    // Reads keep the words flipped, the mixed traffic then rewrites them
    for (longint issued = 0; issued < 6000;) begin
      @(negedge clk);
      foreach (env.clients[p]) begin
        if (env.clients[p].send_queue.size() < 4) begin
          env.random_read_op(p, instruments[p]);
          issued++;
        end
      end
    end
    wait_idle();
    test_random(4000, 0, 100);
    repeat (200) @(negedge clk);
    burst_watch = 1'b0;

    // Match events to reads
    events_seen = env.ecc_events.size();
    while (env.ecc_events.size() != 0) begin
      ecc_event_t event_seen;
      longint key;
      event_seen = env.ecc_events.pop_front();
      key = event_key(int'(event_seen.ram_id), int'(event_seen.address));
      if (event_seen.uncorrectable) begin
        env.model.error($sformatf("burst: uncorrectable event %p", event_seen));
      end else if (!burst_expected.exists(key) || burst_expected[key] == 0) begin
        env.model.error($sformatf("burst: event with no corrected read %p", event_seen));
      end else begin
        burst_expected[key]--;
      end
    end
    foreach (burst_expected[key]) begin
      if (burst_expected[key] != 0) begin
        env.model.error($sformatf(
                        "burst: %0d events missing for RAM %0d address %0d",
                        burst_expected[key],
                        key >> 32,
                        key & 32'hffff_ffff
                        ));
      end
    end
    if (burst_reads == 0) env.model.error("burst: no corrected reads");
    if (u_dut.events_dropped != 0) env.model.error("burst: events dropped");
    $display("%s: %0d corrected reads, %0d events, %0d cycles on hold", test_name, burst_reads,
             events_seen, hold_cycles);
  endtask

  // Two walk nexts every five cycles with a purge read in the fifth. Between
  // them they take every slot a create needs, so without the age hold the
  // update create below waits for as long as the pattern lasts. The pattern
  // keeps running until the create is answered, and the watchdog ends a
  // starved run.
  task automatic test_starve();
    level_t walk_level;
    level_t purge_level;
    level_t spare_level;
    level_rsp_t rsp;
    level_req_t next_req;
    level_req_t read_req;
    longint start;
    longint create_taken;
    longint create_answered;
    longint upd_accepted;
    longint upd_responses;
    int phase;
    create(2, SIDE_SELL, 100, walk_level);
    create(2, SIDE_SELL, 140, spare_level);
    create(3, SIDE_BUY, 60, purge_level);
    next_req = level_env::make_req(LVL_NEXT, 2, SIDE_SELL, 100);
    read_req = level_env::make_req(LVL_READ, '0, SIDE_BUY, '0, purge_level);
    upd_accepted = env.clients[0].accepted;
    upd_responses = env.clients[0].responses;
    create_taken = -1;
    create_answered = -1;
    watchdog_limit = cycle + 3000;
    start = cycle;
    while (create_answered < 0) begin
      @(negedge clk);
      phase = int'((cycle - start) % 5);
      if (phase == 0 || phase == 1) env.clients[1].send(next_req);
      if (phase == 4) env.clients[2].send(read_req);
      // Let the pattern settle before the create arrives
      if (cycle - start == 23) env.clients[0].send(create_req(5, SIDE_BUY, 300));
      if (create_taken < 0 && env.clients[0].accepted != upd_accepted) create_taken = cycle;
      if (env.clients[0].responses != upd_responses) create_answered = cycle;
    end
    wait_idle();
    watchdog_limit = cycle + 400000;
    $display("%s: create answered %0d cycles after it was taken", test_name,
             create_answered - create_taken);
    simple_op(LVL_LOOKUP, 5, SIDE_BUY, 300, rsp);
    if (rsp.status != LVL_OK) env.model.error("create not found after the pattern");
  endtask

  // Reset in mid-traffic, then an operation waiting for the first cycle after the clear
  task automatic test_reset();
    level_rsp_t rsp;
    longint accept_cycle;
    longint done_cycle;
    for (int round = 0; round < 3; round++) begin
      fork
        test_random(400 + $urandom_range(400), 20, 70);
        begin
          repeat ($urandom_range(200, 600)) @(negedge clk);
        end
      join_any
      disable fork;
      reset_dut($urandom_range(1, 4));
      env.clients[0].send(create_req(1, SIDE_SELL, 77));
      // Watch the request wait through the clear
      done_cycle   = -1;
      accept_cycle = -1;
      while (accept_cycle < 0) begin
        @(negedge clk);
        if (bus.clear_done && done_cycle < 0) done_cycle = cycle;
        if (bus.req_valid[0] && bus.req_ready[0]) accept_cycle = cycle;
        if (bus.req_ready != '0 && !bus.clear_done) env.model.error("ready during the clear");
      end
      if (accept_cycle != done_cycle) begin
        env.model.error($sformatf(
                        "accepted at cycle %0d, clear done at %0d", accept_cycle, done_cycle));
      end
      wait_idle();
      simple_op(LVL_BEST, 1, SIDE_SELL, 0, rsp);
      expect_price("best after reset", rsp, 77);
      test_random(1000, 10, 80);
    end
  endtask

  initial begin
    int seed;
    bus.rst_n = 1'b0;
    bus.req_valid = '0;
    bus.req = '0;
    bus.rsp_ready = '0;
    cycle = 0;
    watchdog_limit = 400000;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("test_name=%s", test_name)) test_name = {"level_", test};
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    env = new(bus, INSTR_COUNT, LEVEL_COUNT, LEVEL_SETS);
    env.model.name = test_name;
    reset_dut(4);
    wait_clear();
    case (test)
      "basic": test_basic();
      "random": test_random(20000, 20, 70);
      "stream": test_stream(20000);
      "collision": test_collision();
      "pool": test_pool();
      "band": test_band(150);
      "ecc": test_ecc();
      "ecc_burst": test_ecc_burst();
      "reset": test_reset();
      "next_delete": test_next_delete(1500);
      "delete_fault": test_delete_fault();
      "hash_set": test_hash_set();
      "records": test_records();
      "free_stack": test_free_stack();
      "held": test_held();
      "held_random": begin
        env.held_ops = 1'b1;
        test_random(20000, 20, 70);
        $display("%s: %0d held deletes, %0d releases", test_name, env.model.held_deletes,
                 env.model.releases);
        if (env.model.held_deletes == 0 || env.model.releases == 0) begin
          env.model.error("no held delete or release in the run");
        end
      end
      "sweep": test_sweep();
      "sweep_damaged": test_sweep_damaged();
      "served": test_served(1'b0);
      "unserved": test_served(1'b1);
      "starve": test_starve();
      default: $fatal(1, "FAIL unknown test %s", test_name);
    endcase
    wait_idle();
    repeat (20) @(negedge clk);
    $display("%s: %0d responses checked", test_name, env.model.checks);
    if (env.model.errors == 0 && env.model.checks > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors, %0d responses checked", test_name, env.model.errors,
               env.model.checks);
    end
    $finish;
  end

endmodule
