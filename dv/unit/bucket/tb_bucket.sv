// Bucket store unit testbench, test chosen with +test=<name>

module tb_bucket;
  import ldw_pkg::*;
  import ldw_secded_pkg::*;
  import tb_bucket_pkg::*;

  parameter int BUCKET_COUNT = 64;
  parameter int WATCHDOG_CYCLES = 200000 + 40 * BUCKET_COUNT;

  localparam int LINK_CODE_W = $bits(bucket_link_t) + ldw_secded_check_bits($bits(bucket_link_t));
  localparam int ATTR_CODE_W = $bits(slot_attr_t) + ldw_secded_check_bits($bits(slot_attr_t));
  localparam int STATUS_CODE_W = $bits(slot_status_t) + ldw_secded_check_bits($bits(slot_status_t));

  logic clk;
  logic rst_n;
  logic clear_done;
  logic [BUCKET_W:0] free_count;
  logic loss_valid;
  loss_t loss;
  loss_t loss_log[$];

  ldw_bucket_walk_if walk0 ();
  ldw_bucket_walk_if walk1 ();
  ldw_bucket_if upd ();
  ldw_bucket_if prg ();
  ldw_ecc_if ecc ();

  ldw_bucket #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .walk0     (walk0),
      .walk1     (walk1),
      .upd       (upd),
      .prg       (prg),
      .clear_done(clear_done),
      .free_count(free_count),
      .loss_valid(loss_valid),
      .loss      (loss),
      .ecc       (ecc)
  );

  bucket_env env;
  bit        running;
  string     test_name;
  string     test_kind;
  int        cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %s still running after %0d cycles", test_name, cycles);
      $fatal(1);
    end
    if (running) env.sample();
  end

  always @(negedge clk) begin
    if (running) env.drive();
  end

  always @(posedge clk) begin
    if (rst_n && loss_valid) loss_log.push_back(loss);
  end

  // Nothing is taken or answered while in reset. The ECC event leaves from a
  // register, so it may still show an event in the first cycle of a reset.
  bit in_reset;

  always @(posedge clk) begin
    if (!rst_n && (walk0.req_ready || walk1.req_ready || upd.req_ready || prg.req_ready ||
                   walk0.rsp_valid || walk1.rsp_valid || upd.rsp_valid || prg.rsp_valid ||
                   (ecc.valid && in_reset))) begin
      env.fail("port active in reset");
    end
    in_reset <= !rst_n;
  end

  // Port trace with +verbose
  always @(posedge clk) begin
    if (env != null && env.verbose && rst_n) begin
      $display("%0t port address %0d read %b write %b grants %b%b%b%b%b%b", $time,
               dut.access.address, dut.access.read, dut.access.write, dut.walk_write_grant,
               dut.walk_read_grant, dut.upd_grant, dut.prg_grant, dut.writeback_grant,
               dut.prefetch_grant);
    end
  end

  // Port cycles used while only the purge port is driven, free-list refills
  // left out
  bit purge_port_check;
  int purge_port_busy;
  bit purge_port_history[$];

  always @(posedge clk) begin
    if (purge_port_check) begin
      int used;
      purge_port_history.push_back(
          (dut.access.read != '0 || dut.access.write != '0) && !dut.prefetch_grant);
      if (purge_port_history.size() > PURGE_PORT_WINDOW) void'(purge_port_history.pop_front());
      used = 0;
      foreach (purge_port_history[i]) used += purge_port_history[i];
      purge_port_busy += purge_port_history[$];
      if (used > 1) env.fail($sformatf("purge used %0d port cycles in a window", used));
    end else begin
      purge_port_history.delete();
    end
  end

  // Helpers
  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic quiet_ports();
    walk0.req_valid = 0;
    walk1.req_valid = 0;
    upd.req_valid = 0;
    prg.req_valid = 0;
    upd.rsp_ready = 0;
    prg.rsp_ready = 0;
    walk0.req = '0;
    walk1.req = '0;
    upd.req = '0;
    prg.req = '0;
  endtask

  task automatic start(int reset_cycles = 4);
    running = 0;
    rst_n   = 0;
    quiet_ports();
    env.clear();
    step(reset_cycles);
    rst_n = 1;
    while (!clear_done) step();
    running = 1;
  endtask

  task automatic drain(int limit = 5000);
    int waited;
    foreach (env.random_percent[p]) env.random_percent[p] = 0;
    env.ready_percent[0] = 100;
    env.ready_percent[1] = 100;
    waited = 0;
    while ((!env.idle() || env.unlink_waiting[0] || env.unlink_waiting[1]) && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) env.fail("traffic did not drain");
    step(4);
  endtask

  task automatic check_free_count();
    if (int'(free_count) != env.model.free_total) begin
      env.fail($sformatf("free_count %0d, model %0d", free_count, env.model.free_total));
    end
  endtask

  task automatic client_op(int c, bucket_req_t req, output bucket_rsp_t rsp);
    int seen;
    while (env.client_busy[c]) step();
    seen = env.client_log[c].size();
    env.issue_client(c, req);
    while (env.client_log[c].size() == seen) step();
    rsp = env.client_log[c][seen];
  endtask

  task automatic walk_op(int p, bucket_walk_req_t req);
    while (env.walk_busy[p]) step();
    env.issue_walk(p, req);
    while (env.walk_busy[p]) step();
    step();
  endtask

  function automatic bucket_req_t alloc_request(level_t level, bit prev_valid, int prev);
    bucket_req_t req;
    req = '0;
    req.op = BKT_ALLOC;
    req.tag = tag_t'($urandom());
    req.instrument = instr_t'($urandom());
    req.level = level;
    req.prev_valid = prev_valid;
    req.prev = bucket_t'(prev);
    req.word.attr[0] = random_attr();
    req.word.status[0] = '{valid: 1'b1, quantity: $urandom()};
    return req;
  endfunction

  function automatic bucket_req_t plain_request(bucket_op_e op, int b);
    bucket_req_t req;
    req = '0;
    req.op = op;
    req.tag = tag_t'($urandom());
    req.instrument = instr_t'($urandom());
    req.bucket = bucket_t'(b);
    return req;
  endfunction

  // Chain of a given length on one client, registered with the environment
  task automatic build_chain(int c, int length, int owner, output chain ch);
    bucket_rsp_t rsp;
    ch = new();
    ch.owner = owner;
    ch.level = env.next_level++;
    env.chains.push_back(ch);
    for (int i = 0; i < length; i++) begin
      ch.alloc_pending = 1;
      env.issued_chain[c] = ch;
      client_op(c, alloc_request(ch.level, i != 0, i != 0 ? ch.buckets[$] : 0), rsp);
      if (rsp.status != BKT_OK) begin
        env.fail($sformatf("chain allocation %0d of %0d: %s", i, length, rsp.status.name()));
        break;
      end
    end
    ch.alloc_pending = 0;
  endtask

  task automatic free_chain(int c, chain ch);
    bucket_req_t req;
    bucket_rsp_t rsp;
    req = plain_request(BKT_FREE_CHAIN, ch.buckets[0]);
    req.tail = bucket_t'(ch.buckets[$]);
    req.count = CHAIN_COUNT_W'(ch.buckets.size());
    env.drop_chain(ch);
    client_op(c, req, rsp);
  endtask

  task automatic insert(int c, int b, int slot);
    bucket_req_t req;
    bucket_rsp_t rsp;
    req = plain_request(BKT_INSERT, b);
    req.slot = slot_t'(slot);
    req.word.attr[slot] = random_attr();
    req.word.status[slot] = '{valid: 1'b1, quantity: $urandom()};
    client_op(c, req, rsp);
  endtask

  task automatic read_both(int b);
    bucket_rsp_t rsp;
    bucket_walk_req_t walk_req;
    client_op(0, plain_request(BKT_READ, b), rsp);
    walk_req = '0;
    walk_req.op = BW_READ;
    walk_req.bucket = bucket_t'(b);
    walk_req.instrument = instr_t'($urandom());
    walk_op($urandom_range(1), walk_req);
  endtask

  // Backdoor bit flips, recorded in the model
  task automatic flip(int b, int word_index, int bit_index);
    if (word_index == 0) begin
      dut.u_link_ram.flip_bit(b, bit_index);
    end else begin
      int slot;
      bit is_attr;
      is_attr = word_index <= SLOT_COUNT;
      slot = is_attr ? word_index - 1 : word_index - 1 - SLOT_COUNT;
      case ({
        is_attr, 2'(slot)
      })
        3'b100:  dut.g_slot_ram[0].u_attr_ram.flip_bit(b, bit_index);
        3'b101:  dut.g_slot_ram[1].u_attr_ram.flip_bit(b, bit_index);
        3'b110:  dut.g_slot_ram[2].u_attr_ram.flip_bit(b, bit_index);
        3'b111:  dut.g_slot_ram[3].u_attr_ram.flip_bit(b, bit_index);
        3'b000:  dut.g_slot_ram[0].u_status_ram.flip_bit(b, bit_index);
        3'b001:  dut.g_slot_ram[1].u_status_ram.flip_bit(b, bit_index);
        3'b010:  dut.g_slot_ram[2].u_status_ram.flip_bit(b, bit_index);
        default: dut.g_slot_ram[3].u_status_ram.flip_bit(b, bit_index);
      endcase
    end
    env.model.flips[b][word_index]++;
  endtask

  function automatic int code_width(int word_index);
    if (word_index == 0) return LINK_CODE_W;
    if (word_index <= SLOT_COUNT) return ATTR_CODE_W;
    return STATUS_CODE_W;
  endfunction

  // Write-backs still pending would overwrite the flip, so wait for them
  task automatic flip_bits(int b, int word_index, int count);
    int first;
    int second;
    while (!dut.u_pending.empty) step();
    first = $urandom_range(code_width(word_index) - 1);
    flip(b, word_index, first);
    if (count > 1) begin
      do second = $urandom_range(code_width(word_index) - 1); while (second == first);
      flip(b, word_index, second);
    end
  endtask

  // Random flip on an idle live bucket. Links get single flips only, so the
  // free list is never cut, and a status word gets two only when its slot
  // attribute is known.
  task automatic random_flip();
    chain ch;
    int   b;
    int   w;
    int   count;
    if (!dut.u_pending.empty || env.chains.size() == 0) return;
    ch = env.chains[$urandom_range(env.chains.size()-1)];
    if (ch.owner < 0 || ch.alloc_pending || ch.buckets.size() == 0) return;
    b = ch.buckets[$urandom_range(ch.buckets.size()-1)];
    w = $urandom_range(WORDS - 1);
    if (env.model.flips[b][w] != 0) return;
    count = $urandom_range(1, 2);
    if (w == 0) count = 1;
    if (w > SLOT_COUNT && !env.model.attr_known[b][w-1-SLOT_COUNT]) count = 1;
    flip_bits(b, w, count);
  endtask

  // Tests

  task automatic test_smoke();
    chain first;
    chain second;
    bucket_rsp_t rsp;
    start();
    build_chain(0, 3, 2, first);
    build_chain(1, 2, 3, second);
    foreach (first.buckets[i]) read_both(first.buckets[i]);
    insert(0, first.buckets[1], 2);
    insert(0, first.buckets[1], 0);
    insert(0, first.buckets[1], 3);
    insert(0, first.buckets[1], 1);
    read_both(first.buckets[1]);
    foreach (second.buckets[i]) read_both(second.buckets[i]);
    client_op(0, plain_request(BKT_READ, second.buckets[1]), rsp);
    if (rsp.word.link.has_next || rsp.word.status[1].valid) env.fail("new tail bucket is not bare");
    drain();
    check_free_count();
    free_chain(1, first);
    drain();
    check_free_count();
  endtask

  task automatic test_random();
    chain ch;
    start();
    build_chain(0, 2, 0, ch);
    build_chain(0, 2, 1, ch);
    for (int round = 0; round < 10; round++) begin
      foreach (env.random_percent[p]) env.random_percent[p] = 60;
      env.ready_percent[0] = 70;
      env.ready_percent[1] = 50;
      repeat (4000) begin
        step();
        if ($urandom_range(99) < 3) random_flip();
      end
      drain();
      check_free_count();
    end
    $display(
        "random: accepted walk0 %0d walk1 %0d upd %0d prg %0d, faults %0d, full %0d, ecc %0d/%0d",
        env.accepted[0], env.accepted[1], env.accepted[2], env.accepted[3], env.fault_count,
        env.full_count, env.corrected_events, env.uncorrectable_events);
  endtask

  // A freed bucket with every slot valid comes back with only slot 0 valid
  task automatic test_reuse();
    chain full_chain;
    chain single;
    chain other;
    bucket_rsp_t rsp;
    int reused;
    start();
    build_chain(0, 1, 2, single);
    for (int s = 1; s < SLOT_COUNT; s++) insert(0, single.buckets[0], s);
    read_both(single.buckets[0]);
    reused = single.buckets[0];
    build_chain(0, BUCKET_COUNT - 1, 2, full_chain);
    client_op(0, alloc_request(1, 0, 0), rsp);
    if (rsp.status != BKT_FULL) env.fail("store not full");
    free_chain(1, single);
    drain();
    check_free_count();
    build_chain(0, 1, 2, other);
    if (other.buckets[0] != reused)
      env.fail($sformatf("reused %0d, expected %0d", other.buckets[0], reused));
    client_op(0, plain_request(BKT_READ, other.buckets[0]), rsp);
    for (int s = 1; s < SLOT_COUNT; s++) begin
      if (rsp.word.status[s].valid) env.fail($sformatf("stale slot %0d valid after reuse", s));
    end
    if (!rsp.word.status[0].valid || rsp.word.link.level != other.level)
      env.fail("reused bucket not rewritten");
    read_both(other.buckets[0]);
    drain();
  endtask

  task automatic test_exhaust();
    chain long_chain;
    chain middle;
    chain short_chain;
    chain again;
    bucket_rsp_t rsp;
    start();
    build_chain(0, BUCKET_COUNT - 24, 2, long_chain);
    build_chain(1, 20, 3, middle);
    build_chain(0, 4, 2, short_chain);
    drain();
    check_free_count();
    if (free_count != 0) env.fail("store should be full");
    client_op(0, alloc_request(7, 0, 0), rsp);
    if (rsp.status != BKT_FULL) env.fail("new level allocated from a full store");
    client_op(1, alloc_request(middle.level, 1, middle.buckets[$]), rsp);
    if (rsp.status != BKT_FULL) env.fail("append allocated from a full store");

    free_chain(1, long_chain);
    drain();
    check_free_count();
    build_chain(0, BUCKET_COUNT - 24, 2, again);
    client_op(0, alloc_request(7, 0, 0), rsp);
    if (rsp.status != BKT_FULL) env.fail("store should be full again");
    foreach (again.buckets[i]) if (i % 7 == 0) read_both(again.buckets[i]);

    free_chain(0, again);
    free_chain(1, middle);
    free_chain(0, short_chain);
    drain();
    check_free_count();
    if (int'(free_count) != BUCKET_COUNT) env.fail("buckets lost");
    build_chain(1, BUCKET_COUNT, 3, again);
    drain();
    check_free_count();
  endtask

  // One walk read per cycle with both contexts, answered after one cycle
  task automatic test_walk_rate();
    chain ch;
    int   baseline;
    start();
    build_chain(0, 4, 0, ch);
    build_chain(0, 4, 1, ch);
    env.walk_reads_only   = 1;
    env.random_percent[0] = 100;
    env.random_percent[1] = 100;
    step(4);
    baseline = env.accepted[0] + env.accepted[1];
    step(400);
    if (env.accepted[0] + env.accepted[1] - baseline < 399) begin
      env.fail($sformatf(
               "walk reads %0d in 400 cycles", env.accepted[0] + env.accepted[1] - baseline));
    end
    env.note_waiting();
    if (env.accepted[0] < 190 || env.accepted[1] < 190) begin
      env.fail($sformatf("walk reads not shared: %0d and %0d", env.accepted[0], env.accepted[1]));
    end
    if (env.max_wait[0] > 2 || env.max_wait[1] > 2) begin
      env.fail($sformatf("walk wait %0d/%0d", env.max_wait[0], env.max_wait[1]));
    end
    $display("walk rate: %0d reads in 400 cycles", env.accepted[0] + env.accepted[1] - baseline);
    drain();
  endtask

  // Purge cap alone, then update and purge against saturating walk reads
  task automatic test_arbitration();
    chain ch;
    chain filler;
    int   baseline;
    int   longest;
    start();
    build_chain(0, 4, 0, ch);
    build_chain(0, 4, 1, ch);
    build_chain(0, 4, 2, ch);
    build_chain(0, 4, 3, ch);
    env.client_reads_only = 1;
    env.walk_reads_only = 1;

    env.random_percent[3] = 100;
    baseline = env.accepted[3];
    step(400);
    if (env.min_prg_gap < PURGE_PORT_WINDOW) env.fail($sformatf("purge gap %0d", env.min_prg_gap));
    if (env.accepted[3] - baseline < 400 / PURGE_PORT_WINDOW - 2) begin
      env.fail($sformatf("purge got %0d accesses in 400 cycles", env.accepted[3] - baseline));
    end
    $display("arbitration: purge alone %0d accesses in 400 cycles, min gap %0d",
             env.accepted[3] - baseline, env.min_prg_gap);
    drain();

    // Every purge operation, write-backs included, against the RAM port
    env.client_reads_only = 0;
    env.random_percent[3] = 100;
    purge_port_busy = 0;
    purge_port_check = 1;
    step(2000);
    drain();
    purge_port_check = 0;
    $display("arbitration: purge operations used %0d port cycles, never two in %0d",
             purge_port_busy, PURGE_PORT_WINDOW);
    if (purge_port_busy < 2000 / PURGE_PORT_WINDOW / 2) env.fail("purge starved when alone");
    env.client_reads_only = 1;

    env.walk_reads_only = 1;
    env.client_reads_only = 1;
    env.max_wait[2] = 0;
    env.max_wait[3] = 0;
    env.min_prg_gap = 1000;
    foreach (env.random_percent[p]) env.random_percent[p] = 100;
    baseline = env.accepted[2];
    step(2000);
    env.note_waiting();
    if (env.accepted[2] - baseline < 2000 / (STARVE_LIMIT + 3)) begin
      env.fail($sformatf("update got %0d accesses in 2000 cycles", env.accepted[2] - baseline));
    end
    if (env.max_wait[2] > STARVE_LIMIT + 2) begin
      env.fail($sformatf("update waited %0d cycles under walk reads", env.max_wait[2]));
    end
    if (env.max_wait[3] > STARVE_LIMIT + PURGE_PORT_WINDOW) begin
      env.fail($sformatf("purge waited %0d cycles under walk reads", env.max_wait[3]));
    end
    if (env.min_prg_gap < PURGE_PORT_WINDOW) env.fail($sformatf("purge gap %0d", env.min_prg_gap));
    $display("arbitration: longest wait under walk reads upd %0d prg %0d (limit %0d)",
             env.max_wait[2], env.max_wait[3], STARVE_LIMIT);
    $display("arbitration: accepted walk0 %0d walk1 %0d upd %0d prg %0d", env.accepted[0],
             env.accepted[1], env.accepted[2], env.accepted[3]);
    drain();

    // Allocations from the free list, with the high-water counter used up,
    // while the walk reads fill every cycle
    for (int i = env.chains.size() - 1; i >= 0; i--) begin
      if (env.chains[i].owner >= 2 && env.chains[i].buckets.size() != 0)
        free_chain(0, env.chains[i]);
    end
    drain();
    build_chain(0, env.model.free_total, 2, filler);
    free_chain(0, filler);
    drain();
    env.client_reads_only = 0;
    env.random_percent[0] = 100;
    env.random_percent[1] = 100;
    longest = 0;
    for (int i = 0; i < 12; i++) begin
      int waited;
      ch = new();
      ch.owner = 2;
      ch.alloc_pending = 1;
      ch.level = env.next_level++;
      env.chains.push_back(ch);
      env.issued_chain[0] = ch;
      env.issue_client(0, alloc_request(ch.level, 0, 0));
      waited = 0;
      while (env.client_busy[0] && waited < 200) begin
        step();
        waited++;
      end
      if (waited > longest) longest = waited;
      if (env.client_busy[0]) begin
        env.fail("allocation stuck behind walk reads");
        break;
      end
      while (ch.alloc_pending) step();
    end
    $display("arbitration: longest allocation wait under walk reads %0d", longest);
    if (longest > 2 * STARVE_LIMIT) env.fail("allocation waited too long under walk reads");
    drain();
  endtask

  task automatic test_ecc();
    chain ch;
    chain filler;
    chain rest;
    bucket_rsp_t rsp;
    bucket_req_t req;
    int b;
    int baseline;
    start();
    build_chain(0, 3, 2, ch);
    b = ch.buckets[1];
    insert(0, b, 1);

    // Corrected link, uncorrectable attribute of a live slot
    flip_bits(b, 0, 1);
    read_both(b);
    flip_bits(b, attr_word(1), 2);
    read_both(b);
    if (env.client_log[0][$].status != BKT_FAULT) env.fail("uncorrectable attribute not a fault");

    // Empty slot: attribute flags ignored
    flip_bits(b, attr_word(2), 2);
    client_op(0, plain_request(BKT_READ, b), rsp);
    if (rsp.uncorrectable.attr[2]) env.fail("empty slot attribute flagged");

    // Uncorrectable status: the slot attribute is no longer ignored
    insert(0, b, 3);
    req = plain_request(BKT_WRITE, b);
    req.enable.status[3] = 1'b1;
    client_op(0, req, rsp);
    flip_bits(b, attr_word(3), 2);
    read_both(b);
    flip_bits(b, status_word(3), 2);
    read_both(b);
    if (!env.client_log[0][$].uncorrectable.attr[3])
      env.fail("attribute behind a bad status ignored");

    // Insert and chained allocation stop on an uncorrectable link
    flip_bits(ch.buckets[2], 0, 2);
    req = plain_request(BKT_INSERT, ch.buckets[2]);
    req.slot = 2;
    req.word.status[2] = '{valid: 1'b1, quantity: 5};
    client_op(0, req, rsp);
    if (rsp.status != BKT_FAULT) env.fail("insert over a bad link not a fault");
    baseline = env.model.free_total;
    ch.alloc_pending = 1;
    env.issued_chain[0] = ch;
    client_op(0, alloc_request(ch.level, 1, ch.buckets[2]), rsp);
    ch.alloc_pending = 0;
    if (rsp.status != BKT_FAULT) env.fail("chained allocation over a bad link not a fault");
    drain();
    if (env.model.free_total != baseline) env.fail("faulted allocation used a bucket");
    check_free_count();

    // Rewrite the bad words
    req = plain_request(BKT_WRITE, ch.buckets[2]);
    req.enable = '1;
    req.word.link.level = ch.level;
    req.word.status[0] = '{valid: 1'b1, quantity: 9};
    client_op(1, req, rsp);
    read_both(ch.buckets[2]);

    // Corrected link of a freed inner bucket, seen by the refill
    build_chain(0, BUCKET_COUNT - 3 - 3, 2, filler);
    build_chain(1, 3, 3, rest);
    flip_bits(rest.buckets[1], 0, 1);
    free_chain(1, rest);
    build_chain(0, 2, 2, rest);
    drain();
    if (env.free_link_flips.size() != 0) env.fail("refill of a flipped free link not reported");
    if (env.uncorrectable_events == 0 || env.corrected_events == 0) env.fail("no ECC events seen");
    $display("ecc: %0d corrected and %0d uncorrectable events", env.corrected_events,
             env.uncorrectable_events);
  endtask

  // Free-list cuts. Every bucket on the list behind a head link that does
  // not decode is reported lost, once, and the head bucket is kept.
  // The prefetch reads the list after the ports go idle, which drain does
  // not wait for
  task automatic settle();
    drain();
    step(20);
  endtask

  task automatic expect_cut(string step_name, int want);
    settle();
    if (env.cut_links.size() != 0) env.fail($sformatf("%s: damaged link never read", step_name));
    if (loss_log.size() != 1) begin
      env.fail($sformatf("%s: %0d loss reports, expected 1", step_name, loss_log.size()));
    end else if (loss_log[0].buckets != (BUCKET_W + 1)'(want) || loss_log[0].level
                 || loss_log[0].orders != '0) begin
      env.fail($sformatf("%s: loss %p, expected %0d buckets", step_name, loss_log[0], want));
    end
    loss_log.delete();
    env.model.free_total -= want;
    check_free_count();
  endtask

  task automatic damage_link(chain ch, int index);
    flip_bits(ch.buckets[index], 0, 2);
    env.cut_links[ch.buckets[index]] = 1;
  endtask

  task automatic test_freelist_cut();
    chain filler;
    chain first;
    chain second;
    chain ahead;
    chain behind;
    chain one;
    int   listed;
    int   queue_depth;
    start();
    loss_log.delete();
    queue_depth = dut.PREFETCH_DEPTH;

    // The high-water count is used up, so a freed chain is the whole list.
    // The third of eight buckets is damaged, so five are cut.
    build_chain(0, BUCKET_COUNT - 8, 0, filler);
    build_chain(1, 8, 1, first);
    settle();
    check_free_count();
    damage_link(first, 2);
    free_chain(0, first);
    expect_cut("third of eight", 5);

    // Damage on the head itself cuts all but the head
    build_chain(1, 3, 1, second);
    settle();
    damage_link(second, 0);
    free_chain(1, second);
    expect_cut("head of three", 2);
    build_chain(0, 1, 2, one);

    // With the prefetch queue full the list holds two freed chains in front
    // of the rest of the filler. Damage on the second bucket of the front
    // chain cuts everything behind it.
    free_chain(0, filler);
    settle();
    build_chain(0, 3, 2, ahead);
    build_chain(1, 4, 3, behind);
    settle();
    listed = env.model.free_total - queue_depth;
    free_chain(0, ahead);
    damage_link(behind, 1);
    free_chain(1, behind);
    settle();
    if (loss_log.size() != 0) env.fail("cut before the damaged link was read");
    build_chain(0, 1, 2, one);
    build_chain(0, 1, 2, one);
    expect_cut("second of a long list", 2 + 3 + listed);

    // A link with a single flip on the list cuts nothing
    build_chain(1, 3, 3, first);
    settle();
    flip_bits(first.buckets[1], 0, 1);
    free_chain(1, first);
    settle();
    if (loss_log.size() != 0) env.fail("corrected link reported a cut");
    check_free_count();
  endtask

  // Reset in mid-traffic, then a request waiting at the first cycle after
  // clear_done is taken on that edge
  task automatic test_reset();
    chain ch;
    bucket_req_t req;
    for (int round = 0; round < 3; round++) begin
      start($urandom_range(1, 6));
      build_chain(0, 2, 0, ch);
      build_chain(0, 2, 1, ch);
      foreach (env.random_percent[p]) env.random_percent[p] = 70;
      env.ready_percent[0] = 60;
      env.ready_percent[1] = 60;
      step($urandom_range(200, 700));
      running = 0;
      #4;
      rst_n = 0;
      quiet_ports();
      step(3);
      env.clear();
      req = alloc_request(3, 0, 0);
      env.issue_client(0, req);
      upd.req_valid = 1;
      upd.req = req;
      prg.req_valid = 1;
      prg.req = alloc_request(4, 0, 0);
      step(2);
      if (upd.req_ready || prg.req_ready) env.fail("request taken in reset");
      #4;
      rst_n = 1;
      prg.req_valid = 0;
      while (!clear_done) begin
        step();
        if (upd.req_ready && !clear_done) env.fail("request taken baseline clear_done");
      end
      // First cycle with clear_done high
      if (!upd.req_ready) env.fail("request not taken in the first cycle after clear_done");
      running = 1;
      step(1);
      if (env.client_busy[0]) env.fail("first request after clear_done not accepted");
      drain();
      check_free_count();
      if (env.client_log[0].size() == 0 || env.client_log[0][0].status != BKT_OK) begin
        env.fail("allocation after reset failed");
      end
    end
  endtask

  initial begin
    env = new(BUCKET_COUNT);
    env.walk_vif[0] = walk0;
    env.walk_vif[1] = walk1;
    env.client_vif[0] = upd;
    env.client_vif[1] = prg;
    env.ecc_vif = ecc;
    running = 0;
    rst_n = 0;
    quiet_ports();
    env.verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "smoke";
    if (!$value$plusargs("test_name=%s", test_name)) test_name = {"bucket_", test_kind};
    case (test_kind)
      "smoke": test_smoke();
      "random": test_random();
      "reuse": test_reuse();
      "exhaust": test_exhaust();
      "walk_rate": test_walk_rate();
      "arbitration": test_arbitration();
      "ecc": test_ecc();
      "reset": test_reset();
      "freelist_cut": test_freelist_cut();
      default: env.fail($sformatf("unknown test %s", test_kind));
    endcase
    running = 0;
    if (env.errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, env.errors);
    $finish;
  end

endmodule
