// Reference model, port clients and scoreboard for the level server testbench
package tb_level_pkg;
  import ldw_pkg::*;

  localparam int PORTS = 3;
  localparam int PORT_UPD = 0;
  localparam int PORT_PRG = 2;
  localparam int WAYS = 8;
  localparam int BAND = 2048;
  localparam int KEY_BITS = 20;
  localparam logic [19:0] BANK1_MASKS[16] = '{
      20'h147cf,
      20'h95bd8,
      20'h2dc22,
      20'h4de27,
      20'h949a5,
      20'h5a7e4,
      20'hfcca5,
      20'h77c67,
      20'h5b62d,
      20'hf8764,
      20'hc6419,
      20'hb0b63,
      20'h6da31,
      20'hb8a0e,
      20'hde496,
      20'hec052
  };
  localparam int REPORT_LIMIT = 20;

  // Reference model of the level server contract. Operations are applied in
  // the order their responses come back, which equals issue order as long as
  // no two ports work on one (instrument, side) at once. Tests that overlap
  // ports on one side set in_order in the environment instead, so that
  // responses are checked in the order the ports accepted them. With exact set, the
  // hash placement (emptier of the two candidate sets, bank 0 on a tie) is
  // tracked so that LVL_FULL is predicted exactly. Without it, only one port
  // may create at a time near full, so a LVL_FULL is accepted whenever the
  // pool or both candidate sets could be full.
  class level_model;
    int         instr_count;
    int         level_count;
    int         level_sets;
    int         set_bits;
    bit         exact;
    price_t     anchor           [];
    bit         occupied         []  [];
    price_t     price_at         []  [];
    int         level_at         []  [];
    int         domain_count     [];
    level_rec_t pool[int];
    int         live_domain[int];
    int         live_bit[int];
    int         placed_bank[int];
    int         set_count        [2 ][];
    int         live_count;
    int         lost_records;
    // Held records: in the book, or out of it with their identity only
    bit         held_live[int];
    level_rec_t held_out[int];
    bit         releasing[int];
    int         held_deletes;
    int         releases;
    bit         fault_next;
    bit         test_checks_next;
    int         errors;
    int         checks;
    string      name;

    function new(int instr_count, int level_count, int level_sets);
      this.instr_count = instr_count;
      this.level_count = level_count;
      this.level_sets = level_sets;
      set_bits = $clog2(level_sets);
      exact = 1'b1;
      name = "model";
      reset();
    endfunction

    function void reset();
      anchor = new[instr_count * 2];
      occupied = new[instr_count * 2];
      price_at = new[instr_count * 2];
      level_at = new[instr_count * 2];
      domain_count = new[instr_count * 2];
      foreach (occupied[d]) begin
        anchor[d] = '0;
        occupied[d] = new[BAND];
        price_at[d] = new[BAND];
        level_at[d] = new[BAND];
        domain_count[d] = 0;
      end
      for (int b = 0; b < 2; b++) begin
        set_count[b] = new[level_sets];
      end
      pool.delete();
      live_domain.delete();
      live_bit.delete();
      placed_bank.delete();
      live_count   = 0;
      lost_records = 0;
      held_live.delete();
      held_out.delete();
      releasing.delete();
    endfunction

    function void error(string message);
      errors++;
      if (errors <= REPORT_LIMIT) $display("ERROR %s: %s", name, message);
    endfunction

    static function int domain_of(instr_t instrument, side_e side);
      return int'(instrument) * 2 + int'(side);
    endfunction

    // Set index of a key {instrument, side, price mod 2048}: bank 0 XOR-folds
    // the key, bit r of the bank 1 index is the key's parity under mask r
    function int hash(int bank, instr_t instrument, side_e side, int band_bit);
      logic [KEY_BITS-1:0] key;
      int index;
      key   = {instrument, side, band_bit[10:0]};
      index = 0;
      for (int i = 0; i < KEY_BITS; i++) begin
        if (bank == 0) index ^= int'(key[i]) << (i % set_bits);
      end
      for (int r = 0; r < set_bits; r++) begin
        if (bank == 1) index |= int'(^(key & BANK1_MASKS[r])) << r;
      end
      return index;
    endfunction

    function bit is_occupied(int domain, int band_bit);
      return occupied[domain][band_bit];
    endfunction

    function int level_of(int domain, int band_bit);
      return level_at[domain][band_bit];
    endfunction

    function int bank_of(int level);
      return placed_bank[level];
    endfunction

    function int offset_of(int domain, int band_bit);
      return (band_bit - int'(anchor[domain][10:0]) + BAND) % BAND;
    endfunction

    function int bit_of_offset(int domain, int offset);
      return (int'(anchor[domain][10:0]) + offset) % BAND;
    endfunction

    function price_t price_of_offset(int domain, int offset);
      return anchor[domain] + price_t'(offset);
    endfunction

    // Offset of the best level, or -1
    function int best_offset(int domain, side_e side);
      if (domain_count[domain] == 0) return -1;
      for (int step = 0; step < BAND; step++) begin
        int offset;
        offset = (side == SIDE_SELL) ? step : BAND - 1 - step;
        if (occupied[domain][bit_of_offset(domain, offset)]) return offset;
      end
      return -1;
    endfunction

    function int next_offset(int domain, side_e side, int from);
      if (side == SIDE_SELL) begin
        for (int offset = from + 1; offset < BAND; offset++) begin
          if (occupied[domain][bit_of_offset(domain, offset)]) return offset;
        end
      end else begin
        for (int offset = from - 1; offset >= 0; offset--) begin
          if (occupied[domain][bit_of_offset(domain, offset)]) return offset;
        end
      end
      return -1;
    endfunction

    function int lowest_offset(int domain);
      for (int offset = 0; offset < BAND; offset++) begin
        if (occupied[domain][bit_of_offset(domain, offset)]) return offset;
      end
      return -1;
    endfunction

    function int highest_offset(int domain);
      for (int offset = BAND - 1; offset >= 0; offset--) begin
        if (occupied[domain][bit_of_offset(domain, offset)]) return offset;
      end
      return -1;
    endfunction

    // Keys that could sit in a set, for the relaxed full check
    function int possible_in_set(int bank, int set_index);
      int count;
      count = 0;
      foreach (live_domain[level]) begin
        instr_t instrument;
        side_e  side;
        instrument = instr_t'(live_domain[level] / 2);
        side = side_e'(live_domain[level] % 2);
        if (hash(bank, instrument, side, live_bit[level]) == set_index) count++;
      end
      return count;
    endfunction

    function bit create_fits(instr_t instrument, side_e side, int band_bit, output int bank);
      int set0;
      int set1;
      set0 = hash(0, instrument, side, band_bit);
      set1 = hash(1, instrument, side, band_bit);
      bank = (set_count[1][set1] < set_count[0][set0]) ? 1 : 0;
      return (bank == 0 ? set_count[0][set0] : set_count[1][set1]) < WAYS;
    endfunction

    function void insert(int level, instr_t instrument, side_e side, price_t price,
                         level_rec_t record, int bank);
      int domain;
      int band_bit;
      domain = domain_of(instrument, side);
      band_bit = int'(price[10:0]);
      occupied[domain][band_bit] = 1'b1;
      price_at[domain][band_bit] = price;
      level_at[domain][band_bit] = level;
      domain_count[domain]++;
      record.valid = 1'b1;
      pool[level] = record;
      live_domain[level] = domain;
      live_bit[level] = band_bit;
      live_count++;
      if (exact) begin
        placed_bank[level] = bank;
        set_count[bank][hash(bank, instrument, side, band_bit)]++;
      end
    endfunction

    function void remove(int level);
      int domain;
      int band_bit;
      instr_t instrument;
      side_e side;
      domain = live_domain[level];
      band_bit = live_bit[level];
      instrument = instr_t'(domain / 2);
      side = side_e'(domain % 2);
      occupied[domain][band_bit] = 1'b0;
      domain_count[domain]--;
      pool[level] = '0;
      live_domain.delete(level);
      live_bit.delete(level);
      live_count--;
      if (placed_bank.exists(level)) begin
        set_count[placed_bank[level]][hash(placed_bank[level], instrument, side, band_bit)]--;
        placed_bank.delete(level);
      end
    endfunction

    function void expect_status(string what, level_status_e got, level_status_e want);
      if (got != want)
        error($sformatf("%s: status %s, expected %s", what, got.name(), want.name()));
    endfunction

    // Check one response and apply the operation
    function void check(level_req_t req, level_rsp_t rsp, int port);
      int domain;
      int band_bit;
      string what;
      checks++;
      what = $sformatf(
          "%s instr %0d side %0d price %0d level %0d tag %0d",
          req.op.name(),
          req.instrument,
          req.side,
          req.price,
          req.level,
          req.tag
      );
      if (rsp.tag != req.tag) error($sformatf("%s: tag %0d", what, rsp.tag));
      // The test checks this response itself, because the book was damaged
      if (test_checks_next) begin
        test_checks_next = 1'b0;
        return;
      end
      // A corrupted word was planted for this operation
      if (fault_next) begin
        fault_next = 1'b0;
        expect_status(what, rsp.status, LVL_FAULT);
        // A faulted delete keeps the level with its request's record, emptied
        if (req.op == LVL_DELETE && pool.exists(int'(req.level))) begin
          level_rec_t kept;
          kept = req.record;
          kept.valid = 1'b1;
          kept.order_count = '0;
          kept.total_quantity = '0;
          pool[int'(req.level)] = kept;
        end
        return;
      end
      domain   = domain_of(req.instrument, req.side);
      band_bit = int'(req.price[10:0]);
      case (req.op)
        LVL_LOOKUP: begin
          bit hit;
          hit = occupied[domain][band_bit] && price_at[domain][band_bit] == req.price;
          // Only the purge reads a held level
          if (hit && held_live.exists(level_at[domain][band_bit]) && port != PORT_PRG) begin
            expect_status(what, rsp.status, LVL_FAULT);
            hit = 1'b0;
          end else begin
            expect_status(what, rsp.status, hit ? LVL_OK : LVL_NOT_FOUND);
          end
          if (hit && rsp.status == LVL_OK) begin
            int level;
            level = level_at[domain][band_bit];
            if (rsp.held != held_live.exists(level))
              error($sformatf("%s: held %0d", what, rsp.held));
            // Walk and purge answers carry no level next to a record
            if (port == PORT_UPD && int'(rsp.level) != level)
              error($sformatf("%s: level %0d, expected %0d", what, rsp.level, level));
            if (rsp.record != pool[level]) error($sformatf("%s: record differs", what));
          end
          // Only the update port carries the anchor
          if (port == PORT_UPD && rsp.anchor != anchor[domain])
            error($sformatf("%s: anchor %0d, expected %0d", what, rsp.anchor, anchor[domain]));
        end
        LVL_CREATE: check_create(what, req, rsp);
        LVL_DELETE: begin
          int record_domain;
          int record_bit;
          bit live;
          record_domain = domain_of(req.record.instrument, req.record.side);
          record_bit = int'(req.record.price[10:0]);
          live = occupied[record_domain][record_bit] &&
              level_at[record_domain][record_bit] == int'(req.level);
          expect_status(what, rsp.status, live ? LVL_OK : LVL_NOT_FOUND);
          if (live && rsp.status == LVL_OK) begin
            remove(int'(req.level));
            held_live.delete(int'(req.level));
            // A held delete keeps the record, with its identity, off the pool
            if (req.hold && port == PORT_PRG) begin
              level_rec_t kept;
              kept = '0;
              kept.instrument = req.record.instrument;
              kept.side = req.record.side;
              kept.price = req.record.price;
              held_out[int'(req.level)] = kept;
              lost_records++;
              held_deletes++;
            end
          end
        end
        LVL_READ: begin
          level_rec_t want;
          int level;
          level = int'(req.level);
          want  = pool.exists(level) ? pool[level] : '0;
          if (held_out.exists(level)) begin
            expect_status(what, rsp.status, LVL_OK);
            if (rsp.record != held_out[level] || !rsp.held) begin
              error($sformatf("%s: held record out of the book answered %p", what, rsp.record));
            end
          end else if (held_live.exists(level) && port != PORT_PRG) begin
            expect_status(what, rsp.status, LVL_FAULT);
          end else begin
            expect_status(what, rsp.status, LVL_OK);
            if (rsp.record.valid != want.valid || (want.valid && rsp.record != want)) begin
              error($sformatf(
                    "%s: record valid %0d, expected %0d", what, rsp.record.valid, want.valid));
            end
            if (rsp.held != held_live.exists(level))
              error($sformatf("%s: held %0d", what, rsp.held));
          end
        end
        LVL_WRITE: begin
          int level;
          level = int'(req.level);
          expect_status(what, rsp.status, LVL_OK);
          pool[level] = req.record;
          if (req.hold && port == PORT_PRG) held_live[level] = 1'b1;
          else held_live.delete(level);
        end
        LVL_RELEASE: begin
          expect_status(what, rsp.status, LVL_OK);
          if (held_out.exists(int'(req.level))) begin
            held_out.delete(int'(req.level));
            releasing.delete(int'(req.level));
            lost_records--;
            releases++;
          end
        end
        LVL_BEST: begin
          int offset;
          offset = best_offset(domain, req.side);
          expect_status(what, rsp.status, offset < 0 ? LVL_NOT_FOUND : LVL_OK);
          if (offset >= 0 && rsp.status == LVL_OK) check_found(what, rsp, domain, offset);
        end
        LVL_NEXT: begin
          int offset;
          offset = next_offset(domain, req.side, offset_of(domain, band_bit));
          expect_status(what, rsp.status, offset < 0 ? LVL_NOT_FOUND : LVL_OK);
          if (offset >= 0 && rsp.status == LVL_OK) check_found(what, rsp, domain, offset);
        end
        LVL_RANGE: begin
          int low;
          int high;
          low  = lowest_offset(domain);
          high = highest_offset(domain);
          expect_status(what, rsp.status, low < 0 ? LVL_NOT_FOUND : LVL_OK);
          if (low >= 0 && rsp.status == LVL_OK) begin
            if (rsp.low != price_of_offset(
                    domain, low
                ) || rsp.high != price_of_offset(
                    domain, high
                )) begin
              error($sformatf(
                    "%s: range %0d..%0d, expected %0d..%0d",
                    what,
                    rsp.low,
                    rsp.high,
                    price_of_offset(
                        domain, low
                    ),
                    price_of_offset(
                        domain, high
                    )
                    ));
            end
          end
        end
        LVL_SET_ANCHOR: begin
          expect_status(what, rsp.status, LVL_OK);
          anchor[domain] = req.price;
        end
        default: error($sformatf("%s: unknown operation", what));
      endcase
    endfunction

    function void check_found(string what, level_rsp_t rsp, int domain, int offset);
      price_t price;
      int level;
      price = price_of_offset(domain, offset);
      level = level_at[domain][bit_of_offset(domain, offset)];
      if (rsp.price != price || int'(rsp.level) != level) begin
        error($sformatf(
              "%s: found price %0d level %0d, expected price %0d level %0d",
              what,
              rsp.price,
              rsp.level,
              price,
              level
              ));
      end
    endfunction

    function void check_create(string what, level_req_t req, level_rsp_t rsp);
      int domain;
      int band_bit;
      int bank;
      bit pool_full;
      bit fits;
      domain   = domain_of(req.instrument, req.side);
      band_bit = int'(req.price[10:0]);
      if (occupied[domain][band_bit]) begin
        error($sformatf("%s: testbench created an existing level", what));
        return;
      end
      pool_full = live_count + lost_records >= level_count;
      fits = 1'b1;
      bank = 0;
      if (exact) begin
        fits = create_fits(req.instrument, req.side, band_bit, bank);
        expect_status(what, rsp.status, (pool_full || !fits) ? LVL_FULL : LVL_OK);
      end else if (rsp.status == LVL_FULL) begin
        if (!pool_full && (possible_in_set(
                0, hash(0, req.instrument, req.side, band_bit)
            ) < WAYS || possible_in_set(
                1, hash(1, req.instrument, req.side, band_bit)
            ) < WAYS)) begin
          error($sformatf("%s: LVL_FULL with room in the pool and a candidate set", what));
        end
      end else begin
        expect_status(what, rsp.status, LVL_OK);
      end
      if (rsp.status == LVL_OK) begin
        if (int'(rsp.level) >= level_count || live_domain.exists(int'(rsp.level))) begin
          error($sformatf("%s: level %0d is not free", what, rsp.level));
          return;
        end
        insert(int'(rsp.level), req.instrument, req.side, req.price, req.record, bank);
      end
    endfunction
  endclass

  // Request with the per-port bookkeeping the client keeps
  typedef struct {
    level_req_t req;
    int         domain;
    longint     accept_index;
  } request_t;

  typedef class level_env;

  // Drives one port and checks its responses. Everything happens at the
  // falling edge: ready never depends on valid in the server, so the value
  // seen there decides the transfer at the next rising edge.
  class level_client;
    virtual tb_level_if vif;
    int                 port;
    level_env           env;
    request_t           send_queue    [$];
    request_t           outstanding   [$];
    request_t           current;
    bit                 presenting;
    bit                 transfer;
    int                 gap_percent;
    int                 ready_percent;
    longint             accepted;
    longint             responses;
    level_rsp_t         last_rsp;

    function new(virtual tb_level_if vif, int port, level_env env);
      this.vif = vif;
      this.port = port;
      this.env = env;
      gap_percent = 0;
      ready_percent = 100;
      flush();
    endfunction

    function void flush();
      send_queue.delete();
      outstanding.delete();
      presenting = 1'b0;
      transfer   = 1'b0;
    endfunction

    function void send(level_req_t req, int domain = -1);
      request_t request;
      request.req = req;
      request.domain = domain;
      send_queue.push_back(request);
    endfunction

    function bit idle();
      return send_queue.size() == 0 && outstanding.size() == 0 && !presenting && !transfer;
    endfunction

    task step();
      // The transfer decided at the last falling edge happened at the rising edge since
      if (transfer) begin
        current.accept_index = env.accept_count;
        env.accept_count++;
        outstanding.push_back(current);
        accepted++;
        presenting = 1'b0;
      end
      if (!presenting && send_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
        current = send_queue.pop_front();
        presenting = 1'b1;
      end
      vif.req_valid[port] = presenting;
      vif.req[port] = presenting ? current.req : level_req_t'($urandom());
      transfer = presenting && vif.req_ready[port];
      vif.rsp_ready[port] = $urandom_range(99) < ready_percent;
      if (vif.rsp_valid[port] && vif.rsp_ready[port]) begin
        if (outstanding.size() == 0) begin
          env.model.error($sformatf("port %0d: response with nothing outstanding", port));
        end else begin
          request_t done;
          done = outstanding.pop_front();
          last_rsp = vif.rsp[port];
          responses++;
          env.complete(port, done, vif.rsp[port]);
        end
      end
    endtask
  endclass

  class level_env;
    level_model  model;
    level_client clients               [PORTS];
    bit          domain_busy           [   ];
    ecc_event_t  ecc_events            [    $];
    bit          in_order;
    bit          held_ops;
    longint      accept_count;
    longint      check_count;
    request_t    held_request[longint];
    level_rsp_t  held_rsp[longint];
    int          held_port[longint];

    function new(virtual tb_level_if vif, int instr_count, int level_count, int level_sets);
      model = new(instr_count, level_count, level_sets);
      domain_busy = new[instr_count * 2];
      for (int p = 0; p < PORTS; p++) begin
        clients[p] = new(vif, p, this);
      end
    endfunction

    function void complete(int port, request_t done, level_rsp_t rsp);
      if (!in_order) begin
        model.check(done.req, rsp, port);
        if (done.domain >= 0) domain_busy[done.domain] = 1'b0;
        return;
      end

      // Hold responses until every earlier accept has answered
      held_request[done.accept_index] = done;
      held_rsp[done.accept_index] = rsp;
      held_port[done.accept_index] = port;
      while (held_request.exists(
          check_count
      )) begin
        model.check(held_request[check_count].req, held_rsp[check_count], held_port[check_count]);
        if (held_request[check_count].domain >= 0) begin
          domain_busy[held_request[check_count].domain] = 1'b0;
        end
        held_request.delete(check_count);
        held_rsp.delete(check_count);
        held_port.delete(check_count);
        check_count++;
      end
    endfunction

    function bit idle();
      foreach (clients[p]) begin
        if (!clients[p].idle()) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void reset();
      foreach (clients[p]) clients[p].flush();
      foreach (domain_busy[d]) domain_busy[d] = 1'b0;
      held_request.delete();
      held_port.delete();
      held_rsp.delete();
      check_count = accept_count;
      model.reset();
      ecc_events.delete();
    endfunction

    // Random record for a level at a price
    static function level_rec_t random_record(instr_t instrument, side_e side, price_t price);
      level_rec_t record;
      record = '0;
      record.valid = 1'b1;
      record.instrument = instrument;
      record.side = side;
      record.price = price;
      record.head = bucket_t'($urandom());
      record.tail = bucket_t'($urandom());
      record.tail_free = 4'($urandom());
      record.bucket_count = 15'($urandom());
      record.order_count = 17'($urandom());
      record.total_quantity = {16'($urandom()), 32'($urandom())};
      return record;
    endfunction

    static function level_req_t make_req(level_op_e op, instr_t instrument, side_e side,
                                         price_t price = '0, level_t level = '0);
      level_req_t req;
      req = '0;
      req.op = op;
      req.tag = tag_t'($urandom());
      req.instrument = instrument;
      req.side = side;
      req.price = price;
      req.level = level;
      return req;
    endfunction

    // One random operation on a free (instrument, side) of a port
    function bit random_op(int port, int instruments[$], int live_limit);
      int domain;
      int tries;
      instr_t instrument;
      side_e side;
      level_req_t req;
      int choice;
      int offset;
      price_t price;
      // The purge port holds and releases levels of its own instruments, one
      // release per record in flight
      if (held_ops && port == PORT_PRG && (model.held_out.size() >= 8 || $urandom_range(
              9
          ) == 0)) begin
        int held[$];
        foreach (model.held_out[level]) begin
          if (!model.releasing.exists(level)) held.push_back(level);
        end
        if (held.size() > 0) begin
          int level;
          level = held[$urandom_range(held.size()-1)];
          model.releasing[level] = 1'b1;
          req = make_req(LVL_RELEASE, '0, SIDE_BUY, '0, level_t'(level));
          clients[port].send(req);
          return 1'b1;
        end
      end

      tries = 0;
      do begin
        instrument = instr_t'(instruments[$urandom_range(instruments.size()-1)]);
        side = side_e'($urandom_range(1));
        domain = level_model::domain_of(instrument, side);
        tries++;
      end while (domain_busy[domain] && tries < 8);
      if (domain_busy[domain]) return 1'b0;

      offset = $urandom_range(BAND - 1);
      price  = model.anchor[domain] + price_t'(offset);
      choice = $urandom_range(99);
      if (choice < 30) begin
        if (model.is_occupied(domain, int'(price[10:0])) || model.live_count >= live_limit) begin
          req = make_req(LVL_BEST, instrument, side);
        end else begin
          req = make_req(LVL_CREATE, instrument, side, price);
          req.record = random_record(instrument, side, price);
        end
      end else if (choice < 50) begin
        int level;
        level = pick_level(domain);
        if (level < 0) begin
          req = make_req(LVL_RANGE, instrument, side);
        end else begin
          req = make_req(LVL_DELETE, '0, SIDE_BUY, '0, level_t'(level));
          req.record = model.pool[level];
          // Delete keys come from the record, so scramble the request copy
          req.instrument = instr_t'($urandom());
          req.price = price_t'($urandom());
          req.hold = held_ops && port == PORT_PRG && $urandom_range(1);
        end
      end else if (choice < 60) begin
        int level;
        level = pick_level(domain);
        if (level >= 0 && $urandom_range(1)) price = model.pool[level].price;
        req = make_req(LVL_LOOKUP, instrument, side, price);
      end else if (choice < 70) begin
        req = make_req(LVL_BEST, instrument, side);
      end else if (choice < 82) begin
        int level;
        level = pick_level(domain);
        if (level >= 0 && $urandom_range(3) != 0) price = model.pool[level].price;
        req = make_req(LVL_NEXT, instrument, side, price);
      end else if (choice < 87) begin
        req = make_req(LVL_RANGE, instrument, side);
      end else if (choice < 92) begin
        int level;
        level = pick_level(domain);
        if (level < 0) return 1'b0;
        req = make_req(LVL_READ, instrument, side, '0, level_t'(level));
      end else if (choice < 96) begin
        int level;
        level = pick_level(domain);
        if (level < 0) return 1'b0;
        req = make_req(LVL_WRITE, instrument, side, '0, level_t'(level));
        req.record = random_record(instrument, side, model.pool[level].price);
        req.hold = held_ops && $urandom_range(1);
      end else begin
        req = make_req(LVL_SET_ANCHOR, instrument, side, legal_anchor(domain));
      end
      domain_busy[domain] = 1'b1;
      clients[port].send(req, domain);
      return 1'b1;
    endfunction

    // A read-only operation, safe to overlap with others while nothing writes
    function void random_read_op(int port, int instruments[$]);
      instr_t instrument;
      side_e side;
      int domain;
      int level;
      price_t price;
      level_req_t req;
      instrument = instr_t'(instruments[$urandom_range(instruments.size()-1)]);
      side = side_e'($urandom_range(1));
      domain = level_model::domain_of(instrument, side);
      level = pick_level(domain);
      price = model.anchor[domain] + price_t'($urandom_range(BAND - 1));
      if (level >= 0 && $urandom_range(1)) price = model.pool[level].price;
      case ($urandom_range(
          4
      ))
        0: req = make_req(LVL_LOOKUP, instrument, side, price);
        1: req = make_req(LVL_BEST, instrument, side);
        2: req = make_req(LVL_NEXT, instrument, side, price);
        3: req = make_req(LVL_RANGE, instrument, side);
        default: begin
          req = make_req(LVL_READ, instrument, side, '0, level_t'(level < 0 ? 0 : level));
          if (level < 0) req = make_req(LVL_BEST, instrument, side);
        end
      endcase
      clients[port].send(req);
    endfunction

    function int pick_level(int domain);
      int levels[$];
      foreach (model.live_domain[level]) begin
        if (model.live_domain[level] == domain) levels.push_back(level);
      end
      if (levels.size() == 0) return -1;
      return levels[$urandom_range(levels.size()-1)];
    endfunction

    // An anchor that keeps every level of the side in band, often unaligned
    function price_t legal_anchor(int domain);
      int low;
      int high;
      longint low_price;
      longint high_price;
      longint first;
      longint last;
      low = model.lowest_offset(domain);
      if (low < 0) return price_t'($urandom_range(20000));
      high = model.highest_offset(domain);
      low_price = longint'(model.price_of_offset(domain, low));
      high_price = longint'(model.price_of_offset(domain, high));
      first = high_price - (BAND - 1);
      if (first < 0) first = 0;
      last = low_price;
      return price_t'(first + longint'($urandom_range(int'(last - first))));
    endfunction
  endclass

endpackage
