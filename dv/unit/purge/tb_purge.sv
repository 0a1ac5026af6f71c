// Purge unit testbench with behavioural level, bucket and order-ID servers
module tb_purge;
  import ldw_pkg::*;

  localparam int TB_INSTR_COUNT = 4;
  localparam int TB_LEVEL_COUNT = 16;
  localparam int TB_BUCKET_COUNT = 64;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LEVEL_LATENCY = 5;
  localparam int BUCKET_LATENCY = 2;
  localparam int OID_LATENCY = 2;
  localparam int LEVELS_USED = 11;
  localparam epoch_t FIRST_EPOCH = 8'd250;

  typedef struct {
    order_id_t  id;
    slot_attr_t attr;
    qty_t       quantity;
    bucket_t    bucket;
    slot_t      slot;
  } order_t;

  typedef struct {
    longint     due;
    level_rsp_t rsp;
  } level_pending_t;

  typedef struct {
    longint      due;
    bucket_rsp_t rsp;
  } bucket_pending_t;

  typedef struct {
    longint   due;
    oid_rsp_t rsp;
  } oid_pending_t;

  logic                           clk;
  logic                           rst_n;
  longint                         cycle;
  int                             errors;
  string                          test_name;
  string                          scenario;
  int                             seed;
  bit                             trace;

  filter_t                        filters           [FILTER_COUNT];
  logic    [RECORDS_PER_BEAT-1:0] seen_valid;
  gen_t    [RECORDS_PER_BEAT-1:0] seen_generation;
  logic    [          BUCKET_W:0] free_count;
  logic                           inject_valid;
  epoch_t                         active_epoch;
  gen_t                           inject_generation;
  bit                             force_low;

  ldw_hazard_if hazard ();
  ldw_level_if lvl_bus ();
  ldw_bucket_if bkt_bus ();
  ldw_oid_if oid_bus ();
  ldw_oid_del_if del_bus ();
  ldw_rec_if rec_bus ();
  ldw_dlt_if dlt_bus ();
  ldw_sweep_if oid_sweep ();
  ldw_sweep_if level_sweep ();

  logic [TB_INSTR_COUNT-1:0] fault_halt_mask;
  logic                      recovery_open;

  ldw_purge #(
      .INSTR_COUNT (TB_INSTR_COUNT),
      .LEVEL_COUNT (TB_LEVEL_COUNT),
      .BUCKET_COUNT(TB_BUCKET_COUNT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .hazard           (hazard.purge),
      .filters          (filters),
      .lvl              (lvl_bus.client),
      .bkt              (bkt_bus.client),
      .oid              (oid_bus.client),
      .del              (del_bus.client),
      .rec              (rec_bus.producer),
      .dlt              (dlt_bus.producer),
      .fault_halt_mask  (fault_halt_mask),
      .recovery_open    (recovery_open),
      .oid_sweep        (oid_sweep.client),
      .level_sweep      (level_sweep.client),
      .seen_valid       (seen_valid),
      .seen_generation  (seen_generation),
      .busy             (busy),
      .free_count       (free_count),
      .active_epoch     (active_epoch),
      .upd_bucket_valid (hole_valid),
      .upd_bucket_req   (hole_req),
      .walk_bucket_valid('0),
      .walk_bucket_req  ('0),
      .lost_valid       (lost_valid),
      .lost_buckets     (lost_buckets),
      .lost_orders      (lost_orders)
  );

  // Loss counts of the passes
  logic                        lost_valid;
  logic    [CHAIN_COUNT_W-1:0] lost_buckets;
  logic    [LEVEL_COUNT_W-1:0] lost_orders;
  longint                      seen_lost_buckets;
  longint                      seen_lost_orders;
  longint                      checked_lost_buckets;
  longint                      checked_lost_orders;
  bucket_t                     kept_bucket;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_lost_buckets <= 0;
      seen_lost_orders  <= 0;
    end else if (lost_valid) begin
      seen_lost_buckets <= seen_lost_buckets + longint'(lost_buckets);
      seen_lost_orders  <= seen_lost_orders + longint'(lost_orders);
    end
  end

  // Cancels elsewhere, seen as bucket writes that clear a slot
  logic hole_valid;
  bucket_req_t hole_req;

  task automatic cancel_seen(instr_t instrument);
    @(negedge clk);
    hole_req = '0;
    hole_req.op = BKT_WRITE;
    hole_req.instrument = instrument;
    hole_req.enable.status = 4'b0010;
    hole_valid = 1'b1;
    @(negedge clk);
    hole_valid = 1'b0;
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, message);
  endfunction

  // Book storage behind the servers
  level_rec_t   level_mem  [ TB_LEVEL_COUNT];
  bucket_word_t bucket_mem [TB_BUCKET_COUNT];
  bit           bucket_free[TB_BUCKET_COUNT];
  handle_t      oid_table  [logic             [INSTR_W+ORDER_ID_W-1:0]];

  function automatic logic [INSTR_W+ORDER_ID_W-1:0] oid_key(instr_t instrument, order_id_t id);
    return {instrument, id};
  endfunction

  always @(posedge clk) begin
    int count;
    count = 0;
    for (int b = 0; b < TB_BUCKET_COUNT; b++) count += int'(bucket_free[b]);
    free_count <= force_low ? '0 : (BUCKET_W + 1)'(count);
  end

  // Stall draws
  bit level_stall;
  bit bucket_stall;
  bit oid_stall;
  bit rec_stall;
  bit dlt_stall;
  bit del_stall;

  always @(posedge clk) begin
    level_stall  <= $urandom_range(0, 99) < 25;
    bucket_stall <= $urandom_range(0, 99) < 20;
    oid_stall    <= $urandom_range(0, 99) < 30;
    rec_stall    <= $urandom_range(0, 99) < 30;
    dlt_stall    <= $urandom_range(0, 99) < 30;
    del_stall    <= $urandom_range(0, 99) < 30;
  end

  // Hazard grants from dispatch
  bit     held;
  instr_t held_instrument;
  bit     grant_pending;
  int     grant_wait;
  int     grants;

  always @(posedge clk) begin
    if (!rst_n) begin
      hazard.grant <= 1'b0;
      held = 0;
      grant_pending = 0;
    end else begin
      hazard.grant <= 1'b0;
      if (hazard.release_valid) begin
        if (!held) fail("release without a grant");
        if (purge_cleared && !dut.may_merge[held_instrument]) begin
          fail($sformatf(
               "instrument %0d released with a cleared slot and no hole mark", held_instrument));
        end
        purge_cleared = 0;
        answer_past_write = 0;
        held = 0;
      end
      if (hazard.grant_req && !held && !grant_pending && !hazard.grant) begin
        grant_pending = 1;
        grant_wait = $urandom_range(0, 6);
      end
      if (grant_pending) begin
        if (grant_wait == 0) begin
          hazard.grant <= 1'b1;
          held = 1;
          held_instrument = hazard.grant_instrument;
          grant_pending = 0;
          grants++;
        end else begin
          grant_wait--;
        end
      end
    end
  end

  // Level server. One delete of fault_level can be answered LVL_FAULT, and
  // then the server carries none of it out. A level can have its body or
  // its identity lost, and reads of it then answer LVL_FAULT.
  level_pending_t level_queue     [             $];
  bit             delete_queue    [             $];
  int             fault_level;
  bit             fault_armed;
  int             fault_extra;
  int             deletes_faulted;
  bit             body_bad        [TB_LEVEL_COUNT];
  bit             ident_bad       [TB_LEVEL_COUNT];
  bit             ident_marked    [TB_LEVEL_COUNT];

  // Held levels: in the book with orders, or out of it with the record kept
  bit             hold_live       [TB_LEVEL_COUNT];
  bit             hold_out        [TB_LEVEL_COUNT];
  int             held_writes;
  int             held_deletes;
  int             releases;
  int             marks_counted;
  int             marks_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_queue.delete();
      delete_queue.delete();
      lvl_bus.req_ready <= 1'b0;
      lvl_bus.rsp_valid <= 1'b0;
    end else begin
      if (lvl_bus.rsp_valid && lvl_bus.rsp_ready) begin
        void'(level_queue.pop_front());
        if (delete_queue.pop_front() && write_waiting) begin
          if (lvl_bus.rsp.status == LVL_OK) begin
            deletes_past_write++;
            answer_past_write = 1;
          end else begin
            refusals_past_write++;
          end
        end
      end
      if (lvl_bus.req_valid && lvl_bus.req_ready) begin
        level_req_t req;
        level_rsp_t rsp;
        req = lvl_bus.req;
        rsp = '0;
        rsp.level = req.level;
        rsp.status = LVL_OK;
        if (int'(req.level) >= TB_LEVEL_COUNT) fail("level index out of range");
        if (level_sweep.active) fail("level request during the level sweep");
        if (req.op != LVL_READ && bkt_bus.req_valid) level_ops_past_request++;
        delete_queue.push_back(req.op == LVL_DELETE);
        if (trace && req.op != LVL_READ) begin
          $display("%0d level op %0d level %0d head %0d tail %0d buckets %0d orders %0d", cycle,
                   req.op, req.level, req.record.head, req.record.tail, req.record.bucket_count,
                   req.record.order_count);
        end
        unique case (req.op)
          LVL_READ: begin
            if (ident_bad[req.level] && level_mem[req.level].valid) begin
              rsp.status = LVL_FAULT;
            end else if (body_bad[req.level] && level_mem[req.level].valid) begin
              rsp.status = LVL_FAULT;
              rsp.record.valid = 1'b1;
              rsp.record.instrument = level_mem[req.level].instrument;
              rsp.record.side = level_mem[req.level].side;
              rsp.record.price = level_mem[req.level].price;
              rsp.record.order_count = level_mem[req.level].order_count;
              rsp.record.bucket_count = level_mem[req.level].bucket_count;
            end else if (body_bad[req.level] && hold_out[req.level]) begin
              rsp.status = LVL_FAULT;
              rsp.record = level_mem[req.level];
              rsp.held   = 1'b1;
            end else begin
              rsp.record = level_mem[req.level];
              rsp.held   = hold_live[req.level] || hold_out[req.level];
            end
          end
          LVL_RELEASE: begin
            releases++;
            if (!recovery_open) fail("release outside a recovery");
            if (!hold_out[req.level]) fail($sformatf("release of level %0d, not held", req.level));
            hold_out[req.level]  = 0;
            level_mem[req.level] = '0;
          end
          LVL_HOLD: begin
            marks_sent++;
            if (!recovery_open) fail("lost mark outside a recovery");
            if (req.record.valid) fail("hold of a level with a known identity");
            if (!ident_bad[req.level]) fail($sformatf("lost mark of sound level %0d", req.level));
            if (ident_bad[req.level] && !ident_marked[req.level]) begin
              ident_marked[req.level] = 1;
              marks_counted++;
            end
          end
          LVL_WRITE: begin
            if (!held || req.instrument != held_instrument) fail("level write outside the hazard");
            if (body_bad[req.level] || ident_bad[req.level]) begin
              fail($sformatf("write of damaged level %0d", req.level));
            end
            if (!req.record.valid || !level_mem[req.level].valid) fail("bad level write");
            level_mem[req.level] = req.record;
            if (req.hold && !hold_live[req.level]) held_writes++;
            if (hold_live[req.level] && !req.hold)
              fail($sformatf("hold of level %0d dropped", req.level));
            hold_live[req.level] = req.hold;
          end
          LVL_DELETE: begin
            if (!held || req.instrument != held_instrument) fail("level delete outside the hazard");
            if (!level_mem[req.level].valid
                || level_mem[req.level].instrument != req.record.instrument
                || level_mem[req.level].side != req.record.side
                || level_mem[req.level].price != req.record.price) begin
              fail("level delete of a different level");
            end
            if (ident_bad[req.level]) fail($sformatf("delete of lost level %0d", req.level));
            if (fault_armed && int'(req.level) == fault_level) begin
              rsp.status  = LVL_FAULT;
              fault_armed = fault_extra > 0;
              fault_extra--;
              deletes_faulted++;
            end else if (req.hold) begin
              held_deletes++;
              hold_live[req.level] = 0;
              hold_out[req.level] = 1;
              level_mem[req.level].valid = 1'b0;
              level_mem[req.level].head = '0;
              level_mem[req.level].tail = '0;
              level_mem[req.level].tail_free = '0;
              level_mem[req.level].bucket_count = '0;
              level_mem[req.level].order_count = '0;
              level_mem[req.level].total_quantity = '0;
            end else begin
              if (hold_live[req.level] && !recovery_open)
                fail("held level freed outside a recovery");
              hold_live[req.level] = 0;
              level_mem[req.level].valid = 1'b0;
            end
          end
          default: fail($sformatf("unexpected level op %0d", req.op));
        endcase
        level_queue.push_back('{due: cycle + LEVEL_LATENCY, rsp: rsp});
      end
      lvl_bus.req_ready <= !level_stall;
      lvl_bus.rsp_valid <= level_queue.size() > 0 && level_queue[0].due <= cycle + 1;
      lvl_bus.rsp <= level_queue.size() > 0 ? level_queue[0].rsp : '0;
    end
  end

  // Sweep servers. Each is done a set number of cycles after its request
  // rises and lowers done a set number of cycles after the request falls.
  // The order-ID sweep removes every entry of a masked instrument.
  int                          oid_sweep_cycles;
  int                          level_sweep_cycles;
  int                          release_cycles;
  int                          oid_sweep_count;
  int                          level_sweep_count;
  int                          oid_release_count;
  int                          level_release_count;
  longint                      released_at;
  logic   [TB_INSTR_COUNT-1:0] sweep_masks         [$];
  longint                      sweep_start         [$];
  longint                      oid_sweep_end       [$];
  longint                      level_sweep_end     [$];
  longint                      cleanup_end         [$];
  bit                          sweeps_overlap;

  function automatic logic [TB_INSTR_COUNT-1:0] sweep_mask_of(logic [(1 << INSTR_W)-1:0] mask);
    if ((mask >> TB_INSTR_COUNT) != '0) fail("sweep mask names an instrument out of range");
    return mask[TB_INSTR_COUNT-1:0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      oid_sweep.done   <= 1'b0;
      level_sweep.done <= 1'b0;
      oid_sweep_count = 0;
      level_sweep_count = 0;
      oid_release_count = 0;
      level_release_count = 0;
    end else begin
      if (oid_sweep.active && level_sweep.active && oid_sweep_count == 0
          && level_sweep_count == 0) begin
        if (sweep_start.size() != cleanup_end.size()) sweeps_overlap = 1;
        sweep_masks.push_back(sweep_mask_of(oid_sweep.mask));
        sweep_start.push_back(cycle);
        sweep_started(sweep_mask_of(oid_sweep.mask));
      end
      if (oid_sweep.active && !oid_sweep.done) begin
        oid_sweep_count++;
        if (oid_sweep.mask != level_sweep.mask) fail("sweep masks differ");
        if (oid_sweep_count >= oid_sweep_cycles) begin
          logic [TB_INSTR_COUNT-1:0] mask;
          mask = sweep_mask_of(oid_sweep.mask);
          foreach (oid_table[key]) begin
            if (mask[key[INSTR_W+ORDER_ID_W-1:ORDER_ID_W]]) oid_table.delete(key);
          end
          oid_sweep.done <= 1'b1;
          oid_sweep_end.push_back(cycle);
        end
      end
      if (level_sweep.active && !level_sweep.done) begin
        level_sweep_count++;
        if (level_sweep_count >= level_sweep_cycles) begin
          level_sweep.done <= 1'b1;
          level_sweep_end.push_back(cycle);
        end
      end
      if (!oid_sweep.active && oid_sweep.done) begin
        oid_release_count++;
        if (oid_release_count >= release_cycles) begin
          oid_sweep.done <= 1'b0;
          oid_sweep_count   = 0;
          oid_release_count = 0;
        end
      end
      if (!level_sweep.active && level_sweep.done) begin
        level_release_count++;
        if (level_release_count >= release_cycles) begin
          level_sweep.done <= 1'b0;
          level_sweep_count   = 0;
          level_release_count = 0;
        end
      end
      if (!oid_sweep.done && !level_sweep.done && !oid_sweep.active && !level_sweep.active
          && cleanup_end.size() < sweep_start.size()) begin
        cleanup_end.push_back(cycle);
      end
    end
  end

  // Uncorrectable words on one bucket, until written or freed. A damaged
  // attribute word reads back as a decoy that the open filter would cover,
  // and a damaged link as a pointer into another level with a reversed
  // time order.
  bit                               bad_valid;
  bucket_t                          bad_bucket;
  logic            [SLOT_COUNT-1:0] bad_slots;
  logic            [SLOT_COUNT-1:0] bad_attr;
  part_t                            decoy_participant;
  bit                               bad_link;
  int                               bad_level;
  bucket_t                          first_head;
  int                               three_level;
  bit                               force_three;
  bit                               force_two;
  int                               empty_level;

  // Bucket server, one purge access in four cycles
  bucket_pending_t                  bucket_queue           [$];
  int                               bucket_gap;
  int                               merges;

  // With +hold the port stays busy for 0 to 40 cycles after every accept, so
  // a request waits in the purge's output register while the worker moves on.
  // The pattern takes no random draw, to keep the books of the other tests.
  bit                               hold_mode;
  int                               hold_left;
  int                               hold_step;
  int                               hold_longest;
  int                               hold_wait;

  // What passed a purge bucket request waiting at the port
  logic                             write_waiting;
  int                               level_ops_past_request;
  int                               deletes_past_write;
  int                               refusals_past_write;
  int                               frees_past_write;
  bit                               answer_past_write;

  // Slot clears by the purge during the present hold
  bit                               purge_cleared;

  assign write_waiting = bkt_bus.req_valid && bkt_bus.req.op == BKT_WRITE;

  task automatic free_chain(bucket_t head, bucket_t tail, int count);
    bucket_t b;
    b = head;
    for (int i = 0; i < count; i++) begin
      if (bucket_free[b]) fail($sformatf("bucket %0d freed twice", b));
      bucket_free[b] = 1;
      if (bad_valid && b == bad_bucket) begin
        bad_slots = '0;
        bad_attr  = '0;
        bad_link  = 0;
      end
      if (i == count - 1) begin
        if (b != tail) fail($sformatf("chain free ends at %0d, not at tail %0d", b, tail));
      end else begin
        b = bucket_mem[b].link.next;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      bucket_queue.delete();
      bkt_bus.req_ready <= 1'b0;
      bkt_bus.rsp_valid <= 1'b0;
      bucket_gap = 0;
      hold_left = 0;
      hold_wait = 0;
      answer_past_write = 0;
      purge_cleared = 0;
    end else begin
      if (bkt_bus.rsp_valid && bkt_bus.rsp_ready) void'(bucket_queue.pop_front());
      bucket_gap++;
      if (hold_left > 0) hold_left--;
      if (bkt_bus.req_valid && !bkt_bus.req_ready) begin
        hold_wait++;
        if (hold_wait > hold_longest) hold_longest = hold_wait;
      end else begin
        hold_wait = 0;
      end
      if (bkt_bus.req_valid && bkt_bus.req_ready) begin
        bucket_req_t req;
        bucket_rsp_t rsp;
        req = bkt_bus.req;
        rsp = '0;
        rsp.status = BKT_OK;
        rsp.bucket = req.bucket;
        bucket_gap = 0;
        if (hold_mode) begin
          hold_step++;
          hold_left = (hold_step * 7) % 41;
        end
        if (req.op == BKT_FREE_CHAIN && answer_past_write) begin
          frees_past_write++;
          answer_past_write = 0;
        end
        if (req.op == BKT_WRITE && ldw_purge_pkg::clears_status(req.enable, req.word)) begin
          purge_cleared = 1;
        end
        if (trace) begin
          $display("%0d bucket op %0d bucket %0d enable %b link %0d/%0d tail %0d count %0d", cycle,
                   req.op, req.bucket, req.enable, req.word.link.has_next, req.word.link.next,
                   req.tail, req.count);
        end
        if (!held || req.instrument != held_instrument) fail("bucket access outside the hazard");
        unique case (req.op)
          BKT_READ: begin
            if (bucket_free[req.bucket]) fail($sformatf("read of free bucket %0d", req.bucket));
            rsp.word = bucket_mem[req.bucket];
            if (bad_valid && req.bucket == bad_bucket) begin
              rsp.uncorrectable.status = bad_slots;
              rsp.uncorrectable.attr   = bad_attr;
              rsp.uncorrectable.link   = bad_link;
              for (int s = 0; s < SLOT_COUNT; s++) begin
                if (bad_attr[s]) begin
                  rsp.word.attr[s].participant = decoy_participant;
                  rsp.word.attr[s].stamp = '0;
                end
              end
              if (bad_link) begin
                rsp.word.link.has_next = 1'b1;
                rsp.word.link.next = first_head;
                rsp.word.link.level = '1;
                for (int p = 0; p < SLOT_COUNT; p++) begin
                  rsp.word.link.order[p] = slot_t'(SLOT_COUNT - 1 - p);
                end
              end
            end
          end
          BKT_WRITE: begin
            if (bucket_free[req.bucket]) fail($sformatf("write of free bucket %0d", req.bucket));
            if (req.enable.link) bucket_mem[req.bucket].link = req.word.link;
            if (req.enable.attr != '0) merges++;
            for (int s = 0; s < SLOT_COUNT; s++) begin
              if (req.enable.attr[s]) bucket_mem[req.bucket].attr[s] = req.word.attr[s];
              if (req.enable.status[s]) bucket_mem[req.bucket].status[s] = req.word.status[s];
            end
            if (bad_valid && req.bucket == bad_bucket) begin
              bad_slots &= ~req.enable.status;
              bad_attr &= ~(req.enable.status | req.enable.attr);
              if (req.enable.link) bad_link = 0;
            end
          end
          BKT_FREE_CHAIN: free_chain(req.bucket, req.tail, int'(req.count));
          default: fail($sformatf("unexpected bucket op %0d", req.op));
        endcase
        bucket_queue.push_back('{due: cycle + BUCKET_LATENCY, rsp: rsp});
      end
      bkt_bus.req_ready <= !bucket_stall && bucket_gap >= PURGE_PORT_WINDOW - 1
          && !(bkt_bus.req_valid && bkt_bus.req_ready) && hold_left == 0;
      bkt_bus.rsp_valid <= bucket_queue.size() > 0 && bucket_queue[0].due <= cycle + 1;
      bkt_bus.rsp <= bucket_queue.size() > 0 ? bucket_queue[0].rsp : '0;
    end
  end

  // Commits. The active epoch starts near its wrap and steps at the first
  // bucket read of every hazard hold, so a delta that took its epoch when the
  // level was picked is caught. No random draw is taken, to keep the books
  // of the other tests as they were.
  bit epoch_stepped;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_epoch  <= FIRST_EPOCH;
      epoch_stepped <= 0;
    end else if (hazard.release_valid) begin
      epoch_stepped <= 0;
    end else if (bkt_bus.req_valid && bkt_bus.req_ready && bkt_bus.req.op == BKT_READ
                 && !epoch_stepped) begin
      active_epoch  <= active_epoch + 1'b1;
      epoch_stepped <= 1;
    end
  end

  // Order-ID server: handle moves and queued deletes. A delete from a damaged
  // slot may name an order that is not there, which the server ignores.
  oid_pending_t                  oid_queue       [$];
  int                            handle_moves;
  int                            damaged_deletes;
  logic         [SLOT_COUNT-1:0] bad_damaged;

  always @(posedge clk) begin
    if (!rst_n) begin
      oid_queue.delete();
      oid_bus.req_ready <= 1'b0;
      oid_bus.rsp_valid <= 1'b0;
      del_bus.ready <= 1'b0;
    end else begin
      if (oid_bus.rsp_valid && oid_bus.rsp_ready) void'(oid_queue.pop_front());
      if (oid_bus.req_valid && oid_bus.req_ready) begin
        oid_req_t req;
        oid_rsp_t rsp;
        req = oid_bus.req;
        rsp = '0;
        if (!held || req.instrument != held_instrument) fail("order-ID move outside the hazard");
        if (req.op != OID_SET_HANDLE) fail("unexpected order-ID op");
        if (oid_table.exists(oid_key(req.instrument, req.order_id))) begin
          oid_table[oid_key(req.instrument, req.order_id)] = req.handle;
          rsp.status = OID_OK;
          handle_moves++;
        end else begin
          fail($sformatf("handle move of unknown order %0d", req.order_id));
          rsp.status = OID_NOT_FOUND;
        end
        oid_queue.push_back('{due: cycle + OID_LATENCY, rsp: rsp});
      end
      if (del_bus.valid && del_bus.ready) begin
        for (int s = 0; s < SLOT_COUNT; s++) begin
          oid_delete_t entry;
          entry = del_bus.row[s];
          if (entry.valid && bad_valid && entry.handle.bucket == bad_bucket
              && bad_damaged[entry.handle.slot] && !oid_table.exists(
                  oid_key(entry.instrument, entry.order_id)
              )) begin
            damaged_deletes++;
          end else if (entry.valid) begin
            if (!oid_table.exists(
                    oid_key(entry.instrument, entry.order_id)
                ) || oid_table[oid_key(
                    entry.instrument, entry.order_id
                )] != entry.handle) begin
              fail($sformatf("delete of order %0d does not match", entry.order_id));
            end else begin
              oid_table.delete(oid_key(entry.instrument, entry.order_id));
            end
          end
        end
      end
      oid_bus.req_ready <= !oid_stall;
      del_bus.ready <= !del_stall;
      oid_bus.rsp_valid <= oid_queue.size() > 0 && oid_queue[0].due <= cycle + 1;
      oid_bus.rsp <= oid_queue.size() > 0 ? oid_queue[0].rsp : '0;
    end
  end

  // Report and delta sinks
  record_t got_records    [    $];
  longint  done_cycle     [gen_t];
  delta_t  got_deltas     [    $];
  epoch_t  active_at_delta[    $];
  bit      rec_hold;

  assign rec_bus.ready = !rec_stall && !rec_hold;
  assign dlt_bus.ready = !dlt_stall;

  always_comb begin
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      seen_valid[r] = rec_bus.valid && rec_bus.ready && r < int'(rec_bus.beat.count)
          && rec_bus.beat.records[r].rec_type == REC_MASS_CANCEL;
      seen_generation[r] = gen_t'(rec_bus.beat.records[r].other);
    end
    if (inject_valid) begin
      seen_valid[0] = 1'b1;
      seen_generation[0] = inject_generation;
    end
    if (inject_pair) begin
      seen_valid[1] = 1'b1;
      seen_generation[1] = inject_generation;
    end
  end

  // Update contexts in use, and the MASS_CANCEL records that a message in
  // flight at the retire hands to the report after it
  logic   [TAG_COUNT-1:0] busy;
  logic                   inject_pair;
  int                     swept_orders;
  longint                 retired_at;
  longint                 injected_at;
  longint                 swept_idle_at;
  longint                 reused_idle_at;

  localparam int SWEEP_TAG = 2;
  localparam int REUSED_TAG = 5;
  localparam int LATER_TAG = 6;

  // A younger message has emptied and deleted a level before the scan gets
  // there, so the scan finds its record free. Its orders leave the book now.
  task automatic sweep_level(int l);
    bucket_t b;
    b = level_mem[l].head;
    for (int c = 0; c < int'(level_mem[l].bucket_count); c++) begin
      bucket_free[b] = 1;
      b = bucket_mem[b].link.next;
    end
    foreach (start_orders[l][i]) begin
      oid_table.delete(oid_key(level_mem[l].instrument, start_orders[l][i].id));
    end
    swept_orders = start_orders[l].size();
    start_orders[l].delete();
    level_mem[l] = '0;
  endtask

  // The sweeping message stays busy past the retire and sends its records
  // in pairs 30 cycles later. Another tag goes idle for one cycle after the
  // retire and is used again, and a third is loaded after the retire. Both
  // stay busy until MASS_DONE, which must not wait for them.
  task automatic late_records(gen_t generation);
    do @(negedge clk); while (dut.retire == '0);
    retired_at = cycle;
    repeat (10) @(negedge clk);
    busy[REUSED_TAG] = 1'b0;
    @(negedge clk);
    busy[REUSED_TAG] = 1'b1;
    busy[LATER_TAG]  = 1'b1;
    repeat (30) @(negedge clk);
    for (int n = 0; n < swept_orders; n += 2) begin
      inject_generation = generation;
      inject_valid = 1'b1;
      inject_pair = n + 1 < swept_orders;
      @(negedge clk);
      inject_valid = 1'b0;
      inject_pair  = 1'b0;
      @(negedge clk);
    end
    injected_at = cycle;
    injected[generation] = swept_orders;
    repeat (6) @(negedge clk);
    busy[SWEEP_TAG] = 1'b0;
    swept_idle_at   = cycle;
    for (int c = 0; c < 5000 && !done_cycle.exists(generation); c++) @(negedge clk);
    busy[REUSED_TAG] = 1'b0;
    busy[LATER_TAG]  = 1'b0;
    reused_idle_at   = cycle;
  endtask

  always @(posedge clk) begin
    if (rst_n && rec_bus.valid && rec_bus.ready) begin
      if (rec_bus.beat.count == 2'd0 || rec_bus.beat.count > 2'd2) fail("bad record count");
      for (int r = 0; r < int'(rec_bus.beat.count); r++) begin
        got_records.push_back(rec_bus.beat.records[r]);
        if (rec_bus.beat.records[r].rec_type == REC_MASS_DONE) begin
          done_cycle[gen_t'(rec_bus.beat.records[r].other)] = cycle;
        end
      end
    end
    if (rst_n && dlt_bus.valid && dlt_bus.ready) begin
      if (!held || dlt_bus.delta.instrument != held_instrument) fail("delta outside the hazard");
      got_deltas.push_back(dlt_bus.delta);
      active_at_delta.push_back(active_epoch);
    end
  end

  // Report beats against the beat first offered, until taken
  bit        beat_waiting;
  rec_beat_t waiting_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_waiting <= 0;
    end else begin
      if (beat_waiting && (!rec_bus.valid || rec_bus.beat != waiting_beat)) begin
        fail($sformatf(
             "record beat changed while it waited: offered %h, now %h", waiting_beat, rec_bus.beat
             ));
      end
      if (rec_bus.valid && !rec_bus.ready) begin
        if (!beat_waiting) waiting_beat <= rec_bus.beat;
        beat_waiting <= 1;
      end else begin
        beat_waiting <= 0;
      end
    end
  end

  // Beat held while a filter slot turns over. Filter slot 0 has a filter
  // that covers nothing, and slot 1 a filter that covers one order, placed
  // outside slot 0 of its bucket so that the unused record of its beat falls
  // on an uncovered slot. The first filter runs its pass and closes, then the
  // second joins and its one-record beat is held at the report port while a
  // new filter opens in the freed slot.
  localparam part_t LONE_PARTICIPANT = 7;
  localparam part_t NO_PARTICIPANT = 9;

  task automatic beat_hold_setup();
    int level;
    int index;
    level = -1;
    index = -1;
    for (int l = 0; l < TB_LEVEL_COUNT && level < 0; l++) begin
      foreach (start_orders[l][i]) begin
        if (level < 0 && start_orders[l][i].slot != '0) begin
          level = l;
          index = i;
        end
      end
    end
    need_level(level, "an order outside slot 0");
    start_orders[level][index].attr.participant = LONE_PARTICIPANT;
    start_orders[level][index].attr.stamp = gen_t'(1);
    bucket_mem[start_orders[level][index].bucket].attr[start_orders[level][index].slot] =
        start_orders[level][index].attr;
    open_filter(MC_PARTICIPANT, 16'(NO_PARTICIPANT), '0, 32'd10);
    open_filter(MC_PARTICIPANT, 16'(LONE_PARTICIPANT), '0, 32'd12);
  endtask

  task automatic beat_hold_run();
    int waited;
    hazard.oldest_generation = 32'd10;
    for (waited = 0; waited < 100000 && !done_cycle.exists(32'd10); waited++) @(negedge clk);
    if (!done_cycle.exists(32'd10)) fail("first filter did not close");
    rec_hold = 1;
    hazard.oldest_valid = 1'b0;
    for (waited = 0; waited < 100000; waited++) begin
      @(negedge clk);
      if (rec_bus.valid && rec_bus.beat.records[0].rec_type == REC_MASS_CANCEL) break;
    end
    if (!rec_bus.valid || rec_bus.beat.count != 2'd1) fail("no one-record beat to hold");
    open_filter(MC_PARTICIPANT, 16'(NO_PARTICIPANT), '0, 32'd20);
    if (!filters[0].valid || filters[0].generation != 32'd20) fail("freed filter slot not reused");
    repeat (20) @(negedge clk);
    if (!rec_bus.valid) fail("held beat left the port");
    rec_hold = 0;
  endtask

  // Reference book
  level_rec_t                      start_level       [TB_LEVEL_COUNT];
  order_t                          start_orders      [TB_LEVEL_COUNT] [$];
  order_t                          left_orders       [TB_LEVEL_COUNT] [$];
  record_t                         want_records      [    order_id_t];
  order_id_t                       want_order        [TB_LEVEL_COUNT] [$];
  order_id_t                       dropped           [             $];
  order_id_t                       unknown_owner     [             $];
  bucket_t                         cut_buckets       [             $];
  bucket_t                         earlier_cut       [             $];
  longint                          want_lost_orders;
  longint                          want_lost_buckets;
  filter_t                         opened            [             $];
  int                              injected          [         gen_t];

  // Instruments of each opened filter's recovery, from the fault-halt bits
  // when it opened
  logic       [TB_INSTR_COUNT-1:0] opened_mask       [             $];
  longint                          opened_at         [             $];

  function automatic logic takes(int f, instr_t instrument);
    unique case (opened[f].scope)
      MC_INSTRUMENT: return instrument == opened[f].instrument;
      MC_FAULTED: return opened_mask[f][instrument];
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic in_scope(int f, slot_attr_t attr, instr_t instrument);
    unique case (opened[f].scope)
      MC_PARTICIPANT: return attr.participant == opened[f].value;
      MC_FIRM: return attr.firm == opened[f].value;
      MC_STP_KEY: return attr.stp_key == opened[f].value;
      default: return takes(f, instrument);
    endcase
  endfunction

  // Whether a recovery filter covers the owner of a level, and whether any
  // recovery is open at all
  function automatic bit recovered(instr_t instrument);
    foreach (opened[f]) if (opened[f].recovery && takes(f, instrument)) return 1;
    return 0;
  endfunction

  function automatic bit any_recovery();
    foreach (opened[f]) if (opened[f].recovery) return 1;
    return 0;
  endfunction

  // At the start of a cleanup, every cancel of the recoveries with that
  // mask has been sent
  function automatic void sweep_started(logic [TB_INSTR_COUNT-1:0] mask);
    bit got[order_id_t];
    bit matched;
    matched = 0;
    foreach (got_records[i]) begin
      if (got_records[i].rec_type == REC_MASS_CANCEL) got[got_records[i].order_id] = 1;
    end
    foreach (opened[f]) begin
      if (opened[f].recovery && opened_mask[f] == mask) begin
        matched = 1;
        foreach (want_records[id]) begin
          if (gen_t'(want_records[id].other) == opened[f].generation && !got.exists(id)) begin
            fail($sformatf("cleanup started ahead of the cancel of order %0d", id));
          end
        end
      end
    end
    if (!matched) fail($sformatf("cleanup with mask %b of no recovery", mask));
  endfunction

  // A random book of LEVELS_USED levels with holes and empty buckets
  task automatic build_book();
    int next_bucket;
    int next_id;
    int indices[$];
    for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
      level_mem[l] = '0;
      start_orders[l].delete();
    end
    for (int b = 0; b < TB_BUCKET_COUNT; b++) begin
      bucket_mem[b]  = '0;
      bucket_free[b] = 1;
    end
    oid_table.delete();
    for (int l = 0; l < TB_LEVEL_COUNT; l++) indices.push_back(l);
    indices.shuffle();
    next_bucket = 0;
    next_id = 100;
    for (int n = 0; n < LEVELS_USED; n++) begin
      int         index;
      int         chain;
      level_rec_t record;
      bucket_t    buckets[$];
      index = indices[n];
      chain = $urandom_range(1, 4);
      if (n == 0 && force_three) begin
        chain = 3;
        three_level = index;
      end
      // The link test needs a chain of two on instrument 0
      if (n == 0 && force_two && chain == 1) chain = 2;
      record = '0;
      record.valid = 1'b1;
      record.instrument = instr_t'(n % TB_INSTR_COUNT);
      record.side = side_e'(n / TB_INSTR_COUNT % 2);
      record.price = price_t'(1000 + 10 * n);
      for (int c = 0; c < chain; c++) begin
        buckets.push_back(bucket_t'(next_bucket));
        next_bucket++;
      end
      for (int c = 0; c < chain; c++) begin
        bucket_word_t word;
        int           order [$];
        bit           empty;
        word = '0;
        for (int s = 0; s < SLOT_COUNT; s++) order.push_back(s);
        order.shuffle();
        for (int p = 0; p < SLOT_COUNT; p++) word.link.order[p] = slot_t'(order[p]);
        word.link.level = level_t'(index);
        word.link.has_next = c < chain - 1;
        word.link.next = (c < chain - 1) ? buckets[c+1] : '0;
        empty = c > 0 && c < chain - 1 && $urandom_range(0, 99) < 15;
        if (n == 0 && force_three) empty = 0;
        for (int s = 0; s < SLOT_COUNT; s++) begin
          word.status[s].valid = !empty && ((c == 0 && s == int'(word.link.order[SLOT_COUNT-1]))
              || $urandom_range(0, 99) < 55);
          if (n == 0 && force_three) word.status[s].valid = 1'b1;
          word.status[s].quantity = qty_t'($urandom_range(1, 999));
          word.attr[s].order_id = order_id_t'(next_id);
          word.attr[s].participant = part_t'($urandom_range(1, 3));
          word.attr[s].firm = firm_t'($urandom_range(10, 11));
          word.attr[s].stp_key = stp_key_t'($urandom_range(0, 2) * 5);
          word.attr[s].stamp = gen_t'($urandom_range(0, 14));
          next_id++;
        end
        bucket_mem[buckets[c]]  = word;
        bucket_free[buckets[c]] = 0;
        for (int p = 0; p < SLOT_COUNT; p++) begin
          slot_t s;
          s = word.link.order[p];
          if (word.status[s].valid) begin
            start_orders[index].push_back('{id: word.attr[s].order_id, attr: word.attr[s],
                                          quantity: word.status[s].quantity, bucket: buckets[c],
                                          slot: s});
            oid_table[oid_key(record.instrument, word.attr[s].order_id)] = '{
                valid: 1'b1, bucket: buckets[c], slot: s};
            record.order_count++;
            record.total_quantity += LEVEL_TOTAL_W'(word.status[s].quantity);
          end
        end
        if (c == chain - 1) begin
          for (int s = 0; s < SLOT_COUNT; s++) record.tail_free[s] = !word.status[s].valid;
        end
      end
      if (n == 0) first_head = buckets[0];
      record.head = buckets[0];
      record.tail = buckets[chain-1];
      record.bucket_count = CHAIN_COUNT_W'(chain);
      level_mem[index] = record;
    end
  endtask

  // One level of instrument 1 whose buckets hold 3, 2 and 3 orders. It meets
  // the count rule for compaction, but no neighbouring pair fits one bucket.
  localparam int IDLE_LEVEL = 5;

  task automatic build_idle_book();
    level_rec_t record;
    int         live    [3] = '{3, 2, 3};
    int         next_id;
    for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
      level_mem[l] = '0;
      start_orders[l].delete();
    end
    for (int b = 0; b < TB_BUCKET_COUNT; b++) begin
      bucket_mem[b]  = '0;
      bucket_free[b] = 1;
    end
    oid_table.delete();
    record = '0;
    record.valid = 1'b1;
    record.instrument = 8'd1;
    record.price = price_t'(1000);
    next_id = 500;
    for (int c = 0; c < 3; c++) begin
      bucket_word_t word;
      word = '0;
      for (int p = 0; p < SLOT_COUNT; p++) word.link.order[p] = slot_t'(p);
      word.link.level = level_t'(IDLE_LEVEL);
      word.link.has_next = c < 2;
      word.link.next = bucket_t'(c + 1);
      for (int s = 0; s < live[c]; s++) begin
        word.status[s].valid = 1'b1;
        word.status[s].quantity = qty_t'(10 + next_id % 7);
        word.attr[s].order_id = order_id_t'(next_id);
        word.attr[s].participant = part_t'(1);
        word.attr[s].firm = firm_t'(10);
        word.attr[s].stamp = gen_t'(1);
        start_orders[IDLE_LEVEL].push_back('{id: word.attr[s].order_id, attr: word.attr[s],
                                           quantity: word.status[s].quantity,
                                           bucket: bucket_t'(c), slot: slot_t'(s)});
        oid_table[oid_key(record.instrument, word.attr[s].order_id)] = '{
            valid: 1'b1, bucket: bucket_t'(c), slot: slot_t'(s)};
        record.order_count++;
        record.total_quantity += LEVEL_TOTAL_W'(word.status[s].quantity);
        next_id++;
      end
      bucket_mem[c]  = word;
      bucket_free[c] = 0;
    end
    record.head = '0;
    record.tail = bucket_t'(2);
    record.tail_free = 4'b1000;
    record.bucket_count = CHAIN_COUNT_W'(3);
    level_mem[IDLE_LEVEL] = record;
  endtask

  // Cycles in which the purge holds a hazard
  longint hold_cycles;

  always @(posedge clk) begin
    if (!rst_n) hold_cycles <= 0;
    else if (held) hold_cycles <= hold_cycles + 1;
  end

  // Expected removals: every covered order once, named by its oldest filter.
  // Damaged slots and the buckets behind a damaged link leave without a
  // record, and a bucket whose link is damaged is taken in slot order.
  task automatic expect_removals();
    want_records.delete();
    dropped.delete();
    unknown_owner.delete();
    cut_buckets.delete();
    want_lost_orders  = 0;
    want_lost_buckets = 0;
    if (bad_valid && bad_link) begin
      bucket_t b;
      bit      past;
      b = level_mem[bad_level].head;
      past = 0;
      for (int c = 0; c < int'(level_mem[bad_level].bucket_count); c++) begin
        if (past) cut_buckets.push_back(b);
        if (b == bad_bucket) past = 1;
        b = bucket_mem[b].link.next;
      end
      want_lost_buckets = cut_buckets.size();
    end
    for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
      order_t ordered[$];
      order_t in_bad [$];
      start_level[l] = level_mem[l];
      left_orders[l].delete();
      want_order[l].delete();
      // A lost body in a recovery is deleted and counted whole, and a lost
      // identity is marked and counted by the level server
      if (level_mem[l].valid && body_bad[l] && recovered(level_mem[l].instrument)) begin
        want_lost_orders += longint'(level_mem[l].order_count);
        want_lost_buckets += longint'(level_mem[l].bucket_count);
        continue;
      end
      if (level_mem[l].valid && ident_bad[l] && any_recovery()) continue;
      foreach (start_orders[l][i]) begin
        if (bad_link && l == bad_level && start_orders[l][i].bucket == bad_bucket) begin
          if (in_bad.size() == 0) begin
            for (int s = 0; s < SLOT_COUNT; s++) begin
              foreach (start_orders[l][k]) begin
                if (start_orders[l][k].bucket == bad_bucket && int'(start_orders[l][k].slot) == s)
                  in_bad.push_back(start_orders[l][k]);
              end
            end
            foreach (in_bad[k]) ordered.push_back(in_bad[k]);
          end
        end else begin
          ordered.push_back(start_orders[l][i]);
        end
      end
      foreach (ordered[i]) begin
        order_t o;
        int     pick;
        bit     cut;
        o   = ordered[i];
        cut = 0;
        foreach (cut_buckets[k]) cut |= l == bad_level && o.bucket == cut_buckets[k];
        pick = -1;
        foreach (opened[f]) begin
          if (in_scope(
                  f, o.attr, level_mem[l].instrument
              ) && gen_older(
                  o.attr.stamp, opened[f].generation
              )) begin
            if (pick < 0 || gen_older(opened[f].generation, opened[pick].generation)) pick = f;
          end
        end
        if (cut) begin
          continue;
        end else if (bad_valid && o.bucket == bad_bucket && bad_slots[o.slot]) begin
          dropped.push_back(o.id);
        end else if (bad_valid && o.bucket == bad_bucket && bad_attr[o.slot]) begin
          unknown_owner.push_back(o.id);
        end else if (pick < 0) begin
          left_orders[l].push_back(o);
        end else begin
          record_t r;
          r = '0;
          r.rec_type = REC_MASS_CANCEL;
          r.flags[FLAG_TERMINAL] = 1'b1;
          r.flags[FLAG_SIDE] = level_mem[l].side;
          r.epoch = opened[pick].epoch;
          r.instrument = level_mem[l].instrument;
          r.order_id = o.id;
          r.other = 64'(opened[pick].generation);
          r.price = level_mem[l].price;
          r.quantity = o.quantity;
          want_records[o.id] = r;
          want_order[l].push_back(o.id);
        end
      end
      // Lost orders by the counting rule: recorded count, less the orders
      // removed with a record, less the orders that remain
      if (start_orders[l].size() != 0) begin
        want_lost_orders += longint'(start_level[l].order_count) - want_order[l].size()
            - left_orders[l].size();
      end
    end
  endtask

  task automatic open_filter(mc_scope_e scope, logic [15:0] value, instr_t instrument,
                             gen_t generation, bit recovery = 0);
    filter_t f;
    f = '0;
    f.valid = 1'b1;
    f.recovery = scope == MC_FAULTED || (scope == MC_INSTRUMENT && fault_halt_mask[instrument]);
    f.scope = scope;
    f.value = value;
    f.instrument = instrument;
    f.generation = generation;
    f.seq_num = seq_t'(generation) + 64'd5000;
    f.epoch = epoch_t'($urandom_range(0, 255));
    @(negedge clk);
    hazard.open_valid  = 1'b1;
    hazard.open_filter = f;
    do @(posedge clk); while (!hazard.open_ready);
    @(negedge clk);
    hazard.open_valid = 1'b0;
    opened.push_back(f);
    if (!f.recovery) opened_mask.push_back('0);
    else if (scope == MC_FAULTED) opened_mask.push_back(fault_halt_mask);
    else opened_mask.push_back(fault_halt_mask & (TB_INSTR_COUNT'(1) << instrument));
    opened_at.push_back(cycle);
  endtask

  task automatic wait_done(int filters_expected, int limit);
    int done;
    for (int c = 0; c < limit; c++) begin
      @(posedge clk);
      done = 0;
      foreach (got_records[i]) if (got_records[i].rec_type == REC_MASS_DONE) done++;
      if (done >= filters_expected) break;
    end
    repeat (50) @(posedge clk);
  endtask

  // Compaction may still hold a level after the last MASS_DONE
  task automatic settle();
    int quiet;
    @(negedge clk);
    force_low = 0;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      quiet = held ? 0 : quiet + 1;
    end
  endtask

  // Records against the reference
  task automatic check_records();
    int done_seen;
    int cancel_count[         gen_t];
    bit got         [    order_id_t];
    int position    [TB_LEVEL_COUNT];
    done_seen = 0;
    foreach (got_records[i]) begin
      record_t r;
      r = got_records[i];
      if (r.rec_type == REC_MASS_CANCEL) begin
        if (!want_records.exists(r.order_id)) begin
          fail($sformatf("unexpected MASS_CANCEL for order %0d", r.order_id));
        end else if (got.exists(r.order_id)) begin
          fail($sformatf("second MASS_CANCEL for order %0d", r.order_id));
        end else begin
          if (r != want_records[r.order_id]) begin
            fail(
                $sformatf(
                "MASS_CANCEL for order %0d: got %h want %h", r.order_id, r, want_records[r.order_id]
                ));
          end
          got[r.order_id] = 1;
          cancel_count[gen_t'(r.other)]++;
          for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
            foreach (want_order[l][k]) begin
              if (want_order[l][k] == r.order_id) begin
                if (k != position[l]) fail($sformatf("order %0d out of time order", r.order_id));
                position[l] = k + 1;
              end
            end
          end
        end
      end else if (r.rec_type == REC_MASS_DONE) begin
        filter_t f;
        bit      found;
        int      want_count;
        found = 0;
        foreach (opened[k]) begin
          if (gen_t'(r.other) == opened[k].generation) begin
            f = opened[k];
            found = 1;
          end
        end
        done_seen++;
        if (!found) begin
          fail("MASS_DONE for an unknown generation");
        end else begin
          want_count = 0;
          foreach (want_records[id]) begin
            if (gen_t'(want_records[id].other) == f.generation) begin
              want_count++;
              if (!got.exists(id))
                fail($sformatf("MASS_DONE %0d ahead of order %0d", f.generation, id));
            end
          end
          if (injected.exists(f.generation)) want_count += injected[f.generation];
          if (r.quantity != 32'(want_count)) begin
            fail($sformatf("MASS_DONE %0d count %0d, want %0d", f.generation, r.quantity, want_count
                 ));
          end
          if (r.code != code_t'(f.scope) || r.aux != f.value || r.instrument != f.instrument
              || r.epoch != f.epoch || r.flags != '0 || r.order_id != '0 || r.price != '0) begin
            fail($sformatf("MASS_DONE %0d fields", f.generation));
          end
        end
      end else begin
        fail($sformatf("unexpected record type %0d", r.rec_type));
      end
    end
    foreach (want_records[id]) if (!got.exists(id)) fail($sformatf("order %0d not removed", id));
    if (done_seen != opened.size()) begin
      fail($sformatf("%0d MASS_DONE records for %0d filters", done_seen, opened.size()));
    end
  endtask

  task automatic dump_level(int l);
    bucket_t b;
    b = level_mem[l].head;
    $display("level %0d valid %0d head %0d tail %0d free %b buckets %0d orders %0d", l,
             level_mem[l].valid, level_mem[l].head, level_mem[l].tail, level_mem[l].tail_free,
             level_mem[l].bucket_count, level_mem[l].order_count);
    for (int c = 0; c < 8; c++) begin
      bucket_word_t w;
      w = bucket_mem[b];
      $display("  bucket %0d next %0d/%0d order %0d %0d %0d %0d valid %b ids %0d %0d %0d %0d", b,
               w.link.has_next, w.link.next, w.link.order[0], w.link.order[1], w.link.order[2],
               w.link.order[3], {w.status[3].valid, w.status[2].valid, w.status[1].valid,
                                 w.status[0].valid}, w.attr[0].order_id, w.attr[1].order_id,
               w.attr[2].order_id, w.attr[3].order_id);
      if (b == level_mem[l].tail || !w.link.has_next) break;
      b = w.link.next;
    end
  endtask

  // Book, free list, order-ID table and deltas after the purge
  task automatic check_book();
    bit linked[TB_BUCKET_COUNT];
    for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
      int                         index;
      bit                         touched;
      bit                         lost_here;
      delta_t                     last;
      epoch_t                     last_active;
      logic   [LEVEL_TOTAL_W-1:0] total;
      index   = 0;
      touched = 0;
      total   = '0;
      foreach (left_orders[l][i]) total += LEVEL_TOTAL_W'(left_orders[l][i].quantity);

      // Damaged levels keep their chains out of use
      if (start_level[l].valid && ((body_bad[l] && recovered(
              start_level[l].instrument
          )) || (ident_bad[l] && any_recovery()))) begin
        bucket_t b;
        bit      zero_delta;
        b = start_level[l].head;
        for (int c = 0; c < int'(start_level[l].bucket_count); c++) begin
          if (bucket_free[b]) fail($sformatf("bucket %0d of damaged level %0d freed", b, l));
          linked[b] = 1;
          b = bucket_mem[b].link.next;
        end
        zero_delta = 0;
        foreach (got_deltas[d]) begin
          if (got_deltas[d].instrument == start_level[l].instrument
              && got_deltas[d].price == start_level[l].price) begin
            zero_delta = got_deltas[d].order_count == '0 && got_deltas[d].total_quantity == '0;
          end
        end
        if (body_bad[l]) begin
          if (level_mem[l].valid) fail($sformatf("level %0d with a lost body not deleted", l));
          if (!zero_delta) fail($sformatf("no delta for level %0d with a lost body", l));
        end else begin
          if (!ident_marked[l]) fail($sformatf("level %0d with a lost identity not marked", l));
          if (zero_delta) fail($sformatf("delta for level %0d with a lost identity", l));
        end
        continue;
      end
      lost_here = 0;
      foreach (start_orders[l][i]) begin
        foreach (dropped[k]) lost_here |= start_orders[l][i].id == dropped[k];
        foreach (unknown_owner[k]) lost_here |= start_orders[l][i].id == unknown_owner[k];
        foreach (cut_buckets[k])
        lost_here |= l == bad_level && start_orders[l][i].bucket == cut_buckets[k];
      end
      foreach (got_deltas[d]) begin
        if (start_orders[l].size() != 0 && got_deltas[d].price == start_level[l].price
            && got_deltas[d].instrument == start_level[l].instrument) begin
          touched = 1;
          last = got_deltas[d];
          last_active = active_at_delta[d];
        end
      end
      if (start_orders[l].size() == 0) continue;
      if ((want_order[l].size() != 0 || lost_here) && !touched) begin
        fail($sformatf("no delta for level %0d", l));
      end
      if (want_order[l].size() == 0 && !lost_here && touched) begin
        fail($sformatf("delta for untouched level %0d", l));
      end
      if (touched && (last.order_count != 16'(left_orders[l].size()) || last.total_quantity != total
          || last.side != 8'(start_level[l].side))) begin
        fail($sformatf(
             "level %0d delta %0d/%0d, want %0d/%0d",
             l,
             last.order_count,
             last.total_quantity,
             left_orders[l].size(),
             total
             ));
      end
      if (touched && want_order[l].size() == 0) begin
        int pick;
        pick = -1;
        foreach (opened[f]) begin
          if (takes(
                  f, start_level[l].instrument
              ) && (pick < 0 || gen_older(
                  opened[f].generation, opened[pick].generation
              )))
            pick = f;
        end
        if (pick >= 0 && last.epoch != opened[pick].epoch) begin
          fail($sformatf(
               "level %0d delta epoch %0d, want %0d of the oldest filter",
               l,
               last.epoch,
               opened[pick].epoch
               ));
        end
        // With no mass cancel on the level the delta has no snapshot
        if (pick < 0 && last.epoch != last_active) begin
          fail($sformatf(
               "level %0d delta epoch %0d, want the active epoch %0d", l, last.epoch, last_active));
        end
      end
      if (left_orders[l].size() == 0 && l == fault_level && deletes_faulted != 0
          && level_mem[l].valid) begin
        // The faulted delete keeps the level with the bucket that was left,
        // and the record names only that bucket
        level_rec_t record;
        record = level_mem[l];
        if (record.head != record.tail || record.bucket_count != 1 || record.order_count != 0
            || record.total_quantity != 0 || record.tail_free != '1) begin
          fail($sformatf("record of level %0d after its faulted delete", l));
        end
        if (bucket_free[record.head]) fail($sformatf("level %0d kept a free bucket", l));
        if (bucket_mem[record.head].link.has_next) fail("kept bucket has a next");
        linked[record.head] = 1;
        kept_bucket = record.head;
      end else if (left_orders[l].size() == 0) begin
        if (level_mem[l].valid) fail($sformatf("emptied level %0d still valid", l));
      end else begin
        level_rec_t record;
        bucket_t    b;
        int         chain;
        bit         visited;
        record = level_mem[l];
        if (!record.valid) fail($sformatf("level %0d deleted with orders left", l));
        // Only a level the purge visits has its empty buckets unlinked
        visited = 0;
        foreach (opened[f]) begin
          visited |= takes(f, start_level[l].instrument);
        end
        b = record.head;
        chain = 0;
        while (1) begin
          bucket_word_t word;
          word = bucket_mem[b];
          chain++;
          if (bucket_free[b]) fail($sformatf("level %0d links free bucket %0d", l, b));
          if (linked[b]) fail($sformatf("bucket %0d linked twice", b));
          linked[b] = 1;
          if (visited && b != record.tail && word.status[0].valid + word.status[1].valid
              + word.status[2].valid + word.status[3].valid == 0) begin
            fail($sformatf("all-hole bucket %0d left ahead of the tail", b));
          end
          for (int p = 0; p < SLOT_COUNT; p++) begin
            slot_t s;
            s = word.link.order[p];
            if (word.status[s].valid) begin
              handle_t h;
              if (index >= left_orders[l].size() || left_orders[l][index].id != word.attr[s].order_id
                  || left_orders[l][index].quantity != word.status[s].quantity
                  || left_orders[l][index].attr != word.attr[s]) begin
                fail($sformatf("level %0d order %0d out of place", l, word.attr[s].order_id));
              end
              h = '{valid: 1'b1, bucket: b, slot: s};
              if (!oid_table.exists(
                      oid_key(record.instrument, word.attr[s].order_id)
                  ) || oid_table[oid_key(
                      record.instrument, word.attr[s].order_id
                  )] != h) begin
                fail($sformatf("handle of order %0d", word.attr[s].order_id));
              end
              index++;
            end
          end
          if (b == record.tail) begin
            if (word.link.has_next) fail($sformatf("tail of level %0d has a next", l));
            for (int s = 0; s < SLOT_COUNT; s++) begin
              if (record.tail_free[s] != !word.status[s].valid) begin
                fail($sformatf("tail_free of level %0d", l));
              end
            end
            break;
          end
          if (!word.link.has_next || chain > TB_BUCKET_COUNT) begin
            fail($sformatf("chain of level %0d ends before its tail", l));
            break;
          end
          b = word.link.next;
        end
        if (index != left_orders[l].size()) fail($sformatf("level %0d lost orders", l));
        if (int'(record.bucket_count) != chain) fail($sformatf("bucket count of level %0d", l));
        if (int'(record.order_count) != left_orders[l].size() || record.total_quantity != total) begin
          fail($sformatf("totals of level %0d", l));
        end
      end
    end
    foreach (cut_buckets[k]) begin
      if (bucket_free[cut_buckets[k]]) fail($sformatf("cut-off bucket %0d freed", cut_buckets[k]));
      linked[cut_buckets[k]] = 1;
    end
    foreach (earlier_cut[k]) begin
      if (bucket_free[earlier_cut[k]]) fail($sformatf("cut-off bucket %0d freed", earlier_cut[k]));
      linked[earlier_cut[k]] = 1;
    end
    for (int b = 0; b < TB_BUCKET_COUNT; b++) begin
      if (!linked[b] && !bucket_free[b]) fail($sformatf("bucket %0d leaked", b));
    end
    if (seen_lost_buckets - checked_lost_buckets != want_lost_buckets
        || seen_lost_orders - checked_lost_orders != want_lost_orders) begin
      fail($sformatf(
           "lost %0d buckets and %0d orders, want %0d and %0d",
           seen_lost_buckets - checked_lost_buckets,
           seen_lost_orders - checked_lost_orders,
           want_lost_buckets,
           want_lost_orders
           ));
    end
    checked_lost_buckets = seen_lost_buckets;
    checked_lost_orders  = seen_lost_orders;
    foreach (want_records[id]) begin
      if (oid_table.exists(oid_key(want_records[id].instrument, id))) begin
        fail($sformatf("order-ID entry of order %0d left", id));
      end
    end
    foreach (dropped[k]) begin
      for (int i = 0; i < TB_INSTR_COUNT; i++) begin
        if (oid_table.exists(oid_key(instr_t'(i), dropped[k]))) begin
          fail($sformatf("order-ID entry of damaged order %0d left", dropped[k]));
        end
      end
    end
  endtask

  task automatic clear_damage();
    for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
      body_bad[l] = 0;
      ident_bad[l] = 0;
      ident_marked[l] = 0;
    end
    marks_counted = 0;
    marks_sent = 0;
    for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
      hold_live[l] = 0;
      hold_out[l]  = 0;
    end
    held_writes = 0;
    held_deletes = 0;
    releases = 0;
    sweep_masks.delete();
    sweep_start.delete();
    oid_sweep_end.delete();
    level_sweep_end.delete();
    cleanup_end.delete();
  endtask

  // A level of the instrument holding orders, other than the one given
  function automatic int level_of(instr_t instrument, int other);
    for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
      if (level_mem[l].valid && level_mem[l].instrument == instrument
          && level_mem[l].order_count != '0 && l != other) begin
        return l;
      end
    end
    return -1;
  endfunction

  task automatic need_level(int l, string what);
    if (l < 0) begin
      $display("FAIL %s: no level for %s", test_name, what);
      $finish;
    end
  endtask

  // Recovery cleanups against the filters that opened them
  task automatic check_cleanups();
    int want[$];
    foreach (opened[f]) if (opened[f].recovery) want.push_back(f);
    want.sort() with (opened[item].generation);
    if (sweep_masks.size() != want.size()) begin
      fail($sformatf("%0d cleanups for %0d recoveries", sweep_masks.size(), want.size()));
    end
    if (sweeps_overlap) fail("a cleanup started before the one ahead of it ended");
    if (recovery_open) fail("recovery still open at the end");
    foreach (want[k]) begin
      if (k < sweep_masks.size() && sweep_masks[k] != opened_mask[want[k]]) begin
        fail($sformatf("cleanup %0d mask %b, want %b", k, sweep_masks[k], opened_mask[want[k]]));
      end
      if (k < cleanup_end.size() && done_cycle.exists(
              opened[want[k]].generation
          ) && done_cycle[opened[want[k]].generation] <= cleanup_end[k]) begin
        fail($sformatf("MASS_DONE %0d ahead of its cleanup", opened[want[k]].generation));
      end
    end
  endtask

  // One more round of purging on the book the last one left
  // Records, deltas and filters seen so far
  task automatic forget_observed();
    got_records.delete();
    got_deltas.delete();
    active_at_delta.delete();
    opened.delete();
    opened_mask.delete();
    opened_at.delete();
  endtask

  task automatic another_round(mc_scope_e scope, logic [15:0] value, instr_t instrument,
                               gen_t generation);
    for (int l = 0; l < TB_LEVEL_COUNT; l++) start_orders[l] = left_orders[l];
    foreach (cut_buckets[k]) earlier_cut.push_back(cut_buckets[k]);
    sweep_masks.delete();
    sweep_start.delete();
    oid_sweep_end.delete();
    level_sweep_end.delete();
    cleanup_end.delete();
    forget_observed();
    hazard.oldest_valid = 1'b1;
    hazard.oldest_generation = generation - 1;
    open_filter(scope, value, instrument, generation);
    expect_removals();
    @(negedge clk);
    hazard.oldest_valid = 1'b0;
    released_at = cycle;
    wait_done(opened.size(), 100000);
    settle();
    check_records();
    check_book();
  endtask

  function automatic int valid_levels();
    int count;
    count = 0;
    for (int l = 0; l < TB_LEVEL_COUNT; l++) count += int'(level_mem[l].valid);
    return count;
  endfunction

  initial begin
    int buckets_before;
    int buckets_after;
    int levels_of_zero;
    if (!$value$plusargs("test=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("test_name=%s", test_name)) test_name = {"purge_", scenario};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace = $test$plusargs("TRACE");
    hold_mode = $test$plusargs("hold") || scenario == "hold_reset";
    errors = 0;
    force_low = 0;
    bad_valid = 0;
    bad_link = 0;
    bad_attr = '0;
    bad_slots = '0;
    bad_damaged = '0;
    bad_level = -1;
    decoy_participant = '0;
    fault_level = -1;
    fault_armed = 0;
    fault_extra = 0;
    deletes_faulted = 0;
    clear_damage();
    fault_halt_mask = '0;
    oid_sweep_cycles = 5;
    level_sweep_cycles = 7;
    release_cycles = 1;
    sweeps_overlap = 0;
    if (scenario inside {"recovery_slow", "recovery_reset", "recovery_busy"}) begin
      oid_sweep_cycles = 300;
      level_sweep_cycles = 120;
      release_cycles = 40;
    end else if (scenario == "recovery_twice") begin
      oid_sweep_cycles = 60;
      level_sweep_cycles = 80;
      release_cycles = 10;
    end
    three_level = -1;
    checked_lost_buckets = 0;
    checked_lost_orders = 0;
    force_three = scenario inside {
      "delete_fault", "link_cut", "link_cut_empty", "held_keep", "held_empty", "held_damaged"
    };
    force_two = scenario == "ecc_link";
    inject_valid = 1'b0;
    inject_generation = '0;
    rec_hold = 0;
    inject_pair = 1'b0;
    busy = '0;
    hole_valid = 1'b0;
    hole_req = '0;
    hazard.open_valid = 1'b0;
    hazard.open_filter = '0;
    hazard.oldest_valid = 1'b1;
    hazard.oldest_generation = '0;
    rst_n = 1'b0;
    build_book();
    if (scenario == "compact_idle" || scenario == "ecc_compact") build_idle_book();
    levels_of_zero = 0;
    for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
      levels_of_zero += int'(level_mem[l].valid && level_mem[l].instrument == '0);
    end
    buckets_before = 0;
    for (int b = 0; b < TB_BUCKET_COUNT; b++) buckets_before += int'(!bucket_free[b]);
    if ($test$plusargs("DUMP")) for (int l = 0; l < TB_LEVEL_COUNT; l++) dump_level(l);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // Filters open while an older message is still in flight, so they join
    // together when the watermark moves past them
    unique case (scenario)
      "basic": begin
        open_filter(MC_PARTICIPANT, 16'd2, '0, 32'd10);
      end
      "scopes": begin
        open_filter(MC_INSTRUMENT, 16'd2, 8'd2, 32'd6);
        open_filter(MC_FIRM, 16'd11, '0, 32'd8);
        open_filter(MC_PARTICIPANT, 16'd1, '0, 32'd10);
        open_filter(MC_STP_KEY, 16'd5, '0, 32'd12);
      end
      "compact": begin
        force_low = 1;
        for (int i = 0; i < TB_INSTR_COUNT; i++) cancel_seen(instr_t'(i));
        open_filter(MC_FIRM, 16'd10, '0, 32'd9);
      end
      "compact_only": begin
        force_low = 1;
        for (int i = 0; i < TB_INSTR_COUNT; i++) cancel_seen(instr_t'(i));
      end
      "compact_idle": begin
        force_low = 1;
        cancel_seen(8'd1);
      end
      "ecc_compact": begin
        // The middle bucket keeps one order, which then fits the head bucket
        bad_valid   = 1;
        bad_bucket  = bucket_t'(1);
        bad_slots   = 4'b0001;
        bad_damaged = bad_slots;
        force_low   = 1;
        cancel_seen(8'd1);
      end
      "ecc_link": begin
        // The second bucket of a level of instrument 0 has a bad link word
        bad_level = -1;
        for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
          if (level_mem[l].valid && level_mem[l].instrument == '0 && level_mem[l].bucket_count > 1
              && (bad_level < 0 || level_mem[l].bucket_count > level_mem[bad_level].bucket_count))
            bad_level = l;
        end
        if (bad_level < 0) begin
          $display("FAIL %s: no chain of two buckets on instrument 0", test_name);
          $finish;
        end
        bad_valid = 1;
        bad_link = 1;
        bad_slots = '0;
        bad_damaged = '0;
        bad_bucket = bucket_mem[level_mem[bad_level].head].link.next;
        open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd15);
      end
      "delete_fault": begin
        // Every order of the three-bucket level is covered, and its delete
        // is answered LVL_FAULT once
        fault_level = three_level;
        fault_armed = 1;
        open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd15);
      end
      "link_cut", "link_cut_empty", "held_keep", "held_empty", "held_damaged": begin
        // The middle bucket of the three has a bad link word, so the last
        // bucket is cut off
        bad_level  = three_level;
        bad_valid  = 1;
        bad_link   = 1;
        bad_bucket = bucket_mem[level_mem[bad_level].head].link.next;
        if (scenario inside {"link_cut", "held_keep"})
          open_filter(MC_PARTICIPANT, 16'd2, '0, 32'd15);
        else open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd15);
      end
      "attr_bad": begin
        // One order of instrument 0 has a bad attribute word under a valid
        // status, and the participant filter does not cover its owner
        slot_t slot;
        slot = bucket_mem[first_head].link.order[SLOT_COUNT-1];
        bad_valid = 1;
        bad_bucket = first_head;
        bad_attr = 4'b0001 << slot;
        decoy_participant = part_t'(bucket_mem[first_head].attr[slot].participant % 3 + 1);
        open_filter(MC_PARTICIPANT, 16'(decoy_participant), '0, 32'd15);
      end
      "empty_level": begin
        // A level of instrument 0 with no bucket, whose head field names a
        // bucket of instrument 1
        empty_level = -1;
        for (int l = TB_LEVEL_COUNT - 1; l >= 0; l--) if (!level_mem[l].valid) empty_level = l;
        for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
          if (level_mem[l].valid && level_mem[l].instrument == 8'd1) begin
            level_mem[empty_level] = level_mem[l];
          end
        end
        level_mem[empty_level].instrument = '0;
        level_mem[empty_level].price = price_t'(5000);
        level_mem[empty_level].bucket_count = '0;
        level_mem[empty_level].order_count = '0;
        level_mem[empty_level].total_quantity = '0;
        open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd15);
      end
      "recovery", "recovery_delete_twice": begin
        // Instruments 0 and 2 are halted. A level of 0 has lost its body, a
        // level of 1 its identity, and the first delete of a level of 2 is
        // refused (both deletes in the second test). A participant filter
        // runs alongside and finishes without a cleanup.
        int body_level;
        int ident_level;
        body_level  = level_of(8'd0, -1);
        ident_level = level_of(8'd1, -1);
        fault_level = level_of(8'd2, -1);
        need_level(body_level, "a lost body");
        need_level(ident_level, "a lost identity");
        need_level(fault_level, "a refused delete");
        body_bad[body_level] = 1;
        ident_bad[ident_level] = 1;
        fault_armed = 1;
        fault_extra = (scenario == "recovery_delete_twice") ? 1 : 0;
        fault_halt_mask = 4'b0101;
        open_filter(MC_PARTICIPANT, 16'd2, '0, 32'd14);
        open_filter(MC_FAULTED, 16'd0, 8'd1, 32'd15, 1);
      end
      "recovery_instrument": begin
        // Instruments 1 and 3 are halted and only 1 is recovered. A level of
        // 3 with a lost body is passed over.
        int body_level;
        body_level = level_of(8'd3, -1);
        need_level(body_level, "a lost body");
        body_bad[body_level] = 1;
        fault_halt_mask = 4'b1010;
        open_filter(MC_INSTRUMENT, 16'd1, 8'd1, 32'd15, 1);
      end
      "recovery_busy": begin
        fault_halt_mask = 4'b0010;
        open_filter(MC_FAULTED, 16'd0, 8'd0, 32'd15, 1);
        open_filter(MC_PARTICIPANT, 16'd2, '0, 32'd16);
      end
      "recovery_slow": begin
        fault_halt_mask = 4'b0001;
        open_filter(MC_FAULTED, 16'd0, 8'd0, 32'd15, 1);
      end
      "recovery_twice": begin
        // The second recovery opens after instrument 3 is halted too, and
        // takes only instrument 3
        fault_halt_mask = 4'b0001;
        open_filter(MC_FAULTED, 16'd0, 8'd0, 32'd15, 1);
        fault_halt_mask = 4'b1001;
        open_filter(MC_INSTRUMENT, 16'd3, 8'd3, 32'd16, 1);
      end
      "recovery_reset": begin
        // Reset lands in the middle of a cleanup. The book is then built
        // again and a second recovery runs in full.
        bit waited;
        fault_halt_mask = 4'b0011;
        open_filter(MC_FAULTED, 16'd0, 8'd0, 32'd15, 1);
        @(negedge clk);
        hazard.oldest_valid = 1'b0;
        waited = 0;
        for (int c = 0; c < 50000 && !waited; c++) begin
          @(negedge clk);
          waited = oid_sweep.active && oid_sweep_count > 100;
        end
        if (!waited) fail("no cleanup reached");
        rst_n = 1'b0;
        hazard.oldest_valid = 1'b1;
        build_book();
        clear_damage();
        forget_observed();
        done_cycle.delete();
        grants = 0;
        merges = 0;
        handle_moves = 0;
        checked_lost_buckets = 0;
        checked_lost_orders = 0;
        repeat (5) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        repeat (3) begin
          if (oid_sweep.active || level_sweep.active || recovery_open) begin
            fail("cleanup or recovery after reset");
          end
          @(negedge clk);
        end
        fault_halt_mask = 4'b0100;
        open_filter(MC_FAULTED, 16'd0, 8'd0, 32'd15, 1);
      end
      "hold_reset": begin
        // Reset lands while a bucket write waits at the port behind a level
        // write or delete. The book is then built again and purged in full,
        // so a request or count left over from before the reset shows up as
        // an access outside the hazard or a wrong book.
        bit waited;
        open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd15);
        @(negedge clk);
        hazard.oldest_valid = 1'b0;
        waited = 0;
        for (int c = 0; c < 50000 && !waited; c++) begin
          @(negedge clk);
          waited = level_ops_past_request != 0 && write_waiting && !bkt_bus.req_ready;
        end
        if (!waited) fail("no bucket write waited behind a level operation");
        rst_n = 1'b0;
        hazard.oldest_valid = 1'b1;
        build_book();
        forget_observed();
        grants = 0;
        merges = 0;
        handle_moves = 0;
        checked_lost_buckets = 0;
        checked_lost_orders = 0;
        repeat (5) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        repeat (3) begin
          if (bkt_bus.req_valid) fail("bucket request after reset");
          @(negedge clk);
        end
        open_filter(MC_PARTICIPANT, 16'd2, '0, 32'd15);
      end
      "ecc": begin
        // Only the head's last slot in time order is sure to hold an order,
        // so the pair of damaged slots is shifted to take it in
        slot_t slot;
        slot = bucket_mem[first_head].link.order[SLOT_COUNT-1];
        bad_valid = 1;
        bad_bucket = first_head;
        bad_slots = 4'b0101 << slot[0];
        bad_damaged = bad_slots;
        open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd15);
      end
      "ecc_epoch": begin
        // A filter that covers nothing, so the damaged level sends a delta
        // without a record
        bad_valid   = 1;
        bad_bucket  = first_head;
        bad_slots   = 4'b1111;
        bad_damaged = bad_slots;
        open_filter(MC_PARTICIPANT, 16'd9, '0, 32'd15);
      end
      "reuse": begin
        open_filter(MC_PARTICIPANT, 16'd1, '0, 32'd4);
        open_filter(MC_PARTICIPANT, 16'd2, '0, 32'd5);
        open_filter(MC_FIRM, 16'd11, '0, 32'd6);
        open_filter(MC_INSTRUMENT, 16'd3, 8'd3, 32'd7);
      end
      "beat_hold": begin
        beat_hold_setup();
      end
      "in_flight": begin
        // The sweeping message took a level of instrument 0 with two or
        // more orders, all covered by the instrument mass cancel
        int swept;
        swept = -1;
        for (int l = 0; l < TB_LEVEL_COUNT; l++) begin
          if (swept < 0 && level_mem[l].valid && level_mem[l].instrument == '0
              && start_orders[l].size() >= 2) begin
            swept = l;
          end
        end
        need_level(swept, "a swept level");
        busy[SWEEP_TAG]  = 1'b1;
        busy[REUSED_TAG] = 1'b1;
        sweep_level(swept);
        open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd15);
        fork
          late_records(32'd15);
        join_none
      end
      "watermark": begin
        open_filter(MC_STP_KEY, 16'd10, '0, 32'd11);
        open_filter(MC_INSTRUMENT, 16'd1, 8'd1, 32'd13);
        @(negedge clk);
        inject_valid = 1'b1;
        inject_generation = 32'd11;
        @(negedge clk);
        inject_valid = 1'b0;
        injected[32'd11] = 1;
        hazard.oldest_generation = 32'd10;
        repeat (400) @(posedge clk);
        if (got_records.size() != 0 || grants != 0) fail("purge ran ahead of an older message");
      end
      default: begin
        $display("FAIL %s: unknown test %s", test_name, scenario);
        $finish;
      end
    endcase
    expect_removals();
    repeat (20) @(posedge clk);
    if (got_records.size() != 0) fail("purge ran ahead of an older message");
    if (!force_low && grants != 0) fail("hazard taken with no filter joined");
    @(negedge clk);
    if (scenario == "recovery_busy") begin
      // The recovery joins first and the participant filter half a pass
      // later, so the participant's pass runs into the cleanup
      hazard.oldest_generation = 32'd15;
      repeat (120) @(negedge clk);
    end
    if (scenario == "beat_hold") beat_hold_run();
    hazard.oldest_valid = 1'b0;
    released_at = cycle;

    if (scenario == "compact_idle") begin
      // Nothing can merge, so the level is left alone
      repeat (20000) @(posedge clk);
      $display("compact_idle: %0d grants, hazard held %0d of %0d cycles", grants, hold_cycles,
               cycle);
      if (grants > 2) fail($sformatf("hazard taken %0d times with nothing to merge", grants));
    end else if (opened.size() == 0) begin
      repeat (20000) @(posedge clk);
    end else begin
      wait_done(opened.size(), 100000);
    end
    settle();
    if ($test$plusargs("DUMP")) for (int l = 0; l < TB_LEVEL_COUNT; l++) dump_level(l);
    check_records();
    check_book();

    // Second round on the slots the first one freed
    if (scenario == "reuse") begin
      for (int l = 0; l < TB_LEVEL_COUNT; l++) start_orders[l] = left_orders[l];
      forget_observed();
      hazard.oldest_valid = 1'b1;
      hazard.oldest_generation = 32'd15;
      open_filter(MC_FIRM, 16'd10, '0, 32'd20);
      open_filter(MC_PARTICIPANT, 16'd3, '0, 32'd21);
      open_filter(MC_STP_KEY, 16'd0, '0, 32'd22);
      open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd23);
      expect_removals();
      @(negedge clk);
      hazard.oldest_valid = 1'b0;
      wait_done(opened.size(), 100000);
      settle();
      check_records();
      check_book();
    end

    // Cycles of each phase: the pass from the release of the watermark to the
    // cleanup request (waiting for an earlier cleanup included), the two
    // sweeps, the return of both dones, and the MASS_DONE after that
    if (any_recovery()) begin
      int order[$];
      check_cleanups();
      foreach (opened[f]) if (opened[f].recovery) order.push_back(f);
      order.sort() with (opened[item].generation);
      foreach (order[k]) begin
        longint swept;
        gen_t   generation;
        generation = opened[order[k]].generation;
        if (k >= cleanup_end.size() || !done_cycle.exists(generation)) continue;
        swept = oid_sweep_end[k] > level_sweep_end[k] ? oid_sweep_end[k] : level_sweep_end[k];
        $display(
            "%s: recovery %0d mask %b cycles: pass %0d, order-ID sweep %0d, level sweep %0d, release %0d, MASS_DONE %0d",
            test_name, generation, sweep_masks[k], sweep_start[k] - released_at,
            oid_sweep_end[k] - sweep_start[k], level_sweep_end[k] - sweep_start[k],
            cleanup_end[k] - swept, done_cycle[generation] - cleanup_end[k]);
      end
    end
    if (scenario inside {"recovery", "recovery_delete_twice"}) begin
      int want_faults;
      want_faults = (scenario == "recovery") ? 1 : 2;
      if (marks_counted != 1) fail($sformatf("%0d lost marks, want 1", marks_counted));
      if (deletes_faulted != want_faults) begin
        fail($sformatf("%0d deletes refused, want %0d", deletes_faulted, want_faults));
      end
      if (scenario == "recovery" && level_mem[fault_level].valid) begin
        fail("refused delete not sent again");
      end
    end
    if (scenario == "recovery_busy" && (sweep_start.size() == 0 || !done_cycle.exists(
            32'd16
        ) || done_cycle[32'd16] <= sweep_start[0])) begin
      fail("participant pass did not run into the cleanup");
    end else if (scenario == "recovery_busy") begin
      $display("%s: participant MASS_DONE at %0d, cleanup %0d to %0d", test_name,
               done_cycle[32'd16], sweep_start[0], cleanup_end[0]);
    end
    if (scenario == "recovery_instrument" && marks_sent != 0)
      fail("lost mark with no lost identity");

    // MASS_DONE after the records of the message in flight at the retire,
    // and without waiting for tags loaded again after it
    if (scenario == "in_flight") begin
      if (!done_cycle.exists(32'd15)) begin
        fail("no MASS_DONE");
      end else begin
        $display("%s: retire %0d, records %0d, sweep idle %0d, MASS_DONE %0d, reused idle %0d",
                 test_name, retired_at, injected_at, swept_idle_at, done_cycle[32'd15],
                 reused_idle_at);
        if (done_cycle[32'd15] <= injected_at) begin
          fail("MASS_DONE ahead of records from a message in flight at the retire");
        end
        if (done_cycle[32'd15] <= swept_idle_at) begin
          fail("MASS_DONE while a message in flight at the retire was busy");
        end
        if (done_cycle[32'd15] >= reused_idle_at) begin
          fail("MASS_DONE waited for a tag loaded after the retire");
        end
      end
    end

    if (scenario == "empty_level" && level_mem[empty_level].valid) begin
      fail("level with no bucket not deleted");
    end

    // Recovery pass over the level whose delete faulted
    if (scenario == "delete_fault") begin
      bit gone_delta;
      if (deletes_faulted != 1) fail($sformatf("%0d deletes faulted, want 1", deletes_faulted));
      for (int l = 0; l < TB_LEVEL_COUNT; l++) start_orders[l] = left_orders[l];
      forget_observed();
      hazard.oldest_valid = 1'b1;
      hazard.oldest_generation = 32'd15;
      open_filter(MC_INSTRUMENT, 16'd0, 8'd0, 32'd20);
      expect_removals();
      @(negedge clk);
      hazard.oldest_valid = 1'b0;
      wait_done(opened.size(), 100000);
      settle();
      check_records();
      check_book();
      if (level_mem[fault_level].valid) fail("faulted level not deleted by the recovery pass");
      if (!bucket_free[kept_bucket]) fail("chain of the faulted level not freed");
      gone_delta = 0;
      foreach (got_deltas[d]) begin
        if (got_deltas[d].instrument == '0 && got_deltas[d].price == start_level[fault_level].price
            && got_deltas[d].order_count == '0 && got_deltas[d].total_quantity == '0) begin
          gone_delta = 1;
        end
      end
      if (!gone_delta) fail("no delta for the level deleted by the recovery pass");
    end

    // The cut level stays held through an ordinary pass, and the recovery of
    // its instrument frees it
    if (scenario inside {"held_keep", "held_empty"}) begin
      bit out;
      out = scenario == "held_empty";
      if (level_mem[bad_level].valid == out) begin
        fail($sformatf("cut level %s the book", out ? "left in" : "gone from"));
      end
      if (out ? !hold_out[bad_level] : !hold_live[bad_level]) fail("cut level not held");
      if (out ? held_deletes != 1 : held_writes != 1) begin
        fail($sformatf("%0d held writes and %0d held deletes", held_writes, held_deletes));
      end
      another_round(MC_PARTICIPANT, 16'd1, '0, 32'd20);
      if (!hold_live[bad_level] && !hold_out[bad_level]) fail("hold dropped by an ordinary pass");
      if (releases != 0) fail("release in an ordinary pass");
      out = hold_out[bad_level];
      fault_halt_mask = 4'b0001;
      another_round(MC_INSTRUMENT, 16'd0, 8'd0, 32'd25);
      if (hold_live[bad_level] || hold_out[bad_level] || level_mem[bad_level].valid) begin
        fail("held level left after the recovery");
      end
      if (releases != int'(out)) fail($sformatf("%0d releases, want %0d", releases, int'(out)));
    end

    // A held record out of the book whose body does not decode is left alone
    // by another instrument's recovery and released by its own
    if (scenario == "held_damaged") begin
      if (!hold_out[bad_level]) fail("cut level not held out of the book");
      body_bad[bad_level] = 1;
      fault_halt_mask = 4'b0010;
      another_round(MC_INSTRUMENT, 16'd1, 8'd1, 32'd20);
      if (marks_sent != 0 || releases != 0) begin
        fail($sformatf("%0d marks and %0d releases by the other recovery", marks_sent, releases));
      end
      fault_halt_mask = 4'b0011;
      another_round(MC_INSTRUMENT, 16'd0, 8'd0, 32'd25);
      if (releases != 1 || hold_out[bad_level]) fail("damaged held record not released");
      if (marks_sent != 0) fail("damaged held record marked lost");
    end

    buckets_after = 0;
    for (int b = 0; b < TB_BUCKET_COUNT; b++) buckets_after += int'(!bucket_free[b]);

    // Every level of the cancelled instrument goes, the damaged one too
    if (scenario == "ecc") begin
      if (valid_levels() != LEVELS_USED - levels_of_zero) begin
        fail($sformatf(
             "%0d levels after the purge, want %0d", valid_levels(), LEVELS_USED - levels_of_zero));
      end
      if (bad_slots != '0) fail("damaged status words left in place");
      if (dropped.size() == 0) fail("no order in a damaged slot");
    end
    if ((scenario == "compact" || scenario == "compact_only" || scenario == "ecc_compact")
        && (merges == 0 || handle_moves == 0))
      fail("no bucket was merged");
    if (scenario == "ecc_compact" && (bad_slots != '0 || dropped.size() != 1))
      fail("damaged slot not recovered by compaction");
    if (!(scenario == "compact" || scenario == "compact_only" || scenario == "ecc_compact")
        && merges != 0)
      fail("merge above the low-water mark or with nothing to merge");
    $display("%s: %0d records, %0d deltas, %0d grants, buckets %0d -> %0d, %0d merges", test_name,
             got_records.size(), got_deltas.size(), grants, buckets_before, buckets_after, merges);
    $display("%s: %0d buckets and %0d orders lost, %0d deletes faulted", test_name,
             seen_lost_buckets, seen_lost_orders, deletes_faulted);

    // With long holds a level operation must have passed a waiting bucket
    // request, and in delete_fault a refused and an accepted delete answer
    // must have passed a waiting write
    if (hold_mode) begin
      $display(
          "%s: longest wait %0d, passed by %0d level ops, %0d deletes, %0d refusals, %0d frees",
          test_name, hold_longest, level_ops_past_request, deletes_past_write, refusals_past_write,
          frees_past_write);
      if (level_ops_past_request == 0) fail("no level operation passed a waiting bucket request");
      if (scenario == "delete_fault" && refusals_past_write == 0) begin
        fail("no refused delete passed a waiting bucket write");
      end
      if (scenario == "delete_fault" && frees_past_write == 0) begin
        fail("no chain free followed a delete answered past a waiting write");
      end
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
