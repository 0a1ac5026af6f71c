// Walk unit testbench, with behavioural bucket and level servers
module tb_ldw_walk;
  import ldw_pkg::*;
  import tb_walk_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SWEEP_TARGET = 700;

  logic    clk;
  logic    rst_n;
  filter_t filters   [FILTER_COUNT];
  longint  cycle;
  int      errors;
  string   test_name;
  bit      verbose;

  ldw_walk_if cmd_bus[2] ();
  ldw_bucket_walk_if bkt_bus[2] ();
  ldw_level_if lvl_bus ();
  ldw_oid_del_if del_bus ();
  ldw_rec_if rec_bus ();
  ldw_dlt_if dlt_bus ();

  ldw_walk dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd0   (cmd_bus[0].walk),
      .cmd1   (cmd_bus[1].walk),
      .bkt0   (bkt_bus[0].client),
      .bkt1   (bkt_bus[1].client),
      .lvl    (lvl_bus.client),
      .del    (del_bus.client),
      .rec    (rec_bus.producer),
      .dlt    (dlt_bus.producer),
      .filters(filters)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  walk_store store;
  walk_model model[2];

  // Stall knobs in percent, redrawn every cycle
  int bucket_stall;
  int level_stall;
  int sink_stall;
  int level_latency;
  int delete_latency;
  bit del_hold;
  bit bucket_stall_now;
  bit level_stall_now;
  bit rec_stall_now;
  bit dlt_stall_now;
  bit del_stall_now;

  always @(posedge clk) begin
    bucket_stall_now <= $urandom_range(0, 99) < bucket_stall;
    level_stall_now <= $urandom_range(0, 99) < level_stall;
    rec_stall_now <= $urandom_range(0, 99) < sink_stall;
    dlt_stall_now <= $urandom_range(0, 99) < sink_stall;
    del_stall_now <= $urandom_range(0, 99) < sink_stall;
  end

  // Chains of the levels the walk deletes, by head bucket. A chain may be
  // freed only after its delete was answered LVL_OK, and the walk must not
  // answer while one of its frees is still to come.
  typedef struct {
    int context_index;
    int level;
    int tail;
    int count;
  } tb_chain_t;

  tb_chain_t delete_waiting [int];
  tb_chain_t free_allowed   [int];
  int        frees_after_ok;
  int        free_requests  [2];
  int        frees_held     [2];
  int        frees_held_peak[2];

  function automatic int held_by(int context_index);
    int count;
    count = 0;
    foreach (delete_waiting[head]) count += delete_waiting[head].context_index == context_index;
    foreach (free_allowed[head]) count += free_allowed[head].context_index == context_index;
    return count;
  endfunction

  function automatic void check_chain_free(int context_index, bucket_walk_req_t req);
    int head;
    head = int'(req.bucket);
    if (delete_waiting.exists(head)) begin
      $display("ERROR ctx%0d freed the chain of level %0d before its delete was answered",
               context_index, delete_waiting[head].level);
      errors++;
    end
    if (free_allowed.exists(head)) begin
      if (free_allowed[head].context_index != context_index
          || free_allowed[head].tail != int'(req.tail) || free_allowed[head].count != int'(req.count))
      begin
        $display("ERROR ctx%0d freed level %0d as %0d buckets to %0d, expected %0d to %0d",
                 context_index, free_allowed[head].level, req.count, req.tail,
                 free_allowed[head].count, free_allowed[head].tail);
        errors++;
      end
      free_allowed.delete(head);
      frees_after_ok++;
    end
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      frees_held[p] = held_by(p);
      if (frees_held[p] > frees_held_peak[p]) frees_held_peak[p] = frees_held[p];
      if (frees_held[p] > 2) begin
        $display("ERROR ctx%0d holds %0d chain frees, at most two are kept", p, frees_held[p]);
        errors++;
      end
    end
  end

  // Cycles in which a back end waits at an emptied level for room in its
  // context's held frees
  int hold_full_waits;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_context0.u_emit.free_want && !dut.u_context0.emit_free_ready) hold_full_waits++;
      if (dut.u_context1.u_emit.free_want && !dut.u_context1.emit_free_ready) hold_full_waits++;
    end
  end

  // Bucket server: one access per cycle, walk writes first, then reads round
  // robin, as the real store arbitrates them
  logic             [1:0] bkt_valid;
  bucket_walk_req_t       bkt_req       [2];
  logic             [1:0] bkt_grant;
  logic             [1:0] bkt_rsp_valid;
  bucket_walk_rsp_t       bkt_rsp       [2];
  logic                   bkt_last_read;
  int                     read_count    [2];
  int                     write_count   [2];

  assign bkt_valid[0] = bkt_bus[0].req_valid;
  assign bkt_valid[1] = bkt_bus[1].req_valid;
  assign bkt_req[0] = bkt_bus[0].req;
  assign bkt_req[1] = bkt_bus[1].req;
  assign bkt_bus[0].req_ready = bkt_grant[0];
  assign bkt_bus[1].req_ready = bkt_grant[1];
  assign bkt_bus[0].rsp_valid = bkt_rsp_valid[0];
  assign bkt_bus[1].rsp_valid = bkt_rsp_valid[1];
  assign bkt_bus[0].rsp = bkt_rsp[0];
  assign bkt_bus[1].rsp = bkt_rsp[1];

  always_comb begin
    logic [1:0] writes;
    logic [1:0] reads;
    for (int p = 0; p < 2; p++) begin
      writes[p] = bkt_valid[p] && bkt_req[p].op != BW_READ;
      reads[p]  = bkt_valid[p] && bkt_req[p].op == BW_READ;
    end
    bkt_grant = '0;
    if (!bucket_stall_now && rst_n) begin
      if (writes[0]) bkt_grant[0] = 1'b1;
      else if (writes[1]) bkt_grant[1] = 1'b1;
      else if (reads == 2'b11) bkt_grant[!bkt_last_read] = 1'b1;
      else bkt_grant = reads;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bkt_rsp_valid <= '0;
      bkt_last_read <= 1'b1;
    end else begin
      for (int p = 0; p < 2; p++) begin
        bkt_rsp_valid[p] <= 1'b0;
        if (bkt_grant[p]) begin
          unique case (bkt_req[p].op)
            BW_READ: begin
              bkt_rsp[p] <= store.bucket_read(bkt_req[p].bucket);
              bkt_rsp_valid[p] <= 1'b1;
              bkt_last_read <= p[0];
              read_count[p]++;
            end
            BW_WRITE: begin
              store.bucket_write(bkt_req[p]);
              write_count[p]++;
            end
            BW_FREE_CHAIN: begin
              check_chain_free(p, bkt_req[p]);
              free_requests[p]++;
              store.bucket_free_chain(bkt_req[p]);
            end
            default: begin
              $display("ERROR bad bucket op");
              errors++;
            end
          endcase
        end
      end
    end
  end

  // Level server: in-order responses after a latency
  typedef struct {
    level_rsp_t rsp;
    longint     due;
    bit         delete;
    int         head;
    tb_chain_t  chain;
  } level_pending_t;

  level_pending_t level_queue      [$];
  longint         level_last_due;
  int             level_queue_size;

  assign lvl_bus.req_ready = rst_n && !level_stall_now && level_queue_size < 8;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_queue.delete();
      level_queue_size  <= 0;
      lvl_bus.rsp_valid <= 1'b0;
      level_last_due = 0;
      delete_waiting.delete();
      free_allowed.delete();
    end else begin
      if (lvl_bus.rsp_valid && lvl_bus.rsp_ready) begin
        level_pending_t answered;
        answered = level_queue.pop_front();
        if (answered.delete) begin
          delete_waiting.delete(answered.head);
          if (answered.rsp.status == LVL_OK) free_allowed[answered.head] = answered.chain;
        end
      end
      if (lvl_bus.req_valid && lvl_bus.req_ready) begin
        level_pending_t entry;
        entry.delete = lvl_bus.req.op == LVL_DELETE;
        if (entry.delete) begin
          entry.head = int'(store.records[lvl_bus.req.level].head);
          entry.chain = '{
              context_index: int'(lvl_bus.req.tag),
              level: int'(lvl_bus.req.level),
              tail: int'(store.records[lvl_bus.req.level].tail),
              count: int'(store.records[lvl_bus.req.level].bucket_count)
          };
          delete_waiting[entry.head] = entry.chain;
        end
        entry.rsp = store.level_op(lvl_bus.req);
        entry.due = cycle + level_latency + $urandom_range(0, level_stall > 0 ? 3 : 0);
        if (entry.delete && delete_latency != 0) entry.due = cycle + delete_latency;
        if (entry.due < level_last_due) entry.due = level_last_due;
        level_last_due = entry.due;
        level_queue.push_back(entry);
      end
      level_queue_size  <= level_queue.size();
      lvl_bus.rsp_valid <= level_queue.size() > 0 && level_queue[0].due <= cycle + 1;
      if (level_queue.size() > 0) lvl_bus.rsp <= level_queue[0].rsp;
    end
  end

  // Sinks
  record_t     got_records[int][$];
  delta_t      got_deltas [int][$];
  oid_delete_t got_deletes[int][$];
  int          rec_beats;

  assign rec_bus.ready = rst_n && !rec_stall_now;
  assign dlt_bus.ready = rst_n && !dlt_stall_now;
  assign del_bus.ready = rst_n && !del_stall_now && !del_hold;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rec_bus.valid && rec_bus.ready) begin
        rec_beats++;
        for (int k = 0; k < int'(rec_bus.beat.count); k++) begin
          got_records[int'(rec_bus.beat.records[k].instrument)].push_back(rec_bus.beat.records[k]);
        end
        if (rec_bus.beat.count == 0 || rec_bus.beat.count > 2) begin
          $display("ERROR record beat with count %0d", rec_bus.beat.count);
          errors++;
        end
      end
      if (dlt_bus.valid && dlt_bus.ready) begin
        got_deltas[int'(dlt_bus.delta.instrument)].push_back(dlt_bus.delta);
      end
      if (del_bus.valid && del_bus.ready) begin
        bit any;
        any = 0;
        for (int s = 0; s < SLOT_COUNT; s++) begin
          if (del_bus.row[s].valid) begin
            got_deletes[int'(del_bus.row[s].instrument)].push_back(del_bus.row[s]);
            any = 1;
          end
        end
        if (!any) begin
          $display("ERROR empty delete row");
          errors++;
        end
      end
    end
  end

  // Command drivers
  logic      [1:0] cmd_valid;
  int              cmds_issued   [2];
  logic      [1:0] early_valid;
  int              cmds_sent     [2];
  walk_cmd_t       cmd_data      [2];
  logic      [1:0] rsp_ready;
  walk_rsp_t       got_rsp       [2];
  bit              rsp_seen      [2];
  longint          start_cycle   [2];
  longint          end_cycle     [2];
  int              reads_at_start[2];

  for (genvar p = 0; p < 2; p++) begin : g_cmd
    assign cmd_bus[p].cmd_valid = cmd_valid[p] || early_valid[p];
    assign cmd_bus[p].cmd = cmd_data[p];
    assign cmd_bus[p].rsp_ready = rsp_ready[p];

    always @(posedge clk) begin
      if (!rst_n) begin
        cmd_valid[p] <= 1'b0;
        rsp_ready[p] <= 1'b0;
        cmds_sent[p] = cmds_issued[p];
      end else begin
        if (cmds_sent[p] != cmds_issued[p]) begin
          cmd_valid[p] <= 1'b1;
          cmds_sent[p] = cmds_issued[p];
        end
        if (cmd_bus[p].cmd_valid && cmd_bus[p].cmd_ready) begin
          cmd_valid[p] <= 1'b0;
          start_cycle[p] = cycle;
          reads_at_start[p] = read_count[p];
        end
        rsp_ready[p] <= $urandom_range(0, 99) >= sink_stall;
        if (cmd_bus[p].rsp_valid && rsp_ready[p]) begin
          if (held_by(p) != 0) begin
            $display("ERROR ctx%0d answered with %0d chain frees still to come", p, held_by(p));
            errors++;
          end
          got_rsp[p]   = cmd_bus[p].rsp;
          rsp_seen[p]  = 1;
          end_cycle[p] = cycle;
        end
      end
    end
  end

  // Cycle trace of context 0 for throughput work
  bit trace;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display(
          "%0d bkt %0d/%0d op %0d rsp %0d | tok %0d fill %0d | emit %0d step %0d | rec %0d/%0d | lvl %0d/%0d rsp %0d",
          cycle, bkt_bus[0].req_valid, bkt_bus[0].req_ready, bkt_bus[0].req.op,
          bkt_bus[0].rsp_valid, dut.u_context0.token_count, dut.u_context0.fill_busy,
          dut.u_context0.u_emit.held, dut.u_context0.u_emit.step, rec_bus.valid, rec_bus.ready,
          lvl_bus.req_valid, lvl_bus.req_ready, lvl_bus.rsp_valid);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: no progress after %0d cycles", WATCHDOG_CYCLES);
      $display("FAIL %s", test_name);
      $finish;
    end
  end

  // Helpers
  task automatic reset_dut();
    rst_n = 1'b0;
    for (int f = 0; f < FILTER_COUNT; f++) filters[f] = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  function automatic walk_cmd_t new_cmd(int context_index, instr_t instrument, side_e side,
                                        qty_t quantity, policy_e policy, scope_e scope);
    walk_cmd_t cmd;
    cmd = '0;
    cmd.tag = tag_t'($urandom_range(0, 7));
    cmd.seq_num = seq_t'($urandom());
    cmd.epoch = epoch_t'($urandom());
    cmd.generation = gen_t'(100);
    cmd.instrument = instrument;
    cmd.side = side;
    cmd.order_type = ORD_LIMIT;
    cmd.order_id = order_id_t'({$urandom(), $urandom()});
    cmd.participant = part_t'(7 + context_index);
    cmd.firm = firm_t'(70 + context_index);
    cmd.stp_key = stp_key_t'(700 + context_index);
    cmd.policy = policy;
    cmd.scope = scope;
    cmd.limit_price = (side == SIDE_BUY) ? price_t'(2000) : price_t'(0);
    cmd.quantity = quantity;
    return cmd;
  endfunction

  // A resting order, own to the aggressor of context_index when own is set
  function automatic tb_order_t new_order(int context_index, bit own, qty_t quantity);
    tb_order_t o;
    o.order_id = order_id_t'({$urandom(), $urandom()});
    o.participant = part_t'($urandom_range(20, 40));
    o.firm = firm_t'($urandom_range(200, 400));
    o.stp_key = stp_key_t'($urandom_range(2000, 4000));
    if (own) begin
      o.participant = part_t'(7 + context_index);
      o.firm = firm_t'(70 + context_index);
      o.stp_key = stp_key_t'(700 + context_index);
    end
    o.stamp = gen_t'($urandom_range(50, 99));
    o.quantity = quantity;
    o.bucket = '0;
    o.slot = '0;
    return o;
  endfunction

  // Own orders in one scope only, so the other scopes see a trade
  function automatic tb_order_t scoped_order(int context_index, scope_e scope, qty_t quantity);
    tb_order_t o;
    o = new_order(context_index, 0, quantity);
    unique case (scope)
      SCOPE_PARTICIPANT: o.participant = part_t'(7 + context_index);
      SCOPE_FIRM: o.firm = firm_t'(70 + context_index);
      default: o.stp_key = stp_key_t'(700 + context_index);
    endcase
    return o;
  endfunction

  // Build a side from levels[i] orders per bucket lists; returns the best level
  function automatic int build_side(instr_t instrument, side_e resting, price_t best_price,
                                    ref tb_order_t orders[$][$], input int layout[$][$]);
    int first;
    first = -1;
    foreach (layout[i]) begin
      price_t price;
      int l;
      tb_order_t level_orders[$];
      price = (resting == SIDE_SELL) ? best_price + price_t'(i * 3) : best_price - price_t'(i * 3);
      level_orders = orders[i];
      l = store.build_level(instrument, resting, price, level_orders, layout[i]);
      orders[i] = level_orders;
      if (i == 0) first = l;
    end
    return first;
  endfunction

  // Start sweeps on the given contexts and check them against the model
  task automatic prepare(bit [1:0] use_context, walk_cmd_t cmds[2]);
    for (int p = 0; p < 2; p++) begin
      if (use_context[p]) begin
        model[p].run(store, cmds[p], filters);
        rsp_seen[p] = 0;
        got_records.delete(int'(cmds[p].instrument));
        got_deltas.delete(int'(cmds[p].instrument));
        got_deletes.delete(int'(cmds[p].instrument));
      end
    end
  endtask

  task automatic finish(bit [1:0] use_context, walk_cmd_t cmds[2], bit check_book);
    while ((use_context[0] && !rsp_seen[0]) || (use_context[1] && !rsp_seen[1])) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    for (int p = 0; p < 2; p++) begin
      if (use_context[p]) compare(p, cmds[p], check_book);
    end
    errors += store.errors;
    store.errors = 0;
    if (check_book) errors += store.check_all();
  endtask

  // Hand the commands to the drivers at the next clock edge
  task automatic launch(bit [1:0] use_context, walk_cmd_t cmds[2]);
    @(posedge clk);
    for (int p = 0; p < 2; p++) begin
      if (use_context[p]) begin
        cmd_data[p] <= cmds[p];
        cmds_issued[p]++;
      end
    end
  endtask

  // Start sweeps on the given contexts and check them against the model
  task automatic run_and_check(bit [1:0] use_context, walk_cmd_t cmds[2], bit check_book = 1);
    prepare(use_context, cmds);
    launch(use_context, cmds);
    finish(use_context, cmds, check_book);
  endtask

  function automatic bit [1:0] only(int context_index);
    return context_index == 0 ? 2'b01 : 2'b10;
  endfunction

  // A dry pass must leave the bucket store as it was
  task automatic run_dry(int context_index, walk_cmd_t cmds[2]);
    int writes_before;
    writes_before = write_count[context_index];
    run_and_check(only(context_index), cmds);
    if (write_count[context_index] != writes_before) begin
      $display("ERROR dry pass wrote the bucket store");
      errors++;
    end
  endtask

  function automatic string show_record(record_t r);
    return $sformatf(
        "type %0d flags %b code %0d detail %0d id %0d other %0d price %0d qty %0d",
        r.rec_type,
        r.flags[2:0],
        r.code,
        r.detail,
        r.order_id,
        r.other,
        r.price,
        r.quantity
    );
  endfunction

  function automatic void compare(int p, walk_cmd_t cmd, bit check_book);
    int instrument;
    oid_delete_t want[$];
    oid_delete_t got[$];
    instrument = int'(cmd.instrument);
    if (verbose) begin
      $display(
          "ctx%0d instrument %0d: %0d records, %0d deltas, %0d deletes, remaining %0d, %0d cycles",
          p, instrument, got_records[instrument].size(), got_deltas[instrument].size(),
          got_deletes[instrument].size(), got_rsp[p].remaining, end_cycle[p] - start_cycle[p]);
      foreach (got_records[instrument][k])
      $display("   %s", show_record(got_records[instrument][k]));
    end
    if (got_rsp[p] != model[p].rsp) begin
      $display("ERROR ctx%0d rsp: got remaining %0d traded %0d ended %0d fillable %0d fault %0d",
               p, got_rsp[p].remaining, got_rsp[p].traded, got_rsp[p].aggressor_ended,
               got_rsp[p].fillable, got_rsp[p].fault);
      $display("      expected remaining %0d traded %0d ended %0d fillable %0d fault %0d",
               model[p].rsp.remaining, model[p].rsp.traded, model[p].rsp.aggressor_ended,
               model[p].rsp.fillable, model[p].rsp.fault);
      errors++;
    end
    if (got_records[instrument].size() != model[p].records.size()) begin
      $display("ERROR ctx%0d: %0d records, expected %0d", p, got_records[instrument].size(),
               model[p].records.size());
      errors++;
    end
    foreach (model[p].records[k]) begin
      if (k >= got_records[instrument].size()) break;
      if (got_records[instrument][k] != model[p].records[k]) begin
        $display("ERROR ctx%0d record %0d:", p, k);
        if (verbose)
          foreach (model[p].records[j])
          $display("   expected %s", show_record(model[p].records[j]));
        $display("      got      %s", show_record(got_records[instrument][k]));
        $display("      expected %s", show_record(model[p].records[k]));
        errors++;
        break;
      end
    end
    if (got_deltas[instrument].size() != model[p].deltas.size()) begin
      $display("ERROR ctx%0d: %0d deltas, expected %0d", p, got_deltas[instrument].size(),
               model[p].deltas.size());
      errors++;
    end else begin
      foreach (model[p].deltas[k]) begin
        if (got_deltas[instrument][k] != model[p].deltas[k]) begin
          $display(
              "ERROR ctx%0d delta %0d: got price %0d total %0d count %0d, expected %0d %0d %0d", p,
              k, got_deltas[instrument][k].price, got_deltas[instrument][k].total_quantity,
              got_deltas[instrument][k].order_count, model[p].deltas[k].price,
              model[p].deltas[k].total_quantity, model[p].deltas[k].order_count);
          errors++;
        end
      end
    end
    want = model[p].sorted_deletes();
    got  = got_deletes[instrument];
    got.sort(x) with (x.order_id);
    if (want != got) begin
      $display("ERROR ctx%0d: %0d deletes, expected %0d (or contents differ)", p, got.size(),
               want.size());
      errors++;
    end
    if (check_book && !cmd.dry) begin
      foreach (model[p].rest[level]) begin
        tb_order_t orders[$];
        if (!store.level_live[level]) begin
          $display("ERROR ctx%0d: level %0d deleted, expected %0d orders", p, level,
                   model[p].rest[level].size());
          errors++;
          continue;
        end
        store.level_orders(level, orders);
        if (orders.size() != model[p].rest[level].size()) begin
          $display("ERROR ctx%0d: level %0d holds %0d orders, expected %0d", p, level,
                   orders.size(), model[p].rest[level].size());
          errors++;
          continue;
        end
        foreach (orders[k]) begin
          if (orders[k].order_id != model[p].rest[level][k].order_id
              || orders[k].quantity != model[p].rest[level][k].quantity) begin
            $display("ERROR ctx%0d: level %0d order %0d is %0d/%0d, expected %0d/%0d", p, level, k,
                     orders[k].order_id, orders[k].quantity, model[p].rest[level][k].order_id,
                     model[p].rest[level][k].quantity);
            errors++;
            break;
          end
        end
      end
      foreach (model[p].gone[level]) begin
        if (store.level_live[level]) begin
          $display("ERROR ctx%0d: level %0d should be deleted", p, level);
          errors++;
        end
      end
    end
  endfunction

  // Tests

  function automatic filter_t filter_of(mc_scope_e scope, logic [15:0] value, instr_t instrument,
                                        gen_t generation);
    filter_t filter;
    filter = '{
        valid: 1'b1,
        recovery: 1'b0,
        scope: scope,
        value: value,
        instrument: instrument,
        generation: generation,
        seq_num: '0,
        epoch: '0
    };
    return filter;
  endfunction

  // A book of count empty levels and no bucket layout yet
  function automatic void new_book(int count, ref tb_order_t orders[$][$], ref int layout[$][$]);
    tb_order_t none[$];
    orders.delete();
    repeat (count) orders.push_back(none);
    layout.delete();
  endfunction

  function automatic void add_shape(ref int layout[$][$], input int counts[$]);
    layout.push_back(counts);
  endfunction

  function automatic qty_t draw_quantity(int low, int high);
    return qty_t'($urandom_range(low, high));
  endfunction

  // Orders of one level, own_percent of them own to the context in every scope
  function automatic void level_orders_of(int context_index, int count, int own_percent, int low,
                                          int high, ref tb_order_t orders[$]);
    orders.delete();
    repeat (count) begin
      orders.push_back(
          new_order(context_index, $urandom_range(0, 99) < own_percent, draw_quantity(low, high)));
    end
  endfunction

  // Random per-bucket live counts adding up to count, with some all-hole buckets
  function automatic void random_layout(int count, int hole_percent, ref int layout[$]);
    int left;
    layout.delete();
    left = count;
    while (left > 0) begin
      int n;
      if ($urandom_range(0, 99) < hole_percent) begin
        layout.push_back(0);
        continue;
      end
      n = $urandom_range(1, 4);
      if (n > left) n = left;
      layout.push_back(n);
      left -= n;
    end
    if ($urandom_range(0, 99) < hole_percent) layout.push_back(0);
  endfunction

  function automatic walk_cmd_t aim(walk_cmd_t cmd, int level);
    cmd.level = level_t'(level);
    cmd.level_price = store.records[level].price;
    return cmd;
  endfunction

  // Build the side the command sweeps, best price 1000, and aim at its best level
  function automatic walk_cmd_t aim_at_book(walk_cmd_t cmd, ref tb_order_t orders[$][$],
                                            input int layout[$][$]);
    return aim(cmd, build_side(cmd.instrument, other_side(cmd.side), 1000, orders, layout));
  endfunction

  function automatic walk_cmd_t random_cmd(int context_index, instr_t instrument, side_e side,
                                           qty_t quantity);
    policy_e policy;
    scope_e  scope;
    policy = policy_e'($urandom_range(1, 5));
    scope  = scope_e'($urandom_range(0, 2));
    return new_cmd(context_index, instrument, side, quantity, policy, scope);
  endfunction

  // Every policy in every scope, on both sides and both contexts
  task automatic test_policies();
    for (int scope = 0; scope < 3; scope++) begin
      for (int policy = 1; policy <= 5; policy++) begin
        tb_order_t orders[$][$];
        int layout[$][$];
        walk_cmd_t cmds[2];
        int context_index;
        side_e side;
        store.reset();
        context_index = (scope + policy) % 2;
        side = side_e'(policy % 2);
        new_book(2, orders, layout);
        for (int level = 0; level < 2; level++) begin
          for (int k = 0; k < 7; k++) begin
            tb_order_t o;
            if (k % 3 == 1) o = scoped_order(context_index, scope_e'(scope), draw_quantity(5, 40));
            else if (k % 3 == 2)
              o = scoped_order(context_index, scope_e'((scope + 1) % 3), draw_quantity(5, 40));
            else o = new_order(context_index, 0, draw_quantity(5, 40));
            orders[level].push_back(o);
          end
        end
        add_shape(layout, '{4, 3});
        add_shape(layout, '{3, 4});
        cmds[context_index] = new_cmd(context_index, 1, side, draw_quantity(60, 300),
                                      policy_e'(policy), scope_e'(scope));
        cmds[context_index] = aim_at_book(cmds[context_index], orders, layout);
        run_and_check(only(context_index), cmds);
      end
    end
  endtask

  // Four own orders under skip pass in one visit and the sweep trades behind them
  task automatic test_skip_bucket();
    tb_order_t orders[$][$];
    int layout[$][$];
    walk_cmd_t cmds[2];
    int own_bucket;
    store.reset();
    new_book(1, orders, layout);
    repeat (4) orders[0].push_back(new_order(0, 1, 25));
    repeat (4) orders[0].push_back(new_order(0, 0, 25));
    add_shape(layout, '{4, 4});
    cmds[0] = new_cmd(0, 3, SIDE_BUY, 60, POL_SKIP, SCOPE_PARTICIPANT);
    cmds[0] = aim_at_book(cmds[0], orders, layout);
    own_bucket = orders[0][0].bucket;
    run_and_check(2'b01, cmds);
    if (store.bucket_reads[own_bucket] != 1 || store.bucket_writes[own_bucket] != 0) begin
      $display("ERROR own bucket read %0d times and written %0d times, expected 1 and 0",
               store.bucket_reads[own_bucket], store.bucket_writes[own_bucket]);
      errors++;
    end
  endtask

  // Decrement and cancel with R equal to q, first alone, then after a trade
  task automatic test_decrement_equal();
    for (int variant = 0; variant < 2; variant++) begin
      tb_order_t orders[$][$];
      int layout[$][$];
      walk_cmd_t cmds[2];
      store.reset();
      new_book(1, orders, layout);
      if (variant == 1) orders[0].push_back(new_order(1, 0, 10));
      orders[0].push_back(new_order(1, 1, 20));
      orders[0].push_back(new_order(1, 0, 15));
      add_shape(layout, '{orders[0].size()});
      cmds[1] = new_cmd(1, 4, SIDE_SELL, variant == 1 ? 30 : 20, POL_DECREMENT, SCOPE_FIRM);
      cmds[1] = aim_at_book(cmds[1], orders, layout);
      run_and_check(2'b10, cmds);
    end
  endtask

  // Cancel oldest through own buckets across two levels, trading behind them
  task automatic test_cancel_oldest_chain();
    tb_order_t orders[$][$];
    int layout[$][$];
    walk_cmd_t cmds[2];
    store.reset();
    new_book(2, orders, layout);
    repeat (12) orders[0].push_back(new_order(0, 1, draw_quantity(1, 30)));
    repeat (2) orders[0].push_back(new_order(0, 0, 10));
    repeat (6) orders[1].push_back(new_order(0, 1, draw_quantity(1, 30)));
    repeat (3) orders[1].push_back(new_order(0, 0, 10));
    add_shape(layout, '{4, 4, 4, 2});
    add_shape(layout, '{4, 2, 3});
    cmds[0] = new_cmd(0, 5, SIDE_BUY, 45, POL_CANCEL_OLDEST, SCOPE_STP_GROUP);
    cmds[0] = aim_at_book(cmds[0], orders, layout);
    run_and_check(2'b01, cmds);
  endtask

  // FOK dry pass: own orders never count
  task automatic test_fok_own();
    for (int variant = 0; variant < 2; variant++) begin
      tb_order_t orders[$][$];
      int layout[$][$];
      walk_cmd_t cmds[2];
      store.reset();
      new_book(2, orders, layout);
      repeat (3) orders[0].push_back(new_order(0, 1, 40));
      repeat (2) orders[0].push_back(new_order(0, 0, 20));
      repeat (3) orders[1].push_back(new_order(0, 1, 40));
      orders[1].push_back(new_order(0, 0, 20));
      add_shape(layout, '{4, 1});
      add_shape(layout, '{2, 2});
      // 60 lots trade, 240 are own
      cmds[0] = new_cmd(0, 6, SIDE_BUY, variant == 0 ? 100 : 60, POL_SKIP, SCOPE_PARTICIPANT);
      cmds[0].order_type = ORD_FOK;
      cmds[0].dry = 1'b1;
      cmds[0] = aim_at_book(cmds[0], orders, layout);
      run_dry(0, cmds);
      if (got_rsp[0].fillable != (variant == 1)) begin
        $display("ERROR FOK of %0d lots reported fillable=%0d", cmds[0].quantity,
                 got_rsp[0].fillable);
        errors++;
      end
    end
  endtask

  // FOK dry pass under every policy, with one own order of 40 lots before,
  // between or after two other orders of 30. The FOK asks for 50, or exactly
  // 60 so the last trade ends the fill just ahead of an own order behind it. A
  // covered own order is passed whatever the policy. A fillable order is then
  // swept and must fill in full.
  task automatic test_fok_policies();
    localparam int BEFORE = 0;
    localparam int BETWEEN = 1;
    localparam int AFTER = 2;
    for (int policy = 1; policy <= 5; policy++) begin
      for (int position = BEFORE; position <= AFTER; position++) begin
        for (int variant = 0; variant < 4; variant++) begin
          tb_order_t orders[$][$];
          tb_order_t own_order;
          int layout[$][$];
          walk_cmd_t cmds[2];
          int context_index;
          bit covered;
          bit expect_fillable;
          side_e side;
          store.reset();
          context_index = (policy + position) % 2;
          side = side_e'(variant % 2);
          covered = variant == 3;

          // Book, in time order. Only the covered variant has an order
          // entered before the filter opened.
          if (covered) begin
            own_order = new_order(context_index, 1, 40);
            own_order.stamp = gen_t'(60);
            filters[0] = filter_of(MC_INSTRUMENT, 16'd0, 8'd12, gen_t'(80));
          end else begin
            own_order = scoped_order(context_index, scope_e'(policy % 3), 40);
          end
          new_book(2, orders, layout);
          for (int k = 0; k < 2; k++) begin
            if (k == position) orders[0].push_back(own_order);
            orders[0].push_back(new_order(context_index, 0, 30));
          end
          if (position == AFTER) orders[0].push_back(own_order);
          orders[1].push_back(new_order(context_index, 0, 30));
          foreach (orders[level, k]) begin
            if (orders[level][k].quantity == 30) orders[level][k].stamp = gen_t'(90);
          end
          if (variant == 2) add_shape(layout, '{1, 2});
          else add_shape(layout, '{3});
          add_shape(layout, '{1});

          // Dry pass, then the sweep itself when it is fillable
          cmds[context_index] = new_cmd(
              context_index,
              12,
              side,
              variant == 1 ? 60 : 50,
              policy_e'(policy),
              scope_e'(policy % 3)
          );
          cmds[context_index].order_type = ORD_FOK;
          cmds[context_index].dry = 1'b1;
          cmds[context_index] = aim_at_book(cmds[context_index], orders, layout);
          run_dry(context_index, cmds);
          expect_fillable = position == AFTER || covered
              || policy_e'(policy) inside {POL_CANCEL_OLDEST, POL_SKIP};
          if (got_rsp[context_index].fillable != expect_fillable) begin
            $display("ERROR FOK of %0d lots, policy %0d, own order %0d, variant %0d: fillable=%0d",
                     cmds[context_index].quantity, policy, position, variant,
                     got_rsp[context_index].fillable);
            errors++;
          end
          if (expect_fillable) begin
            cmds[context_index].dry = 1'b0;
            run_and_check(only(context_index), cmds);
            if (got_rsp[context_index].remaining != '0
                || !got_rsp[context_index].aggressor_ended) begin
              $display("ERROR fillable FOK left %0d lots after its sweep",
                       got_rsp[context_index].remaining);
              errors++;
            end
          end
          filters[0] = '0;
        end
      end
    end
  endtask

  // STP key 0 is nobody's group, so orders with key 0 trade with an aggressor
  // of key 0 under every policy
  task automatic test_key_zero();
    for (int policy = 1; policy <= 5; policy++) begin
      tb_order_t orders[$][$];
      int layout[$][$];
      walk_cmd_t cmds[2];
      int context_index;
      store.reset();
      context_index = policy % 2;
      new_book(1, orders, layout);
      for (int k = 0; k < 6; k++) begin
        tb_order_t o;
        o = new_order(context_index, 0, draw_quantity(5, 20));
        if (k % 2 == 0) o.stp_key = '0;
        orders[0].push_back(o);
      end
      add_shape(layout, '{2, 4});
      cmds[context_index] =
          new_cmd(context_index, 13, SIDE_SELL, 200, policy_e'(policy), SCOPE_STP_GROUP);
      cmds[context_index].stp_key = '0;
      cmds[context_index] = aim_at_book(cmds[context_index], orders, layout);
      run_and_check(only(context_index), cmds);
    end
  endtask

  // Covered slots are removed with MASS_CANCEL records, uncovered ones trade
  task automatic test_filters();
    tb_order_t orders[$][$];
    int layout[$][$];
    walk_cmd_t cmds[2];
    store.reset();
    new_book(1, orders, layout);
    for (int k = 0; k < 10; k++) begin
      tb_order_t o;
      o = new_order(1, k == 7, 10);
      if (k % 3 == 0) o.participant = 33;
      if (k % 4 == 1) o.firm = 333;
      if (k == 5) o.stamp = gen_t'(100);
      orders[0].push_back(o);
    end
    add_shape(layout, '{3, 4, 3});
    filters[0] = filter_of(MC_PARTICIPANT, 16'd33, 8'd0, gen_t'(98));
    filters[1] = filter_of(MC_FIRM, 16'd333, 8'd0, gen_t'(90));
    // Opened after the aggressor was sequenced, so it does not apply
    filters[2] = filter_of(MC_INSTRUMENT, 16'd0, 8'd7, gen_t'(101));
    filters[3] = filter_of(MC_INSTRUMENT, 16'd0, 8'd7, gen_t'(60));
    filters[3].valid = 1'b0;
    cmds[1] = new_cmd(1, 7, SIDE_BUY, 55, POL_CANCEL_OLDEST, SCOPE_PARTICIPANT);
    cmds[1] = aim_at_book(cmds[1], orders, layout);
    run_and_check(2'b10, cmds);
    for (int f = 0; f < FILTER_COUNT; f++) filters[f] = '0;
  endtask

  // All-hole buckets behind a survivor are unlinked, an emptied level goes
  task automatic test_unlink();
    tb_order_t orders[$][$];
    int layout[$][$];
    walk_cmd_t cmds[2];
    store.reset();
    new_book(2, orders, layout);
    repeat (4) orders[0].push_back(new_order(0, 1, 10));
    repeat (4) orders[0].push_back(new_order(0, 0, 10));
    repeat (2) orders[1].push_back(new_order(0, 0, 10));
    add_shape(layout, '{4, 0, 0, 4, 0, 0});
    add_shape(layout, '{0, 2, 0});
    cmds[0] = new_cmd(0, 8, SIDE_BUY, 500, POL_SKIP, SCOPE_PARTICIPANT);
    cmds[0] = aim_at_book(cmds[0], orders, layout);
    run_and_check(2'b01, cmds);
  endtask

  // An uncorrectable bucket read ends the sweep with a fault
  task automatic test_ecc_fault();
    tb_order_t orders[$][$];
    int layout[$][$];
    walk_cmd_t cmds[2];
    store.reset();
    new_book(2, orders, layout);
    repeat (6) orders[0].push_back(new_order(1, 0, 10));
    repeat (8) orders[1].push_back(new_order(1, 0, 10));
    add_shape(layout, '{4, 2});
    add_shape(layout, '{4, 4});
    cmds[1] = new_cmd(1, 9, SIDE_SELL, 500, POL_SKIP, SCOPE_PARTICIPANT);
    cmds[1] = aim_at_book(cmds[1], orders, layout);
    store.bad_read[orders[1][5].bucket] = 1'b1;
    run_and_check(2'b10, cmds);
    if (!got_rsp[1].fault) begin
      $display("ERROR uncorrectable read did not end the sweep with a fault");
      errors++;
    end
  endtask

  // Short sweeps with light backpressure. a_response_time in the checker
  // checks every command, and every command must reach it.
  int response_checked;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_walk_checker0.checked) response_checked++;
      if (dut.u_walk_checker1.checked) response_checked++;
    end
  end

  task automatic test_response_time(int rounds);
    response_checked = 0;
    for (int round = 0; round < rounds; round++) begin
      walk_cmd_t cmds[2];
      bucket_stall = 20;
      level_stall = 20;
      sink_stall = 20;
      level_latency = 6;
      store.reset();
      for (int p = 0; p < 2; p++) begin
        tb_order_t orders[$][$];
        int layout[$][$];
        int count;
        tb_order_t level_list[$];
        side_e side;
        count = $urandom_range(1, 8);
        side  = side_e'($urandom_range(0, 1));
        new_book(0, orders, layout);
        level_orders_of(p, count, $urandom_range(0, 60), 1, 60, level_list);
        orders.push_back(level_list);
        if (count > 4) add_shape(layout, '{4, count - 4});
        else add_shape(layout, '{count});
        cmds[p] = random_cmd(p, instr_t'(10 + p), side, draw_quantity(1, 600));
        if ($urandom_range(0, 99) < 15) cmds[p].dry = 1'b1;
        cmds[p] = aim_at_book(cmds[p], orders, layout);
      end
      run_and_check(2'b11, cmds);
      if (errors != 0) begin
        $display("  (round %0d)", round);
        break;
      end
    end
    $display("%0d of %0d sweeps checked against the response bound", response_checked, 2 * rounds);
    if (response_checked != 2 * rounds) begin
      $display("ERROR %0d sweeps never reached the response bound", 2 * rounds - response_checked);
      errors++;
    end
  endtask

  // Random books, policies, scopes, filters and backpressure against the model
  task automatic test_random(int rounds);
    for (int round = 0; round < rounds; round++) begin
      walk_cmd_t cmds[2];
      bucket_stall = $urandom_range(0, 40);
      level_stall = $urandom_range(0, 40);
      sink_stall = $urandom_range(0, 60);
      level_latency = $urandom_range(1, 6);
      store.reset();
      for (int f = 0; f < FILTER_COUNT; f++) begin
        filters[f] = '0;
        if ($urandom_range(0, 99) < 25) begin
          filters[f].valid = 1'b1;
          filters[f].scope = mc_scope_e'($urandom_range(0, 3));
          filters[f].value = 16'($urandom_range(20, 24));
          filters[f].instrument = instr_t'($urandom_range(10, 11));
          filters[f].generation = gen_t'($urandom_range(60, 105));
        end
      end
      for (int p = 0; p < 2; p++) begin
        tb_order_t orders[$][$];
        int layout[$][$];
        int levels;
        int own_percent;
        side_e side;
        levels = $urandom_range(1, 4);
        own_percent = $urandom_range(0, 60);
        side = side_e'($urandom_range(0, 1));
        new_book(0, orders, layout);
        for (int l = 0; l < levels; l++) begin
          tb_order_t level_list[$];
          int shape[$];
          level_orders_of(p, $urandom_range(1, 14), own_percent, 1, 60, level_list);
          foreach (level_list[k]) begin
            if ($urandom_range(0, 99) < 20)
              level_list[k].participant = part_t'($urandom_range(20, 24));
          end
          random_layout(level_list.size(), 15, shape);
          orders.push_back(level_list);
          layout.push_back(shape);
        end
        cmds[p] = random_cmd(p, instr_t'(10 + p), side, draw_quantity(1, 600));
        if ($urandom_range(0, 99) < 20) cmds[p].order_type = ORD_MARKET;
        if ($urandom_range(0, 99) < 30) begin
          cmds[p].limit_price = (side == SIDE_BUY) ? price_t'(1000 + 3 * $urandom_range(0, 3)) :
              price_t'(1000 - 3 * $urandom_range(0, 3));
        end
        if ($urandom_range(0, 99) < 15) cmds[p].dry = 1'b1;
        cmds[p].generation = gen_t'($urandom_range(95, 110));
        cmds[p] = aim_at_book(cmds[p], orders, layout);
        if ($urandom_range(0, 99) < 5) begin
          store.bad_read[orders[$urandom_range(0, levels-1)][0].bucket] = 1'b1;
        end
      end
      run_and_check(2'b11, cmds);
      if (errors != 0) begin
        $display("  (round %0d)", round);
        break;
      end
    end
    bucket_stall = 0;
    level_stall  = 0;
    sink_stall   = 0;
    for (int f = 0; f < FILTER_COUNT; f++) filters[f] = '0;
  endtask

  // Reset in the middle of two sweeps, then commands in the first cycle after
  function automatic walk_cmd_t long_book(int p, instr_t instrument);
    tb_order_t orders[$][$];
    int layout[$][$];
    walk_cmd_t cmd;
    new_book(0, orders, layout);
    for (int l = 0; l < 2; l++) begin
      tb_order_t level_list[$];
      int shape[$];
      level_orders_of(p, 80, 25, 1, 50, level_list);
      random_layout(level_list.size(), 5, shape);
      orders.push_back(level_list);
      layout.push_back(shape);
    end
    cmd = random_cmd(p, instrument, SIDE_BUY, 3000);
    return aim_at_book(cmd, orders, layout);
  endfunction

  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      walk_cmd_t cmds[2];
      bucket_stall = (round % 2) * 20;
      sink_stall   = (round % 3) * 20;
      store.reset();
      for (int p = 0; p < 2; p++) cmds[p] = long_book(p, instr_t'(40 + p));
      launch(2'b11, cmds);
      repeat ($urandom_range(5, 200)) @(posedge clk);

      // Reset mid-sweep, with fresh commands waiting as it ends
      #1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      store.reset();
      for (int p = 0; p < 2; p++) cmds[p] = long_book(p, instr_t'(40 + p));
      prepare(2'b11, cmds);
      for (int p = 0; p < 2; p++) cmd_data[p] = cmds[p];
      early_valid = 2'b11;
      #1 rst_n = 1'b1;
      @(posedge clk);
      #1;
      early_valid = 2'b00;
      if (!dut.u_context0.busy || !dut.u_context1.busy) begin
        $display("ERROR command in the first cycle after reset was not taken");
        errors++;
      end
      finish(2'b11, cmds, 1);
    end
    bucket_stall = 0;
    sink_stall   = 0;
  endtask

  // Both contexts on skip-only buckets: bucket reads per cycle per context
  task automatic test_skip_rate();
    localparam int BUCKETS = 64;
    for (int full = 0; full < 2; full++) begin
      walk_cmd_t cmds[2];
      real rate[2];
      store.reset();
      for (int p = 0; p < 2; p++) begin
        tb_order_t orders[$][$];
        int layout[$][$];
        int shape[$];
        tb_order_t level_list[$];
        repeat (BUCKETS * (full ? 4 : 2)) level_list.push_back(new_order(p, 1, 10));
        repeat (BUCKETS) shape.push_back(full ? 4 : 2);
        new_book(0, orders, layout);
        orders.push_back(level_list);
        layout.push_back(shape);
        cmds[p] = new_cmd(p, instr_t'(20 + p), SIDE_BUY, 100, POL_SKIP, SCOPE_PARTICIPANT);
        cmds[p] = aim_at_book(cmds[p], orders, layout);
      end
      run_and_check(2'b11, cmds);
      for (int p = 0; p < 2; p++) begin
        rate[p] = real'(read_count[p] - reads_at_start[p]) / real'(end_cycle[p] - start_cycle[p]);
      end
      $display(
          "skip rate, %0d own orders per bucket: context 0 %0d buckets in %0d cycles (%.3f per cycle), context 1 %0d in %0d (%.3f)",
          full ? 4 : 2, read_count[0] - reads_at_start[0], end_cycle[0] - start_cycle[0], rate[0],
          read_count[1] - reads_at_start[1], end_cycle[1] - start_cycle[1], rate[1]);
      // Two records a bucket fill the shared record port exactly, so each
      // context must keep one bucket every two cycles. With four the record
      // port is the limit and the figure is only printed.
      if (!full) begin
        for (int p = 0; p < 2; p++) begin
          if (end_cycle[p] - start_cycle[p] > 2 * BUCKETS + 24) begin
            $display("ERROR context %0d took %0d cycles for %0d skip buckets", p,
                     end_cycle[p] - start_cycle[p], BUCKETS);
            errors++;
          end
        end
      end
    end
  endtask

  // 1,000 resting orders over four levels, a quarter own under skip
  task automatic test_sweep_1000();
    tb_order_t orders[$][$];
    int layout[$][$];
    walk_cmd_t cmds[2];
    int own_left;
    int total;
    longint cycles;
    store.reset();
    level_latency = 4;
    own_left = 250;
    total = 0;
    new_book(0, orders, layout);
    for (int l = 0; l < 4; l++) begin
      tb_order_t level_list[$];
      int shape[$];
      for (int k = 0; k < 250; k++) begin
        bit own;
        own = $urandom_range(0, 1000 - (l * 250 + k) - 1) < own_left;
        if (own) own_left--;
        level_list.push_back(new_order(0, own, draw_quantity(1, 100)));
        if (!own) total += int'(level_list[$].quantity);
      end
      repeat (62) shape.push_back(4);
      shape.push_back(2);
      orders.push_back(level_list);
      layout.push_back(shape);
    end
    for (int dry = 1; dry >= 0; dry--) begin
      cmds[0] = new_cmd(0, 30, SIDE_BUY, qty_t'(total + 1), POL_SKIP, SCOPE_PARTICIPANT);
      cmds[0].dry = dry[0];
      if (dry == 1) begin
        cmds[0] = aim_at_book(cmds[0], orders, layout);
      end else begin
        cmds[0] = aim(cmds[0], store.find_level(30, SIDE_SELL, 1000));
      end
      run_and_check(2'b01, cmds);
      cycles = end_cycle[0] - start_cycle[0];
      if (dry == 1) begin
        $display("sweep of 1000 orders, dry pass: %0d cycles", cycles);
      end else begin
        $display(
            "sweep of 1000 orders over 4 levels, 250 own under skip: %0d cycles (target %0d), %0d record beats",
            cycles, SWEEP_TARGET, rec_beats);
        if (cycles > SWEEP_TARGET) begin
          $display("ERROR sweep took %0d cycles, target %0d", cycles, SWEEP_TARGET);
          errors++;
        end
      end
      rec_beats = 0;
    end
  endtask

  // A side of levels of up to `most` non-own orders, each in one bucket
  // except the best level, which has `head_buckets` buckets of one order.
  // The aggressor takes the first `emptied` levels whole and part of the next.
  function automatic walk_cmd_t emptying_book(int context_index, instr_t instrument, int levels,
                                              int emptied, ref tb_order_t orders[$][$],
                                              input int most = 4, input int head_buckets = 1);
    int layout[$][$];
    int total;
    walk_cmd_t cmd;
    new_book(levels, orders, layout);
    total = 0;
    for (int l = 0; l < levels; l++) begin
      int count;
      int shape [$];
      count = $urandom_range(1, most);
      shape = '{count};
      if (l == 0 && head_buckets > 1) begin
        count = head_buckets;
        shape.delete();
        repeat (count) shape.push_back(1);
      end
      repeat (count) orders[l].push_back(new_order(context_index, 0, draw_quantity(5, 30)));
      if (l < emptied) foreach (orders[l][k]) total += int'(orders[l][k].quantity);
      layout.push_back(shape);
    end
    cmd = new_cmd(context_index, instrument, SIDE_BUY, qty_t'(total + 2), POL_SKIP,
                  SCOPE_PARTICIPANT);
    return aim_at_book(cmd, orders, layout);
  endfunction

  // Level deletes answered other than LVL_OK: that level keeps its chain, the
  // orders the sweep removed read empty, the chains of the levels deleted
  // with LVL_OK are freed once, and the sweep ends with fault
  task automatic test_delete_fault();
    level_status_e answers[3][$];
    answers[0] = '{LVL_FAULT};
    answers[1] = '{LVL_OK, LVL_FAULT};
    answers[2] = '{LVL_NOT_FOUND, LVL_OK};
    for (int variant = 0; variant < 3; variant++) begin
      tb_order_t orders[$][$];
      walk_cmd_t cmds[2];
      int levels[$];
      int oks;
      int context_index;
      context_index = variant % 2;
      store.reset();
      level_latency = 8;
      cmds[context_index] = emptying_book(context_index, instr_t'(14), answers[variant].size() + 1,
                                          answers[variant].size(), orders);
      levels.delete();
      levels.push_back(int'(cmds[context_index].level));
      for (int l = 1; l <= answers[variant].size(); l++) begin
        levels.push_back(store.next_level(14, SIDE_SELL, store.records[levels[l-1]].price));
      end
      oks = 0;
      foreach (answers[variant][l]) begin
        store.delete_answer[levels[l]] = answers[variant][l];
        if (answers[variant][l] == LVL_OK) oks++;
      end
      prepare(only(context_index), cmds);
      model[context_index].rsp.fault = 1'b1;
      foreach (answers[variant][l]) begin
        if (!model[context_index].gone.exists(levels[l])) begin
          $display("ERROR tb: level %0d is not emptied by the sweep", levels[l]);
          errors++;
        end
        if (answers[variant][l] != LVL_OK) model[context_index].gone.delete(levels[l]);
      end
      frees_after_ok = 0;
      launch(only(context_index), cmds);
      finish(only(context_index), cmds, 1);
      foreach (answers[variant][l]) begin
        if (answers[variant][l] != LVL_OK && !store.level_live[levels[l]]) begin
          $display("ERROR level %0d is gone after its delete was answered %s", levels[l],
                   answers[variant][l].name());
          errors++;
        end
      end
      if (frees_after_ok != oks) begin
        $display("ERROR variant %0d: %0d chains freed after LVL_OK, expected %0d", variant,
                 frees_after_ok, oks);
        errors++;
      end
    end
  endtask

  // Sweeps that empty two and three levels, with every delete answered at
  // the end of the level server's window. In the second run of each, the
  // order-ID delete port is held while the best level's five buckets pass,
  // so the front end runs two levels ahead and the back end reaches a third
  // emptied level while two deletes are still out.
  task automatic test_delete_delayed();
    hold_full_waits = 0;
    for (int emptied = 2; emptied <= 3; emptied++) begin
      for (int hold = 0; hold < 2; hold++) begin
        walk_cmd_t cmds[2];
        int expected_frees;
        store.reset();
        level_latency  = 8;
        delete_latency = 12;
        expected_frees = 0;
        for (int p = 0; p < 2; p++) begin
          tb_order_t orders[$][$];
          cmds[p] = emptying_book(p, instr_t'(10 + p), emptied + 1, emptied, orders, hold ? 1 : 4,
                                  hold ? 5 : 1);
          expected_frees += emptied;
        end
        frees_after_ok  = 0;
        frees_held_peak = '{0, 0};
        prepare(2'b11, cmds);
        launch(2'b11, cmds);
        if (hold) begin
          #1 del_hold = 1'b1;
          repeat (80) @(posedge clk);
          #1 del_hold = 1'b0;
        end
        finish(2'b11, cmds, 1);
        if (frees_after_ok != expected_frees) begin
          $display("ERROR %0d chains freed after LVL_OK, expected %0d", frees_after_ok,
                   expected_frees);
          errors++;
        end
        if (delete_waiting.size() != 0 || free_allowed.size() != 0) begin
          $display("ERROR %0d deletes unanswered and %0d frees not sent at the end",
                   delete_waiting.size(), free_allowed.size());
          errors++;
        end
        $display(
            "%0d emptied levels, delete port held %0d: peak frees held %0d and %0d, %0d cycles waiting for room",
            emptied, hold, frees_held_peak[0], frees_held_peak[1], hold_full_waits);
      end
    end
    delete_latency = 0;
    if (hold_full_waits == 0) begin
      $display("ERROR no emptied level waited for a held free to leave");
      errors++;
    end
  endtask

  // Reset while a chain free waits for its delete's answer, or has just got
  // it. Nothing is freed after the reset, and the next sweep frees its own
  // chains once.
  task automatic test_reset_pending();
    for (int round = 0; round < 8; round++) begin
      tb_order_t orders[$][$];
      walk_cmd_t cmds[2];
      int frees_before;
      store.reset();
      level_latency = 8;
      delete_latency = 12;
      cmds[0] = emptying_book(0, instr_t'(45), 3, 2, orders);
      launch(2'b01, cmds);
      while (delete_waiting.size() == 0) @(posedge clk);
      repeat (round * 2) @(posedge clk);

      #1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      frees_before = free_requests[0];
      repeat (40) @(posedge clk);
      if (free_requests[0] != frees_before) begin
        $display("ERROR round %0d: %0d chain frees after reset", round,
                 free_requests[0] - frees_before);
        errors++;
      end
      if (dut.u_context0.busy) begin
        $display("ERROR round %0d: context busy after reset", round);
        errors++;
      end

      store.reset();
      cmds[0] = emptying_book(0, instr_t'(45), 3, 2, orders);
      frees_after_ok = 0;
      run_and_check(2'b01, cmds);
      if (frees_after_ok != 2) begin
        $display("ERROR round %0d: %0d chains freed after LVL_OK, expected 2", round,
                 frees_after_ok);
        errors++;
      end
    end
    delete_latency = 0;
  endtask

  initial begin
    int seed;
    string scenario;
    if (!$value$plusargs("test=%s", scenario)) scenario = "random";
    if (!$value$plusargs("test_name=%s", test_name)) test_name = {"walk_", scenario};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("VERBOSE");
    trace   = $test$plusargs("TRACE");
    void'($urandom(seed));
    errors = 0;
    bucket_stall = 0;
    level_stall = 0;
    sink_stall = 0;
    level_latency = 3;
    delete_latency = 0;
    del_hold = 1'b0;
    free_requests = '{0, 0};
    frees_held_peak = '{0, 0};
    rec_beats = 0;
    read_count = '{0, 0};
    write_count = '{0, 0};
    cmds_issued = '{0, 0};
    early_valid = '0;
    store = new();
    model[0] = new();
    model[1] = new();
    reset_dut();
    unique case (scenario)
      "policies": test_policies();
      "skip_bucket": test_skip_bucket();
      "decrement_equal": test_decrement_equal();
      "cancel_oldest_chain": test_cancel_oldest_chain();
      "fok_own": test_fok_own();
      "fok_policies": test_fok_policies();
      "key_zero": test_key_zero();
      "filters": test_filters();
      "unlink": test_unlink();
      "ecc_fault": test_ecc_fault();
      "random": test_random(300);
      "response_time": test_response_time(100);
      "reset": test_reset();
      "skip_rate": test_skip_rate();
      "sweep_1000": test_sweep_1000();
      "delete_fault": test_delete_fault();
      "delete_delayed": test_delete_delayed();
      "reset_pending": test_reset_pending();
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end


endmodule
