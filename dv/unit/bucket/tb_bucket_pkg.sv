// Bucket store testbench classes: reference model, traffic and checking
package tb_bucket_pkg;
  import ldw_pkg::*;

  localparam int WORDS = 1 + 2 * SLOT_COUNT;
  localparam int CLIENTS = 2;
  localparam int PORTS = WALK_COUNT + CLIENTS;

  function automatic int attr_word(int slot);
    return 1 + slot;
  endfunction

  function automatic int status_word(int slot);
    return 1 + SLOT_COUNT + slot;
  endfunction

  // Slot moved to the newest end of a bucket's time order
  function automatic bucket_link_t move_last(bucket_link_t link, slot_t slot);
    int kept[$];
    for (int i = 0; i < SLOT_COUNT; i++) begin
      if (link.order[i] != slot) kept.push_back(int'(link.order[i]));
    end
    while (kept.size() > SLOT_COUNT - 1) void'(kept.pop_back());
    while (kept.size() < SLOT_COUNT - 1) kept.push_back(0);
    for (int i = 0; i < SLOT_COUNT - 1; i++) link.order[i] = slot_t'(kept[i]);
    link.order[SLOT_COUNT-1] = slot;
    return link;
  endfunction

  function automatic slot_attr_t random_attr();
    slot_attr_t attr;
    attr.order_id = {$urandom(), $urandom()};
    attr.participant = part_t'($urandom());
    attr.firm = firm_t'($urandom());
    attr.stp_key = stp_key_t'($urandom());
    attr.stamp = $urandom();
    return attr;
  endfunction

  // Reference model of the store and its free buckets, written from the
  // operation rules. Contents are what a read must return, plus the bit
  // flips injected since each word was last written.
  class bucket_model;
    int           bucket_count;
    bit           is_free      [];
    int           free_total;
    bucket_word_t word         [];
    bit           attr_known   [] [SLOT_COUNT];
    int           flips        [] [     WORDS];

    function new(int count);
      bucket_count = count;
      is_free = new[count];
      word = new[count];
      attr_known = new[count];
      flips = new[count];
      reset();
    endfunction

    function void reset();
      free_total = bucket_count;
      foreach (is_free[b]) begin
        is_free[b] = 1'b1;
        word[b] = '0;
        foreach (attr_known[b][s]) attr_known[b][s] = 1'b0;
        foreach (flips[b][w]) flips[b][w] = 0;
      end
    endfunction

    function void write_words(int b, bucket_enable_t enable, bucket_word_t data);
      if (enable.link) begin
        word[b].link = data.link;
        flips[b][0]  = 0;
      end
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (enable.attr[s]) begin
          word[b].attr[s] = data.attr[s];
          attr_known[b][s] = 1'b1;
          flips[b][attr_word(s)] = 0;
        end
        if (enable.status[s]) begin
          word[b].status[s] = data.status[s];
          flips[b][status_word(s)] = 0;
        end
      end
    endfunction

    // New bucket: slot 0 valid and newest, the other slots empty
    function void allocate(int b, level_t level, slot_attr_t attr, qty_t quantity);
      bucket_word_t   data;
      bucket_enable_t enable;
      data = '0;
      data.link.level = level;
      for (int i = 0; i < SLOT_COUNT - 1; i++) data.link.order[i] = slot_t'(i + 1);
      data.link.order[SLOT_COUNT-1] = '0;
      data.attr[0] = attr;
      data.status[0] = '{valid: 1'b1, quantity: quantity};
      enable = '{link: 1'b1, attr: SLOT_COUNT'(1), status: '1};
      write_words(b, enable, data);
      is_free[b] = 1'b0;
    endfunction

    function void link_next(int prev, int next);
      bucket_word_t data;
      data = word[prev];
      data.link.has_next = 1'b1;
      data.link.next = bucket_t'(next);
      write_words(prev, '{link: 1'b1, attr: '0, status: '0}, data);
    endfunction

    function void insert(int b, slot_t slot, slot_attr_t attr, slot_status_t status);
      bucket_word_t   data;
      bucket_enable_t enable;
      data = word[b];
      data.link = move_last(word[b].link, slot);
      data.attr[slot] = attr;
      data.status[slot] = status;
      enable = '0;
      enable.link = 1'b1;
      enable.attr[slot] = 1'b1;
      enable.status[slot] = 1'b1;
      write_words(b, enable, data);
    endfunction

    function void release_bucket(int b);
      is_free[b] = 1'b1;
      free_total++;
    endfunction

    // Flags of one read after masking the attribute words of empty slots
    function void read_flags(int b, bucket_enable_t read, output bucket_enable_t corrected,
                             output bucket_enable_t uncorrectable);
      corrected = '0;
      uncorrectable = '0;
      if (read.link) begin
        corrected.link = flips[b][0] == 1;
        uncorrectable.link = flips[b][0] >= 2;
      end
      for (int s = 0; s < SLOT_COUNT; s++) begin
        bit empty;
        if (read.status[s]) begin
          corrected.status[s] = flips[b][status_word(s)] == 1;
          uncorrectable.status[s] = flips[b][status_word(s)] >= 2;
        end
        empty = read.status[s] && flips[b][status_word(s)] < 2 && !word[b].status[s].valid;
        if (read.attr[s] && !empty) begin
          corrected.attr[s] = flips[b][attr_word(s)] == 1;
          uncorrectable.attr[s] = flips[b][attr_word(s)] >= 2;
        end
      end
    endfunction
  endclass

  // A level's bucket chain, owned by one port at a time
  class chain;
    int     buckets       [$];
    int     owner;
    bit     alloc_pending;
    level_t level;
  endclass

  // What a port must answer for one accepted request
  class expect_item;
    int             port;
    bucket_op_e     op;
    tag_t           tag;
    bucket_status_e status;
    bucket_t        bucket;
    slot_t          slot;
    bit             compare_word;
    bucket_word_t   word;
    bucket_enable_t compare_link_attr_status;
    bucket_enable_t corrected;
    bucket_enable_t uncorrectable;
    chain           owner_chain;
    bit             alloc;
    bit             append;
    bucket_t        prev;
    level_t         level;
    slot_attr_t     attr;
    qty_t           quantity;
  endclass

  class bucket_env;
    virtual ldw_bucket_walk_if walk_vif             [WALK_COUNT];
    virtual ldw_bucket_if      client_vif           [   CLIENTS];
    virtual ldw_ecc_if         ecc_vif;

    bucket_model               model;
    int                        bucket_count;
    int                        errors;
    bit                        verbose;
    int                        cycle;

    // Requests waiting for their handshake
    bit                        walk_busy            [WALK_COUNT];
    bucket_walk_req_t          walk_request         [WALK_COUNT];
    expect_item                walk_item            [WALK_COUNT];
    int                        unlink_bucket        [WALK_COUNT];
    bit                        unlink_waiting       [WALK_COUNT];
    bit                        client_busy          [   CLIENTS];
    bucket_req_t               client_request       [   CLIENTS];
    int                        request_start        [     PORTS];

    // Expected answers
    expect_item                walk_expect          [WALK_COUNT];
    expect_item                client_expect        [   CLIENTS] [$];
    ecc_event_t                ecc_expect           [         $];
    int                        free_link_flips[int];
    int                        cut_links[int];
    bucket_rsp_t               client_log           [   CLIENTS] [$];
    expect_item                last_alloc           [   CLIENTS];
    chain                      issued_chain         [   CLIENTS];

    // Traffic
    chain                      chains               [         $];
    int                        random_percent       [     PORTS];
    int                        ready_percent        [   CLIENTS];
    bit                        walk_reads_only;
    bit                        client_reads_only;
    int                        flip_percent;
    level_t                    next_level;

    // Measurements
    int                        accepted             [     PORTS];
    int                        max_wait             [     PORTS];
    int                        last_prg_accept;
    int                        min_prg_gap;
    int                        fault_count;
    int                        full_count;
    int                        corrected_events;
    int                        uncorrectable_events;

    function new(int count);
      bucket_count = count;
      model = new(count);
      next_level = 1;
      clear();
    endfunction

    // Forget everything in flight, as after a reset
    function void clear();
      model.reset();
      chains.delete();
      ecc_expect.delete();
      free_link_flips.delete();
      cut_links.delete();
      for (int p = 0; p < WALK_COUNT; p++) begin
        walk_busy[p] = 0;
        walk_expect[p] = null;
        unlink_waiting[p] = 0;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        client_busy[c] = 0;
        client_expect[c].delete();
        client_log[c].delete();
        issued_chain[c]  = null;
        ready_percent[c] = 100;
      end
      for (int p = 0; p < PORTS; p++) begin
        random_percent[p] = 0;
        accepted[p] = 0;
        max_wait[p] = 0;
      end
      walk_reads_only = 0;
      client_reads_only = 0;
      flip_percent = 0;
      last_prg_accept = -1000;
      min_prg_gap = 1000;
    endfunction

    function void fail(string message);
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    function bit idle();
      foreach (walk_busy[p]) if (walk_busy[p] || walk_expect[p] != null) return 0;
      foreach (client_busy[c]) if (client_busy[c] || client_expect[c].size() != 0) return 0;
      return ecc_expect.size() == 0;
    endfunction

    // Requests from directed tests
    function void issue_walk(int p, bucket_walk_req_t req);
      walk_busy[p] = 1;
      walk_request[p] = req;
      request_start[p] = cycle;
    endfunction

    function void issue_client(int c, bucket_req_t req);
      client_busy[c] = 1;
      client_request[c] = req;
      request_start[WALK_COUNT+c] = cycle;
    endfunction

    // Expected read of one bucket
    function expect_item expect_read(int b, bucket_enable_t read);
      expect_item item;
      item = new();
      item.bucket = bucket_t'(b);
      item.compare_word = 1;
      item.word = model.word[b];
      model.read_flags(b, read, item.corrected, item.uncorrectable);
      item.compare_link_attr_status = read;
      if (item.uncorrectable.link) item.compare_link_attr_status.link = 0;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (item.uncorrectable.status[s]) begin
          item.compare_link_attr_status.status[s] = 0;
          item.compare_link_attr_status.attr[s]   = 0;
        end
        if (!model.word[b].status[s].valid || item.uncorrectable.attr[s] ||
            !model.attr_known[b][s]) begin
          item.compare_link_attr_status.attr[s] = 0;
        end
      end
      item.status = item.uncorrectable != '0 ? BKT_FAULT : BKT_OK;
      return item;
    endfunction

    function void expect_events(int b, instr_t instrument, bucket_enable_t corrected,
                                bucket_enable_t uncorrectable);
      bit c[WORDS];
      bit u[WORDS];
      c[0] = corrected.link;
      u[0] = uncorrectable.link;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        c[attr_word(s)]   = corrected.attr[s];
        u[attr_word(s)]   = uncorrectable.attr[s];
        c[status_word(s)] = corrected.status[s];
        u[status_word(s)] = uncorrectable.status[s];
      end
      for (int w = 0; w < WORDS; w++) begin
        if (c[w] || u[w]) begin
          ecc_event_t e;
          e.uncorrectable = u[w];
          e.ram_id = w == 0 ? RAM_BUCKET_LINK : (w <= SLOT_COUNT ? RAM_BUCKET_ATTR : RAM_BUCKET_STAT);
          e.address = RAM_ADDR_W'(b);
          e.instrument_valid = 1'b1;
          e.instrument = instrument;
          ecc_expect.push_back(e);
        end
      end
    endfunction

    function void compare_word(string where, expect_item item, bucket_word_t word,
                               bucket_enable_t corrected, bucket_enable_t uncorrectable);
      if (corrected != item.corrected || uncorrectable != item.uncorrectable) begin
        fail($sformatf(
             "%s bucket %0d flags corrected %h/%h uncorrectable %h/%h",
             where,
             item.bucket,
             corrected,
             item.corrected,
             uncorrectable,
             item.uncorrectable
             ));
      end
      if (!item.compare_word) return;
      if (item.compare_link_attr_status.link && word.link != item.word.link) begin
        fail($sformatf(
             "%s bucket %0d link %p expected %p", where, item.bucket, word.link, item.word.link));
      end
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (item.compare_link_attr_status.status[s] && word.status[s] != item.word.status[s]) begin
          fail($sformatf(
               "%s bucket %0d status[%0d] %p expected %p",
               where,
               item.bucket,
               s,
               word.status[s],
               item.word.status[s]
               ));
        end
        if (item.compare_link_attr_status.attr[s] && word.attr[s] != item.word.attr[s]) begin
          fail($sformatf("%s bucket %0d attr[%0d] differs", where, item.bucket, s));
        end
      end
    endfunction

    // Walk request accepted: apply it and note the answer due next cycle
    function void accept_walk(int p, bucket_walk_req_t req);
      int b;
      b = int'(req.bucket);
      unique case (req.op)
        BW_READ: begin
          expect_item item;
          item = expect_read(b, '1);
          item.bucket = req.bucket;
          expect_events(b, req.instrument, item.corrected, item.uncorrectable);
          walk_item[p] = item;
        end
        BW_WRITE: model.write_words(b, req.enable, req.word);
        BW_FREE_CHAIN: free_chain(int'(req.bucket), int'(req.tail), int'(req.count));
        default: ;
      endcase
    endfunction

    function void free_chain(int head, int tail, int count);
      int b;
      b = head;
      for (int i = 0; i < count; i++) begin
        if (model.is_free[b]) fail($sformatf("freeing free bucket %0d", b));
        for (int w = 1; w < WORDS; w++) model.flips[b][w] = 0;
        for (int s = 0; s < SLOT_COUNT; s++) model.attr_known[b][s] = 1'b0;
        if (model.flips[b][0] == 1 && b != tail) free_link_flips[b] = 1;
        model.release_bucket(b);
        if (i + 1 < count) b = int'(model.word[b].link.next);
      end
      if (b != tail) fail($sformatf("chain from %0d does not end at %0d", head, tail));
      model.flips[tail][0]  = 0;
      model.word[tail].link = '0;
    endfunction

    function void accept_client(int c, bucket_req_t req);
      expect_item item;
      int b;
      b = int'(req.bucket);
      unique case (req.op)
        BKT_READ: begin
          item = expect_read(b, '1);
          expect_events(b, req.instrument, item.corrected, item.uncorrectable);
        end
        BKT_WRITE: begin
          item = new();
          item.status = BKT_OK;
          model.write_words(b, req.enable, req.word);
        end
        BKT_INSERT: begin
          item = expect_read(b, '{link: 1'b1, attr: '0, status: '0});
          item.compare_word = 0;
          expect_events(b, req.instrument, item.corrected, item.uncorrectable);
          if (item.status == BKT_OK) begin
            model.insert(b, req.slot, req.word.attr[req.slot], req.word.status[req.slot]);
          end else begin
            fault_count++;
          end
        end
        BKT_ALLOC: begin
          item = new();
          item.alloc = 1;
          item.level = req.level;
          item.attr = req.word.attr[0];
          item.quantity = req.word.status[0].quantity;
          item.append = req.prev_valid;
          if (model.free_total == 0) begin
            item.status = BKT_FULL;
            item.alloc  = 0;
            full_count++;
          end else if (req.prev_valid) begin
            int prev;
            prev = int'(req.prev);
            model.read_flags(prev, '{link: 1'b1, attr: '0, status: '0}, item.corrected,
                             item.uncorrectable);
            expect_events(prev, req.instrument, item.corrected, item.uncorrectable);
            item.bucket = req.prev;
            if (item.uncorrectable.link) begin
              item.status = BKT_FAULT;
              item.alloc  = 0;
              fault_count++;
            end else begin
              item.status = BKT_OK;
              model.free_total--;
            end
          end else begin
            item.status = BKT_OK;
            model.free_total--;
          end
        end
        BKT_FREE_CHAIN: begin
          item = new();
          item.status = BKT_OK;
          free_chain(b, int'(req.tail), int'(req.count));
        end
        default: begin
          item = new();
          item.status = BKT_FAULT;
        end
      endcase
      item.port = WALK_COUNT + c;
      item.op = req.op;
      item.tag = req.tag;
      item.bucket = req.bucket;
      item.slot = req.slot;
      item.prev = req.prev;
      if (item.op == BKT_ALLOC) item.owner_chain = issued_chain[c];
      issued_chain[c] = null;
      client_expect[c].push_back(item);
    endfunction

    function void check_client_response(int c, bucket_rsp_t rsp);
      expect_item item;
      if (client_expect[c].size() == 0) begin
        fail($sformatf("client %0d answer with nothing outstanding", c));
        return;
      end
      item = client_expect[c].pop_front();
      client_log[c].push_back(rsp);
      if (rsp.tag != item.tag)
        fail($sformatf("client %0d tag %0d expected %0d", c, rsp.tag, item.tag));
      if (rsp.status != item.status) begin
        fail($sformatf(
             "client %0d op %s status %s expected %s",
             c,
             item.op.name(),
             rsp.status.name(),
             item.status.name()
             ));
      end
      if (!(item.op == BKT_ALLOC && item.status == BKT_OK) &&
          (rsp.bucket != item.bucket || rsp.slot != item.slot)) begin
        fail($sformatf(
             "client %0d %s answer names bucket %0d slot %0d",
             c,
             item.op.name(),
             rsp.bucket,
             rsp.slot
             ));
      end
      if (item.op == BKT_READ)
        compare_word($sformatf("client %0d read", c), item, rsp.word, rsp.corrected,
                     rsp.uncorrectable);
      if (item.op == BKT_INSERT || (item.op == BKT_ALLOC && item.append &&
                                    item.status != BKT_FULL)) begin
        if (rsp.corrected.link != item.corrected.link ||
            rsp.uncorrectable.link != item.uncorrectable.link) begin
          fail($sformatf("client %0d %s link flags differ", c, item.op.name()));
        end
      end
      if (item.op == BKT_ALLOC && item.status == BKT_OK) begin
        int n;
        n = int'(rsp.bucket);
        if (rsp.slot != '0) fail("allocation slot not 0");
        if (n >= bucket_count || !model.is_free[n]) begin
          fail($sformatf("allocated bucket %0d is not free", n));
        end else begin
          model.allocate(n, item.level, item.attr, item.quantity);
          if (item.append) model.link_next(int'(item.prev), n);
          if (item.owner_chain != null) item.owner_chain.buckets.push_back(n);
        end
      end
      if (item.op == BKT_ALLOC && item.owner_chain != null) begin
        item.owner_chain.alloc_pending = 0;
        if (item.owner_chain.buckets.size() == 0) drop_chain(item.owner_chain);
      end
      if (item.op == BKT_ALLOC) last_alloc[c] = item;
    endfunction

    function void drop_chain(chain ch);
      foreach (chains[i]) begin
        if (chains[i] == ch) begin
          chains.delete(i);
          return;
        end
      end
    endfunction

    function void check_ecc(ecc_event_t e);
      if (verbose) $display("%0d ecc %p", cycle, e);
      if (e.uncorrectable) uncorrectable_events++;
      else corrected_events++;
      if (!e.instrument_valid) begin
        // Free-list refill of a bucket freed with a flipped link
        if (e.ram_id == RAM_BUCKET_LINK && !e.uncorrectable && free_link_flips.exists(
                int'(e.address)
            )) begin
          free_link_flips.delete(int'(e.address));
        end else if (e.ram_id == RAM_BUCKET_LINK && e.uncorrectable && cut_links.exists(
                int'(e.address)
            )) begin
          // Free-list refill of a link damaged beyond repair
          cut_links.delete(int'(e.address));
        end else begin
          fail($sformatf("unexpected background ECC event %p", e));
        end
        return;
      end
      if (ecc_expect.size() == 0) begin
        fail($sformatf("unexpected ECC event %p", e));
        return;
      end
      if (e != ecc_expect[0]) fail($sformatf("ECC event %p expected %p", e, ecc_expect[0]));
      void'(ecc_expect.pop_front());
    endfunction

    // Posedge: answers first, then handshakes
    function void sample ();
      for (int p = 0; p < WALK_COUNT; p++) begin
        if (walk_expect[p] != null) begin
          if (!walk_vif[p].rsp_valid) begin
            fail($sformatf("walk %0d read answer missing one cycle after the grant", p));
          end else begin
            compare_word($sformatf("walk %0d read", p), walk_expect[p], walk_vif[p].rsp.word,
                         walk_vif[p].rsp.corrected, walk_vif[p].rsp.uncorrectable);
          end
        end else if (walk_vif[p].rsp_valid) begin
          fail($sformatf("walk %0d answer without a read", p));
        end
        walk_expect[p] = null;
      end

      for (int c = 0; c < CLIENTS; c++) begin
        if (client_vif[c].rsp_valid && client_vif[c].rsp_ready) begin
          if (verbose) begin
            $display("%0d client%0d answer %s bucket %0d", cycle, c,
                     client_vif[c].rsp.status.name(), client_vif[c].rsp.bucket);
          end
          check_client_response(c, client_vif[c].rsp);
        end
      end

      if (ecc_vif.valid) check_ecc(ecc_vif.ecc);

      for (int p = 0; p < WALK_COUNT; p++) begin
        if (walk_vif[p].req_valid && walk_vif[p].req_ready) begin
          walk_item[p] = null;
          if (verbose) begin
            $display("%0d walk%0d accept %s bucket %0d tail %0d count %0d", cycle, p,
                     walk_vif[p].req.op.name(), walk_vif[p].req.bucket, walk_vif[p].req.tail,
                     walk_vif[p].req.count);
          end
          accept_walk(p, walk_vif[p].req);
          walk_expect[p] = walk_item[p];
          walk_busy[p]   = 0;
          note_accept(p);
        end
      end

      for (int c = 0; c < CLIENTS; c++) begin
        if (client_vif[c].req_valid && client_vif[c].req_ready) begin
          if (verbose) begin
            $display("%0d client%0d accept %s bucket %0d prev %0d/%0d tail %0d count %0d", cycle,
                     c, client_vif[c].req.op.name(), client_vif[c].req.bucket,
                     client_vif[c].req.prev_valid, client_vif[c].req.prev, client_vif[c].req.tail,
                     client_vif[c].req.count);
          end
          accept_client(c, client_vif[c].req);
          client_busy[c] = 0;
          note_accept(WALK_COUNT + c);
          if (c == 1) begin
            if (cycle - last_prg_accept < min_prg_gap) min_prg_gap = cycle - last_prg_accept;
            last_prg_accept = cycle;
          end
        end
      end
      cycle++;
    endfunction

    // Requests still waiting count towards the longest wait
    function void note_waiting();
      for (int p = 0; p < WALK_COUNT; p++) begin
        if (walk_busy[p] && cycle - request_start[p] > max_wait[p]) begin
          max_wait[p] = cycle - request_start[p];
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (client_busy[c] && cycle - request_start[WALK_COUNT+c] > max_wait[WALK_COUNT+c]) begin
          max_wait[WALK_COUNT+c] = cycle - request_start[WALK_COUNT+c];
        end
      end
    endfunction

    function void note_accept(int p);
      int wait_cycles;
      wait_cycles = cycle - request_start[p];
      accepted[p]++;
      if (wait_cycles > max_wait[p]) max_wait[p] = wait_cycles;
    endfunction

    // Negedge: present requests and answer readiness
    function void drive();
      for (int p = 0; p < WALK_COUNT; p++) begin
        if (!walk_busy[p] && unlink_waiting[p]) begin
          follow_unlink(p);
        end else if (!walk_busy[p] && random_percent[p] > 0 && $urandom_range(
                99
            ) < random_percent[p]) begin
          random_walk(p);
        end
        walk_vif[p].req_valid = walk_busy[p];
        walk_vif[p].req = walk_busy[p] ? walk_request[p] : '0;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (!client_busy[c] && random_percent[WALK_COUNT+c] > 0 && $urandom_range(
                99
            ) < random_percent[WALK_COUNT+c]) begin
          random_client(c);
        end
        client_vif[c].req_valid = client_busy[c];
        client_vif[c].req = client_busy[c] ? client_request[c] : '0;
        client_vif[c].rsp_ready = $urandom_range(99) < ready_percent[c];
      end
    endfunction

    // Chains of one port that nothing is waiting on
    function void owned(int port, ref chain result[$]);
      result.delete();
      foreach (chains[i]) begin
        if (chains[i].owner == port && !chains[i].alloc_pending) result.push_back(chains[i]);
      end
    endfunction

    function bucket_word_t random_word();
      bucket_word_t w;
      w.link = '0;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        w.attr[s]   = random_attr();
        w.status[s] = '{valid: 1'($urandom()), quantity: $urandom()};
      end
      return w;
    endfunction

    // Write of random words that keeps the chain links and never leaves a
    // valid slot with an attribute word that was never written
    function void random_write(int b, output bucket_enable_t enable, output bucket_word_t data);
      enable = bucket_enable_t'($urandom());
      data = random_word();
      data.link = model.word[b].link;
      data.link.level = level_t'($urandom());
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (enable.status[s] && data.status[s].valid && !model.attr_known[b][s]) enable.attr[s] = 1;
      end
    endfunction

    function void random_walk(int p);
      chain mine[$];
      chain ch;
      bucket_walk_req_t req;
      int pick;
      owned(p, mine);
      if (mine.size() == 0) return;
      ch = mine[$urandom_range(mine.size()-1)];
      req = '0;
      req.instrument = instr_t'($urandom());
      req.bucket = bucket_t'(ch.buckets[$urandom_range(ch.buckets.size()-1)]);
      pick = walk_reads_only ? 0 : $urandom_range(99);
      if (pick < 70) begin
        req.op = BW_READ;
      end else if (pick < 85) begin
        req.op = BW_WRITE;
        random_write(int'(req.bucket), req.enable, req.word);
      end else if (pick < 90 && ch.buckets.size() >= 3) begin
        // Unlink a middle bucket: rewrite its predecessor, then free it alone
        int index;
        int prev;
        int x;
        index = $urandom_range(ch.buckets.size() - 2, 1);
        prev = ch.buckets[index-1];
        x = ch.buckets[index];
        req.op = BW_WRITE;
        req.bucket = bucket_t'(prev);
        req.enable = '{link: 1'b1, attr: '0, status: '0};
        req.word = '0;
        req.word.link = model.word[prev].link;
        req.word.link.next = model.word[x].link.next;
        req.word.link.has_next = model.word[x].link.has_next;
        ch.buckets.delete(index);
        pending_unlink(p, x);
      end else if (pick < 94) begin
        req.op = BW_FREE_CHAIN;
        req.bucket = bucket_t'(ch.buckets[0]);
        req.tail = bucket_t'(ch.buckets[$]);
        req.count = CHAIN_COUNT_W'(ch.buckets.size());
        drop_chain(ch);
      end else begin
        // Hand the chain to another port, with nothing of ours in flight on it
        ch.owner = $urandom_range(PORTS - 1);
        return;
      end
      issue_walk(p, req);
    endfunction

    function void pending_unlink(int p, int x);
      chain single;
      single = new();
      single.buckets.push_back(x);
      single.owner = -1 - p;
      single.level = '0;
      chains.push_back(single);
      unlink_bucket[p]  = x;
      unlink_waiting[p] = 1;
    endfunction

    function void random_client(int c);
      chain mine[$];
      chain ch;
      bucket_req_t req;
      int pick;
      int port;
      port = WALK_COUNT + c;
      owned(port, mine);
      req = '0;
      req.tag = tag_t'($urandom());
      req.instrument = instr_t'($urandom());
      pick = $urandom_range(99);
      if (client_reads_only) begin
        if (mine.size() == 0) return;
        pick = 30;
      end else if (mine.size() == 0 || pick < 12) begin
        // New level
        begin
          ch = new();
          ch.owner = port;
          ch.alloc_pending = 1;
          ch.level = next_level++;
          chains.push_back(ch);
          req.op = BKT_ALLOC;
          req.level = ch.level;
          req.word.attr[0] = random_attr();
          req.word.status[0] = '{valid: 1'b1, quantity: $urandom()};
          issued_chain[c] = ch;
          issue_client(c, req);
          return;
        end
      end
      if (mine.size() == 0) return;
      ch = mine[$urandom_range(mine.size()-1)];
      req.bucket = bucket_t'(ch.buckets[$urandom_range(ch.buckets.size()-1)]);
      if (pick < 22) begin
        req.op = BKT_ALLOC;
        req.level = ch.level;
        req.prev_valid = 1'b1;
        req.prev = bucket_t'(ch.buckets[$]);
        req.word.attr[0] = random_attr();
        req.word.status[0] = '{valid: 1'b1, quantity: $urandom()};
        ch.alloc_pending = 1;
        issued_chain[c] = ch;
      end else if (pick < 50) begin
        req.op = BKT_READ;
      end else if (pick < 70) begin
        req.op = BKT_INSERT;
        req.slot = slot_t'($urandom());
        req.word.attr[req.slot] = random_attr();
        req.word.status[req.slot] = '{valid: 1'b1, quantity: $urandom()};
      end else if (pick < 82) begin
        req.op = BKT_WRITE;
        random_write(int'(req.bucket), req.enable, req.word);
      end else if (pick < 90) begin
        req.op = BKT_FREE_CHAIN;
        req.bucket = bucket_t'(ch.buckets[0]);
        req.tail = bucket_t'(ch.buckets[$]);
        req.count = CHAIN_COUNT_W'(ch.buckets.size());
        drop_chain(ch);
      end else begin
        ch.owner = $urandom_range(PORTS - 1);
        return;
      end
      issue_client(c, req);
    endfunction

    // Second half of an unlink, issued once the predecessor write is taken
    function void follow_unlink(int p);
      bucket_walk_req_t req;
      req = '0;
      req.op = BW_FREE_CHAIN;
      req.bucket = bucket_t'(unlink_bucket[p]);
      req.tail = bucket_t'(unlink_bucket[p]);
      req.count = 1;
      foreach (chains[i]) begin
        if (chains[i].owner == -1 - p) begin
          chains.delete(i);
          break;
        end
      end
      unlink_waiting[p] = 0;
      issue_walk(p, req);
    endfunction
  endclass

endpackage
