// Update unit testbench with behavioural storage servers and walk
module tb_ldw_update;
  import ldw_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int TB_BUCKETS = 256;
  localparam int TB_LEVELS = 128;
  localparam int TB_OIDS = 1024;
  localparam int OID_LATENCY = 5;
  localparam int LEVEL_LATENCY = 3;
  localparam int BUCKET_LATENCY = 3;
  localparam int WALK_LATENCY = 8;
  localparam int RANDOM_MESSAGES = 3000;
  localparam int RANDOM_INSTRUMENTS = 12;
  localparam int RESET_ROUNDS = 6;
  localparam int BUCKET_STALL = 20;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int ready_percent;
  string test_name = "update_smoke";
  bit covered_merge;
  bit covered_reuse;

  bit trace;
  bit fault_held_delta;
  bit fault_midphase;
  bit fault_rest_alloc;
  bit fault_old_levels;
  bit reset_midphase;
  bit free_cases;
  bit free_queue_full;
  bit free_reset;
  string scenario;

  initial void'($value$plusargs("test_name=%s", test_name));
  initial trace = $test$plusargs("trace");
  initial covered_merge = $test$plusargs("covered_merge");
  initial covered_reuse = $test$plusargs("covered_reuse");
  initial fault_held_delta = $test$plusargs("fault_held_delta");
  initial fault_midphase = $test$plusargs("fault_midphase");
  initial fault_rest_alloc = $test$plusargs("fault_rest_alloc");
  // Leaves out the allocation that follows a level create
  initial fault_old_levels = $test$plusargs("fault_old_levels");
  initial reset_midphase = $test$plusargs("reset_midphase");
  initial free_cases = $test$plusargs("free_cases");
  initial free_queue_full = $test$plusargs("free_queue_full");
  initial free_reset = $test$plusargs("free_reset");
  initial void'($value$plusargs("test=%s", scenario));

  ldw_token_if token_bus ();
  ldw_oid_if oid_bus ();
  ldw_level_if level_bus ();
  ldw_bucket_if bucket_bus ();
  ldw_walk_if walk0_bus ();
  ldw_walk_if walk1_bus ();
  ldw_rec_if rec_bus ();
  ldw_dlt_if dlt_bus ();
  ldw_reanchor_if reanchor_bus ();
  filter_t filters[FILTER_COUNT];

  ldw_update dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .token   (token_bus.sink),
      .oid     (oid_bus.client),
      .level   (level_bus.client),
      .bucket  (bucket_bus.client),
      .walk0   (walk0_bus.update),
      .walk1   (walk1_bus.update),
      .rec     (rec_bus.producer),
      .dlt     (dlt_bus.producer),
      .reanchor(reanchor_bus.update),
      .filters (filters)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s (watchdog at cycle %0d, tags held %b, idle %b, token %b tag %0d)",
               test_name, cycle, tag_busy, dut.ctx_idle, token_bus.valid, token_bus.token.tag);
      for (int t = 0; t < TAG_COUNT; t++) begin
        $display("context %0d state %0d settled %b", t, dut.ctx_state[t], dut.ctx_settled[t]);
      end
      $display("walk busy %b pending %b owner %0d %0d", dut.u_walk_port.walk_busy,
               dut.u_walk_port.walk_pending, dut.u_walk_port.walk_owner[0],
               dut.u_walk_port.walk_owner[1]);
      $finish;
    end
  end

  function automatic logic ready_draw();
    return ($urandom_range(0, 99) < ready_percent);
  endfunction

  //--------------------------------------------------------------------------
  // Storage models
  //--------------------------------------------------------------------------
  typedef logic [INSTR_W+ORDER_ID_W-1:0] oid_key_t;
  typedef logic [INSTR_W+PRICE_W:0] level_key_t;

  handle_t oid_map[oid_key_t];
  int level_of[level_key_t];
  level_rec_t pool[TB_LEVELS];
  int level_free[$];
  price_t anchor[INSTR_COUNT][2];
  bucket_word_t store[TB_BUCKETS];
  int bucket_free[$];
  // Free buckets, whether or not they return to the list
  bit bucket_is_free[TB_BUCKETS];
  // Capacity tests stop freed records and buckets from coming back
  bit recycle = 1'b1;
  // Cycles of the last write to a bucket and of its last free, -1 for never
  int written_at[TB_BUCKETS];
  int freed_at[TB_BUCKETS];

  // Levels whose delete was answered with a fault
  int kept_levels[$];
  // Port controls and counts of the chain-free tests
  bit delete_hold;
  level_rsp_t held_deletes[$];
  bit bucket_hold;
  bit stall_after_delete;
  int bucket_stall_from = -1000;
  int deletes_taken;
  int frees_taken;
  bit no_free_expected;

  // Write hold. The first status write to reach the request slice stays
  // there for WRITE_HOLD cycles, so the next context's write waits in its
  // context while the level server answers at full speed.
  localparam int WRITE_HOLD = 40;
  bit write_hold_armed;
  int write_hold_from;

  // The DUT's slice content after this edge, so the registered ready can
  // be low in the first cycle the write sits there
  function automatic logic slice_next_write();
    if (!dut.u_bucket_port.bkt_slice_open)
      return dut.u_bucket_port.bkt_slice_valid && dut.u_bucket_port.bkt_slice_cmd.op == BKT_WRITE;
    if (dut.u_bucket_port.free_issue) return 1'b0;
    return dut.u_bucket_port.bkt_grant_valid && dut.u_bucket_port.bkt_context_go
        && dut.ctx_bkt_cmd[dut.u_bucket_port.bkt_grant].op == BKT_WRITE;
  endfunction

  function automatic logic write_held();
    if (!write_hold_armed || !slice_next_write()) return 1'b0;
    if (write_hold_from < 0) write_hold_from = cycle;
    if (cycle < write_hold_from + WRITE_HOLD) return 1'b1;
    write_hold_armed = 1'b0;
    return 1'b0;
  endfunction

  function automatic level_key_t level_key(instr_t instrument, side_e side, price_t price);
    return {instrument, side, price};
  endfunction

  function automatic instr_t key_instrument(level_key_t key);
    return key[INSTR_W+PRICE_W:PRICE_W+1];
  endfunction

  function automatic logic best_level(instr_t instrument, side_e side, output price_t price,
                                      output int level);
    logic found;
    found = 1'b0;
    price = '0;
    level = 0;
    foreach (level_of[key]) begin
      if (key_instrument(key) == instrument && key[PRICE_W] == side) begin
        if (!found || (side == SIDE_BUY ? key[PRICE_W-1:0] > price : key[PRICE_W-1:0] < price))
        begin
          price = key[PRICE_W-1:0];
          level = level_of[key];
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  function automatic logic level_tail(instr_t instrument, bucket_t bucket);
    foreach (level_of[key]) begin
      if (key_instrument(key) != instrument) continue;
      if (pool[level_of[key]].bucket_count != '0 && pool[level_of[key]].tail == bucket) return 1'b1;
    end
    return 1'b0;
  endfunction

  typedef bucket_t chain_t[$];

  // Buckets from head to tail, or to the last link
  function automatic chain_t chain_of(bucket_t head, bucket_t tail);
    chain_t  chain;
    bucket_t b;
    b = head;
    for (int n = 0; n < TB_BUCKETS; n++) begin
      chain.push_back(b);
      if (b == tail || !store[b].link.has_next) break;
      b = store[b].link.next;
    end
    return chain;
  endfunction

  function automatic chain_t level_chain(int level);
    chain_t none;
    if (pool[level].bucket_count == '0) return none;
    return chain_of(pool[level].head, pool[level].tail);
  endfunction

  // How many chains of the levels the hash still finds hold each bucket
  function automatic void chain_owners(output int owners[TB_BUCKETS]);
    foreach (owners[b]) owners[b] = 0;
    foreach (level_of[key]) begin
      chain_t chain;
      chain = level_chain(level_of[key]);
      foreach (chain[n]) owners[chain[n]]++;
    end
  endfunction

  // A free from the executor must name a chain that no level owns any more
  function automatic void check_free(bucket_t head, bucket_t tail);
    int owners[TB_BUCKETS];
    chain_t chain;
    chain_owners(owners);
    chain = chain_of(head, tail);
    foreach (chain[n]) begin
      if (owners[chain[n]] != 0) begin
        $display("ERROR %0d: free of chain %0d..%0d takes bucket %0d of a live level", cycle, head,
                 tail, chain[n]);
        errors++;
      end
      if (bucket_is_free[chain[n]]) begin
        $display("ERROR %0d: free of chain %0d..%0d frees bucket %0d twice", cycle, head, tail,
                 chain[n]);
        errors++;
      end
    end
  endfunction

  // An emptied level has no live slot left, so a live slot at the free means
  // that the status write of the last removal has not reached the store yet
  function automatic void check_free_order(bucket_t head, bucket_t tail);
    chain_t chain;
    chain = chain_of(head, tail);
    foreach (chain[n]) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (store[chain[n]].status[s].valid) begin
          $display("ERROR %0d: free of chain %0d..%0d while slot %0d.%0d is live (last write %0d)",
                   cycle, head, tail, chain[n], s, written_at[chain[n]]);
          errors++;
        end
      end
    end
  endfunction

  function automatic void bucket_written(bucket_t bucket);
    if (bucket_is_free[bucket]) begin
      $display("ERROR %0d: write to bucket %0d, which was freed at cycle %0d", cycle, bucket,
               freed_at[bucket]);
      errors++;
    end
    written_at[bucket] = cycle;
  endfunction

  function automatic void free_chain(bucket_t head, bucket_t tail);
    bucket_t b;
    b = head;
    for (int n = 0; n < TB_BUCKETS; n++) begin
      if (recycle) bucket_free.push_back(int'(b));
      bucket_is_free[b] = 1'b1;
      freed_at[b] = cycle;
      if (b == tail) break;
      if (!store[b].link.has_next || n == TB_BUCKETS - 1) begin
        $display("ERROR chain from %0d ends before tail %0d", head, tail);
        errors++;
        break;
      end
      b = store[b].link.next;
    end
  endfunction

  // Order-ID server
  typedef struct {
    oid_rsp_t rsp;
    int due;
  } oid_pending_t;
  oid_pending_t oid_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      oid_bus.req_ready <= 1'b0;
      oid_bus.rsp_valid <= 1'b0;
      oid_queue.delete();
    end else begin
      if (oid_bus.rsp_valid) void'(oid_queue.pop_front());
      if (oid_bus.req_valid && oid_bus.req_ready) begin
        oid_req_t req;
        oid_rsp_t rsp;
        oid_key_t key;
        req = oid_bus.req;
        key = {req.instrument, req.order_id};
        rsp = '0;
        rsp.tag = req.tag;
        check_request_tag("order-ID", req.tag);
        if (trace) $display("%0d: order-ID op %0d tag %0d", cycle, req.op, req.tag);

        // A faulted insert writes nothing, as the server does on a row that does not decode
        if ((req.op == OID_INSERT || req.op == OID_LOOKUP) && inject_fault(
                FAULT_OID, req.tag, 1'b0
            )) begin
          rsp.status = OID_FAULT;
          rsp.handle = handle_t'($urandom);
          msg_fault_note[tag_instrument[req.tag]] = $sformatf("order-ID op %0d", req.op);
        end else if ((req.op == OID_DELETE || req.op == OID_SET_HANDLE) && inject_fault(
                FAULT_OID, req.tag, 1'b0, 1'b0, 1'b1
            )) begin
          // Another word of the row is damaged: the entry is left as it was
          rsp.status = OID_FAULT;
          rsp.handle = handle_t'($urandom);
          msg_fault_note[tag_instrument[req.tag]] = $sformatf("order-ID op %0d", req.op);
        end else begin
          unique case (req.op)
            OID_INSERT: begin
              if (oid_map.exists(key)) begin
                rsp.status = OID_DUPLICATE;
                rsp.handle = oid_map[key];
              end else if (oid_map.num() >= TB_OIDS) begin
                rsp.status = OID_FULL;
              end else begin
                oid_map[key] = req.handle;
                oid_map[key].valid = 1'b0;
                rsp.status = OID_OK;
              end
            end
            OID_LOOKUP: begin
              rsp.status = oid_map.exists(key) ? OID_OK : OID_NOT_FOUND;
              if (oid_map.exists(key)) rsp.handle = oid_map[key];
            end
            OID_SET_HANDLE: begin
              rsp.status = oid_map.exists(key) ? OID_OK : OID_NOT_FOUND;
              if (oid_map.exists(key)) oid_map[key] = req.handle;
              else begin
                $display("ERROR set handle of missing order %0d", req.order_id);
                errors++;
              end
            end
            default: begin
              if (oid_map.exists(key) && oid_map[key] == req.handle) begin
                oid_map.delete(key);
                rsp.status = OID_OK;
              end else begin
                rsp.status = OID_NOT_FOUND;
                $display("ERROR delete of order %0d missed", req.order_id);
                errors++;
              end
            end
          endcase
        end
        oid_queue.push_back('{rsp: rsp, due: cycle + OID_LATENCY});
      end
      oid_bus.req_ready <= ready_draw();
      oid_bus.rsp_valid <= 1'b0;
      if (oid_queue.size() != 0 && oid_queue[0].due <= cycle + 1) begin
        oid_bus.rsp_valid <= 1'b1;
        oid_bus.rsp <= oid_queue[0].rsp;
      end
    end
  end

  // Level server
  typedef struct {
    level_rsp_t rsp;
    int due;
  } level_pending_t;
  level_pending_t level_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      level_bus.req_ready <= 1'b0;
      level_bus.rsp_valid <= 1'b0;
      level_queue.delete();
      held_deletes.delete();
    end else begin
      if (level_bus.rsp_valid) void'(level_queue.pop_front());
      if (level_bus.req_valid && level_bus.req_ready) begin
        level_req_t req;
        level_rsp_t rsp;
        level_key_t key;
        req = level_bus.req;
        key = level_key(req.instrument, req.side, req.price);
        rsp = '0;
        rsp.tag = req.tag;
        rsp.anchor = anchor[req.instrument][req.side];

        // A faulted create writes nothing, as the server does on a hash set that does not decode
        if (req.op == LVL_CREATE && inject_fault(FAULT_LEVEL, req.tag, 1'b0, 1'b1)) begin
          rsp.status = LVL_FAULT;
          rsp.level = level_t'($urandom);
          msg_fault_note[tag_instrument[req.tag]] = $sformatf("level op %0d", req.op);
        end else if (req.op == LVL_DELETE && inject_fault(
                FAULT_LEVEL, req.tag, 1'b0, 1'b0, 1'b1
            )) begin
          // A faulted delete keeps the level, its hash entry and its chain
          rsp.status = LVL_FAULT;
          rsp.level = level_t'($urandom);
          msg_fault_note[tag_instrument[req.tag]] = $sformatf("level op %0d", req.op);
          kept_levels.push_back(int'(req.level));
        end else begin
          unique case (req.op)
            LVL_LOOKUP: begin
              rsp.status = level_of.exists(key) ? LVL_OK : LVL_NOT_FOUND;
              if (level_of.exists(key)) begin
                rsp.level  = level_t'(level_of[key]);
                rsp.record = pool[level_of[key]];
              end
            end
            LVL_CREATE: begin
              if (level_of.exists(key)) begin
                $display("ERROR create of an existing level");
                errors++;
              end
              if (level_free.size() == 0) begin
                rsp.status = LVL_FULL;
              end else begin
                int l;
                l = level_free.pop_front();
                level_of[key] = l;
                pool[l] = req.record;
                pool[l].valid = 1'b1;
                rsp.status = LVL_OK;
                rsp.level = level_t'(l);
              end
            end
            LVL_DELETE: begin
              key = level_key(req.record.instrument, req.record.side, req.record.price);
              if (!level_of.exists(key) || level_of[key] != int'(req.level)) begin
                $display("ERROR delete of an unknown level %0d", req.level);
                errors++;
              end else begin
                level_of.delete(key);
                pool[req.level].valid = 1'b0;
                if (recycle) level_free.push_back(int'(req.level));
              end
              rsp.status = LVL_OK;
            end
            LVL_READ: begin
              rsp.status = LVL_OK;
              rsp.record = pool[req.level];
            end
            LVL_WRITE: begin
              rsp.status = LVL_OK;
              pool[req.level] = req.record;
            end
            LVL_BEST: begin
              price_t price;
              int l;
              rsp.status = best_level(req.instrument, req.side, price, l) ? LVL_OK : LVL_NOT_FOUND;
              rsp.price  = price;
              rsp.level  = level_t'(l);
            end
            LVL_RANGE: begin
              logic found;
              found = 1'b0;
              foreach (level_of[k]) begin
                if (key_instrument(k) == req.instrument && k[PRICE_W] == req.side) begin
                  if (!found || k[PRICE_W-1:0] < rsp.low) rsp.low = k[PRICE_W-1:0];
                  if (!found || k[PRICE_W-1:0] > rsp.high) rsp.high = k[PRICE_W-1:0];
                  found = 1'b1;
                end
              end
              rsp.status = found ? LVL_OK : LVL_NOT_FOUND;
            end
            LVL_SET_ANCHOR: begin
              anchor[req.instrument][req.side] = req.price;
              rsp.status = LVL_OK;
            end
            default: begin
              $display("ERROR unexpected level op %0d", req.op);
              errors++;
            end
          endcase
        end
        check_request_tag("level", req.tag);
        if (trace)
          $display("%0d: level op %0d tag %0d price %0d", cycle, req.op, req.tag, req.price);

        // Read-only operations can fail without changing the book
        if ((req.op == LVL_LOOKUP || req.op == LVL_BEST || req.op == LVL_READ) && inject_fault(
                FAULT_LEVEL, req.tag, held_check(req)
            )) begin
          rsp.status = LVL_FAULT;
          msg_fault_note[tag_instrument[req.tag]] = $sformatf("level op %0d", req.op);
          rsp.level = level_t'($urandom);
          rsp.price = price_t'($urandom);
          rsp.record.order_count = LEVEL_COUNT_W'($urandom);
          rsp.record.total_quantity = LEVEL_TOTAL_W'($urandom);
          rsp.record.head = bucket_t'($urandom);
        end
        if (req.op == LVL_WRITE || req.op == LVL_CREATE || req.op == LVL_DELETE) begin
          level_written(req);
        end
        if (req.op == LVL_DELETE) begin
          deletes_taken++;
          if (stall_after_delete) begin
            stall_after_delete = 1'b0;
            bucket_stall_from  = cycle + LEVEL_LATENCY;
          end
        end
        if (req.op == LVL_DELETE && delete_hold) begin
          held_deletes.push_back(rsp);
        end else begin
          level_queue.push_back('{rsp: rsp, due: cycle + LEVEL_LATENCY});
        end
      end

      // Held delete answers go back to back once released
      if (!delete_hold && held_deletes.size() != 0) begin
        level_queue.push_back('{rsp: held_deletes.pop_front(), due: cycle});
      end
      level_bus.req_ready <= ready_draw();
      level_bus.rsp_valid <= 1'b0;
      if (level_queue.size() != 0 && level_queue[0].due <= cycle + 1) begin
        level_bus.rsp_valid <= 1'b1;
        level_bus.rsp <= level_queue[0].rsp;
      end
    end
  end

  // Bucket server
  typedef struct {
    bucket_rsp_t rsp;
    int due;
  } bucket_pending_t;
  bucket_pending_t bucket_queue[$];

  function automatic void move_last(bucket_t bucket, slot_t slot);
    slot_t order[$];
    for (int p = 0; p < SLOT_COUNT; p++) begin
      if (store[bucket].link.order[p] != slot) order.push_back(store[bucket].link.order[p]);
    end
    order.push_back(slot);
    for (int p = 0; p < SLOT_COUNT; p++) store[bucket].link.order[p] = order[p];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bucket_bus.req_ready <= 1'b0;
      bucket_bus.rsp_valid <= 1'b0;
      bucket_queue.delete();
    end else begin
      if (bucket_bus.rsp_valid) void'(bucket_queue.pop_front());
      if (bucket_bus.req_valid && bucket_bus.req_ready) begin
        bucket_req_t req;
        bucket_rsp_t rsp;
        req = bucket_bus.req;
        rsp = '0;
        rsp.tag = req.tag;
        rsp.status = BKT_OK;

        // A faulted placement writes nothing, as the server does on a link word that does not decode
        if ((req.op == BKT_INSERT || (req.op == BKT_ALLOC && (req.prev_valid || !fault_old_levels)))
            && inject_fault(
                FAULT_BUCKET, req.tag, 1'b0, 1'b1
            )) begin
          rsp.status = BKT_FAULT;
          rsp.uncorrectable.link = 1'b1;
          rsp.bucket = bucket_t'($urandom);
          rsp.slot = slot_t'($urandom);
          msg_fault_note[tag_instrument[req.tag]] = $sformatf("bucket op %0d", req.op);
        end else begin
          unique case (req.op)
            BKT_READ: rsp.word = store[req.bucket];
            BKT_WRITE: begin
              bucket_written(req.bucket);
              if (req.enable.link) store[req.bucket].link = req.word.link;
              for (int s = 0; s < SLOT_COUNT; s++) begin
                if (req.enable.attr[s]) store[req.bucket].attr[s] = req.word.attr[s];
                if (req.enable.status[s]) store[req.bucket].status[s] = req.word.status[s];
              end
            end
            BKT_INSERT: begin
              bucket_written(req.bucket);
              if (store[req.bucket].status[req.slot].valid) begin
                $display("ERROR insert over a live slot %0d.%0d", req.bucket, req.slot);
                errors++;
              end
              store[req.bucket].attr[req.slot]   = req.word.attr[req.slot];
              store[req.bucket].status[req.slot] = req.word.status[req.slot];
              move_last(req.bucket, req.slot);
              rsp.bucket = req.bucket;
              rsp.slot   = req.slot;
            end
            BKT_ALLOC: begin
              if (req.prev_valid && !level_tail(req.instrument, req.prev)) begin
                $display(
                    "ERROR %0d: allocation behind bucket %0d, which ends no level of instrument %0d",
                    cycle, req.prev, req.instrument);
                errors++;
              end
              if (bucket_free.size() == 0) begin
                rsp.status = BKT_FULL;
              end else begin
                int n;
                n = bucket_free.pop_front();
                bucket_is_free[n] = 1'b0;
                store[n] = '0;
                store[n].link.level = req.level;
                for (int p = 0; p < SLOT_COUNT - 1; p++) store[n].link.order[p] = slot_t'(p + 1);
                store[n].link.order[SLOT_COUNT-1] = '0;
                store[n].attr[0] = req.word.attr[0];
                store[n].status[0] = req.word.status[0];
                written_at[n] = cycle;
                if (req.prev_valid) begin
                  store[req.prev].link.has_next = 1'b1;
                  store[req.prev].link.next = bucket_t'(n);
                end
                rsp.bucket = bucket_t'(n);
                rsp.slot   = '0;
              end
            end
            BKT_FREE_CHAIN: begin
              check_free(req.bucket, req.tail);
              check_free_order(req.bucket, req.tail);
              free_chain(req.bucket, req.tail);
              frees_taken++;
              if (no_free_expected) begin
                $display("ERROR %0d: chain free after the reset, before any new delete", cycle);
                errors++;
              end
            end
            default: begin
              $display("ERROR unexpected bucket op %0d", req.op);
              errors++;
            end
          endcase
        end
        // A pending free may leave after its message has released the tag
        if (req.op != BKT_FREE_CHAIN) check_request_tag("bucket", req.tag);
        if (trace) $display("%0d: bucket op %0d tag %0d", cycle, req.op, req.tag);
        if (req.op == BKT_READ && inject_fault(FAULT_BUCKET, req.tag, 1'b0)) begin
          rsp.status = BKT_FAULT;
          msg_fault_note[tag_instrument[req.tag]] = $sformatf("bucket op %0d", req.op);
          rsp.uncorrectable.link = 1'b1;
          rsp.word.link.next = bucket_t'($urandom);
          rsp.word.link.level = level_t'($urandom);
        end
        bucket_queue.push_back('{rsp: rsp, due: cycle + BUCKET_LATENCY});
      end
      bucket_bus.req_ready <= ready_draw() && !bucket_hold
          && !(cycle + 1 >= bucket_stall_from && cycle + 1 < bucket_stall_from + BUCKET_STALL)
          && !write_held();
      bucket_bus.rsp_valid <= 1'b0;
      if (bucket_queue.size() != 0 && bucket_queue[0].due <= cycle + 1) begin
        bucket_bus.rsp_valid <= 1'b1;
        bucket_bus.rsp <= bucket_queue[0].rsp;
      end
    end
  end

  // A sweep that passes every order, as a skip policy would, so a crossing
  // add can rest across the book
  bit walk_passes;

  // An open filter that applies to the walk's message covers the order
  function automatic logic walk_covers(walk_cmd_t cmd, slot_attr_t attr);
    foreach (filters[f]) begin
      logic in_scope;
      if (!filters[f].valid || cmd.generation < filters[f].generation) continue;
      unique case (filters[f].scope)
        MC_PARTICIPANT: in_scope = attr.participant == filters[f].value;
        MC_FIRM: in_scope = attr.firm == filters[f].value;
        MC_STP_KEY: in_scope = attr.stp_key == filters[f].value;
        MC_FAULTED: in_scope = 1'b0;
        default: in_scope = cmd.instrument == filters[f].instrument;
      endcase
      if (in_scope && attr.stamp < filters[f].generation) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Walk stand-in: plain price-time sweep with no STP. Covered orders count
  // for nothing in a dry pass and are taken out where the sweep meets them.
  function automatic walk_rsp_t sweep(walk_cmd_t cmd);
    walk_rsp_t rsp;
    side_e other;
    qty_t remaining;
    longint available;
    price_t price;
    int l;
    rsp = '0;
    rsp.tag = cmd.tag;
    other = (cmd.side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
    remaining = cmd.quantity;
    available = 0;
    if (!best_level(
            cmd.instrument, other, price, l
        ) || l != int'(cmd.level) || price != cmd.level_price) begin
      $display("ERROR walk command names level %0d at %0d, best is %0d", cmd.level,
               cmd.level_price, l);
      errors++;
    end
    if (walk_passes && !cmd.dry) begin
      rsp.remaining = remaining;
      return rsp;
    end
    if (cmd.dry) begin
      foreach (level_of[key]) begin
        price_t p;
        p = key[PRICE_W-1:0];
        if (key_instrument(key) != cmd.instrument || key[PRICE_W] != other) continue;
        if (cmd.order_type == ORD_MARKET
            || (cmd.side == SIDE_BUY ? p <= cmd.limit_price : p >= cmd.limit_price)) begin
          chain_t chain;
          chain = level_chain(level_of[key]);
          foreach (chain[n]) begin
            for (int s = 0; s < SLOT_COUNT; s++) begin
              if (store[chain[n]].status[s].valid && !walk_covers(cmd, store[chain[n]].attr[s]))
                available += longint'(store[chain[n]].status[s].quantity);
            end
          end
        end
      end
      rsp.fillable  = available >= longint'(cmd.quantity);
      rsp.remaining = cmd.quantity;
      return rsp;
    end
    while (remaining != 0 && best_level(
        cmd.instrument, other, price, l
    )) begin
      bucket_t b;
      if (cmd.order_type != ORD_MARKET
          && (cmd.side == SIDE_BUY ? price > cmd.limit_price : price < cmd.limit_price))
        break;
      msg_walk_touched[cmd.instrument].push_back(level_key(cmd.instrument, other, price));
      if (pool[l].bucket_count == '0) begin
        $display("ERROR %0d: walk of instrument %0d reached level %0d at %0d, which has no bucket",
                 cycle, cmd.instrument, l, price);
        errors++;
        break;
      end
      b = pool[l].head;
      for (int n = 0; n < TB_BUCKETS; n++) begin
        for (int p = 0; p < SLOT_COUNT && remaining != 0; p++) begin
          slot_t s;
          s = store[b].link.order[p];
          if (store[b].status[s].valid && walk_covers(cmd, store[b].attr[s])) begin
            pool[l].total_quantity -= LEVEL_TOTAL_W'(store[b].status[s].quantity);
            pool[l].order_count -= 1'b1;
            if (b == pool[l].tail) pool[l].tail_free[s] = 1'b1;
            store[b].status[s] = '0;
            oid_map.delete({cmd.instrument, store[b].attr[s].order_id});
          end else if (store[b].status[s].valid) begin
            qty_t fill;
            fill = (remaining < store[b].status[s].quantity) ? remaining
                : store[b].status[s].quantity;
            remaining -= fill;
            rsp.traded = 1'b1;
            store[b].status[s].quantity -= fill;
            pool[l].total_quantity -= LEVEL_TOTAL_W'(fill);
            if (store[b].status[s].quantity == 0) begin
              store[b].status[s].valid = 1'b0;
              pool[l].order_count -= 1'b1;
              if (b == pool[l].tail) pool[l].tail_free[s] = 1'b1;
              oid_map.delete({cmd.instrument, store[b].attr[s].order_id});
            end
          end
        end
        if (remaining == 0 || b == pool[l].tail) break;
        b = store[b].link.next;
      end

      // A level left with orders that its chain did not reach would come back forever
      if (remaining != 0 && pool[l].order_count != 0) begin
        $display("ERROR %0d: walk of instrument %0d left level %0d at %0d with %0d orders", cycle,
                 cmd.instrument, l, price, pool[l].order_count);
        errors++;
        break;
      end
      if (pool[l].order_count == 0) begin
        free_chain(pool[l].head, pool[l].tail);
        level_of.delete(level_key(cmd.instrument, other, price));
        pool[l].valid = 1'b0;
        if (recycle) level_free.push_back(l);
      end
    end
    rsp.remaining = remaining;
    rsp.aggressor_ended = remaining == 0;
    return rsp;
  endfunction

  // A faulted walk is taken to have met the damaged bucket after its last fill
  function automatic walk_rsp_t walk_answer(walk_cmd_t cmd);
    walk_rsp_t rsp;
    rsp = sweep(cmd);
    if (!cmd.dry && rsp.aggressor_ended) msg_ended[cmd.instrument] = 1'b1;
    if (!rsp.aggressor_ended && inject_fault(FAULT_WALK, cmd.tag, 1'b0, 1'b1)) begin
      rsp.fault = 1'b1;
      msg_fault_note[cmd.instrument] = cmd.dry ? "dry walk" : "walk";
    end
    return rsp;
  endfunction

  typedef struct {
    walk_rsp_t rsp;
    int due;
  } walk_pending_t;
  walk_pending_t walk_queue[2][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      walk0_bus.cmd_ready <= 1'b0;
      walk0_bus.rsp_valid <= 1'b0;
      walk1_bus.cmd_ready <= 1'b0;
      walk1_bus.rsp_valid <= 1'b0;
      walk_queue[0].delete();
      walk_queue[1].delete();
    end else begin
      if (walk0_bus.rsp_valid) void'(walk_queue[0].pop_front());
      if (walk1_bus.rsp_valid) void'(walk_queue[1].pop_front());
      if (walk0_bus.cmd_valid && walk0_bus.cmd_ready) begin
        walk_started(walk0_bus.cmd);
        walk_queue[0].push_back('{rsp: walk_answer(walk0_bus.cmd), due: cycle + WALK_LATENCY});
      end
      if (walk1_bus.cmd_valid && walk1_bus.cmd_ready) begin
        walk_started(walk1_bus.cmd);
        walk_queue[1].push_back('{rsp: walk_answer(walk1_bus.cmd), due: cycle + WALK_LATENCY});
      end
      walk0_bus.cmd_ready <= ready_draw();
      walk1_bus.cmd_ready <= ready_draw();
      walk0_bus.rsp_valid <= 1'b0;
      walk1_bus.rsp_valid <= 1'b0;
      if (walk_queue[0].size() != 0 && walk_queue[0][0].due <= cycle + 1) begin
        walk0_bus.rsp_valid <= 1'b1;
        walk0_bus.rsp <= walk_queue[0][0].rsp;
      end
      if (walk_queue[1].size() != 0 && walk_queue[1][0].due <= cycle + 1) begin
        walk1_bus.rsp_valid <= 1'b1;
        walk1_bus.rsp <= walk_queue[1][0].rsp;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Reference book, written from the behaviour rules
  //--------------------------------------------------------------------------
  typedef struct {
    order_id_t id;
    side_e     side;
    price_t    price;
    qty_t      quantity;
    part_t     participant;
    gen_t      stamp;
    longint    arrival;
  } ref_order_t;

  ref_order_t book[INSTR_COUNT][$];
  price_t ref_anchor[INSTR_COUNT][2];
  longint ref_time;
  record_t expected_rec[INSTR_COUNT][$];
  delta_t expected_dlt[INSTR_COUNT][$];
  reanchor_result_e expected_reanchor[$];

  function automatic int ref_find(instr_t instrument, order_id_t id);
    foreach (book[instrument][i]) if (book[instrument][i].id == id) return i;
    return -1;
  endfunction

  function automatic int ref_best(instr_t instrument, side_e side);
    int best;
    best = -1;
    foreach (book[instrument][i]) begin
      ref_order_t o;
      o = book[instrument][i];
      if (o.side == side) begin
        if (best < 0) best = i;
        else if (side == SIDE_BUY ? o.price > book[instrument][best].price
                 : o.price < book[instrument][best].price)
          best = i;
        else if (o.price == book[instrument][best].price && o.arrival < book[instrument][best].arrival)
          best = i;
      end
    end
    return best;
  endfunction

  function automatic delta_t ref_delta(instr_t instrument, epoch_t epoch, side_e side,
                                       price_t price);
    delta_t d;
    longint total;
    int count;
    total = 0;
    count = 0;
    foreach (book[instrument][i]) begin
      if (book[instrument][i].side == side && book[instrument][i].price == price) begin
        total += longint'(book[instrument][i].quantity);
        count++;
      end
    end
    d = '0;
    d.side = 8'(side);
    d.instrument = instrument;
    d.epoch = epoch;
    d.price = price;
    d.total_quantity = 48'(total);
    d.order_count = 16'(count);
    return d;
  endfunction

  function automatic record_t ref_record(rec_type_e t, token_t tok, side_e side, logic terminal);
    record_t r;
    r = '0;
    r.rec_type = t;
    r.flags[FLAG_TERMINAL] = terminal;
    r.flags[FLAG_SIDE] = side;
    r.epoch = tok.snapshot.epoch;
    r.instrument = tok.msg.instrument;
    r.order_id = tok.msg.order_id;
    r.other = tok.msg.seq_num;
    r.price = tok.msg.price;
    r.quantity = tok.msg.quantity;
    return r;
  endfunction

  function automatic void expect_reject(token_t tok, reject_e code);
    record_t r;
    r = ref_record(REC_REJECT, tok, SIDE_BUY, tok.msg.msg_type == MSG_ADD);
    r.code = code;
    r.detail = tok.msg.msg_type;
    r.price = '0;
    r.quantity = '0;
    expected_rec[tok.msg.instrument].push_back(r);
  endfunction

  function automatic record_t ref_expire(token_t tok, side_e side, qty_t quantity, reject_e code);
    record_t r;
    r = ref_record(REC_EXPIRE, tok, side, 1'b1);
    r.price = '0;
    r.quantity = quantity;
    r.code = code;
    return r;
  endfunction

  function automatic void ref_rest(token_t tok, order_id_t id, side_e side, price_t price,
                                   qty_t quantity, part_t participant);
    book[tok.msg.instrument].push_back('{id: id, side: side, price: price, quantity: quantity,
                                       participant: participant, stamp: tok.snapshot.generation,
                                       arrival: ref_time++});
    expected_dlt[tok.msg.instrument].push_back(
        ref_delta(tok.msg.instrument, tok.snapshot.epoch, side, price));
  endfunction

  // Sweep in price-time order; returns the remainder
  function automatic qty_t ref_sweep(token_t tok, side_e side, qty_t quantity, logic market);
    side_e  other;
    instr_t i;
    other = (side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
    i = tok.msg.instrument;
    while (quantity != 0) begin
      int   b;
      qty_t fill;
      b = ref_best(i, other);
      if (b < 0) break;
      if (!market && (side == SIDE_BUY ? book[i][b].price > tok.msg.price
                      : book[i][b].price < tok.msg.price))
        break;
      fill = (quantity < book[i][b].quantity) ? quantity : book[i][b].quantity;
      quantity -= fill;
      book[i][b].quantity -= fill;
      if (book[i][b].quantity == 0) book[i].delete(b);
    end
    return quantity;
  endfunction

  function automatic logic ref_crosses(instr_t i, side_e side, price_t price, logic market);
    int b;
    b = ref_best(i, (side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY);
    if (b < 0) return 1'b0;
    return market || (side == SIDE_BUY ? price >= book[i][b].price : price <= book[i][b].price);
  endfunction

  function automatic longint ref_available(instr_t i, side_e side, price_t price, logic market);
    longint total;
    total = 0;
    foreach (book[i][k]) begin
      if (book[i][k].side != side && (market || (side == SIDE_BUY ? book[i][k].price <= price
                                                 : book[i][k].price >= price))) begin
        total += longint'(book[i][k].quantity);
      end
    end
    return total;
  endfunction

  function automatic void ref_add(token_t tok);
    parsed_msg_t m;
    instr_t i;
    logic market;
    record_t ack;
    qty_t left;
    m = tok.msg;
    i = m.instrument;
    market = m.order_type == ORD_MARKET;
    ack = ref_record(REC_ACK_ADD, tok, m.side, 1'b0);
    ack.detail = m.order_type;
    if (m.reject != RJ_NONE) expect_reject(tok, m.reject);
    else if (tok.snapshot.state == INST_CLOSED) expect_reject(tok, RJ_CLOSED);
    else if (!market && (m.price < ref_anchor[i][m.side]
                         || longint'(m.price) > longint'(ref_anchor[i][m.side]) + 2047))
      expect_reject(tok, RJ_PRICE_BAND);
    else if (ref_find(i, m.order_id) >= 0) expect_reject(tok, RJ_DUPLICATE_ID);
    else if (ref_crosses(i, m.side, m.price, market)) begin
      if (tok.snapshot.state == INST_HALTED) expect_reject(tok, RJ_HALTED);
      else if (m.order_type == ORD_POST_ONLY) expect_reject(tok, RJ_POST_ONLY);
      else if (m.order_type == ORD_FOK && ref_available(
              i, m.side, m.price, market
          ) < longint'(m.quantity))
        expect_reject(tok, RJ_FOK_UNFILLABLE);
      else begin
        expected_rec[i].push_back(ack);
        left = ref_sweep(tok, m.side, m.quantity, market);
        if (left != 0) begin
          if (m.order_type == ORD_LIMIT) begin
            ref_rest(tok, m.order_id, m.side, m.price, left, m.participant);
          end else begin
            expected_rec[i].push_back(ref_expire(tok, m.side, left, RJ_NONE));
          end
        end
      end
    end else if (m.order_type == ORD_FOK) expect_reject(tok, RJ_FOK_UNFILLABLE);
    else if (m.order_type == ORD_MARKET || m.order_type == ORD_IOC) begin
      expected_rec[i].push_back(ack);
      expected_rec[i].push_back(ref_expire(tok, m.side, m.quantity, RJ_NONE));
    end else begin
      expected_rec[i].push_back(ack);
      ref_rest(tok, m.order_id, m.side, m.price, m.quantity, m.participant);
    end
  endfunction

  function automatic void ref_cancel(token_t tok);
    int k;
    instr_t i;
    ref_order_t o;
    record_t r;
    i = tok.msg.instrument;
    k = ref_find(i, tok.msg.order_id);
    if (k < 0) begin
      expect_reject(tok, RJ_UNKNOWN_ID);
      return;
    end
    o = book[i][k];
    book[i].delete(k);
    r = ref_record(REC_CANCEL, tok, o.side, 1'b1);
    r.price = o.price;
    r.quantity = o.quantity;
    expected_rec[i].push_back(r);
    expected_dlt[i].push_back(ref_delta(i, tok.snapshot.epoch, o.side, o.price));
  endfunction

  function automatic void ref_modify(token_t tok);
    int k;
    instr_t i;
    ref_order_t o;
    record_t r;
    parsed_msg_t m;
    m = tok.msg;
    i = m.instrument;
    k = ref_find(i, m.order_id);
    if (k < 0) begin
      expect_reject(tok, RJ_UNKNOWN_ID);
      return;
    end
    if (tok.snapshot.state == INST_CLOSED) begin
      expect_reject(tok, RJ_CLOSED);
      return;
    end
    o = book[i][k];
    r = ref_record(REC_ACK_MODIFY, tok, o.side, 1'b0);
    if (m.price == o.price && m.quantity <= o.quantity) begin
      r.code = MOD_IN_PLACE;
      book[i][k].quantity = m.quantity;
      expected_rec[i].push_back(r);
      if (m.quantity != o.quantity) begin
        expected_dlt[i].push_back(ref_delta(i, tok.snapshot.epoch, o.side, o.price));
      end
      return;
    end
    if (m.price < ref_anchor[i][o.side]
        || longint'(m.price) > longint'(ref_anchor[i][o.side]) + 2047) begin
      expect_reject(tok, RJ_PRICE_BAND);
      return;
    end
    book[i].delete(k);
    if (ref_crosses(
            i, o.side, m.price, 1'b0
        ) && (tok.snapshot.state == INST_HALTED || m.order_type == ORD_POST_ONLY)) begin
      book[i].insert(k, o);
      expect_reject(tok, tok.snapshot.state == INST_HALTED ? RJ_HALTED : RJ_POST_ONLY);
      return;
    end
    r.code = MOD_REQUEUED;
    expected_rec[i].push_back(r);
    if (ref_crosses(i, o.side, m.price, 1'b0)) begin
      qty_t left;
      if (o.price != m.price) begin
        expected_dlt[i].push_back(ref_delta(i, tok.snapshot.epoch, o.side, o.price));
      end
      left = ref_sweep(tok, o.side, m.quantity, 1'b0);
      if (left != 0) ref_rest(tok, o.id, o.side, m.price, left, o.participant);
      else if (o.price == m.price) begin
        expected_dlt[i].push_back(ref_delta(i, tok.snapshot.epoch, o.side, o.price));
      end
    end else begin
      if (o.price != m.price) begin
        expected_dlt[i].push_back(ref_delta(i, tok.snapshot.epoch, o.side, o.price));
      end
      ref_rest(tok, o.id, o.side, m.price, m.quantity, o.participant);
    end
  endfunction

  //--------------------------------------------------------------------------
  // Storage errors
  //--------------------------------------------------------------------------
  typedef enum int {
    FAULT_OID,
    FAULT_LEVEL,
    FAULT_BUCKET,
    FAULT_WALK,
    FAULT_ANY
  } fault_server_e;

  typedef struct {
    level_key_t key;
    int count;
    longint total;
  } level_totals_t;

  typedef level_totals_t totals_t[$];

  // Plusargs: +fault_server=oid|level|bucket|walk|any, +fault_at=N, +fault_percent=P,
  // +fault_ops=read|write|delete|all. Writes are the level create, the bucket
  // insert and allocation, and the walk's answer. Deletes are the level
  // delete, the order-ID delete and the order-ID handle write.
  fault_server_e fault_server = FAULT_LEVEL;
  bit fault_reads = 1'b1;
  bit fault_writes = 1'b0;
  bit fault_deletes = 1'b0;
  int fault_at = 1;
  int fault_percent = 0;
  bit fault_armed;
  bit fault_any_instrument;
  instr_t fault_instrument;
  bit fault_wait_removal;
  bit fault_background_only;
  // After the next injection, arm one level-delete error on the same instrument
  bit fault_then_delete;
  bit recover_on_fault = 1'b1;
  int fault_count;
  int faults_injected;
  int fault_messages;
  int halt_left[INSTR_COUNT];

  // The message in flight on each instrument
  token_t msg_token[INSTR_COUNT];
  bit msg_faulted[INSTR_COUNT];
  bit msg_fault_expected[INSTR_COUNT];
  bit msg_fault_seen[INSTR_COUNT];
  // A delete-class error hit the message, and the book is recovered after it
  bit msg_delete_fault[INSTR_COUNT];
  // An earlier record of the message ended its order
  bit msg_ended[INSTR_COUNT];
  string msg_fault_note[INSTR_COUNT];
  record_t msg_fault_record[INSTR_COUNT];
  bit [15:0] msg_types_seen[INSTR_COUNT];
  bit msg_walked[INSTR_COUNT];
  bit msg_target_present[INSTR_COUNT];
  ref_order_t msg_target[INSTR_COUNT];
  delta_t msg_deltas[INSTR_COUNT][$];
  level_totals_t msg_before[INSTR_COUNT][$];
  level_key_t msg_written[INSTR_COUNT][$];
  level_key_t msg_walk_touched[INSTR_COUNT][$];

  // Level of a removed covered order whose delta the message holds
  bit held_valid[INSTR_COUNT];
  side_e held_side[INSTR_COUNT];
  price_t held_price[INSTR_COUNT];

  initial begin
    string server;
    string ops;
    if ($value$plusargs("fault_server=%s", server)) begin
      unique case (server)
        "oid": fault_server = FAULT_OID;
        "level": fault_server = FAULT_LEVEL;
        "bucket": fault_server = FAULT_BUCKET;
        "walk": fault_server = FAULT_WALK;
        default: fault_server = FAULT_ANY;
      endcase
    end
    if ($value$plusargs("fault_ops=%s", ops)) begin
      fault_reads   = ops == "read" || ops == "all";
      fault_writes  = ops == "write" || ops == "all";
      fault_deletes = ops == "delete" || ops == "all";
    end
    void'($value$plusargs("fault_at=%d", fault_at));
    void'($value$plusargs("fault_percent=%d", fault_percent));
  end

  // Decide at acceptance whether a response comes back uncorrectable
  function automatic logic inject_fault(fault_server_e server, tag_t tag, logic background,
                                        logic write = 1'b0, logic delete_op = 1'b0);
    instr_t i;
    if (!fault_armed || (fault_server != server && fault_server != FAULT_ANY)) return 1'b0;
    if (delete_op ? !fault_deletes : write ? !fault_writes : !fault_reads) return 1'b0;
    if (!tag_busy[tag]) return 1'b0;
    i = tag_instrument[tag];
    if (msg_token[i].kind != TOKEN_MESSAGE) return 1'b0;
    if (!fault_any_instrument && i != fault_instrument) return 1'b0;
    if (fault_background_only && !background) return 1'b0;
    fault_count++;
    if (fault_percent > 0) begin
      if ($urandom_range(0, 99) >= fault_percent) return 1'b0;
    end else begin
      if (fault_count != fault_at) return 1'b0;
      fault_armed = 1'b0;
    end
    if (!msg_faulted[i]) fault_messages++;
    msg_faulted[i] = 1'b1;
    if (delete_op) msg_delete_fault[i] = 1'b1;
    if (!background) msg_fault_expected[i] = 1'b1;
    faults_injected++;
    if (trace) $display("%0d: fault on server %0d, tag %0d, instrument %0d", cycle, server, tag, i);
    if (fault_then_delete) begin
      fault_then_delete = 1'b0;
      fault_server = FAULT_LEVEL;
      fault_reads = 1'b0;
      fault_writes = 1'b0;
      fault_deletes = 1'b1;
      fault_at = 1;
      fault_count = 0;
      fault_armed = 1'b1;
    end
    return 1'b1;
  endfunction

  // The lookup of a held level after a walk runs after the last record
  function automatic logic held_check(level_req_t req);
    instr_t i;
    i = tag_instrument[req.tag];
    return req.op == LVL_LOOKUP && msg_walked[i] && held_valid[i] && req.side == held_side[i]
        && req.price == held_price[i];
  endfunction

  function automatic void level_written(level_req_t req);
    instr_t i;
    level_key_t key;
    i = tag_instrument[req.tag];
    if (req.op == LVL_CREATE) key = level_key(req.instrument, req.side, req.price);
    else key = level_key(req.record.instrument, req.record.side, req.record.price);
    msg_written[i].push_back(key);

    // A level write or delete is the removal, and the next read of the chosen server fails
    if (fault_wait_removal && i == fault_instrument && req.op != LVL_CREATE) begin
      fault_wait_removal = 1'b0;
      fault_armed = 1'b1;
      fault_count = 0;
    end
  endfunction

  // Walks and acknowledgments of the message in flight, in the order they
  // happen: P the one-lot crossing probe, D another dry walk (FOK), W a
  // walk, M a covered order removed by the engine, A the ACK_ADD or
  // ACK_MODIFY
  string step_log[INSTR_COUNT];
  int step_ack[INSTR_COUNT];

  function automatic void walk_started(walk_cmd_t cmd);
    check_request_tag("walk", cmd.tag);
    if (!cmd.dry) msg_walked[cmd.instrument] = 1'b1;
    if (!cmd.dry) step_log[cmd.instrument] = {step_log[cmd.instrument], "W"};
    else if (cmd.quantity == QTY_W'(1) && cmd.scope == SCOPE_STP_GROUP && cmd.stp_key == '0)
      step_log[cmd.instrument] = {step_log[cmd.instrument], "P"};
    else step_log[cmd.instrument] = {step_log[cmd.instrument], "D"};
  endfunction

  function automatic void record_step(record_t r);
    if (r.rec_type == REC_ACK_ADD || r.rec_type == REC_ACK_MODIFY) begin
      step_log[r.instrument] = {step_log[r.instrument], "A"};
      step_ack[r.instrument] = cycle;
    end else if (r.rec_type == REC_MASS_CANCEL) begin
      step_log[r.instrument] = {step_log[r.instrument], "M"};
    end
  endfunction

  function automatic void check_request_tag(string server, tag_t tag);
    if (!tag_busy[tag]) begin
      $display("ERROR %0d: %s request from tag %0d, which holds no message", cycle, server, tag);
      errors++;
    end
  endfunction

  // Totals of a level as its bucket chain holds them
  function automatic void chain_totals(int level, output int count, output longint total);
    chain_t chain;
    count = 0;
    total = 0;
    chain = level_chain(level);
    foreach (chain[n]) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (store[chain[n]].status[s].valid) begin
          count++;
          total += longint'(store[chain[n]].status[s].quantity);
        end
      end
    end
  endfunction

  function automatic totals_t level_totals(instr_t instrument);
    totals_t totals;
    foreach (level_of[key]) begin
      level_totals_t t;
      if (key_instrument(key) == instrument) begin
        t.key = key;
        chain_totals(level_of[key], t.count, t.total);
        totals.push_back(t);
      end
    end
    return totals;
  endfunction

  function automatic logic key_listed(level_key_t key, level_key_t keys[$]);
    foreach (keys[n]) if (keys[n] == key) return 1'b1;
    return 1'b0;
  endfunction

  // Rebuild an instrument's reference book from the stored chains, in time order
  function automatic void resync_book(instr_t instrument);
    book[instrument].delete();
    foreach (level_of[key]) begin
      chain_t chain;
      if (key_instrument(key) != instrument) continue;
      chain = level_chain(level_of[key]);
      foreach (chain[n]) begin
        bucket_t b;
        b = chain[n];
        for (int p = 0; p < SLOT_COUNT; p++) begin
          slot_t s;
          s = store[b].link.order[p];
          if (store[b].status[s].valid) begin
            book[instrument].push_back('{id: store[b].attr[s].order_id,
                                       side: side_e'(key[PRICE_W]), price: key[PRICE_W-1:0],
                                       quantity: store[b].status[s].quantity,
                                       participant: store[b].attr[s].participant,
                                       stamp: store[b].attr[s].stamp, arrival: ref_time++});
          end
        end
      end
    end
  endfunction

  function automatic void start_message(token_t tok);
    instr_t i;
    int k;
    i = tok.msg.instrument;
    msg_token[i] = tok;
    msg_faulted[i] = 1'b0;
    msg_fault_expected[i] = 1'b0;
    msg_fault_seen[i] = 1'b0;
    msg_delete_fault[i] = 1'b0;
    msg_ended[i] = 1'b0;
    msg_types_seen[i] = '0;
    msg_walked[i] = 1'b0;
    step_log[i] = "";
    msg_deltas[i].delete();
    msg_written[i].delete();
    msg_walk_touched[i].delete();
    k = ref_find(i, tok.msg.order_id);
    msg_target_present[i] = k >= 0;
    if (k >= 0) msg_target[i] = book[i][k];
    msg_before[i] = level_totals(i);
    if (halt_left[i] > 0) begin
      halt_left[i]--;
      if (halt_left[i] == 0 && state_of[i] == INST_HALTED) state_of[i] = INST_OPEN;
    end
  endfunction

  // A faulted message: records up to FAULT were compared in order, and the
  // deltas are checked against the levels its own writes changed
  function automatic void finish_message(instr_t i);
    level_totals_t after[$];
    token_t tok;
    record_t want;
    int k;
    logic terminal;
    if (!msg_faulted[i]) return;
    tok = msg_token[i];
    if (msg_fault_expected[i] && !msg_fault_seen[i]) begin
      $display("ERROR instrument %0d: message %0d ended without FAULT after an error on %s", i,
               tok.msg.seq_num, msg_fault_note[i]);
      errors++;
    end
    if (!msg_fault_expected[i] && msg_fault_seen[i]) begin
      $display("ERROR instrument %0d: FAULT for an error in the held-level check", i);
      errors++;
    end
    if (msg_fault_expected[i]) expected_rec[i].delete();
    expected_dlt[i].delete();

    // Deltas against the levels the message itself wrote
    after = level_totals(i);
    foreach (msg_deltas[i][n]) begin
      level_key_t key;
      key = level_key(i, side_e'(msg_deltas[i][n].side[0]), msg_deltas[i][n].price);
      if (!key_listed(key, msg_written[i]) || key_listed(key, msg_walk_touched[i])) begin
        $display("ERROR instrument %0d: delta for level %0d that the message did not change", i,
                 msg_deltas[i][n].price);
        errors++;
      end
      for (int m = 0; m < n; m++) begin
        if (same_price(msg_deltas[i][m], msg_deltas[i][n])) begin
          $display("ERROR instrument %0d: second delta for level %0d", i, msg_deltas[i][n].price);
          errors++;
        end
      end
    end
    foreach (msg_written[i][w]) begin
      level_key_t key;
      int count_before;
      int count_after;
      longint total_before;
      longint total_after;
      int found;
      key = msg_written[i][w];
      if (key_listed(key, msg_walk_touched[i])) continue;
      found = 0;
      for (int v = 0; v < w; v++) if (msg_written[i][v] == key) found = 1;
      if (found != 0) continue;
      count_before = 0;
      total_before = 0;
      count_after  = 0;
      total_after  = 0;
      foreach (msg_before[i][n]) begin
        if (msg_before[i][n].key == key) begin
          count_before = msg_before[i][n].count;
          total_before = msg_before[i][n].total;
        end
      end
      foreach (after[n]) begin
        if (after[n].key == key) begin
          count_after = after[n].count;
          total_after = after[n].total;
        end
      end
      found = -1;
      foreach (msg_deltas[i][n]) begin
        if (level_key(i, side_e'(msg_deltas[i][n].side[0]), msg_deltas[i][n].price) == key)
          found = n;
      end
      if (found < 0) begin
        if (count_before != count_after || total_before != total_after) begin
          $display("ERROR instrument %0d: level %0d changed to %0d orders, %0d lots, and no delta",
                   i, key[PRICE_W-1:0], count_after, total_after);
          errors++;
        end
      end else if (int'(msg_deltas[i][found].order_count) != count_after
                   || longint'(msg_deltas[i][found].total_quantity) != total_after
                   || msg_deltas[i][found].epoch != tok.snapshot.epoch) begin
        $display(
            "ERROR instrument %0d: delta for level %0d says %0d orders, %0d lots; left %0d, %0d",
            i, key[PRICE_W-1:0], msg_deltas[i][found].order_count,
            msg_deltas[i][found].total_quantity, count_after, total_after);
        errors++;
      end
    end

    // A level left with no order must have been deleted, unless its delete faulted
    foreach (after[n]) begin
      if (after[n].count == 0 && !level_kept(level_of[after[n].key])) begin
        $display("ERROR instrument %0d: level %0d left with no order after an error on %s", i,
                 after[n].key[PRICE_W-1:0], msg_fault_note[i]);
        errors++;
      end
    end

    // Rebuild the book from the servers and check the records against it
    resync_book(i);
    k = ref_find(i, tok.msg.order_id);

    // Drop a kept entry after reporting it, so later adds of the ID are judged on their own
    if (tok.msg.msg_type == MSG_ADD && k < 0 && !msg_target_present[i] && !msg_delete_fault[i]
        && oid_map.exists(
            {i, tok.msg.order_id}
        )) begin
      $display(
          "ERROR instrument %0d: add %0d of sequence %0d kept its order-ID entry after an error on %s",
          i, tok.msg.order_id, tok.msg.seq_num, msg_fault_note[i]);
      errors++;
      oid_map.delete({i, tok.msg.order_id});
    end
    if (msg_fault_seen[i]) begin
      // TERMINAL means the named order has ended. That covers an add that
      // does not rest and also a requeued modify whose order left the book,
      // unless an earlier record of the message already ended that order.
      if (tok.msg.msg_type == MSG_ADD) terminal = msg_target_present[i] || k < 0;
      else terminal = tok.msg.msg_type == MSG_MODIFY && msg_target_present[i] && k < 0;
      if (msg_ended[i]) terminal = 1'b0;
      want = ref_record(REC_FAULT, tok, SIDE_BUY, terminal);
      want.code = RJ_ENGINE_FAULT;
      want.price = '0;
      want.quantity = '0;
      if (msg_fault_record[i] !== want) begin
        $display("ERROR instrument %0d: FAULT record flags %b code %0d order %0d other %0d", i,
                 msg_fault_record[i].flags, msg_fault_record[i].code, msg_fault_record[i].order_id,
                 msg_fault_record[i].other);
        $display("  want flags %b code %0d order %0d other %0d", want.flags, want.code,
                 want.order_id, want.other);
        errors++;
      end
    end
    unique case (tok.msg.msg_type)
      MSG_ADD: begin
        if (k >= 0 && !msg_types_seen[i][REC_ACK_ADD] && !msg_target_present[i]) begin
          $display("ERROR instrument %0d: add %0d rests without ACK_ADD after an error on %s", i,
                   tok.msg.order_id, msg_fault_note[i]);
          errors++;
        end
      end
      MSG_CANCEL: begin
        if (msg_target_present[i] && ((k >= 0) == msg_types_seen[i][REC_CANCEL])) begin
          $display(
              "ERROR instrument %0d: order %0d %s after a cancel with%s CANCEL and an error on %s",
              i, tok.msg.order_id, (k >= 0) ? "rests" : "is gone",
              msg_types_seen[i][REC_CANCEL] ? "" : "out", msg_fault_note[i]);
          errors++;
        end
      end
      MSG_MODIFY: begin
        if (msg_target_present[i] && !msg_types_seen[i][REC_ACK_MODIFY]
            && (k < 0 || book[i][k].price != msg_target[i].price
                || book[i][k].quantity != msg_target[i].quantity)) begin
          $display(
              "ERROR instrument %0d: order %0d changed by a modify without ACK_MODIFY after an error on %s",
              i, tok.msg.order_id, msg_fault_note[i]);
          errors++;
        end
      end
      default: ;
    endcase

    // The error fault-halts the instrument until software clears it
    if (state_of[i] == INST_OPEN) begin
      state_of[i]  = INST_HALTED;
      halt_left[i] = fault_percent > 0 ? 3 : 0;
    end
    if (msg_delete_fault[i] && recover_on_fault) recover_instrument(i);
  endfunction

  function automatic logic level_kept(int level);
    foreach (kept_levels[n]) if (kept_levels[n] == level) return 1'b1;
    return 1'b0;
  endfunction

  // What the recovery mass cancel of a fault-halted instrument leaves: no
  // level, no order and no order-ID entry. A level kept by a faulted delete
  // must still own its chain here.
  function automatic void recover_instrument(instr_t instrument);
    level_key_t keys[$];
    oid_key_t   ids [$];
    foreach (level_of[key]) begin
      if (key_instrument(key) == instrument) keys.push_back(key);
    end
    foreach (keys[n]) begin
      int l;
      l = level_of[keys[n]];
      if (pool[l].bucket_count != '0) begin
        chain_t chain;
        chain = level_chain(l);
        foreach (chain[m]) begin
          if (bucket_is_free[chain[m]]) begin
            $display("ERROR instrument %0d: level %0d at %0d names bucket %0d, which is free",
                     instrument, l, keys[n][PRICE_W-1:0], chain[m]);
            errors++;
          end
        end
        free_chain(pool[l].head, pool[l].tail);
      end
      level_of.delete(keys[n]);
      pool[l].valid = 1'b0;
      if (recycle) level_free.push_back(l);
      for (int m = kept_levels.size() - 1; m >= 0; m--) begin
        if (kept_levels[m] == l) kept_levels.delete(m);
      end
    end
    foreach (oid_map[key]) begin
      if (key[INSTR_W+ORDER_ID_W-1:ORDER_ID_W] == instrument) ids.push_back(key);
    end
    foreach (ids[n]) oid_map.delete(ids[n]);
    book[instrument].delete();
  endfunction

  function automatic void expect_covered(token_t tok, order_id_t id, side_e side, price_t price,
                                         qty_t quantity, gen_t covering);
    record_t r;
    r = ref_record(REC_MASS_CANCEL, tok, side, 1'b1);
    r.order_id = id;
    r.other = 64'(covering);
    r.price = price;
    r.quantity = quantity;
    expected_rec[tok.msg.instrument].push_back(r);
    book[tok.msg.instrument].delete(ref_find(tok.msg.instrument, id));
  endfunction

  // The planned error was injected, FAULT came or not as planned, and the
  // held level got exactly one delta with the totals left behind
  function automatic void check_planned_fault(instr_t i, int injected, delta_t want,
                                              bit fault_record);
    int seen;
    if (faults_injected != injected + 1) begin
      $display("ERROR the planned storage error on instrument %0d was not injected", i);
      errors++;
    end
    if (msg_fault_seen[i] != fault_record) begin
      $display("ERROR instrument %0d: FAULT record %s", i, fault_record ? "missing" : "sent");
      errors++;
    end
    seen = 0;
    foreach (msg_deltas[i][n]) begin
      if (same_price(msg_deltas[i][n], want)) begin
        seen++;
        if (msg_deltas[i][n] !== want) begin
          $display("ERROR instrument %0d: held delta says %0d orders, %0d lots; want %0d, %0d", i,
                   msg_deltas[i][n].order_count, msg_deltas[i][n].total_quantity, want.order_count,
                   want.total_quantity);
          errors++;
        end
      end
    end
    if (seen != 1) begin
      $display("ERROR instrument %0d: the held delta at %0d was sent %0d times", i, want.price,
               seen);
      errors++;
    end
  endfunction

  function automatic logic same_price(delta_t first, delta_t second);
    return first.side == second.side && first.price == second.price;
  endfunction

  //--------------------------------------------------------------------------
  // Egress sinks and comparison
  //--------------------------------------------------------------------------
  int rec_count;
  int type_count  [16];
  int code_count  [32];
  int delta_count;
  int ack_cycle;

  task automatic compare_record(record_t got);
    record_t want;
    instr_t  i;
    i = got.instrument;
    msg_types_seen[i][got.rec_type[3:0]] = 1'b1;
    if ((got.rec_type == REC_REJECT && got.flags[FLAG_TERMINAL]) || got.rec_type == REC_EXPIRE) begin
      msg_ended[i] = 1'b1;
    end

    if (got.other < reset_sequence && got.rec_type != REC_MASS_CANCEL) begin
      $display("ERROR record type %0d of sequence %0d from before the reset", got.rec_type,
               got.other);
      errors++;
    end

    // FAULT ends the message, so what the reference still expects is dropped
    if (got.rec_type == REC_FAULT) begin
      if (!msg_faulted[i] || msg_fault_seen[i]) begin
        $display("ERROR unexpected FAULT for order %0d on instrument %0d", got.order_id, i);
        errors++;
      end
      msg_fault_seen[i]   = 1'b1;
      msg_fault_record[i] = got;
      expected_rec[i].delete();
      return;
    end
    if (expected_rec[got.instrument].size() == 0) begin
      $display("ERROR unexpected record type %0d code %0d order %0d on instrument %0d",
               got.rec_type, got.code, got.order_id, got.instrument);
      errors++;
      return;
    end
    want = expected_rec[got.instrument].pop_front();
    if (got !== want) begin
      $display("ERROR record mismatch on instrument %0d", got.instrument);
      $display("  got  type %0d code %0d flags %b order %0d other %0d price %0d qty %0d",
               got.rec_type, got.code, got.flags, got.order_id, got.other, got.price, got.quantity);
      $display("  want type %0d code %0d flags %b order %0d other %0d price %0d qty %0d",
               want.rec_type, want.code, want.flags, want.order_id, want.other, want.price,
               want.quantity);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_bus.ready <= 1'b0;
      dlt_bus.ready <= 1'b0;
    end else begin
      if (rec_bus.valid && rec_bus.ready) begin
        if (rec_bus.beat.records[0].rec_type == REC_ACK_ADD) ack_cycle = cycle;
        type_count[rec_bus.beat.records[0].rec_type]++;
        if (rec_bus.beat.count == 2'd2) type_count[rec_bus.beat.records[1].rec_type]++;
        if (rec_bus.beat.records[0].rec_type == REC_REJECT)
          code_count[rec_bus.beat.records[0].code]++;
        record_step(rec_bus.beat.records[0]);
        if (rec_bus.beat.count == 2'd2) record_step(rec_bus.beat.records[1]);
        compare_record(rec_bus.beat.records[0]);
        if (rec_bus.beat.count == 2'd2) compare_record(rec_bus.beat.records[1]);
        rec_count++;
      end
      if (dlt_bus.valid && dlt_bus.ready) begin
        delta_t want;
        delta_count++;
        msg_deltas[dlt_bus.delta.instrument].push_back(dlt_bus.delta);
        // A faulted message has its deltas checked when it ends
        if (!msg_faulted[dlt_bus.delta.instrument]
            && expected_dlt[dlt_bus.delta.instrument].size() == 0) begin
          $display("ERROR unexpected delta on instrument %0d", dlt_bus.delta.instrument);
          errors++;
        end else if (!msg_faulted[dlt_bus.delta.instrument]) begin
          want = expected_dlt[dlt_bus.delta.instrument].pop_front();
          if (dlt_bus.delta !== want) begin
            $display(
                "ERROR delta mismatch on instrument %0d: got price %0d total %0d count %0d, want %0d %0d %0d",
                dlt_bus.delta.instrument, dlt_bus.delta.price, dlt_bus.delta.total_quantity,
                dlt_bus.delta.order_count, want.price, want.total_quantity, want.order_count);
            errors++;
          end
        end
      end
      if (reanchor_bus.result_valid) begin
        if (expected_reanchor.size() == 0 || expected_reanchor[0] != reanchor_bus.result) begin
          $display("ERROR re-anchor result %0d", reanchor_bus.result);
          errors++;
        end
        if (expected_reanchor.size() != 0) void'(expected_reanchor.pop_front());
      end
      if (token_bus.release_valid) begin
        if (!tag_busy[token_bus.release_tag]) begin
          $display("ERROR %0d: release of tag %0d, which holds no message", cycle,
                   token_bus.release_tag);
          errors++;
        end else begin
          finish_message(tag_instrument[token_bus.release_tag]);
        end
      end
      rec_bus.ready <= ready_draw();
      dlt_bus.ready <= ready_draw();
    end
  end

  //--------------------------------------------------------------------------
  // Dispatch stand-in
  //--------------------------------------------------------------------------
  logic [TAG_COUNT-1:0] tag_busy;
  instr_t tag_instrument[TAG_COUNT];
  longint next_sequence;
  epoch_t epoch;
  gen_t generation;
  inst_state_e state_of[INSTR_COUNT];
  int issue_cycle;

  int accept_count;
  bit issue_abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
      accept_count <= 0;
    end else begin
      if (token_bus.release_valid) tag_busy[token_bus.release_tag] <= 1'b0;
      if (token_bus.valid && token_bus.ready) begin
        tag_busy[token_bus.token.tag] <= 1'b1;
        tag_instrument[token_bus.token.tag] <= token_bus.token.msg.instrument;
        accept_count <= accept_count + 1;
      end
    end
  end

  function automatic logic instrument_busy(instr_t instrument);
    for (int t = 0; t < TAG_COUNT; t++) begin
      if (tag_busy[t] && tag_instrument[t] == instrument) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Issue on a free tag once the instrument is free; the reference step runs at acceptance
  task automatic issue(token_t tok, bit reference = 1'b1);
    int tag;
    int seen;
    // Step off the clock edge so the DUT never races the token fields
    #1;
    tag = -1;
    while (tag < 0 && !issue_abort) begin
      for (int t = 0; t < TAG_COUNT; t++) begin
        if (tag < 0 && !tag_busy[t]) tag = t;
      end
      if (instrument_busy(tok.msg.instrument)) tag = -1;
      if (tag < 0) begin
        @(posedge clk);
        #1;
      end
    end
    if (issue_abort) return;
    tok.tag = tag_t'(tag);
    seen = accept_count;
    token_bus.valid = 1'b1;
    token_bus.token = tok;
    do begin
      @(posedge clk);
      #1;
    end while (accept_count == seen && !issue_abort);
    token_bus.valid = 1'b0;
    if (accept_count == seen) return;
    issue_cycle = cycle;
    start_message(tok);
    if (trace)
      $display(
          "%0d: tag %0d kind %0d type %0d instr %0d id %0d",
          cycle,
          tag,
          tok.kind,
          tok.msg.msg_type,
          tok.msg.instrument,
          tok.msg.order_id
      );
    if (reference && tok.kind == TOKEN_MESSAGE) begin
      unique case (tok.msg.msg_type)
        MSG_ADD: ref_add(tok);
        MSG_CANCEL: begin
          if (tok.msg.reject != RJ_NONE) expect_reject(tok, tok.msg.reject);
          else ref_cancel(tok);
        end
        MSG_MODIFY: ref_modify(tok);
        default: begin
          record_t r;
          r = ref_record(REC_MASS_ACK, tok, SIDE_BUY, 1'b0);
          r.order_id = '0;
          r.price = tok.snapshot.generation;
          r.quantity = '0;
          r.code = 8'(tok.msg.mc_scope);
          r.aux = tok.msg.mc_value;
          expected_rec[tok.msg.instrument].push_back(r);
        end
      endcase
    end
  endtask

  task automatic drain();
    while (tag_busy != '0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic token_t message(msg_type_e t, instr_t instrument, order_id_t id, side_e side,
                                     order_type_e order_type, price_t price, qty_t quantity);
    token_t tok;
    tok = '0;
    tok.kind = TOKEN_MESSAGE;
    tok.msg.msg_type = t;
    tok.msg.order_type = order_type;
    tok.msg.side = side;
    tok.msg.instrument = instrument;
    tok.msg.seq_num = seq_t'(next_sequence);
    tok.msg.order_id = id;
    tok.msg.price = price;
    tok.msg.quantity = quantity;
    tok.msg.participant = 16'(id % 5);
    tok.msg.firm = 16'(id % 3);
    tok.msg.stp_key = 16'(id % 7);
    tok.msg.reject = RJ_NONE;
    tok.snapshot.epoch = epoch;
    tok.snapshot.generation = generation;
    tok.snapshot.state = state_of[instrument];
    tok.snapshot.scope = SCOPE_PARTICIPANT;
    tok.snapshot.part_policy = POL_CANCEL_NEWEST;
    next_sequence++;
    return tok;
  endfunction

  task automatic send(msg_type_e t, instr_t instrument, order_id_t id, side_e side,
                      order_type_e order_type, price_t price, qty_t quantity);
    issue(message(t, instrument, id, side, order_type, price, quantity));
  endtask

  task automatic add_wait(instr_t instrument, order_id_t id, side_e side, order_type_e order_type,
                          price_t price, qty_t quantity);
    send(MSG_ADD, instrument, id, side, order_type, price, quantity);
    drain();
  endtask

  task automatic cancel_wait(instr_t instrument, order_id_t id);
    send(MSG_CANCEL, instrument, id, SIDE_BUY, ORD_LIMIT, 0, 0);
    drain();
  endtask

  task automatic modify_wait(instr_t instrument, order_id_t id, price_t price, qty_t quantity);
    send(MSG_MODIFY, instrument, id, SIDE_BUY, ORD_LIMIT, price, quantity);
    drain();
  endtask

  // The reject is the whole expectation, so the reference step is skipped
  task automatic reject_wait(token_t tok, reject_e code);
    expect_reject(tok, code);
    issue(tok, 1'b0);
    drain();
  endtask

  // A covered order of the message's own ID is removed before a planned error
  task automatic held_fault(token_t tok, side_e side, price_t price, qty_t quantity, gen_t covering,
                            bit fault_record);
    delta_t want;
    int injected;
    expect_covered(tok, tok.msg.order_id, side, price, quantity, covering);
    want = ref_delta(tok.msg.instrument, epoch, side, price);
    injected = faults_injected;
    issue(tok);
    drain();
    check_planned_fault(tok.msg.instrument, injected, want, fault_record);
  endtask

  // A level delete that faults must keep the level and its chain
  task automatic kept_delete(token_t tok, side_e side, price_t price);
    handle_t removed;
    int injected;
    int frees;
    removed = oid_map[{tok.msg.instrument, tok.msg.order_id}];
    plan_fault(tok.msg.instrument, FAULT_LEVEL, 1'b1);
    injected = faults_injected;
    frees = frees_taken;
    issue(tok);
    drain();
    check_kept(tok.msg.instrument, side, price, injected, frees, removed);
  endtask

  // A crossing limit add whose sweep passes every order, so it rests across the book
  task automatic crossed_add(instr_t instrument, order_id_t id, side_e side, price_t price,
                             qty_t quantity);
    token_t  tok;
    record_t ack;
    tok = message(MSG_ADD, instrument, id, side, ORD_LIMIT, price, quantity);
    ack = ref_record(REC_ACK_ADD, tok, side, 1'b0);
    ack.detail = ORD_LIMIT;
    expected_rec[instrument].push_back(ack);
    ref_rest(tok, id, side, price, quantity, tok.msg.participant);
    walk_passes = 1'b1;
    issue(tok, 1'b0);
    drain();
    walk_passes = 1'b0;
  endtask

  // A covered order that a walk takes out leaves the reference book with no
  // record or delta here, because the walk stand-in sends none
  function automatic void walk_takes(instr_t instrument, order_id_t id);
    book[instrument].delete(ref_find(instrument, id));
  endfunction

  function automatic void expect_delta(instr_t instrument, side_e side, price_t price);
    expected_dlt[instrument].push_back(ref_delta(instrument, epoch, side, price));
  endfunction

  // Mass-cancel filter on firm 1 from the given generation on
  function automatic filter_t firm_filter(instr_t instrument, gen_t covering);
    filter_t filter;
    filter = '{
        valid: 1'b1,
        recovery: 1'b0,
        scope: MC_FIRM,
        value: 16'd1,
        instrument: instrument,
        generation: covering,
        seq_num: '0,
        epoch: '0
    };
    return filter;
  endfunction

  function automatic filter_t participant_filter(logic [15:0] participant, gen_t covering);
    filter_t filter;
    filter = '{
        valid: 1'b1,
        recovery: 1'b0,
        scope: MC_PARTICIPANT,
        value: participant,
        instrument: '0,
        generation: covering,
        seq_num: '0,
        epoch: '0
    };
    return filter;
  endfunction

  // One message to its end, checked for its walks and acknowledgment
  task automatic stepped(token_t tok, string want, output int latency);
    instr_t i;
    i = tok.msg.instrument;
    step_ack[i] = -1;
    issue(tok);
    drain();
    latency = step_ack[i] - issue_cycle;
    if (step_log[i] != want) begin
      $display("ERROR instrument %0d: order %0d went %s, want %s", i, tok.msg.order_id,
               step_log[i], want);
      errors++;
    end
  endtask

  task automatic random_message();
    instr_t i;
    int choice;
    order_id_t id;
    i = instr_t'(16 + $urandom_range(0, RANDOM_INSTRUMENTS - 1));
    choice = $urandom_range(0, 99);
    id = order_id_t'($urandom_range(1, 200));
    if (choice >= 55 && book[i].size() != 0 && $urandom_range(0, 9) != 0) begin
      id = book[i][$urandom_range(0, book[i].size()-1)].id;
    end
    if (choice < 55) begin
      order_type_e t;
      int pick;
      pick = $urandom_range(0, 9);
      t = (pick < 6) ? ORD_LIMIT : (pick == 6) ? ORD_IOC : (pick == 7) ? ORD_FOK
          : (pick == 8) ? ORD_POST_ONLY : ORD_MARKET;
      send(MSG_ADD, i, id, side_e'($urandom_range(0, 1)), t, 32'($urandom_range(90, 110)),
           32'($urandom_range(1, 20)));
    end else if (choice < 80) begin
      send(MSG_CANCEL, i, id, SIDE_BUY, ORD_LIMIT, 0, 0);
    end else begin
      send(MSG_MODIFY, i, id, SIDE_BUY, ($urandom_range(0, 3) == 0) ? ORD_POST_ONLY : ORD_LIMIT,
           32'($urandom_range(90, 110)), 32'($urandom_range(1, 20)));
    end
  endtask

  //--------------------------------------------------------------------------
  // Reset in the middle of traffic
  //--------------------------------------------------------------------------
  bit   traffic_running;
  int   reset_cut_messages;
  seq_t reset_sequence;

  function automatic void check_reset_idle();
    if (token_bus.ready || token_bus.release_valid || oid_bus.req_valid || level_bus.req_valid
        || bucket_bus.req_valid || walk0_bus.cmd_valid || walk1_bus.cmd_valid || rec_bus.valid
        || dlt_bus.valid || reanchor_bus.result_valid) begin
      $display("ERROR %0d: a port of the executor is active during reset", cycle);
      errors++;
    end
  endfunction

  // The book is empty after reset, and the servers clear their valid state
  function automatic void clear_book();
    oid_map.delete();
    level_of.delete();
    level_free.delete();
    bucket_free.delete();
    for (int l = 0; l < TB_LEVELS; l++) begin
      pool[l] = '0;
      level_free.push_back(l);
    end
    for (int b = 0; b < TB_BUCKETS; b++) begin
      store[b] = '0;
      bucket_free.push_back(b);
      bucket_is_free[b] = 1'b1;
    end
    kept_levels.delete();
    for (int i = 0; i < INSTR_COUNT; i++) begin
      book[i].delete();
      expected_rec[i].delete();
      expected_dlt[i].delete();
      msg_faulted[i] = 1'b0;
      held_valid[i] = 1'b0;
      state_of[i] = INST_OPEN;
      halt_left[i] = 0;
      anchor[i][0] = '0;
      anchor[i][1] = '0;
      ref_anchor[i][0] = '0;
      ref_anchor[i][1] = '0;
    end
    expected_reanchor.delete();
    for (int f = 0; f < FILTER_COUNT; f++) filters[f] = '0;
  endfunction

  // Reset, with every port of the executor checked quiet for six cycles
  task automatic reset_enter();
    rst_n <= 1'b0;
    issue_abort = 1'b1;
    @(posedge clk);
    for (int n = 0; n < 6; n++) begin
      @(posedge clk);
      #1;
      check_reset_idle();
    end
  endtask

  task automatic reset_leave();
    clear_book();
    reset_sequence = seq_t'(next_sequence);
    @(posedge clk);
    rst_n <= 1'b1;
    issue_abort = 1'b0;
  endtask

  // Reset with frees queued and held, releasing the holds while in reset. No
  // free may reach the store afterwards.
  task automatic reset_drops_frees();
    no_free_expected = 1'b1;
    reset_enter();
    bucket_hold = 1'b0;
    write_hold_armed = 1'b0;
    reset_leave();
    repeat (40) @(posedge clk);
    if (dut.u_bucket_port.free_count != 0 || dut.ctx_free_valid != '0 || dut.free_busy) begin
      $display("ERROR frees survived the reset");
      errors++;
    end
    no_free_expected = 1'b0;
  endtask

  // Random traffic cut by a reset after a random number of cycles
  task automatic reset_round();
    int cut;
    cut = $urandom_range(20, 600);
    traffic_running = 1'b1;
    fork
      begin
        while (!issue_abort) random_message();
        traffic_running = 1'b0;
      end
    join_none
    repeat (cut) @(posedge clk);
    reset_cut_messages += $countones(tag_busy);
    reset_enter();
    while (traffic_running) @(posedge clk);
    reset_leave();
    repeat (3) @(posedge clk);
    if (trace) $display("%0d: reset after %0d cycles of traffic", cycle, cut);

    // A short burst after the reset must behave as on a fresh block
    for (int n = 0; n < 40; n++) random_message();
    drain();
  endtask


  //--------------------------------------------------------------------------
  // Chain frees after level deletes
  //--------------------------------------------------------------------------
  int queue_full_waits;
  int free_count_peak;
  int tag_reuse_waits;
  int same_tag_waits;

  // A free and a bucket request waiting together in one context is the
  // case where the free could overtake the write
  logic [TAG_COUNT-1:0] overlap_last;
  int overlap_cycles;
  int overlap_peak;
  int free_wait_peak;
  int free_wait_start[TAG_COUNT];

  always @(posedge clk) begin
    logic [TAG_COUNT-1:0] overlap;
    if (!rst_n) begin
      overlap_last <= '0;
      for (int t = 0; t < TAG_COUNT; t++) free_wait_start[t] = -1;
    end else begin
      overlap = dut.ctx_free_valid & dut.ctx_bkt_valid;
      if (overlap != '0) overlap_cycles++;
      if ($countones(overlap) > overlap_peak) overlap_peak = $countones(overlap);
      for (int t = 0; t < TAG_COUNT; t++) begin
        if (overlap[t] && !overlap_last[t] && scenario != "") begin
          $display("%0d: context %0d holds a free and a waiting bucket request", cycle, t);
        end
        if (dut.ctx_free_valid[t] && free_wait_start[t] < 0) free_wait_start[t] = cycle;
        if (dut.ctx_free_accept[t]) begin
          if (cycle - free_wait_start[t] > free_wait_peak)
            free_wait_peak = cycle - free_wait_start[t];
          free_wait_start[t] = -1;
        end
      end
      overlap_last <= overlap;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_bucket_port.free_push_valid && !dut.u_bucket_port.free_room) queue_full_waits++;
      if (dut.u_bucket_port.free_count > free_count_peak)
        free_count_peak = dut.u_bucket_port.free_count;
      if (dut.free_busy && dut.u_bucket_port.bkt_grant_valid && dut.u_bucket_port.bkt_grant == dut.free_tag)
        tag_reuse_waits++;
      if (dut.free_busy && dut.ctx_bkt_valid[dut.free_tag]) same_tag_waits++;
    end
  end

  // One planned error on the next write or delete-class operation of a server
  function automatic void plan_fault(instr_t instrument, fault_server_e server, bit delete_op,
                                     int at = 1);
    fault_server = server;
    fault_reads = 1'b0;
    fault_writes = !delete_op;
    fault_deletes = delete_op;
    fault_percent = 0;
    fault_any_instrument = 1'b0;
    fault_instrument = instrument;
    fault_at = at;
    fault_count = 0;
    fault_armed = 1'b1;
  endfunction

  function automatic int level_at(instr_t instrument, side_e side, price_t price);
    level_key_t key;
    key = level_key(instrument, side, price);
    return level_of.exists(key) ? level_of[key] : -1;
  endfunction

  // The planned error was taken, the level is still there with its chain,
  // the removed order's slot is empty and no free was sent
  function automatic void check_kept(instr_t instrument, side_e side, price_t price, int injected,
                                     int frees, handle_t removed);
    int l;
    l = level_at(instrument, side, price);
    if (faults_injected != injected + 1 || !msg_fault_seen[instrument]) begin
      $display("ERROR instrument %0d: the planned delete error gave no FAULT record", instrument);
      errors++;
    end
    if (l < 0) begin
      $display("ERROR instrument %0d: the level at %0d is gone after a faulted delete", instrument,
               price);
      errors++;
    end else if (pool[l].bucket_count != '0 && bucket_is_free[pool[l].head]) begin
      $display("ERROR instrument %0d: the chain of the level at %0d was freed", instrument, price);
      errors++;
    end
    if (frees_taken != frees) begin
      $display("ERROR instrument %0d: %0d chain frees after a faulted delete", instrument,
               frees_taken - frees);
      errors++;
    end
    if (removed.valid && store[removed.bucket].status[removed.slot].valid) begin
      $display("ERROR instrument %0d: the removed order still holds slot %0d.%0d", instrument,
               removed.bucket, removed.slot);
      errors++;
    end
  endfunction

  // Cancels on several instruments whose delete answers are held and then
  // released together, so more frees wait than the queue holds
  task automatic held_delete_burst(int count, bit hold_port);
    int deletes;
    for (int n = 0; n < count; n++) begin
      add_wait(instr_t'(40 + n), 64'(4000 + n), SIDE_BUY, ORD_LIMIT, 32'd100, 32'(n + 1));
    end
    deletes = deletes_taken;
    delete_hold = 1'b1;
    for (int n = 0; n < count; n++) begin
      send(MSG_CANCEL, instr_t'(40 + n), 64'(4000 + n), SIDE_BUY, ORD_LIMIT, 0, 0);
    end
    for (int n = 0; n < 2000 && deletes_taken < deletes + count; n++) @(posedge clk);
    if (deletes_taken != deletes + count) begin
      $display("ERROR %0d of %0d held deletes were sent", deletes_taken - deletes, count);
      errors++;
    end
    repeat (20) @(posedge clk);
    bucket_hold = hold_port;
    delete_hold = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Final book check: storage content against the reference book
  //--------------------------------------------------------------------------
  task automatic check_storage();
    int live;
    int owners[TB_BUCKETS];
    live = 0;

    // Every bucket is free or on exactly one live chain, and no free is pending
    chain_owners(owners);
    foreach (owners[b]) begin
      if (owners[b] > 1 || (owners[b] == 1) == bucket_is_free[b]) begin
        $display("ERROR bucket %0d is on %0d chains and %sfree", b, owners[b],
                 bucket_is_free[b] ? "" : "not ");
        errors++;
      end
    end
    if (dut.u_bucket_port.free_count != 0 || dut.ctx_free_valid != '0 || dut.free_busy) begin
      $display("ERROR frees still pending in the executor at the end");
      errors++;
    end

    for (int i = 0; i < INSTR_COUNT; i++) begin
      foreach (book[i][k]) begin
        ref_order_t o;
        oid_key_t key;
        handle_t h;
        o   = book[i][k];
        key = {instr_t'(i), o.id};
        if (!oid_map.exists(key) || !oid_map[key].valid) begin
          $display("ERROR order %0d of instrument %0d has no entry", o.id, i);
          errors++;
          continue;
        end
        h = oid_map[key];
        if (!store[h.bucket].status[h.slot].valid
            || store[h.bucket].status[h.slot].quantity != o.quantity
            || store[h.bucket].attr[h.slot].order_id != o.id
            || pool[store[h.bucket].link.level].price != o.price) begin
          $display("ERROR order %0d of instrument %0d stored wrongly", o.id, i);
          errors++;
        end
        live++;
      end
    end
    if (live != oid_map.num()) begin
      $display("ERROR %0d order-ID entries for %0d live orders", oid_map.num(), live);
      errors++;
    end
    foreach (level_of[key]) begin
      delta_t d;
      level_rec_t r;
      int count;
      longint total;
      r = pool[level_of[key]];
      chain_totals(level_of[key], count, total);
      if (count == 0) begin
        $display("ERROR level %0d at %0d holds no order", level_of[key], key[PRICE_W-1:0]);
        errors++;
      end
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        if (r.tail_free[slot] == store[r.tail].status[slot].valid) begin
          $display("ERROR level %0d tail %0d free mask %b disagrees with slot %0d", level_of[key],
                   r.tail, r.tail_free, slot);
          errors++;
        end
      end
      d = ref_delta(key_instrument(key), '0, side_e'(key[PRICE_W]), key[PRICE_W-1:0]);
      if (r.order_count != LEVEL_COUNT_W'(d.order_count) || r.total_quantity != d.total_quantity)
      begin
        $display("ERROR level %0d holds %0d orders, %0d lots; want %0d, %0d", level_of[key],
                 r.order_count, r.total_quantity, d.order_count, d.total_quantity);
        errors++;
      end
    end
    for (int i = 0; i < INSTR_COUNT; i++) begin
      if (expected_rec[i].size() != 0 || expected_dlt[i].size() != 0) begin
        $display("ERROR instrument %0d still expects %0d records and %0d deltas", i,
                 expected_rec[i].size(), expected_dlt[i].size());
        foreach (expected_rec[i][n]) begin
          $display("  record type %0d code %0d order %0d", expected_rec[i][n].rec_type,
                   expected_rec[i][n].code, expected_rec[i][n].order_id);
        end
        errors++;
      end
    end
  endtask

  // Messages that each empty one level, sent back to back under the write
  // hold so that their removal phases meet. The chains are those of the
  // levels named by instrument and price on the buy side.
  task automatic held_write_round(string name, token_t tokens[$], instr_t instruments[$],
                                  price_t prices[$]);
    bucket_t chain_buckets[$];
    int frees;
    int overlaps;

    foreach (instruments[n]) begin
      int l;
      chain_t chain;
      l = level_at(instruments[n], SIDE_BUY, prices[n]);
      if (l < 0) begin
        $display("ERROR %s: instrument %0d has no level at %0d", name, instruments[n], prices[n]);
        errors++;
        continue;
      end
      chain = level_chain(l);
      foreach (chain[m]) chain_buckets.push_back(chain[m]);
    end
    frees = frees_taken;
    overlaps = overlap_cycles;
    write_hold_from = -1;
    write_hold_armed = 1'b1;

    foreach (tokens[n]) issue(tokens[n]);
    drain();
    for (int n = 0; n < 200 && write_hold_armed; n++) @(posedge clk);
    write_hold_armed = 1'b0;
    repeat (20) @(posedge clk);

    $display("%s: write held from cycle %0d, %0d cycles with a free and a bucket request waiting",
             name, write_hold_from, overlap_cycles - overlaps);
    if (write_hold_from < 0 || overlap_cycles == overlaps) begin
      $display("ERROR %s: no context held a free and a bucket request together", name);
      errors++;
    end
    if (frees_taken != frees + instruments.size()) begin
      $display("ERROR %s: %0d chain frees for %0d emptied levels", name, frees_taken - frees,
               instruments.size());
      errors++;
    end
    foreach (chain_buckets[n]) begin
      bucket_t b;
      b = chain_buckets[n];
      if (!bucket_is_free[b] || freed_at[b] <= written_at[b]) begin
        $display("ERROR %s: bucket %0d last written at cycle %0d, freed at %0d (%0sfree now)",
                 name, b, written_at[b], freed_at[b], bucket_is_free[b] ? "" : "not ");
        errors++;
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------
  initial begin
    int add_latency;
    token_t tok;
    errors = 0;
    cycle = 0;
    next_sequence = 1;
    epoch = 8'd3;
    generation = '0;
    ref_time = 0;
    ready_percent = 100;
    rec_count = 0;
    token_bus.valid = 1'b0;
    token_bus.token = '0;
    for (int f = 0; f < FILTER_COUNT; f++) filters[f] = '0;
    fault_armed = 1'b0;
    fault_any_instrument = 1'b0;
    fault_wait_removal = 1'b0;
    fault_background_only = 1'b0;
    fault_then_delete = 1'b0;
    delete_hold = 1'b0;
    bucket_hold = 1'b0;
    stall_after_delete = 1'b0;
    deletes_taken = 0;
    frees_taken = 0;
    no_free_expected = 1'b0;
    queue_full_waits = 0;
    free_count_peak = 0;
    tag_reuse_waits = 0;
    same_tag_waits = 0;
    write_hold_armed = 1'b0;
    write_hold_from = -1;
    walk_passes = 1'b0;
    overlap_cycles = 0;
    overlap_peak = 0;
    free_wait_peak = 0;
    for (int t = 0; t < TAG_COUNT; t++) free_wait_start[t] = -1;
    fault_count = 0;
    faults_injected = 0;
    fault_messages = 0;
    issue_abort = 1'b0;
    traffic_running = 1'b0;
    reset_sequence = '0;
    reset_cut_messages = 0;
    for (int i = 0; i < INSTR_COUNT; i++) begin
      msg_faulted[i] = 1'b0;
      msg_fault_expected[i] = 1'b0;
      msg_fault_seen[i] = 1'b0;
      msg_walked[i] = 1'b0;
      held_valid[i] = 1'b0;
      halt_left[i] = 0;
      state_of[i] = INST_OPEN;
      anchor[i][0] = '0;
      anchor[i][1] = '0;
      ref_anchor[i][0] = '0;
      ref_anchor[i][1] = '0;
    end
    for (int l = 0; l < TB_LEVELS; l++) level_free.push_back(l);
    for (int b = 0; b < TB_BUCKETS; b++) begin
      bucket_free.push_back(b);
      bucket_is_free[b] = 1'b1;
      written_at[b] = -1;
      freed_at[b] = -1;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Idle-engine add latency, token to ACK accepted
    ack_cycle = 0;
    add_wait(8'd1, 64'd100, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd10);
    add_latency = ack_cycle - issue_cycle;
    add_wait(8'd1, 64'd101, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd11);
    $display("add latency: new level %0d cycles, ", add_latency, "existing level %0d cycles",
             ack_cycle - issue_cycle);

    // Fill one level past a bucket, then the main rejects
    for (int k = 0; k < 6; k++) add_wait(8'd1, 64'(102 + k), SIDE_BUY, ORD_LIMIT, 32'd99, 32'd5);
    add_wait(8'd1, 64'd100, SIDE_BUY, ORD_LIMIT, 32'd98, 32'd1);
    add_wait(8'd1, 64'd200, SIDE_SELL, ORD_LIMIT, 32'd5000, 32'd1);
    add_wait(8'd1, 64'd201, SIDE_SELL, ORD_LIMIT, 32'd105, 32'd7);
    add_wait(8'd1, 64'd202, SIDE_SELL, ORD_POST_ONLY, 32'd100, 32'd7);
    add_wait(8'd1, 64'd203, SIDE_SELL, ORD_FOK, 32'd99, 32'd500);
    add_wait(8'd1, 64'd204, SIDE_BUY, ORD_FOK, 32'd104, 32'd5);
    add_wait(8'd1, 64'd205, SIDE_BUY, ORD_MARKET, 32'd0, 32'd5);
    add_wait(8'd2, 64'd206, SIDE_BUY, ORD_IOC, 32'd50, 32'd5);

    // Cancels
    cancel_wait(8'd1, 64'd103);
    cancel_wait(8'd1, 64'd999);
    cancel_wait(8'd1, 64'd201);

    // Modifies: in place, quantity up, new price, crossing requeue
    modify_wait(8'd1, 64'd104, 32'd99, 32'd2);
    modify_wait(8'd1, 64'd105, 32'd99, 32'd20);
    modify_wait(8'd1, 64'd106, 32'd97, 32'd6);
    modify_wait(8'd1, 64'd777, 32'd97, 32'd6);
    add_wait(8'd1, 64'd210, SIDE_SELL, ORD_LIMIT, 32'd110, 32'd4);
    modify_wait(8'd1, 64'd210, 32'd99, 32'd30);

    // Crossing adds
    add_wait(8'd1, 64'd220, SIDE_SELL, ORD_LIMIT, 32'd99, 32'd12);
    add_wait(8'd1, 64'd221, SIDE_SELL, ORD_IOC, 32'd97, 32'd100);
    add_wait(8'd1, 64'd222, SIDE_SELL, ORD_LIMIT, 32'd120, 32'd9);
    add_wait(8'd1, 64'd223, SIDE_BUY, ORD_FOK, 32'd120, 32'd9);

    // States
    state_of[3] = INST_HALTED;
    add_wait(8'd3, 64'd300, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
    add_wait(8'd3, 64'd301, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd5);
    modify_wait(8'd3, 64'd300, 32'd90, 32'd5);
    state_of[3] = INST_CLOSED;
    add_wait(8'd3, 64'd302, SIDE_SELL, ORD_LIMIT, 32'd200, 32'd5);
    modify_wait(8'd3, 64'd300, 32'd95, 32'd5);
    cancel_wait(8'd3, 64'd300);

    // Mass-cancel acknowledgment and an ingress reject
    generation = 32'd1;
    tok = message(MSG_MASS_CANCEL, 8'd4, 64'd0, SIDE_BUY, ORD_LIMIT, 0, 0);
    tok.msg.mc_scope = MC_FIRM;
    tok.msg.mc_value = 16'd2;
    issue(tok);
    tok = message(MSG_ADD, 8'd4, 64'd400, SIDE_BUY, ORD_LIMIT, 32'd10, 32'd1);
    tok.msg.reject = RJ_POLICY;
    issue(tok);
    drain();

    // Re-anchor: open, halted and out of band, halted and applied
    state_of[5] = INST_OPEN;
    add_wait(8'd5, 64'd500, SIDE_SELL, ORD_LIMIT, 32'd1500, 32'd5);
    tok = '0;
    tok.kind = TOKEN_REANCHOR;
    tok.msg.instrument = 8'd5;
    tok.reanchor.side = SIDE_SELL;
    tok.reanchor.anchor = 32'd1000;
    tok.snapshot.state = INST_OPEN;
    expected_reanchor.push_back(REANCHOR_NOT_HALTED);
    issue(tok);
    drain();
    tok.reanchor.anchor = 32'd1501;
    tok.snapshot.state  = INST_HALTED;
    expected_reanchor.push_back(REANCHOR_OUT_OF_BAND);
    issue(tok);
    drain();
    tok.reanchor.anchor = 32'd1000;
    expected_reanchor.push_back(REANCHOR_APPLIED);
    issue(tok);
    drain();
    ref_anchor[5][SIDE_SELL] = 32'd1000;
    add_wait(8'd5, 64'd501, SIDE_SELL, ORD_LIMIT, 32'd3000, 32'd5);
    add_wait(8'd5, 64'd502, SIDE_SELL, ORD_LIMIT, 32'd999, 32'd5);

    // Covered targets: a cancel and a duplicate add meet orders of firm 1
    filters[0] = firm_filter(8'd6, 32'd2);
    add_wait(8'd6, 64'd601, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
    add_wait(8'd6, 64'd604, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd6);
    generation = 32'd2;
    tok = message(MSG_CANCEL, 8'd6, 64'd601, SIDE_BUY, ORD_LIMIT, 0, 0);
    expect_covered(tok, 64'd601, SIDE_BUY, 32'd100, 32'd5, 32'd2);
    expect_delta(8'd6, SIDE_BUY, 32'd100);
    issue(tok);
    drain();
    tok = message(MSG_ADD, 8'd6, 64'd604, SIDE_SELL, ORD_LIMIT, 32'd200, 32'd3);
    expect_covered(tok, 64'd604, SIDE_BUY, 32'd100, 32'd6, 32'd2);
    expect_delta(8'd6, SIDE_BUY, 32'd100);
    issue(tok);
    drain();
    filters[0] = '0;

    // Covered orders met by a post-only and a halted crossing test
    add_wait(8'd7, 64'd703, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd4);
    add_wait(8'd7, 64'd704, SIDE_SELL, ORD_LIMIT, 32'd101, 32'd2);
    add_wait(8'd8, 64'd802, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd3);
    add_wait(8'd8, 64'd800, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd2);
    if (covered_merge) begin
      add_wait(8'd10, 64'd1003, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd10, 64'd1006, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd3);
      add_wait(8'd10, 64'd1004, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd2);
    end
    filters[1] = firm_filter(8'd0, 32'd3);
    generation = 32'd3;
    state_of[8] = INST_HALTED;
    tok = message(MSG_ADD, 8'd7, 64'd710, SIDE_BUY, ORD_POST_ONLY, 32'd100, 32'd5);
    expect_covered(tok, 64'd703, SIDE_SELL, 32'd100, 32'd4, 32'd3);
    expect_delta(8'd7, SIDE_SELL, 32'd100);
    issue(tok);
    drain();
    tok = message(MSG_ADD, 8'd8, 64'd810, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd1);
    expect_covered(tok, 64'd802, SIDE_SELL, 32'd100, 32'd3, 32'd3);
    expect_delta(8'd8, SIDE_SELL, 32'd100);
    issue(tok);
    drain();

    // Two covered orders at one level give one delta
    if (covered_merge) begin
      tok = message(MSG_ADD, 8'd10, 64'd1010, SIDE_BUY, ORD_POST_ONLY, 32'd100, 32'd1);
      expect_covered(tok, 64'd1003, SIDE_SELL, 32'd100, 32'd4, 32'd3);
      expect_covered(tok, 64'd1006, SIDE_SELL, 32'd100, 32'd3, 32'd3);
      expect_delta(8'd10, SIDE_SELL, 32'd100);

      // The reference model in issue() adds the post-only reject against 1004
      issue(tok);
      drain();
    end
    filters[1]  = '0;
    state_of[8] = INST_OPEN;

    // An add that reuses a covered order's ID gives its levels one delta each:
    // resting at the covered order's level, sweeping it, and sweeping short of it
    if (covered_reuse) begin
      add_wait(8'd11, 64'd1100, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd11, 64'd1102, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd12, 64'd1203, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd12, 64'd1201, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd13, 64'd1305, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd13, 64'd1302, SIDE_SELL, ORD_LIMIT, 32'd101, 32'd5);
      add_wait(8'd13, 64'd1300, SIDE_SELL, ORD_LIMIT, 32'd101, 32'd4);
      add_wait(8'd14, 64'd1402, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd100);
      add_wait(8'd14, 64'd1405, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd50);
      add_wait(8'd15, 64'd1501, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd4);
      filters[2] = firm_filter(8'd0, 32'd4);
      generation = 32'd4;

      // Rests at the covered order's level: the rest delta carries both changes
      tok = message(MSG_ADD, 8'd11, 64'd1102, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd3);
      expect_covered(tok, 64'd1102, SIDE_BUY, 32'd100, 32'd4, 32'd4);
      issue(tok);
      drain();

      // Sweeps the covered order's level, whose delta is the walk's
      tok = message(MSG_ADD, 8'd12, 64'd1201, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd2);
      expect_covered(tok, 64'd1201, SIDE_SELL, 32'd100, 32'd4, 32'd4);
      issue(tok);
      drain();

      // The sweep ends before the covered order's level, so its delta is sent
      tok = message(MSG_ADD, 8'd13, 64'd1300, SIDE_BUY, ORD_LIMIT, 32'd101, 32'd2);
      expect_covered(tok, 64'd1300, SIDE_SELL, 32'd101, 32'd4, 32'd4);
      expect_delta(8'd13, SIDE_SELL, 32'd101);
      issue(tok);
      drain();

      // A post-only sell reusing the ID removes both covered bids of its level,
      // which gets one delta
      tok = message(MSG_ADD, 8'd14, 64'd1402, SIDE_SELL, ORD_POST_ONLY, 32'd1000, 32'd7);
      expect_covered(tok, 64'd1402, SIDE_BUY, 32'd1000, 32'd100, 32'd4);
      expect_covered(tok, 64'd1405, SIDE_BUY, 32'd1000, 32'd50, 32'd4);
      expect_delta(8'd14, SIDE_BUY, 32'd1000);
      issue(tok);
      drain();

      // The covered order was alone at its level, and the add rests there again
      tok = message(MSG_ADD, 8'd15, 64'd1501, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd3);
      expect_covered(tok, 64'd1501, SIDE_BUY, 32'd1000, 32'd4, 32'd4);
      issue(tok);
      drain();
      filters[2] = '0;
    end

    // Storage errors after a covered order's removal. The covered orders are
    // those of firm 1, which the message helper gives to IDs of 1 modulo 3.
    if (fault_held_delta) begin
      gen_t g;
      fault_server_e planned;
      planned = fault_server;
      add_wait(8'd20, 64'd2000, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd20, 64'd2002, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd21, 64'd2101, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd22, 64'd2201, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd22, 64'd2203, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd22, 64'd2206, SIDE_SELL, ORD_LIMIT, 32'd101, 32'd2);
      add_wait(8'd23, 64'd2303, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd23, 64'd2302, SIDE_SELL, ORD_LIMIT, 32'd101, 32'd4);
      add_wait(8'd23, 64'd2304, SIDE_SELL, ORD_LIMIT, 32'd101, 32'd5);
      g = generation + 1;
      filters[3] = firm_filter(8'd0, g);
      generation = g;
      fault_any_instrument = 1'b0;

      // Error on the chosen server right after the removal, where the add
      // would rest at the covered order's level
      fault_instrument = 8'd20;
      fault_wait_removal = 1'b1;
      tok = message(MSG_ADD, 8'd20, 64'd2002, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd3);
      held_fault(tok, SIDE_BUY, 32'd100, 32'd4, g, 1'b1);

      // Order-ID error after a removal that deletes the level
      fault_server = FAULT_OID;
      fault_instrument = 8'd21;
      fault_wait_removal = 1'b1;
      tok = message(MSG_ADD, 8'd21, 64'd2101, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd3);
      held_fault(tok, SIDE_SELL, 32'd100, 32'd4, g, 1'b1);

      // Bucket error in the covered-order check of the best ask
      fault_server = FAULT_BUCKET;
      fault_instrument = 8'd22;
      fault_wait_removal = 1'b1;
      tok = message(MSG_ADD, 8'd22, 64'd2203, SIDE_BUY, ORD_POST_ONLY, 32'd101, 32'd3);
      held_fault(tok, SIDE_BUY, 32'd100, 32'd4, g, 1'b1);

      // Error in the lookup of the held level after a walk that stopped short
      // of it: no FAULT record, and the held delta still goes out
      fault_server = FAULT_LEVEL;
      fault_instrument = 8'd23;
      fault_background_only = 1'b1;
      fault_at = 1;
      fault_count = 0;
      fault_armed = 1'b1;
      held_valid[23] = 1'b1;
      held_side[23] = SIDE_SELL;
      held_price[23] = 32'd101;
      tok = message(MSG_ADD, 8'd23, 64'd2302, SIDE_BUY, ORD_LIMIT, 32'd101, 32'd2);
      held_fault(tok, SIDE_SELL, 32'd101, 32'd4, g, 1'b0);
      fault_armed = 1'b0;
      fault_background_only = 1'b0;
      held_valid[23] = 1'b0;
      fault_server = planned;
      filters[3] = '0;

      // The fault-halted instruments take the next messages as usual
      for (int i = 20; i < 24; i++) begin
        if (state_of[i] != INST_HALTED) begin
          $display("ERROR instrument %0d was not fault-halted", i);
          errors++;
        end
      end
      cancel_wait(8'd20, 64'd2000);
      add_wait(8'd20, 64'd2010, SIDE_BUY, ORD_LIMIT, 32'd99, 32'd2);
      add_wait(8'd20, 64'd2011, SIDE_SELL, ORD_LIMIT, 32'd99, 32'd2);
      cancel_wait(8'd21, 64'd2101);
      add_wait(8'd21, 64'd2110, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd2);
      add_wait(8'd22, 64'd2210, SIDE_SELL, ORD_LIMIT, 32'd105, 32'd1);
      modify_wait(8'd22, 64'd2201, 32'd100, 32'd3);
      cancel_wait(8'd23, 64'd2304);
      for (int i = 20; i < 24; i++) state_of[i] = INST_OPEN;
      add_wait(8'd20, 64'd2012, SIDE_SELL, ORD_LIMIT, 32'd99, 32'd1);
      add_wait(8'd23, 64'd2310, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd1);
    end

    // Allocation error right after the add created its level. The instrument
    // is then opened again and takes a sell at the same price.
    if (fault_rest_alloc) begin
      int injected;
      plan_fault(8'd24, FAULT_BUCKET, 1'b0);
      injected = faults_injected;
      add_wait(8'd24, 64'd2401, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      fault_armed = 1'b0;
      if (faults_injected != injected + 1 || !msg_fault_seen[24]) begin
        $display("ERROR the planned allocation error on instrument 24 gave no FAULT record");
        errors++;
      end
      state_of[24] = INST_OPEN;
      add_wait(8'd24, 64'd2402, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd2);
    end

    // Level deletes answered with a fault keep their chain, and deletes
    // answered OK free it once
    if (free_cases) begin
      int injected;
      int frees;
      int l;

      recover_on_fault = 1'b0;

      // Cancel of the only order at its level
      add_wait(8'd30, 64'd3001, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd30, 64'd3002, SIDE_BUY, ORD_LIMIT, 32'd101, 32'd5);
      kept_delete(message(MSG_CANCEL, 8'd30, 64'd3001, SIDE_BUY, ORD_LIMIT, 0, 0), SIDE_BUY,
                  32'd100);
      recover_instrument(8'd30);

      // Crossing requeue that leaves its old level empty: the order has left
      // the book, so FAULT carries TERMINAL
      add_wait(8'd31, 64'd3101, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd31, 64'd3102, SIDE_SELL, ORD_LIMIT, 32'd103, 32'd2);
      kept_delete(message(MSG_MODIFY, 8'd31, 64'd3101, SIDE_BUY, ORD_LIMIT, 32'd103, 32'd5),
                  SIDE_BUY, 32'd100);
      if (!msg_fault_record[31].flags[FLAG_TERMINAL]) begin
        $display(
            "ERROR instrument 31: FAULT of a requeued order that left the book lacks TERMINAL");
        errors++;
      end
      recover_instrument(8'd31);

      // Requeue to a new level that leaves the old one empty: the order rests
      add_wait(8'd32, 64'd3201, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      kept_delete(message(MSG_MODIFY, 8'd32, 64'd3201, SIDE_BUY, ORD_LIMIT, 32'd98, 32'd5),
                  SIDE_BUY, 32'd100);
      if (ref_find(8'd32, 64'd3201) < 0 || msg_fault_record[32].flags[FLAG_TERMINAL]) begin
        $display("ERROR instrument 32: the requeued order should rest and FAULT should not end it");
        errors++;
      end
      recover_instrument(8'd32);

      // Capacity end: the created level has no bucket and its delete faults.
      // The reject already ended the add, so FAULT comes without TERMINAL.
      begin
        int saved_buckets[$];
        saved_buckets = bucket_free;
        bucket_free.delete();
        plan_fault(8'd33, FAULT_LEVEL, 1'b1);
        injected = faults_injected;
        frees = frees_taken;
        reject_wait(message(MSG_ADD, 8'd33, 64'd3301, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd1),
                    RJ_BUCKET_FULL);
        bucket_free = saved_buckets;
        check_kept(8'd33, SIDE_BUY, 32'd100, injected, frees, '0);
        if (msg_fault_record[33].flags[FLAG_TERMINAL]) begin
          $display("ERROR instrument 33: FAULT after a terminal reject carries TERMINAL");
          errors++;
        end
      end

      // The kept level has no bucket, so a new order there starts a chain of
      // its own rather than link behind bucket 0. Its cancel then frees it.
      l = level_at(8'd33, SIDE_BUY, 32'd100);
      add_wait(8'd33, 64'd3302, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd2);
      if (l < 0 || pool[l].bucket_count != 1) begin
        $display("ERROR instrument 33: the order did not start a chain at the kept level");
        errors++;
      end
      frees = frees_taken;
      cancel_wait(8'd33, 64'd3302);
      if (frees_taken != frees + 1) begin
        $display("ERROR instrument 33: %0d chain frees for one emptied level", frees_taken - frees);
        errors++;
      end

      // Allocation error, then the delete of the created level faults as well
      plan_fault(8'd34, FAULT_BUCKET, 1'b0);
      fault_then_delete = 1'b1;
      injected = faults_injected;
      add_wait(8'd34, 64'd3401, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      fault_armed = 1'b0;
      if (faults_injected != injected + 2 || level_at(8'd34, SIDE_BUY, 32'd100) < 0) begin
        $display("ERROR instrument 34: the allocation and delete errors were not both taken");
        errors++;
      end
      add_wait(8'd34, 64'd3402, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd2);
      recover_instrument(8'd34);

      // A delete answered OK frees a two-bucket chain once
      for (int k = 0; k < 6; k++) begin
        add_wait(8'd35, 64'(3500 + k), SIDE_SELL, ORD_LIMIT, 32'd200, 32'(k + 1));
      end
      l = level_at(8'd35, SIDE_SELL, 32'd200);
      if (pool[l].bucket_count != 2) begin
        $display("ERROR instrument 35: the level holds %0d buckets, not 2", pool[l].bucket_count);
        errors++;
      end
      frees = frees_taken;
      for (int k = 0; k < 6; k++) begin
        cancel_wait(8'd35, 64'(3500 + k));
      end
      repeat (20) @(posedge clk);
      if (frees_taken != frees + 1 || !bucket_is_free[pool[l].head]
          || !bucket_is_free[pool[l].tail]) begin
        $display("ERROR instrument 35: %0d chain frees for one emptied two-bucket level",
                 frees_taken - frees);
        errors++;
      end

      // An order-ID delete error in a cancel, and a handle write error in a
      // non-crossing add, which rests
      add_wait(8'd36, 64'd3601, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd36, 64'd3602, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd6);
      plan_fault(8'd36, FAULT_OID, 1'b1);
      injected = faults_injected;
      cancel_wait(8'd36, 64'd3601);
      if (faults_injected != injected + 1 || !msg_fault_seen[36]
          || msg_fault_record[36].flags[FLAG_TERMINAL]) begin
        $display("ERROR instrument 36: order-ID delete error without a plain FAULT record");
        errors++;
      end
      recover_instrument(8'd36);
      plan_fault(8'd37, FAULT_OID, 1'b1);
      injected = faults_injected;
      add_wait(8'd37, 64'd3701, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      if (faults_injected != injected + 1 || !msg_fault_seen[37]
          || msg_fault_record[37].flags[FLAG_TERMINAL] || ref_find(
              8'd37, 64'd3701
          ) < 0) begin
        $display("ERROR instrument 37: handle write error should leave the order resting");
        errors++;
      end
      recover_instrument(8'd37);

      // The aggressor is filled by its sweep and the entry delete then faults:
      // the sweep's record ended the order, so FAULT has no TERMINAL
      add_wait(8'd38, 64'd3801, SIDE_SELL, ORD_LIMIT, 32'd100, 32'd5);
      plan_fault(8'd38, FAULT_OID, 1'b1);
      injected = faults_injected;
      add_wait(8'd38, 64'd3802, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      if (faults_injected != injected + 1 || !msg_fault_seen[38]
          || msg_fault_record[38].flags[FLAG_TERMINAL]) begin
        $display("ERROR instrument 38: FAULT after a filled sweep carries TERMINAL");
        errors++;
      end
      recover_instrument(8'd38);
      fault_armed = 1'b0;
      for (int i = 30; i < 39; i++) state_of[i] = INST_OPEN;
      recover_on_fault = 1'b1;

      // A free waits in the queue while its tag is reused by a cancel whose
      // bucket read must get its own answer
      add_wait(8'd39, 64'd3901, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd29, 64'd2901, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd29, 64'd2902, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd6);
      frees = frees_taken;
      stall_after_delete = 1'b1;
      send(MSG_CANCEL, 8'd39, 64'd3901, SIDE_BUY, ORD_LIMIT, 0, 0);
      while (tag_busy != '0) @(posedge clk);
      cancel_wait(8'd29, 64'd2901);
      repeat (20) @(posedge clk);
      if (tag_reuse_waits == 0 || frees_taken != frees + 1) begin
        $display("ERROR the reused tag never waited behind the free (%0d cycles, %0d frees)",
                 tag_reuse_waits, frees_taken - frees);
        errors++;
      end
    end

    if (free_queue_full) begin
      int frees;
      frees = frees_taken;
      held_delete_burst(7, 1'b0);
      drain();
      repeat (50) @(posedge clk);
      $display("free queue: peak %0d entries, %0d cycles with a free waiting for room",
               free_count_peak, queue_full_waits);
      if (free_count_peak != 4 || queue_full_waits == 0 || frees_taken != frees + 7) begin
        $display("ERROR the free queue did not fill, or %0d of 7 chains were freed",
                 frees_taken - frees);
        errors++;
      end
    end

    if (free_reset) begin
      held_delete_burst(7, 1'b1);
      repeat (30) @(posedge clk);
      if (dut.u_bucket_port.free_count != 4 || dut.ctx_free_valid == '0) begin
        $display("ERROR %0d frees queued before the reset, want 4 and more waiting",
                 dut.u_bucket_port.free_count);
        errors++;
      end
      reset_drops_frees();
    end

    // Chain frees whose level delete is answered while the bucket write of
    // the same phase still waits in its context. The first message of each
    // round leaves an order at its level, so its held write has no free
    // queued behind it that would keep the others' frees back.
    if (scenario == "free_write_order") begin
      token_t tokens[$];
      instr_t instruments[$];
      price_t prices[$];

      // Two cancels, the second of the only order at its level
      add_wait(8'd50, 64'd5000, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd50, 64'd5010, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd51, 64'd5100, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      tokens.push_back(message(MSG_CANCEL, 8'd50, 64'd5000, SIDE_BUY, ORD_LIMIT, 0, 0));
      tokens.push_back(message(MSG_CANCEL, 8'd51, 64'd5100, SIDE_BUY, ORD_LIMIT, 0, 0));
      instruments.push_back(8'd51);
      prices.push_back(32'd100);
      held_write_round("cancel pair", tokens, instruments, prices);

      // Six emptying cancels behind the held write, so several contexts wait
      // with a free and a write and the free queue fills
      tokens.delete();
      instruments.delete();
      prices.delete();
      add_wait(8'd55, 64'd5500, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd55, 64'd5510, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd4);
      tokens.push_back(message(MSG_CANCEL, 8'd55, 64'd5500, SIDE_BUY, ORD_LIMIT, 0, 0));
      for (int n = 0; n < 6; n++) begin
        add_wait(instr_t'(56 + n), 64'(5600 + n), SIDE_BUY, ORD_LIMIT, 32'd100, 32'(n + 1));
        tokens.push_back(message(
                         MSG_CANCEL, instr_t'(56 + n), 64'(5600 + n), SIDE_BUY, ORD_LIMIT, 0, 0));
        instruments.push_back(instr_t'(56 + n));
        prices.push_back(32'd100);
      end
      held_write_round("cancel burst", tokens, instruments, prices);
      $display(
          "free_write_order: at most %0d contexts waited together, longest free wait %0d cycles",
          overlap_peak, free_wait_peak);
    end

    // The same for requeues. The non-crossing one deletes the old level and
    // then writes the new one in the same phase. The crossing one frees the
    // old chain in its move-out phase and then walks, creates a level and
    // allocates a bucket on the same tag while that free may still be queued.
    if (scenario == "free_write_requeue") begin
      token_t tokens[$];
      instr_t instruments[$];
      price_t prices[$];

      add_wait(8'd52, 64'd5200, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd52, 64'd5210, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd53, 64'd5300, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      tokens.push_back(message(MSG_MODIFY, 8'd52, 64'd5200, SIDE_BUY, ORD_LIMIT, 32'd98, 32'd5));
      tokens.push_back(message(MSG_MODIFY, 8'd53, 64'd5300, SIDE_BUY, ORD_LIMIT, 32'd98, 32'd5));
      instruments.push_back(8'd53);
      prices.push_back(32'd100);
      held_write_round("non-crossing requeue pair", tokens, instruments, prices);

      tokens.delete();
      instruments.delete();
      prices.delete();
      add_wait(8'd54, 64'd5400, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd54, 64'd5410, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd4);
      add_wait(8'd54, 64'd5420, SIDE_SELL, ORD_LIMIT, 32'd103, 32'd2);
      add_wait(8'd57, 64'd5700, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd57, 64'd5720, SIDE_SELL, ORD_LIMIT, 32'd103, 32'd2);
      tokens.push_back(message(MSG_MODIFY, 8'd54, 64'd5400, SIDE_BUY, ORD_LIMIT, 32'd103, 32'd5));
      tokens.push_back(message(MSG_MODIFY, 8'd57, 64'd5700, SIDE_BUY, ORD_LIMIT, 32'd103, 32'd5));
      instruments.push_back(8'd57);
      prices.push_back(32'd100);
      held_write_round("crossing requeue pair", tokens, instruments, prices);
      $display("free_write_requeue: longest free wait %0d cycles", free_wait_peak);
      $display("%0d cycles with a free in flight while its tag had a bucket request",
               same_tag_waits);
    end

    // Reset while several contexts hold a free and a waiting write. Neither
    // may reach the store afterwards, and normal traffic follows.
    if (scenario == "free_write_reset") begin
      add_wait(8'd50, 64'd5000, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd5);
      add_wait(8'd50, 64'd5010, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd4);
      for (int n = 0; n < 4; n++) begin
        add_wait(instr_t'(56 + n), 64'(5600 + n), SIDE_BUY, ORD_LIMIT, 32'd100, 32'(n + 1));
      end
      write_hold_from  = -1;
      write_hold_armed = 1'b1;
      send(MSG_CANCEL, 8'd50, 64'd5000, SIDE_BUY, ORD_LIMIT, 0, 0);
      for (int n = 0; n < 4; n++) begin
        send(MSG_CANCEL, instr_t'(56 + n), 64'(5600 + n), SIDE_BUY, ORD_LIMIT, 0, 0);
      end
      for (int n = 0; n < 200 && $countones(dut.ctx_free_valid & dut.ctx_bkt_valid) < 3; n++) begin
        @(posedge clk);
      end
      $display("%0d: reset with %0d contexts holding a free and a waiting write", cycle,
               $countones(dut.ctx_free_valid & dut.ctx_bkt_valid));
      if ($countones(dut.ctx_free_valid & dut.ctx_bkt_valid) < 3) begin
        $display("ERROR fewer than three contexts held a free and a write before the reset");
        errors++;
      end
      reset_drops_frees();
    end

    // Crossing tests that meet covered orders. Covered orders never count, so
    // an add or requeue that reaches only covered orders does not cross. The
    // covered orders are those of firm 1 (IDs of 1 modulo 3). The walk's own
    // records and deltas are not modelled, so a covered order that a walk
    // takes out only leaves the reference book.
    if (scenario == "covered_cross") begin
      gen_t g;
      int   saved_levels[$];

      add_wait(8'd70, 64'd7000, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd70, 64'd7003, SIDE_SELL, ORD_LIMIT, 32'd1020, 32'd6);
      add_wait(8'd71, 64'd7102, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd72, 64'd7201, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd2);
      add_wait(8'd72, 64'd7204, SIDE_SELL, ORD_LIMIT, 32'd1015, 32'd3);
      add_wait(8'd73, 64'd7300, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd73, 64'd7302, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd4);
      add_wait(8'd74, 64'd7401, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd5);
      add_wait(8'd74, 64'd7402, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd74, 64'd7404, SIDE_BUY, ORD_LIMIT, 32'd990, 32'd5);
      add_wait(8'd74, 64'd7405, SIDE_SELL, ORD_LIMIT, 32'd1011, 32'd5);
      crossed_add(8'd75, 64'd7500, SIDE_BUY, 32'd1000, 32'd5);
      crossed_add(8'd75, 64'd7503, SIDE_SELL, 32'd1000, 32'd9);
      crossed_add(8'd75, 64'd7501, SIDE_SELL, 32'd999, 32'd2);
      crossed_add(8'd76, 64'd7602, SIDE_BUY, 32'd1000, 32'd5);
      crossed_add(8'd76, 64'd7600, SIDE_SELL, 32'd1000, 32'd2);
      crossed_add(8'd76, 64'd7605, SIDE_SELL, 32'd1000, 32'd9);
      crossed_add(8'd77, 64'd7699, SIDE_BUY, 32'd1000, 32'd4);
      crossed_add(8'd77, 64'd7702, SIDE_SELL, 32'd999, 32'd2);
      for (int i = 78; i < 80; i++) begin
        order_id_t base;
        base = 64'(i * 102);
        add_wait(instr_t'(i), base + 1, SIDE_SELL, ORD_LIMIT, 32'd1005, 32'd4);
        add_wait(instr_t'(i), base + 3, SIDE_SELL, ORD_LIMIT, 32'd1005, 32'd3);
        add_wait(instr_t'(i), base + 4, SIDE_SELL, ORD_LIMIT, 32'd1002, 32'd2);
        add_wait(instr_t'(i), base + 6, SIDE_SELL, ORD_LIMIT, 32'd1002, 32'd1);
      end
      add_wait(8'd80, 64'd8161, SIDE_SELL, ORD_LIMIT, 32'd1005, 32'd4);
      add_wait(8'd80, 64'd8164, SIDE_SELL, ORD_LIMIT, 32'd1005, 32'd3);
      g = generation + 1;
      filters[0] = firm_filter(8'd0, g);
      generation = g;

      // Limit buy whose only crossing ask is covered, with no level record
      // left. The walk's removal frees none, so the buy is rejected rather
      // than acknowledged and expired.
      recycle = 1'b0;
      saved_levels = level_free;
      level_free.delete();
      walk_takes(8'd70, 64'd7000);
      reject_wait(message(MSG_ADD, 8'd70, 64'd7002, SIDE_BUY, ORD_LIMIT, 32'd1012, 32'd14),
                  RJ_LEVEL_FULL);

      // A requeue that meets only a covered order and then finds no level
      // record is rejected and leaves its order as it was
      walk_takes(8'd74, 64'd7402);
      reject_wait(message(MSG_MODIFY, 8'd74, 64'd7401, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd5),
                  RJ_LEVEL_FULL);

      // The removal frees a record, which the add or requeue then takes
      recycle = 1'b1;
      walk_takes(8'd70, 64'd7003);
      add_wait(8'd70, 64'd7005, SIDE_BUY, ORD_LIMIT, 32'd1025, 32'd6);
      walk_takes(8'd74, 64'd7405);
      modify_wait(8'd74, 64'd7404, 32'd1013, 32'd5);
      level_free = saved_levels;

      // IOC and market orders that meet only covered orders expire whole
      walk_takes(8'd71, 64'd7102);
      add_wait(8'd71, 64'd7101, SIDE_BUY, ORD_IOC, 32'd1012, 32'd14);
      walk_takes(8'd72, 64'd7201);
      walk_takes(8'd72, 64'd7204);
      add_wait(8'd72, 64'd7202, SIDE_BUY, ORD_MARKET, 32'd0, 32'd3);

      // A live order behind the covered one: the add crosses
      walk_takes(8'd73, 64'd7300);
      add_wait(8'd73, 64'd7301, SIDE_BUY, ORD_LIMIT, 32'd1012, 32'd2);

      // Requeues at their own price across the book, past a covered ask. The
      // first is filled, the second rests again at its old level.
      walk_takes(8'd75, 64'd7501);
      modify_wait(8'd75, 64'd7500, 32'd1000, 32'd8);
      walk_takes(8'd76, 64'd7600);
      modify_wait(8'd76, 64'd7602, 32'd1000, 32'd12);

      // A post-only add that reuses a covered bid's ID at its price, across a
      // covered ask: the bid level's delta waits for the rest, whose delta
      // carries both changes
      tok = message(MSG_ADD, 8'd77, 64'd7699, SIDE_BUY, ORD_POST_ONLY, 32'd1000, 32'd5);
      expect_covered(tok, 64'd7699, SIDE_BUY, 32'd1000, 32'd4, g);
      expect_covered(tok, 64'd7702, SIDE_SELL, 32'd999, 32'd2, g);
      expect_delta(8'd77, SIDE_SELL, 32'd999);
      issue(tok);
      drain();

      // An add reusing a covered ask's ID, where a nearer level starts with a
      // covered order. The first sweep reaches the reused order's level, the
      // second stops short of it, which then gets its delta at the end.
      for (int i = 78; i < 80; i++) begin
        order_id_t base;
        base = 64'(i * 102);
        tok = message(MSG_ADD, instr_t'(i), base + 1, SIDE_BUY, ORD_LIMIT, 32'd1005,
                      (i == 78) ? 32'd3 : 32'd1);
        expect_covered(tok, base + 1, SIDE_SELL, 32'd1005, 32'd4, g);
        walk_takes(instr_t'(i), base + 4);
        if (i == 79) expect_delta(instr_t'(i), SIDE_SELL, 32'd1005);
        issue(tok);
        drain();
      end

      // The same with only covered orders left at the reused order's level:
      // the walk that takes them out sends the level's delta
      tok = message(MSG_ADD, 8'd80, 64'd8161, SIDE_BUY, ORD_LIMIT, 32'd1005, 32'd2);
      expect_covered(tok, 64'd8161, SIDE_SELL, 32'd1005, 32'd4, g);
      walk_takes(8'd80, 64'd8164);
      issue(tok);
      drain();
      filters[0] = '0;
    end

    // Crossing adds and requeues under a participant filter on participant 2
    // (IDs of 2 modulo 5). Only a covered order at the head of the best level
    // sends the crossing probe, and a live one is met with no dry walk. The
    // walk stand-in sends no records, so the MASS_CANCEL records of a walk
    // show only as the W before or after the A.
    if (scenario == "covered_head") begin
      gen_t g;
      int   plain_latency;
      int   live_latency;
      int   covered_latency;
      int   clear_latency;
      int   latency;

      add_wait(8'd81, 64'd8101, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd82, 64'd8201, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd83, 64'd8301, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd83, 64'd8305, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd4);
      add_wait(8'd84, 64'd8402, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd3);
      add_wait(8'd84, 64'd8401, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd85, 64'd8502, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd3);
      add_wait(8'd85, 64'd8501, SIDE_SELL, ORD_LIMIT, 32'd1020, 32'd5);
      add_wait(8'd86, 64'd8602, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd3);
      add_wait(8'd86, 64'd8601, SIDE_SELL, ORD_LIMIT, 32'd1020, 32'd5);
      add_wait(8'd86, 64'd8605, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd4);
      add_wait(8'd87, 64'd8707, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd4);
      add_wait(8'd87, 64'd8701, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd88, 64'd8807, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd4);
      add_wait(8'd88, 64'd8801, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd89, 64'd8901, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd90, 64'd9001, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd91, 64'd9102, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd3);
      add_wait(8'd91, 64'd9101, SIDE_SELL, ORD_LIMIT, 32'd1011, 32'd5);

      // The same cross with no filter open, for the latency
      stepped(message(MSG_ADD, 8'd81, 64'd8103, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2), "AW",
              plain_latency);

      g = generation + 1;
      filters[0] = participant_filter(16'd2, g);
      generation = g;

      // Live head: limit, market and FOK adds and a requeue
      stepped(message(MSG_ADD, 8'd82, 64'd8203, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2), "AW",
              live_latency);
      stepped(message(MSG_ADD, 8'd90, 64'd9003, SIDE_BUY, ORD_MARKET, 32'd0, 32'd2), "AW", latency);
      stepped(message(MSG_ADD, 8'd89, 64'd8903, SIDE_BUY, ORD_FOK, 32'd1010, 32'd2), "DAW",
              latency);
      stepped(message(MSG_MODIFY, 8'd83, 64'd8305, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd4), "AW",
              latency);

      // Covered head with a live order behind it, at its level or the next.
      // The sweep takes the covered order after the acknowledgment.
      walk_takes(8'd84, 64'd8402);
      stepped(message(MSG_ADD, 8'd84, 64'd8403, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2), "PAW",
              covered_latency);
      walk_takes(8'd91, 64'd9102);
      stepped(message(MSG_ADD, 8'd91, 64'd9103, SIDE_BUY, ORD_LIMIT, 32'd1012, 32'd2), "PAW",
              latency);

      // Only covered orders in reach: the clearing walk comes before the
      // acknowledgment, and the add or requeue rests
      walk_takes(8'd85, 64'd8502);
      stepped(message(MSG_ADD, 8'd85, 64'd8503, SIDE_BUY, ORD_LIMIT, 32'd1012, 32'd2), "PWA",
              clear_latency);
      walk_takes(8'd86, 64'd8602);
      stepped(message(MSG_MODIFY, 8'd86, 64'd8605, SIDE_BUY, ORD_LIMIT, 32'd1012, 32'd4), "PWA",
              latency);

      // An add that reuses a covered bid's ID at another price. The bid
      // level's delta leaves before the sweep, as it does behind the probe.
      tok = message(MSG_ADD, 8'd87, 64'd8707, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2);
      expect_covered(tok, 64'd8707, SIDE_BUY, 32'd1000, 32'd4, g);
      expect_delta(8'd87, SIDE_BUY, 32'd1000);
      stepped(tok, "MAW", latency);

      // An add that reuses the ID of a covered ask with a live ask behind it
      // at that level. The sweep changes the level, so the held delta is
      // dropped.
      tok = message(MSG_ADD, 8'd88, 64'd8807, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2);
      expect_covered(tok, 64'd8807, SIDE_SELL, 32'd1010, 32'd4, g);
      stepped(tok, "MAW", latency);
      filters[0] = '0;

      $display("covered_head: ACK_ADD after %0d cycles with no filter, %0d with a live head, ",
               plain_latency, live_latency, "%0d with a covered head, %0d with only covered asks",
               covered_latency, clear_latency);
    end

    // More of the covered-order check ahead of the crossing walks, under a
    // participant filter on participant 2: empty buckets at the head of the
    // best level, a covered requeue head, a market order over covered asks
    // only, and storage errors in the check's reads
    if (scenario == "covered_head_chain") begin
      gen_t g;
      int   latency;
      int   injected;

      // One empty head bucket, then a live ask
      for (int k = 0; k < 4; k++)
      add_wait(8'd110, 64'(11001 + 5 * k), SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd110, 64'd11021, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      for (int k = 0; k < 4; k++) cancel_wait(8'd110, 64'(11001 + 5 * k));

      // Two empty head buckets, then a covered ask with a live one behind it
      for (int k = 0; k < 8; k++)
      add_wait(8'd111, 64'(11101 + 5 * k), SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd111, 64'd11142, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd3);
      add_wait(8'd111, 64'd11141, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      for (int k = 0; k < 8; k++) cancel_wait(8'd111, 64'(11101 + 5 * k));

      // Requeue over a covered head with a live ask behind it
      add_wait(8'd112, 64'd11202, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd3);
      add_wait(8'd112, 64'd11201, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd112, 64'd11203, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd4);

      // Market buy over covered asks only
      add_wait(8'd113, 64'd11302, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd3);
      add_wait(8'd113, 64'd11307, SIDE_SELL, ORD_LIMIT, 32'd1011, 32'd3);

      // Live heads for the storage errors
      add_wait(8'd114, 64'd11401, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd115, 64'd11501, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd116, 64'd11601, SIDE_SELL, ORD_LIMIT, 32'd1010, 32'd5);
      add_wait(8'd116, 64'd11603, SIDE_BUY, ORD_LIMIT, 32'd1000, 32'd4);

      g = generation + 1;
      filters[0] = participant_filter(16'd2, g);
      generation = g;

      stepped(message(MSG_ADD, 8'd110, 64'd11023, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2), "AW",
              latency);
      $display("covered_head_chain: ACK_ADD after %0d cycles past one empty head bucket", latency);

      walk_takes(8'd111, 64'd11142);
      stepped(message(MSG_ADD, 8'd111, 64'd11143, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2), "PAW",
              latency);
      $display(
          "covered_head_chain: ACK_ADD after %0d cycles past two empty buckets and a covered ask",
          latency);

      walk_takes(8'd112, 64'd11202);
      stepped(message(MSG_MODIFY, 8'd112, 64'd11203, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd4), "PAW",
              latency);

      walk_takes(8'd113, 64'd11302);
      walk_takes(8'd113, 64'd11307);
      stepped(message(MSG_ADD, 8'd113, 64'd11303, SIDE_BUY, ORD_MARKET, 32'd0, 32'd2), "PWA",
              latency);

      // Error in the bucket read and in the level read of the check. The add
      // ends with a terminal FAULT and gives back its order-ID entry, and the
      // requeue leaves its order where it was.
      plan_fault(8'd114, FAULT_BUCKET, 1'b0);
      fault_reads = 1'b1;
      fault_writes = 1'b0;
      injected = faults_injected;
      stepped(message(MSG_ADD, 8'd114, 64'd11403, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2), "",
              latency);
      if (faults_injected != injected + 1 || !msg_fault_seen[114]) begin
        $display("ERROR instrument 114: the bucket error of the check gave no FAULT record");
        errors++;
      end

      // The probe's best read and own-level lookup come first
      plan_fault(8'd115, FAULT_LEVEL, 1'b0, 3);
      fault_reads = 1'b1;
      fault_writes = 1'b0;
      injected = faults_injected;
      stepped(message(MSG_ADD, 8'd115, 64'd11503, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd2), "",
              latency);
      if (faults_injected != injected + 1 || !msg_fault_seen[115]) begin
        $display("ERROR instrument 115: the level error of the check gave no FAULT record");
        errors++;
      end

      // The target read comes first
      plan_fault(8'd116, FAULT_BUCKET, 1'b0, 2);
      fault_reads = 1'b1;
      fault_writes = 1'b0;
      injected = faults_injected;
      stepped(message(MSG_MODIFY, 8'd116, 64'd11603, SIDE_BUY, ORD_LIMIT, 32'd1010, 32'd4), "",
              latency);
      if (faults_injected != injected + 1 || !msg_fault_seen[116]) begin
        $display("ERROR instrument 116: the bucket error of the requeue's check gave no FAULT");
        errors++;
      end
      fault_armed = 1'b0;
      filters[0]  = '0;
    end

    // Capacity: no level record, no bucket, and a remainder that cannot rest
    add_wait(8'd9, 64'd903, SIDE_SELL, ORD_LIMIT, 32'd105, 32'd2);
    add_wait(8'd9, 64'd905, SIDE_SELL, ORD_LIMIT, 32'd107, 32'd9);
    begin
      int saved_levels[$];
      int saved_buckets[$];
      record_t r;
      qty_t left;
      recycle = 1'b0;
      saved_levels = level_free;
      level_free.delete();
      reject_wait(message(MSG_ADD, 8'd9, 64'd901, SIDE_BUY, ORD_LIMIT, 32'd100, 32'd1),
                  RJ_LEVEL_FULL);
      level_free = saved_levels;
      saved_buckets = bucket_free;
      bucket_free.delete();
      reject_wait(message(MSG_ADD, 8'd9, 64'd902, SIDE_BUY, ORD_LIMIT, 32'd101, 32'd1),
                  RJ_BUCKET_FULL);
      tok = message(MSG_ADD, 8'd9, 64'd904, SIDE_BUY, ORD_LIMIT, 32'd106, 32'd5);
      r = ref_record(REC_ACK_ADD, tok, SIDE_BUY, 1'b0);
      r.detail = ORD_LIMIT;
      expected_rec[9].push_back(r);
      left = ref_sweep(tok, SIDE_BUY, 32'd5, 1'b0);
      expected_rec[9].push_back(ref_expire(tok, SIDE_BUY, left, RJ_BUCKET_FULL));
      issue(tok, 1'b0);
      drain();
      reject_wait(message(MSG_MODIFY, 8'd9, 64'd905, SIDE_BUY, ORD_LIMIT, 32'd108, 32'd9),
                  RJ_BUCKET_FULL);
      bucket_free = saved_buckets;
      recycle = 1'b1;
    end

    // Random traffic across instruments with backpressure everywhere
    ready_percent = 70;
    if (reset_midphase) begin
      for (int round = 0; round < RESET_ROUNDS; round++) reset_round();
    end
    if (fault_midphase) begin
      fault_any_instrument = 1'b1;
      fault_armed = 1'b1;
    end
    for (int n = 0; n < RANDOM_MESSAGES; n++) random_message();
    fault_armed = 1'b0;
    drain();
    repeat (50) @(posedge clk);
    check_storage();

    $display("records by type %p, rejects by code %p, %0d deltas, %0d resting at the end",
             type_count, code_count, delta_count, oid_map.num());
    if (reset_midphase) begin
      $display("%0d resets cut %0d messages in flight", RESET_ROUNDS, reset_cut_messages);
      if (reset_cut_messages == 0) begin
        $display("ERROR no reset met a message in flight");
        errors++;
      end
    end
    if (fault_held_delta || fault_midphase || fault_rest_alloc || free_cases) begin
      $display("%0d storage errors injected in %0d messages, %0d FAULT records", faults_injected,
               fault_messages, type_count[REC_FAULT]);
      if (faults_injected == 0) begin
        $display("ERROR no storage error was injected");
        errors++;
      end
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
