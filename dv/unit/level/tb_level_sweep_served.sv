// Set sweep of ldw_level at any instrument count, with hash entries whose
// codes are at or above INSTR_COUNT
`timescale 1ns / 1ps

module tb_level_sweep_served;
  import ldw_pkg::*;
  import ldw_level_pkg::*;
  import tb_level_pkg::*;

  /* verilator lint_off VARHIDDEN */
  parameter int INSTR_COUNT = 12;
  parameter int LEVEL_COUNT = 128;
  parameter int LEVEL_SETS = 16;
  /* verilator lint_on VARHIDDEN */

  localparam int INSTR_SPACE = 1 << INSTR_W;

  typedef logic [INSTR_SPACE-1:0] mask_t;

  logic clk;
  longint cycle;
  string test;
  string test_name;
  level_env env;
  int errors;
  int planted;
  int removed_total;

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

  /* verilator lint_off PINCONNECTEMPTY */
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
      .level_loss_valid(),
      .level_loss      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle);
  end

  always @(negedge clk) begin
    if (env != null && bus.rst_n) begin
      foreach (env.clients[p]) env.clients[p].step();
      if (bus.ecc_valid) env.ecc_events.push_back(bus.ecc);
    end
  end

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle, what);
  endfunction

  task automatic wait_idle();
    longint start;
    start = cycle;
    do @(negedge clk); while (!env.idle() && cycle - start < 100000);
    if (!env.idle()) $fatal(1, "FAIL %s: traffic did not drain", test_name);
  endtask

  // Hash sets through the backdoor
  function automatic hash_set_t read_set(int bank, int set_index);
    if (bank == 0) return u_dut.g_bank[0].u_hash.backdoor_read_codeword(set_index);
    return u_dut.g_bank[1].u_hash.backdoor_read_codeword(set_index);
  endfunction

  task automatic write_set(int bank, int set_index, hash_set_t row);
    if (bank == 0) u_dut.g_bank[0].u_hash.backdoor_write(set_index, row);
    else u_dut.g_bank[1].u_hash.backdoor_write(set_index, row);
  endtask

  // Levels on every served instrument, on one side only when the pool has
  // too few for both
  task automatic create_levels();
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
          level_req_t req;
          if (env.model.live_count >= LEVEL_COUNT - 8) break;
          band_bit = 40 + 97 * n + 13 * i + 5 * s;
          if (!env.model.create_fits(instr_t'(i), side_e'(s), band_bit, bank)) continue;
          req = level_env::make_req(LVL_CREATE, instr_t'(i), side_e'(s), price_t'(band_bit));
          req.record = level_env::random_record(instr_t'(i), side_e'(s), price_t'(band_bit));
          env.clients[0].send(req);
          wait_idle();
        end
      end
    end
  endtask

  // Valid entries of codes that no client can send, in free ways. The codes
  // share their low bits with served instruments, so a pick that drops the
  // high bits would take them for those.
  task automatic plant_unserved();
    int code;
    code = INSTR_COUNT;
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      for (int i = 0; i < LEVEL_SETS; i++) begin
        hash_set_t row;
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

  // One sweep with no other traffic. Every way whose code has its mask bit
  // set leaves, every other way stays as it was.
  task automatic run_sweep(mask_t mask);
    hash_set_t prior[LEVEL_BANKS][LEVEL_SETS];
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
        hash_set_t after;
        after = read_set(b, i);
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          hash_entry_t want;
          want = prior[b][i][w];
          if (mask[int'(want.tag.instrument)]) want = '0;
          if (prior[b][i][w].valid && want != prior[b][i][w]) removed++;
          if (after[w] !== want) begin
            error($sformatf(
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
    create_levels();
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
      run_sweep(mask);
      read_book(created_bits, created_domains);
    end
    if (removed_total == 0) error("the sweeps removed no entry");
  endtask

  initial begin
    int seed;
    bus.rst_n = 1'b0;
    bus.req_valid = '0;
    bus.req = '0;
    bus.rsp_ready = '0;
    sweep.active = 1'b0;
    sweep.mask = '0;
    cycle = 0;
    errors = 0;
    planted = 0;
    removed_total = 0;
    if (!$value$plusargs("test=%s", test)) test = "served";
    if (!$value$plusargs("test_name=%s", test_name)) test_name = test;
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    env = new(bus, INSTR_COUNT, LEVEL_COUNT, LEVEL_SETS);
    env.model.name = test_name;
    repeat (4) @(negedge clk);
    bus.rst_n = 1'b1;
    while (!bus.clear_done) @(negedge clk);
    case (test)
      "served": test_served(1'b0);
      "unserved": test_served(1'b1);
      default: $fatal(1, "FAIL unknown test %s", test);
    endcase
    wait_idle();
    repeat (20) @(negedge clk);
    $display("%s: %0d responses checked", test_name, env.model.checks);
    if (errors == 0 && env.model.errors == 0 && env.model.checks > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors, %0d model errors", test_name, errors, env.model.errors);
    end
    $finish;
  end

endmodule
