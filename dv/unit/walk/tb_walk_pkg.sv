// Walk testbench classes: the book held by the bucket and level models, and
// the reference sweep
package tb_walk_pkg;
  import ldw_pkg::*;

  localparam int TB_BUCKETS = 2048;
  localparam int TB_LEVELS = 256;

  typedef struct {
    order_id_t order_id;
    part_t     participant;
    firm_t     firm;
    stp_key_t  stp_key;
    gen_t      stamp;
    qty_t      quantity;
    bucket_t   bucket;
    slot_t     slot;
  } tb_order_t;

  // Order as it should rest after the sweep
  typedef struct {
    order_id_t order_id;
    qty_t      quantity;
  } tb_rest_t;

  typedef oid_delete_t delete_list_t[$];

  function automatic side_e other_side(side_e side);
    return (side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
  endfunction

  // Buckets, level records and the price index, as the servers hold them
  class walk_store;
    bucket_word_t  words              [TB_BUCKETS];
    bit            free_bucket        [TB_BUCKETS];
    bit            bad_read           [TB_BUCKETS];
    int            bucket_reads       [TB_BUCKETS];
    int            bucket_writes      [TB_BUCKETS];
    int            free_list          [         $];
    level_rec_t    records            [ TB_LEVELS];
    bit            level_live         [ TB_LEVELS];
    int            free_levels        [         $];
    int            errors;

    // Level deletes answered other than LVL_OK keep their level and chain
    level_status_e delete_answer[int];
    bit            kept_level         [ TB_LEVELS];
    bit            kept_bucket        [TB_BUCKETS];

    function new();
      reset();
    endfunction

    function void reset();
      free_list.delete();
      free_levels.delete();
      for (int b = 0; b < TB_BUCKETS; b++) begin
        words[b] = garbage_word();
        free_bucket[b] = 1'b1;
        bad_read[b] = 1'b0;
        bucket_reads[b] = 0;
        bucket_writes[b] = 0;
        kept_bucket[b] = 1'b0;
        free_list.push_back(b);
      end
      free_list.shuffle();
      for (int l = 0; l < TB_LEVELS; l++) begin
        records[l] = '0;
        level_live[l] = 1'b0;
        kept_level[l] = 1'b0;
        free_levels.push_back(l);
      end
      free_levels.shuffle();
      delete_answer.delete();
      errors = 0;
    endfunction

    function bucket_word_t garbage_word();
      bucket_word_t word;
      logic [$bits(bucket_word_t)-1:0] bits;
      for (int i = 0; i < $bits(bucket_word_t); i += 32) begin
        for (int j = 0; j < 32 && i + j < $bits(bucket_word_t); j++) begin
          bits[i+j] = $urandom_range(0, 1);
        end
      end
      word = bucket_word_t'(bits);
      return word;
    endfunction

    function int alloc_bucket();
      int b;
      b = free_list.pop_front();
      free_bucket[b] = 1'b0;
      words[b] = garbage_word();
      return b;
    endfunction

    // Lay the orders of a level into buckets, per_bucket[i] live slots in
    // bucket i, in a random slot order with holes between them
    function int build_level(instr_t instrument, side_e side, price_t price,
                             ref tb_order_t orders[$], input int per_bucket[$]);
      int level;
      int next_order;
      int buckets[$];
      level_rec_t record;
      next_order = 0;
      for (int i = 0; i < per_bucket.size(); i++) begin
        buckets.push_back(alloc_bucket());
      end
      for (int i = 0; i < per_bucket.size(); i++) begin
        int b;
        int slots[$];
        int live_positions[$];
        int positions[$];
        b = buckets[i];
        slots = '{0, 1, 2, 3};
        slots.shuffle();
        positions = '{0, 1, 2, 3};
        positions.shuffle();
        for (int k = 0; k < per_bucket[i]; k++) live_positions.push_back(positions[k]);
        live_positions.sort();
        for (int p = 0; p < SLOT_COUNT; p++) begin
          words[b].link.order[p] = slot_t'(slots[p]);
          words[b].status[slots[p]].valid = 1'b0;
        end
        foreach (live_positions[k]) begin
          int s;
          s = slots[live_positions[k]];
          words[b].attr[s].order_id = orders[next_order].order_id;
          words[b].attr[s].participant = orders[next_order].participant;
          words[b].attr[s].firm = orders[next_order].firm;
          words[b].attr[s].stp_key = orders[next_order].stp_key;
          words[b].attr[s].stamp = orders[next_order].stamp;
          words[b].status[s].valid = 1'b1;
          words[b].status[s].quantity = orders[next_order].quantity;
          orders[next_order].bucket = bucket_t'(b);
          orders[next_order].slot = slot_t'(s);
          next_order++;
        end
        words[b].link.level = '0;
        words[b].link.has_next = i + 1 < per_bucket.size();
        words[b].link.next = (i + 1 < per_bucket.size()) ? bucket_t'(buckets[i+1])
            : bucket_t'($urandom_range(0, TB_BUCKETS - 1));
      end
      if (next_order != orders.size()) begin
        $display("ERROR tb: build_level placed %0d of %0d orders", next_order, orders.size());
        errors++;
      end
      level = free_levels.pop_front();
      foreach (buckets[i]) words[buckets[i]].link.level = level_t'(level);
      record = '0;
      record.valid = 1'b1;
      record.instrument = instrument;
      record.side = side;
      record.price = price;
      record.head = bucket_t'(buckets[0]);
      record.tail = bucket_t'(buckets[$]);
      for (int s = 0; s < SLOT_COUNT; s++) begin
        record.tail_free[s] = !words[buckets[$]].status[s].valid;
      end
      record.bucket_count = CHAIN_COUNT_W'(buckets.size());
      record.order_count  = LEVEL_COUNT_W'(orders.size());
      foreach (orders[k]) record.total_quantity += LEVEL_TOTAL_W'(orders[k].quantity);
      records[level] = record;
      level_live[level] = 1'b1;
      return level;
    endfunction

    function int find_level(instr_t instrument, side_e side, price_t price);
      for (int l = 0; l < TB_LEVELS; l++) begin
        if (level_live[l] && records[l].instrument == instrument && records[l].side == side
            && records[l].price == price) begin
          return l;
        end
      end
      return -1;
    endfunction

    // Next level strictly worse than price: asks go up, bids go down
    function int next_level(instr_t instrument, side_e side, price_t price);
      int best;
      best = -1;
      for (int l = 0; l < TB_LEVELS; l++) begin
        if (level_live[l] && records[l].instrument == instrument && records[l].side == side) begin
          if (side == SIDE_SELL && records[l].price > price) begin
            if (best < 0 || records[l].price < records[best].price) best = l;
          end
          if (side == SIDE_BUY && records[l].price < price) begin
            if (best < 0 || records[l].price > records[best].price) best = l;
          end
        end
      end
      return best;
    endfunction

    // Live orders of a level in time order
    function void level_orders(int level, ref tb_order_t out[$]);
      int b;
      int guard;
      out.delete();
      b = records[level].head;
      guard = 0;
      forever begin
        for (int p = 0; p < SLOT_COUNT; p++) begin
          slot_t s;
          s = words[b].link.order[p];
          if (words[b].status[s].valid) begin
            tb_order_t o;
            o.order_id = words[b].attr[s].order_id;
            o.participant = words[b].attr[s].participant;
            o.firm = words[b].attr[s].firm;
            o.stp_key = words[b].attr[s].stp_key;
            o.stamp = words[b].attr[s].stamp;
            o.quantity = words[b].status[s].quantity;
            o.bucket = bucket_t'(b);
            o.slot = s;
            out.push_back(o);
          end
        end
        if (b == records[level].tail || !words[b].link.has_next) break;
        b = words[b].link.next;
        guard++;
        if (guard > TB_BUCKETS) begin
          $display("ERROR tb: level %0d chain does not end", level);
          errors++;
          break;
        end
      end
    endfunction

    // Chain, counts and free state of one live level
    function int check_level(int level, ref bit reached[TB_BUCKETS]);
      int b;
      int count;
      int orders;
      int failures;
      logic [LEVEL_TOTAL_W-1:0] total;
      level_rec_t record;
      record = records[level];
      b = record.head;
      count = 0;
      orders = 0;
      total = '0;
      failures = 0;
      forever begin
        count++;
        if (free_bucket[b]) begin
          $display("ERROR level %0d: bucket %0d is linked and free", level, b);
          failures++;
        end
        if (reached[b]) begin
          $display("ERROR level %0d: bucket %0d linked twice", level, b);
          failures++;
        end
        reached[b] = 1'b1;
        if (words[b].link.level != level_t'(level)) begin
          $display("ERROR level %0d: bucket %0d names level %0d", level, b, words[b].link.level);
          failures++;
        end
        for (int s = 0; s < SLOT_COUNT; s++) begin
          if (words[b].status[s].valid) begin
            orders++;
            total += LEVEL_TOTAL_W'(words[b].status[s].quantity);
            if (words[b].status[s].quantity == '0) begin
              $display("ERROR level %0d: bucket %0d slot %0d live with quantity 0", level, b, s);
              failures++;
            end
          end
        end
        if (b == record.tail) break;
        if (!words[b].link.has_next || count > TB_BUCKETS) begin
          $display("ERROR level %0d: chain ends at %0d before the tail %0d", level, b, record.tail);
          failures++;
          break;
        end
        b = words[b].link.next;
      end
      if (words[record.tail].link.has_next) begin
        $display("ERROR level %0d: tail %0d has a next pointer", level, record.tail);
        failures++;
      end
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (record.tail_free[s] != !words[record.tail].status[s].valid) begin
          $display("ERROR level %0d: tail_free %b does not match the tail", level,
                   record.tail_free);
          failures++;
          break;
        end
      end
      if (count != record.bucket_count) begin
        $display("ERROR level %0d: bucket_count %0d, chain has %0d", level, record.bucket_count,
                 count);
        failures++;
      end
      if (orders != record.order_count || total != record.total_quantity) begin
        $display("ERROR level %0d: record says %0d orders %0d lots, chain has %0d and %0d", level,
                 record.order_count, record.total_quantity, orders, total);
        failures++;
      end
      if (orders == 0) begin
        $display("ERROR level %0d: live with no orders", level);
        failures++;
      end
      return failures;
    endfunction

    // A level whose delete failed keeps its record and its whole chain, and
    // the orders the sweep removed must not read as live
    function int check_kept(int level, ref bit reached[TB_BUCKETS]);
      int b;
      int failures;
      level_rec_t record;
      record = records[level];
      b = record.head;
      failures = 0;
      for (int i = 0; i < int'(record.bucket_count); i++) begin
        if (free_bucket[b]) begin
          $display("ERROR kept level %0d: bucket %0d is free", level, b);
          failures++;
        end
        if (reached[b]) begin
          $display("ERROR kept level %0d: bucket %0d linked twice", level, b);
          failures++;
        end
        reached[b] = 1'b1;
        for (int s = 0; s < SLOT_COUNT; s++) begin
          if (words[b].status[s].valid) begin
            $display("ERROR kept level %0d: bucket %0d slot %0d still holds order %0d", level, b,
                     s, words[b].attr[s].order_id);
            failures++;
          end
        end
        if (i + 1 == int'(record.bucket_count)) begin
          if (bucket_t'(b) != record.tail) begin
            $display("ERROR kept level %0d: chain ends at %0d, not at the tail %0d", level, b,
                     record.tail);
            failures++;
          end
        end else begin
          b = words[b].link.next;
        end
      end
      return failures;
    endfunction

    // Every bucket is either free or in exactly one live chain
    function int check_all();
      bit reached  [TB_BUCKETS];
      int failures;
      failures = errors;
      foreach (reached[b]) reached[b] = 1'b0;
      for (int l = 0; l < TB_LEVELS; l++) begin
        if (level_live[l] && kept_level[l]) failures += check_kept(l, reached);
        else if (level_live[l]) failures += check_level(l, reached);
      end
      for (int b = 0; b < TB_BUCKETS; b++) begin
        if (!reached[b] && !free_bucket[b]) begin
          $display("ERROR bucket %0d leaked: neither free nor linked", b);
          failures++;
        end
      end
      return failures;
    endfunction

    // Bucket port operations of the walk
    function void bucket_write(bucket_walk_req_t req);
      if (free_bucket[req.bucket]) begin
        $display("ERROR walk wrote free bucket %0d", req.bucket);
        errors++;
      end
      if (req.enable.attr != '0) begin
        $display("ERROR walk wrote attribute words of bucket %0d", req.bucket);
        errors++;
      end
      bucket_writes[req.bucket]++;
      if (req.enable.link) words[req.bucket].link = req.word.link;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (req.enable.status[s]) words[req.bucket].status[s] = req.word.status[s];
        if (req.enable.attr[s]) words[req.bucket].attr[s] = req.word.attr[s];
      end
    endfunction

    function void bucket_free_chain(bucket_walk_req_t req);
      int b;
      b = req.bucket;
      for (int i = 0; i < req.count; i++) begin
        if (free_bucket[b]) begin
          $display("ERROR walk freed bucket %0d twice", b);
          errors++;
        end
        if (kept_bucket[b]) begin
          $display("ERROR walk freed bucket %0d of a level whose delete failed", b);
          errors++;
        end
        free_bucket[b] = 1'b1;
        free_list.push_back(b);
        if (i + 1 == req.count) begin
          if (bucket_t'(b) != req.tail) begin
            $display("ERROR chain free from %0d: %0d buckets end at %0d, not %0d", req.bucket,
                     req.count, b, req.tail);
            errors++;
          end
        end else begin
          b = words[b].link.next;
        end
      end
      words[req.tail].link.has_next = 1'b0;
    endfunction

    function bucket_walk_rsp_t bucket_read(bucket_t bucket);
      bucket_walk_rsp_t rsp;
      if (free_bucket[bucket]) begin
        $display("ERROR walk read free bucket %0d", bucket);
        errors++;
      end
      bucket_reads[bucket]++;
      rsp = '0;
      rsp.word = words[bucket];
      if (bad_read[bucket]) rsp.uncorrectable.status[0] = 1'b1;
      return rsp;
    endfunction

    // Level port operations
    function level_rsp_t level_op(level_req_t req);
      level_rsp_t rsp;
      int l;
      rsp = '0;
      rsp.tag = req.tag;
      rsp.status = LVL_OK;
      unique case (req.op)
        LVL_READ: begin
          rsp.level  = req.level;
          rsp.record = level_live[req.level] ? records[req.level] : '0;
          if (!level_live[req.level]) begin
            $display("ERROR walk read free level %0d", req.level);
            errors++;
          end
        end
        LVL_WRITE: begin
          if (!level_live[req.level]) begin
            $display("ERROR walk wrote free level %0d", req.level);
            errors++;
          end
          records[req.level] = req.record;
        end
        LVL_DELETE: begin
          if (!level_live[req.level] || req.record.price != records[req.level].price) begin
            $display("ERROR walk deleted level %0d wrongly", req.level);
            errors++;
          end
          // A failed delete is not carried out
          if (delete_answer.exists(
                  int'(req.level)
              ) && delete_answer[int'(req.level)] != LVL_OK) begin
            rsp.status = delete_answer[int'(req.level)];
            kept_level[req.level] = 1'b1;
            l = records[req.level].head;
            for (int i = 0; i < int'(records[req.level].bucket_count); i++) begin
              kept_bucket[l] = 1'b1;
              l = words[l].link.next;
            end
            return rsp;
          end
          level_live[req.level] = 1'b0;
          records[req.level] = '0;
          free_levels.push_back(req.level);
        end
        LVL_NEXT: begin
          l = next_level(req.instrument, req.side, req.price);
          if (l < 0) begin
            rsp.status = LVL_NOT_FOUND;
          end else begin
            rsp.level = level_t'(l);
            rsp.price = records[l].price;
          end
        end
        default: begin
          $display("ERROR walk sent level op %s", req.op.name());
          errors++;
        end
      endcase
      return rsp;
    endfunction
  endclass

  // Reference sweep, written from the behaviour rules and not from the RTL
  class walk_model;
    record_t     records   [$];
    delta_t      deltas    [$];
    oid_delete_t deletes   [$];
    walk_rsp_t   rsp;
    tb_rest_t    rest[int]     [$];
    bit          gone[int];

    function bit covered(walk_cmd_t cmd, filter_t filters[FILTER_COUNT], tb_order_t o,
                         output gen_t generation);
      bit hit;
      hit = 0;
      generation = '0;
      for (int f = 0; f < FILTER_COUNT; f++) begin
        bit in_scope;
        if (!filters[f].valid || gen_older(cmd.generation, filters[f].generation)) continue;
        unique case (filters[f].scope)
          MC_PARTICIPANT: in_scope = o.participant == filters[f].value;
          MC_FIRM: in_scope = o.firm == filters[f].value;
          MC_STP_KEY: in_scope = o.stp_key == filters[f].value;
          default: in_scope = cmd.instrument == filters[f].instrument;
        endcase
        if (in_scope && gen_older(o.stamp, filters[f].generation)) begin
          if (!hit || gen_older(filters[f].generation, generation)) begin
            generation = filters[f].generation;
          end
          hit = 1;
        end
      end
      return hit;
    endfunction

    function delete_list_t sorted_deletes();
      delete_list_t list;
      list = deletes;
      list.sort(x) with (x.order_id);
      return list;
    endfunction

    function bit own(walk_cmd_t cmd, tb_order_t o);
      unique case (cmd.scope)
        SCOPE_PARTICIPANT: return o.participant == cmd.participant;
        SCOPE_FIRM: return o.firm == cmd.firm;
        default: return o.stp_key == cmd.stp_key && cmd.stp_key != '0;
      endcase
    endfunction

    function bit crosses(walk_cmd_t cmd, price_t price);
      if (cmd.order_type == ORD_MARKET) return 1;
      if (cmd.side == SIDE_BUY) return price <= cmd.limit_price;
      return price >= cmd.limit_price;
    endfunction

    function record_t base(walk_cmd_t cmd, rec_type_e rec_type, tb_order_t o);
      record_t r;
      r = '0;
      r.rec_type = rec_type;
      r.epoch = cmd.epoch;
      r.instrument = cmd.instrument;
      r.order_id = cmd.order_id;
      r.other = o.order_id;
      r.flags[FLAG_SIDE] = cmd.side;
      return r;
    endfunction

    function void remove(walk_cmd_t cmd, tb_order_t o);
      oid_delete_t d;
      d.valid = 1'b1;
      d.instrument = cmd.instrument;
      d.order_id = o.order_id;
      d.handle.valid = 1'b1;
      d.handle.bucket = o.bucket;
      d.handle.slot = o.slot;
      deletes.push_back(d);
    endfunction

    function void run(walk_store store, walk_cmd_t cmd, filter_t filters[FILTER_COUNT]);
      qty_t remaining;
      bit stopped;
      bit traded;
      bit fault;
      bit unfillable;
      int level;
      price_t price;
      side_e resting;
      records.delete();
      deltas.delete();
      deletes.delete();
      rest.delete();
      gone.delete();
      remaining = cmd.quantity;
      stopped = 0;
      traded = 0;
      fault = 0;
      unfillable = 0;
      resting = other_side(cmd.side);
      level = cmd.level;
      price = cmd.level_price;

      while (level >= 0 && !stopped && crosses(
          cmd, price
      )) begin
        tb_order_t orders[$];
        int b;
        bit changed;
        int count;
        logic [LEVEL_TOTAL_W-1:0] total;
        changed = 0;
        count = 0;
        total = '0;
        b = store.records[level].head;
        forever begin
          if (store.bad_read[b]) begin
            fault   = 1;
            stopped = 1;
          end
          for (int p = 0; p < SLOT_COUNT; p++) begin
            slot_t s;
            tb_order_t o;
            gen_t generation;
            record_t r;
            qty_t m;
            s = store.words[b].link.order[p];
            if (!store.words[b].status[s].valid) continue;
            o.order_id = store.words[b].attr[s].order_id;
            o.participant = store.words[b].attr[s].participant;
            o.firm = store.words[b].attr[s].firm;
            o.stp_key = store.words[b].attr[s].stp_key;
            o.stamp = store.words[b].attr[s].stamp;
            o.quantity = store.words[b].status[s].quantity;
            o.bucket = bucket_t'(b);
            o.slot = s;
            if (stopped) begin
              orders.push_back(o);
              continue;
            end
            // Dry pass: only trades count toward the fill. An own order that
            // would stop the sweep or take quantity without a trade ends it
            // unfillable, and like a stopped sweep it reports 0 remaining.
            if (cmd.dry) begin
              if (covered(cmd, filters, o, generation)) continue;
              if (own(cmd, o)) begin
                if (!(cmd.policy inside {POL_CANCEL_OLDEST, POL_SKIP})) begin
                  unfillable = 1;
                  remaining = 0;
                  stopped = 1;
                end
                continue;
              end
              m = (remaining < o.quantity) ? remaining : o.quantity;
              remaining -= m;
              if (remaining == 0) stopped = 1;
              continue;
            end
            if (covered(cmd, filters, o, generation)) begin
              r = '0;
              r.rec_type = REC_MASS_CANCEL;
              r.epoch = cmd.epoch;
              r.instrument = cmd.instrument;
              r.order_id = o.order_id;
              r.other = 64'(generation);
              r.price = store.records[level].price;
              r.quantity = o.quantity;
              r.flags[FLAG_TERMINAL] = 1'b1;
              r.flags[FLAG_SIDE] = resting;
              records.push_back(r);
              remove(cmd, o);
              changed = 1;
              o.quantity = 0;
            end else if (own(cmd, o)) begin
              r = base(cmd, REC_STP, o);
              r.code = code_t'(cmd.policy);
              r.detail = 8'(cmd.scope);
              unique case (cmd.policy)
                POL_CANCEL_OLDEST: begin
                  r.quantity = o.quantity;
                  r.flags[FLAG_TERMINAL_OTHER] = 1'b1;
                  remove(cmd, o);
                  changed = 1;
                  o.quantity = 0;
                end
                POL_CANCEL_BOTH: begin
                  r.price = remaining;
                  r.quantity = o.quantity;
                  r.flags[FLAG_TERMINAL] = 1'b1;
                  r.flags[FLAG_TERMINAL_OTHER] = 1'b1;
                  remove(cmd, o);
                  changed = 1;
                  o.quantity = 0;
                  remaining = 0;
                  stopped = 1;
                end
                POL_DECREMENT: begin
                  m = (remaining < o.quantity) ? remaining : o.quantity;
                  r.price = m;
                  r.quantity = m;
                  remaining -= m;
                  o.quantity -= m;
                  r.flags[FLAG_TERMINAL] = remaining == 0;
                  r.flags[FLAG_TERMINAL_OTHER] = o.quantity == 0;
                  if (o.quantity == 0) remove(cmd, o);
                  changed = 1;
                  if (remaining == 0) stopped = 1;
                end
                POL_SKIP: ;
                default: begin
                  r.price = remaining;
                  r.flags[FLAG_TERMINAL] = 1'b1;
                  remaining = 0;
                  stopped = 1;
                end
              endcase
              records.push_back(r);
            end else begin
              m = (remaining < o.quantity) ? remaining : o.quantity;
              r = base(cmd, REC_TRADE, o);
              r.price = store.records[level].price;
              r.quantity = m;
              remaining -= m;
              o.quantity -= m;
              r.flags[FLAG_TERMINAL] = remaining == 0;
              r.flags[FLAG_TERMINAL_OTHER] = o.quantity == 0;
              if (o.quantity == 0) remove(cmd, o);
              records.push_back(r);
              traded  = 1;
              changed = 1;
              if (remaining == 0) stopped = 1;
            end
            if (o.quantity != 0) orders.push_back(o);
          end
          if (b == store.records[level].tail || !store.words[b].link.has_next) break;
          if (stopped) begin
            // Orders the sweep never reached stay as they are
            for (int nb = store.words[b].link.next;; nb = store.words[nb].link.next) begin
              for (int p = 0; p < SLOT_COUNT; p++) begin
                slot_t s;
                tb_order_t o;
                s = store.words[nb].link.order[p];
                if (!store.words[nb].status[s].valid) continue;
                o.order_id = store.words[nb].attr[s].order_id;
                o.quantity = store.words[nb].status[s].quantity;
                orders.push_back(o);
              end
              if (nb == store.records[level].tail) break;
            end
            break;
          end
          b = store.words[b].link.next;
        end

        foreach (orders[k]) begin
          rest[level].push_back('{order_id: orders[k].order_id, quantity: orders[k].quantity});
          count++;
          total += LEVEL_TOTAL_W'(orders[k].quantity);
        end
        if (changed) begin
          delta_t d;
          d = '0;
          d.side = 8'(resting);
          d.instrument = cmd.instrument;
          d.epoch = cmd.epoch;
          d.price = store.records[level].price;
          d.total_quantity = total;
          d.order_count = (count > 65535) ? 16'hffff : 16'(count);
          deltas.push_back(d);
        end
        if (count == 0 && !cmd.dry) gone[level] = 1;
        if (stopped) break;
        level = store.next_level(cmd.instrument, resting, store.records[level].price);
        if (level >= 0) price = store.records[level].price;
      end

      rsp = '0;
      rsp.tag = cmd.tag;
      rsp.remaining = remaining;
      rsp.traded = traded;
      rsp.aggressor_ended = !cmd.dry && !fault && remaining == 0;
      rsp.fillable = cmd.dry && !unfillable && remaining == 0;
      rsp.fault = fault;
      if (cmd.dry) begin
        rest.delete();
        gone.delete();
      end
    endfunction
  endclass

endpackage
