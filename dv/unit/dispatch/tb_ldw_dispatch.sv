// Dispatch unit testbench
module tb_ldw_dispatch;
  import ldw_pkg::*;
  import ldw_update_pkg::*;

  localparam int INSTRUMENTS = 6;
  localparam int PARTICIPANTS = 8;
  localparam int WATCHDOG_CYCLES = 200000;

  // Cycles from the first cycle that the last filter a wait needs reads
  // closed to the token of the waiting entry, and from the entry's take to
  // its token, when nothing else holds it
  localparam int REANCHOR_AFTER_CLOSE = 3;
  localparam int REANCHOR_AFTER_TAKE = 4;
  localparam int HALTED_AFTER_CLOSE = 2;
  localparam int HALTED_AFTER_TAKE = 3;

  logic    clk;
  logic    rst_n;
  gen_t    generation;
  filter_t filters    [FILTER_COUNT];

  ldw_msg_if msg_bus ();
  ldw_table_if table_bus ();
  ldw_reanchor_if reanchor_bus ();
  ldw_hazard_if hazard_bus ();
  ldw_token_if token_bus ();
  ldw_rec_if rec_bus ();
  ldw_ecc_if ecc_bus ();

  ldw_dispatch dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .msg_in    (msg_bus.sink),
      .tables    (table_bus.reader),
      .reanchor  (reanchor_bus.dispatch),
      .hazard    (hazard_bus.dispatch),
      .filters   (filters),
      .token     (token_bus.source),
      .reject_rec(rec_bus.producer),
      .ecc       (ecc_bus.source),
      .generation(generation)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Update's first phase on the token, for the records of faulted messages
  state_e first_state;
  order_t first_order;
  phase_t first_phase;

  ldw_update_first u_first (
      .token     (token_bus.token),
      .state_next(first_state),
      .next      (first_order),
      .phase     (first_phase)
  );

  // Payload RAM layout: the payload codeword in bits 303:0 (order ID in data
  // bits 214:151, check bits 303:294) and the key copy in bits 448:304 (check
  // bits 448:440)
  localparam int WORD0_BITS = 304;
  localparam int WORD_BITS = 449;
  localparam int ORDER_ID_LOW = 151;
  localparam int BOTH_WORDS = 2;
  localparam logic [7:0] DISPATCH_RAM_ID = 8'd12;

  typedef struct {
    logic uncorrectable;
    int   slot;
    int   instrument;
  } ecc_expect_t;

  ecc_expect_t ecc_expected    [           $];
  logic        fault_expected  [longint];
  int          ecc_events;
  int          faults_seen;

  // Table model with one saved copy per epoch
  inst_entry_t active_inst     [ INSTRUMENTS];
  part_entry_t active_part     [PARTICIPANTS];
  inst_entry_t shadow_inst     [ INSTRUMENTS];
  part_entry_t shadow_part     [PARTICIPANTS];
  inst_entry_t saved_inst      [int]          [ INSTRUMENTS];
  part_entry_t saved_part      [int]          [PARTICIPANTS];
  logic        fault           [ INSTRUMENTS];
  epoch_t      epoch;
  logic        commit_pending;
  int          commit_wait;
  int          commit_wait_max;

  always_comb begin
    table_bus.inst_entry = active_inst[int'(table_bus.inst_index)%INSTRUMENTS];
    table_bus.fault_halt = fault[int'(table_bus.inst_index)%INSTRUMENTS];
    table_bus.part_entry = active_part[int'(table_bus.part_index)%PARTICIPANTS];
    table_bus.epoch = epoch;
    table_bus.commit_pending = commit_pending;
  end

  // Stimulus and bookkeeping
  typedef struct {
    parsed_msg_t   msg;
    logic          is_reanchor;
    reanchor_cmd_t cmd;
    gen_t          generation;
    reject_e       reject;
    logic          halted;
    logic          opener;
  } sent_t;

  parsed_msg_t   msg_queue             [           $];
  sent_t         expected_by_id        [longint];
  longint        order_by_instrument   [ INSTRUMENTS] [$];
  longint        unordered_expected    [           $];
  gen_t          model_generation;
  int            held_tags             [           $];
  int            hold_left             [   TAG_COUNT];
  int            tag_serial            [   TAG_COUNT];
  logic          tag_out               [   TAG_COUNT];
  int            tag_instrument        [   TAG_COUNT];
  int            errors;
  int            cycle;
  int            tokens_seen;
  int            records_seen;
  int            token_ready_percent;
  int            hold_max;
  int            msg_valid_percent;
  logic          open_ready_force;
  logic          open_ready_q;
  int            filter_left           [FILTER_COUNT];
  int            filter_hold_max;
  logic          filter_hold_forever;
  int            last_epoch_seen       [ INSTRUMENTS];
  longint        reanchor_id;
  logic          reanchor_pending;
  reanchor_cmd_t reanchor_cmd;
  int            reanchor_instrument;
  int            msg_accept_cycle;
  int            token_cycle;
  logic          purge_busy;
  int            purge_instrument;
  int            purge_hold_left;
  int            purge_hold_min;
  int            purge_hold_max;
  logic          drive_in_reset;
  longint        token_order           [           $];
  int            msg_accepts;
  int            issue_cycle           [longint];
  int            recovery_close        [       gen_t];
  int            filter_close          [       gen_t];
  int            reanchor_accept_cycle;
  int            recovery_opens;
  logic          keep_valid;
  gen_t          keep_generation;

  // Reference for the snapshot of one message, taken in sequence order
  function automatic void model_accept(input parsed_msg_t m, input logic is_reanchor,
                                       input reanchor_cmd_t cmd, input longint id);
    sent_t s;
    s.msg = m;
    s.is_reanchor = is_reanchor;
    s.cmd = cmd;
    s.reject = m.reject;
    s.halted = fault[int'(m.instrument)%INSTRUMENTS];
    s.opener = !is_reanchor && m.msg_type == MSG_MASS_CANCEL && m.reject == RJ_NONE;
    if (s.opener) begin
      model_generation++;
    end
    s.generation = model_generation;
    expected_by_id[id] = s;
    if (!is_reanchor && m.unordered) unordered_expected.push_back(id);
    else order_by_instrument[int'(m.instrument)].push_back(id);
  endfunction

  // Message and re-anchor drivers. With drive_in_reset the first message is
  // already valid while reset is asserted, so it can be taken in the first
  // cycle after. A re-anchor taken in the same cycle as a message is ahead of
  // it.
  always @(posedge clk) begin
    if (!rst_n) begin
      msg_bus.valid <= drive_in_reset && msg_queue.size() != 0;
      if (msg_queue.size() != 0) msg_bus.msg <= msg_queue[0];
      reanchor_bus.cmd_valid <= 1'b0;
    end else begin
      if (reanchor_bus.cmd_valid && reanchor_bus.cmd_ready) begin
        parsed_msg_t m;
        m = '0;
        m.instrument = instr_t'(reanchor_instrument);
        model_accept(m, 1'b1, reanchor_cmd, reanchor_id);
        reanchor_accept_cycle  <= cycle;
        reanchor_bus.cmd_valid <= 1'b0;
        reanchor_pending = 1'b0;
      end else if (reanchor_pending) begin
        reanchor_bus.cmd_valid <= 1'b1;
        reanchor_bus.cmd_instrument <= instr_t'(reanchor_instrument);
        reanchor_bus.cmd <= reanchor_cmd;
      end

      if (msg_bus.valid && msg_bus.ready) begin
        parsed_msg_t m;
        m = msg_queue.pop_front();
        model_accept(m, 1'b0, '0, longint'(m.order_id));
        msg_accept_cycle <= cycle;
        msg_accepts++;
      end
      if (msg_bus.valid && !msg_bus.ready) begin
        msg_bus.valid <= 1'b1;
      end else if (msg_queue.size() != 0 && $urandom_range(99) < msg_valid_percent) begin
        msg_bus.valid <= 1'b1;
        msg_bus.msg   <= msg_queue[0];
      end else begin
        msg_bus.valid <= 1'b0;
      end
    end
  end

  // Commit model
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
      epoch <= '0;
    end else begin
      if (commit_pending) commit_wait++;
      if (table_bus.commit_apply) begin
        if (!commit_pending) begin
          $display("ERROR commit applied without a request");
          errors++;
        end
        if (commit_wait > commit_wait_max) commit_wait_max = commit_wait;
        active_inst <= shadow_inst;
        active_part <= shadow_part;
        epoch <= epoch + 1'b1;
        saved_inst[epoch+1'b1] = shadow_inst;
        saved_part[epoch+1'b1] = shadow_part;
        commit_pending <= 1'b0;
      end
    end
  end

  // Update model: takes tokens, holds the tag, releases it later
  always @(posedge clk) begin
    token_bus.ready <= $urandom_range(99) < token_ready_percent;
    token_bus.release_valid <= 1'b0;
    if (!rst_n) begin
      foreach (tag_out[t]) tag_out[t] = 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (token_bus.valid && token_bus.ready) begin
        token_t k;
        longint id;
        int instrument;
        k = token_bus.token;
        instrument = int'(k.msg.instrument);
        id = (k.kind == TOKEN_REANCHOR) ? longint'(k.reanchor.anchor) : longint'(k.msg.order_id);
        // A faulted re-anchor has lost its anchor, so it is named by its place
        if (k.payload_fault && k.kind == TOKEN_REANCHOR
            && order_by_instrument[instrument].size() != 0) begin
          id = order_by_instrument[instrument][0];
        end
        tokens_seen++;
        token_cycle = cycle;
        token_order.push_back(id);
        if (tag_out[k.tag]) begin
          $display("ERROR tag %0d issued twice", k.tag);
          errors++;
        end
        foreach (tag_out[t]) begin
          if (tag_out[t] && tag_instrument[t] == instrument) begin
            $display("ERROR instrument %0d issued while tag %0d holds it", instrument, t);
            errors++;
          end
        end
        if (purge_busy && purge_instrument == instrument) begin
          $display("ERROR instrument %0d issued while the purge holds it", instrument);
          errors++;
        end
        tag_out[k.tag] = 1'b1;
        tag_instrument[k.tag] = instrument;
        hold_left[k.tag] = $urandom_range(0, hold_max);
        if (order_by_instrument[instrument].size() == 0
            || order_by_instrument[instrument][0] != id) begin
          $display("ERROR instrument %0d issued %0d out of order", instrument, id);
          errors++;
        end else begin
          sent_t s;
          inst_entry_t ie;
          part_entry_t pe;
          reject_e want_reject;
          void'(order_by_instrument[instrument].pop_front());
          s = expected_by_id[id];
          if (fault_expected.exists(id)) begin
            check_fault(k, s, id);
          end else if (k.payload_fault) begin
            $display("ERROR token %0d faulted without damage", id);
            errors++;
          end
          ie = saved_inst[k.snapshot.epoch][instrument];
          pe = saved_part[k.snapshot.epoch][int'(k.msg.participant)%PARTICIPANTS];
          want_reject = s.reject;
          if (!s.is_reanchor && s.msg.msg_type inside {MSG_ADD, MSG_MODIFY} && !pe.valid
              && !(s.reject inside {RJ_SEQUENCE, RJ_MSG_TYPE, RJ_INSTRUMENT})) begin
            want_reject = RJ_PARTICIPANT;
          end
          if (!fault_expected.exists(
                  id
              ) && ((k.kind == TOKEN_REANCHOR) != s.is_reanchor ||
                    k.snapshot.generation != s.generation || k.snapshot.state != effective_state(
                  ie.state, fault[instrument]
              ) || k.snapshot.scope != ie.scope ||
                  (!s.is_reanchor && k.snapshot.part_policy != pe.policy) ||
                  k.msg.reject != want_reject || (s.is_reanchor && k.reanchor != s.cmd))) begin
            $display(
                "ERROR snapshot of %0d epoch %0d: gen %0d/%0d state %0d/%0d scope %0d/%0d policy %0d/%0d reject %0d/%0d",
                id, k.snapshot.epoch, k.snapshot.generation, s.generation, k.snapshot.state,
                effective_state(ie.state, fault[instrument]), k.snapshot.scope, ie.scope,
                k.snapshot.part_policy, pe.policy, k.msg.reject, want_reject);
            errors++;
          end
          if (int'(k.snapshot.epoch) < last_epoch_seen[instrument]) begin
            $display("ERROR epoch went back on instrument %0d", instrument);
            errors++;
          end
          last_epoch_seen[instrument] = int'(k.snapshot.epoch);
          // Wait rule of a message fault-halted at its snapshot
          if (s.halted) begin
            foreach (filters[f]) begin
              if (filters[f].valid && filters[f].recovery && !gen_older(
                      s.generation, filters[f].generation
                  ) && !(s.opener && filters[f].generation == s.generation)) begin
                $display("ERROR halted %0d of generation %0d issued while recovery %0d is open",
                         id, s.generation, filters[f].generation);
                errors++;
              end
            end
          end
          issue_cycle[id] = cycle;
          if (s.is_reanchor) begin
            foreach (filters[f]) begin
              if (filters[f].valid && !gen_older(s.generation, filters[f].generation)) begin
                $display("ERROR re-anchor %0d issued while filter %0d is open", id,
                         filters[f].generation);
                errors++;
              end
            end
          end
        end
      end
      // one release per cycle
      begin
        logic released;
        released = 1'b0;
        foreach (tag_out[t]) begin
          if (tag_out[t] && !released) begin
            if (hold_left[t] == 0) begin
              token_bus.release_valid <= 1'b1;
              token_bus.release_tag   <= tag_t'(t);
              tag_out[t] = 1'b0;
              released   = 1'b1;
            end else begin
              hold_left[t]--;
            end
          end
        end
      end
    end
  end

  // Purge side model
  always @(posedge clk) begin
    hazard_bus.release_valid <= 1'b0;
    open_ready_q <= open_ready_force;
    if (!rst_n) begin
      hazard_bus.grant_req <= 1'b0;
      purge_busy = 1'b0;
    end else begin
      if (hazard_bus.grant) begin
        if (!hazard_bus.grant_req) begin
          $display("ERROR grant without request");
          errors++;
        end
        foreach (tag_out[t]) begin
          if (tag_out[t] && tag_instrument[t] == int'(hazard_bus.grant_instrument)) begin
            $display("ERROR purge granted instrument %0d held by tag %0d",
                     hazard_bus.grant_instrument, t);
            errors++;
          end
        end
        hazard_bus.grant_req <= 1'b0;
        purge_busy = 1'b1;
        purge_hold_left = $urandom_range(purge_hold_min, purge_hold_max);
      end else if (purge_busy) begin
        if (purge_hold_left == 0) begin
          hazard_bus.release_valid <= 1'b1;
          purge_busy = 1'b0;
        end else begin
          purge_hold_left--;
        end
      end
    end
  end

  // Filter model. A filter opens on the dispatch handshake into the lowest
  // free slot and closes after a random hold.
  always_comb begin
    hazard_bus.open_ready = 1'b0;
    foreach (filters[f]) begin
      if (!filters[f].valid) hazard_bus.open_ready = open_ready_q;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (filters[f]) filters[f] <= '0;
    end else begin
      logic opened;
      logic recovery;
      opened = 1'b0;
      foreach (filters[f]) begin
        if (!filters[f].valid) begin
          if (hazard_bus.open_valid && hazard_bus.open_ready && !opened) begin
            // The purge decides a recovery from the fault halts as it opens
            recovery = hazard_bus.open_filter.scope == MC_FAULTED
                || (hazard_bus.open_filter.scope == MC_INSTRUMENT
                && fault[int'(hazard_bus.open_filter.instrument)%INSTRUMENTS]);
            if (recovery) recovery_opens++;
            filters[f] <= hazard_bus.open_filter;
            filters[f].valid <= 1'b1;
            filters[f].recovery <= recovery;
            filter_left[f] = $urandom_range(0, filter_hold_max);
            opened = 1'b1;
          end
        end else if (filter_left[f] == 0 && !filter_hold_forever
            && !(keep_valid && filters[f].generation == keep_generation)) begin
          filters[f].valid <= 1'b0;
          if (filters[f].recovery) recovery_close[filters[f].generation] = cycle;
          filter_close[filters[f].generation] = cycle + 1;
        end else if (filter_left[f] != 0) begin
          filter_left[f]--;
        end
      end
    end
  end

  // Watermark never younger than a message still queued or in flight
  always @(posedge clk) begin
    if (rst_n && cycle > 4) begin
      foreach (order_by_instrument[i]) begin
        if (order_by_instrument[i].size() != 0) begin
          gen_t g;
          g = expected_by_id[order_by_instrument[i][0]].generation;
          if (!hazard_bus.oldest_valid || gen_older(g, hazard_bus.oldest_generation)) begin
            $display("ERROR watermark %0d younger than queued generation %0d",
                     hazard_bus.oldest_generation, g);
            errors++;
          end
        end
      end
    end
  end

  // Unordered reject records
  always @(posedge clk) begin
    rec_bus.ready <= $urandom_range(99) < 70;
    if (rst_n && rec_bus.valid && rec_bus.ready) begin
      record_t r;
      r = rec_bus.beat.records[0];
      records_seen++;
      if (unordered_expected.size() == 0) begin
        $display("ERROR unexpected reject record");
        errors++;
      end else begin
        sent_t s;
        s = expected_by_id[unordered_expected.pop_front()];
        if (rec_bus.beat.count != 2'd1 || r.rec_type != REC_REJECT || r.code != s.msg.reject
            || r.order_id != s.msg.order_id || r.other != s.msg.seq_num
            || r.instrument != s.msg.instrument || r.detail != s.msg.msg_type
            || r.flags != ((s.msg.msg_type == MSG_ADD) ? 8'h01 : 8'h00)
            || r.price != '0 || r.quantity != '0 || r.aux != '0) begin
          $display("ERROR reject record for %0d", s.msg.order_id);
          errors++;
        end
      end
    end
  end

  // A faulted token keeps its key fields, and the first phase ends it with
  // one FAULT record (TERMINAL only for an add) or a re-anchor fault result
  function automatic void check_fault(input token_t k, input sent_t s, input longint id);
    record_t r;
    faults_seen++;
    if (!k.payload_fault || (k.kind == TOKEN_REANCHOR) != s.is_reanchor
        || k.snapshot.epoch != epoch || first_state != ST_FINISH) begin
      $display("ERROR faulted token %0d: fault %0d kind %0d epoch %0d state %0d", id,
               k.payload_fault, k.kind, k.snapshot.epoch, first_state);
      errors++;
    end
    if (s.is_reanchor) begin
      if (!first_phase.reanchor_valid || first_phase.reanchor_result != 3'd4
          || first_phase.rec_valid) begin
        $display("ERROR faulted re-anchor %0d: result %0d valid %0d", id,
                 first_phase.reanchor_result, first_phase.reanchor_valid);
        errors++;
      end
      return;
    end
    r = first_phase.rec.records[0];
    if (k.msg.order_id != s.msg.order_id || k.msg.seq_num != s.msg.seq_num
        || k.msg.msg_type != s.msg.msg_type || !first_phase.rec_valid
        || first_phase.rec.count != 2'd1 || first_phase.reanchor_valid || first_phase.oid_valid
        || first_phase.lvl_valid || r.rec_type != 8'd11 || r.code != 8'd21
        || r.order_id != s.msg.order_id || r.other != s.msg.seq_num || r.epoch != epoch
        || r.instrument != s.msg.instrument
        || r.flags != ((s.msg.msg_type == MSG_ADD) ? 8'h01 : 8'h00)
        || r.price != '0 || r.quantity != '0) begin
      $display("ERROR FAULT record for %0d: type %0d code %0d id %0d seq %0d flags %0h", id,
               r.rec_type, r.code, r.order_id, r.other, r.flags);
      errors++;
    end
  endfunction

  // Payload ECC events, in issue order
  always @(posedge clk) begin
    if (rst_n && ecc_bus.valid) begin
      ecc_events++;
      if (ecc_expected.size() == 0) begin
        $display("ERROR unexpected ECC event at slot %0d", ecc_bus.ecc.address);
        errors++;
      end else begin
        ecc_expect_t e;
        e = ecc_expected.pop_front();
        if (ecc_bus.ecc.uncorrectable != e.uncorrectable || ecc_bus.ecc.ram_id != DISPATCH_RAM_ID
            || int'(ecc_bus.ecc.address) != e.slot || !ecc_bus.ecc.instrument_valid
            || int'(ecc_bus.ecc.instrument) != e.instrument) begin
          $display(
              "ERROR ECC event uncorrectable %0d RAM %0d slot %0d instrument %0d, expected %0d 12 %0d %0d",
              ecc_bus.ecc.uncorrectable, ecc_bus.ecc.ram_id, ecc_bus.ecc.address,
              ecc_bus.ecc.instrument, e.uncorrectable, e.slot, e.instrument);
          errors++;
        end
      end
    end
  end

  // Message helpers
  longint serial;

  function automatic parsed_msg_t make_msg(input int instrument, input msg_type_e msg_type);
    parsed_msg_t m;
    m = '0;
    m.msg_type = msg_type;
    m.instrument = instr_t'(instrument);
    m.order_id = order_id_t'(serial);
    m.seq_num = seq_t'(serial);
    m.participant = part_t'($urandom_range(0, PARTICIPANTS - 1));
    m.mc_scope = mc_scope_e'($urandom_range(0, 3));
    m.mc_value = 16'($urandom());
    m.price = $urandom();
    m.quantity = $urandom_range(1, 100);
    m.side = side_e'($urandom_range(0, 1));
    serial++;
    return m;
  endfunction

  function automatic parsed_msg_t random_msg();
    parsed_msg_t m;
    int kind;
    kind = $urandom_range(99);
    m = make_msg($urandom_range(0, INSTRUMENTS - 1), msg_type_e'($urandom_range(1, 4)));
    if (kind < 5) begin
      m.reject = RJ_FRAMING;
      m.unordered = 1'b1;
      m.instrument = '0;
      m.order_id = order_id_t'(serial - 1);
    end else if (kind < 10) begin
      m.reject = RJ_INSTRUMENT;
      m.unordered = 1'b1;
      m.instrument = instr_t'(200);
    end else if (kind < 15) begin
      m.reject = reject_e'($urandom_range(2, 9));
    end
    return m;
  endfunction

  function automatic int outstanding();
    int total;
    total = msg_queue.size() + unordered_expected.size() + int'(reanchor_pending);
    foreach (order_by_instrument[i]) total += order_by_instrument[i].size();
    return total;
  endfunction

  task automatic wait_drain();
    int guard;
    guard = 0;
    while (outstanding() != 0 && guard < WATCHDOG_CYCLES) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= WATCHDOG_CYCLES) begin
      $display("ERROR watchdog with %0d messages outstanding", outstanding());
      errors++;
    end
    repeat (40) @(posedge clk);
  endtask

  function automatic void random_shadow();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      shadow_inst[i].state = inst_state_e'($urandom_range(0, 2));
      shadow_inst[i].scope = scope_e'($urandom_range(0, 2));
    end
    for (int p = 0; p < PARTICIPANTS; p++) begin
      shadow_part[p].valid  = $urandom_range(0, 3) != 0;
      shadow_part[p].policy = policy_e'($urandom_range(1, 5));
    end
  endfunction

  // Recovery wait helpers
  function automatic parsed_msg_t mass_cancel(input int instrument, input mc_scope_e scope);
    parsed_msg_t m;
    m = make_msg(instrument, MSG_MASS_CANCEL);
    m.mc_scope = scope;
    return m;
  endfunction

  function automatic longint send(input parsed_msg_t m);
    msg_queue.push_back(m);
    return longint'(m.order_id);
  endfunction

  task automatic expect_issued(input string step, input longint ids[$], input logic want);
    foreach (ids[n]) begin
      if (issue_cycle.exists(ids[n]) != want) begin
        $display("ERROR %s: message %0d %s", step, ids[n], want ? "not issued" : "issued");
        errors++;
      end
    end
  endtask

  task automatic expect_after_close(input string step, input longint ids[$], input longint opener);
    gen_t g;
    g = expected_by_id[opener].generation;
    if (!recovery_close.exists(g)) begin
      $display("ERROR %s: recovery %0d never closed", step, g);
      errors++;
      return;
    end
    foreach (ids[n]) begin
      if (!issue_cycle.exists(ids[n]) || issue_cycle[ids[n]] <= recovery_close[g]) begin
        $display("ERROR %s: message %0d not issued after recovery %0d closed", step, ids[n], g);
        errors++;
      end else if (n > 0 && issue_cycle[ids[n]] <= issue_cycle[ids[n-1]]) begin
        $display("ERROR %s: message %0d out of order", step, ids[n]);
        errors++;
      end
    end
  endtask

  function automatic int max_of(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < INSTRUMENTS; i++)
      active_inst[i] = '{state: INST_OPEN, scope: SCOPE_PARTICIPANT};
    for (int p = 0; p < PARTICIPANTS; p++)
      active_part[p] = '{valid: 1'b1, policy: POL_CANCEL_NEWEST};
    foreach (fault[i]) fault[i] = 1'b0;
    shadow_inst = active_inst;
    shadow_part = active_part;
    saved_inst[0] = active_inst;
    saved_part[0] = active_part;
    model_generation = '0;
    msg_queue.delete();
    expected_by_id.delete();
    foreach (order_by_instrument[i]) order_by_instrument[i].delete();
    unordered_expected.delete();
    foreach (last_epoch_seen[i]) last_epoch_seen[i] = 0;
    token_order.delete();
    reanchor_pending = 1'b0;
    hazard_bus.grant_req = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Damage to queued payloads. Instrument 1 is held by the purge while its
  // messages and an optional re-anchor enter, then each entry in entry order
  // gets flips_of[n] flipped bits in word word_of[n] (0 payload, 1 key copy).
  // BOTH_WORDS flips the top two check bits of both codewords, so neither
  // word decodes although every field is intact.
  typedef struct {
    parsed_msg_t msg;
    logic        is_reanchor;
    int          word;
    int          flips;
  } damage_t;

  function automatic int slot_of(input longint id, input logic is_reanchor);
    if (is_reanchor) begin
      return dut.reanchor_queued ? int'(dut.u_queue.reanchor_index) : -1;
    end
    for (int j = 0; j < DISPATCH_DEPTH; j++) begin
      logic [WORD_BITS-1:0] word;
      word = dut.u_payload.u_ram.backdoor_read(j);
      if (dut.u_queue.queued[j] && word[ORDER_ID_LOW+:ORDER_ID_W] == order_id_t'(id)) return j;
    end
    return -1;
  endfunction

  task automatic damage_round(input damage_t plan[$]);
    longint ids[$];
    if ($bits(dut.u_payload.u_ram.rdata) != WORD_BITS) begin
      $display("ERROR payload RAM is %0d bits wide, expected %0d",
               $bits(dut.u_payload.u_ram.rdata), WORD_BITS);
      errors++;
      return;
    end
    token_ready_percent = 100;
    hold_max = 2;
    purge_hold_min = 1000000;
    purge_hold_max = 1000000;
    purge_instrument = 1;
    hazard_bus.grant_instrument = instr_t'(1);
    hazard_bus.grant_req = 1'b1;
    wait (purge_busy);
    foreach (plan[n]) begin
      if (plan[n].is_reanchor) begin
        wait (msg_queue.size() == 0 && !msg_bus.valid);
        repeat (4) @(posedge clk);
        reanchor_id = serial++;
        reanchor_instrument = 1;
        reanchor_cmd = '{side: SIDE_SELL, anchor: 32'(reanchor_id)};
        reanchor_pending = 1'b1;
        ids.push_back(reanchor_id);
        wait (!reanchor_pending);
      end else begin
        msg_queue.push_back(plan[n].msg);
        ids.push_back(longint'(plan[n].msg.order_id));
      end
    end
    wait (msg_queue.size() == 0 && !reanchor_pending);
    repeat (10) @(posedge clk);
    @(negedge clk);
    foreach (plan[n]) begin
      int slot;
      int low;
      int span;
      int first_bit;
      int second_bit;
      slot = slot_of(ids[n], plan[n].is_reanchor);
      if (slot < 0) begin
        $display("ERROR entry %0d is not queued", ids[n]);
        errors++;
        continue;
      end
      if (plan[n].flips == 0) continue;
      if (plan[n].word == BOTH_WORDS) begin
        dut.u_payload.u_ram.flip_bit(slot, WORD0_BITS - 1);
        dut.u_payload.u_ram.flip_bit(slot, WORD0_BITS - 2);
        dut.u_payload.u_ram.flip_bit(slot, WORD_BITS - 1);
        dut.u_payload.u_ram.flip_bit(slot, WORD_BITS - 2);
        ecc_expected.push_back('{uncorrectable: 1'b1, slot: slot, instrument: 1});
        fault_expected[ids[n]] = 1'b1;
        continue;
      end
      low = (plan[n].word == 0) ? 0 : WORD0_BITS;
      span = (plan[n].word == 0) ? WORD0_BITS : WORD_BITS - WORD0_BITS;
      first_bit = low + $urandom_range(0, span - 1);
      second_bit = low + (first_bit - low + $urandom_range(1, span - 1)) % span;
      dut.u_payload.u_ram.flip_bit(slot, first_bit);
      if (plan[n].flips > 1) dut.u_payload.u_ram.flip_bit(slot, second_bit);
      ecc_expected.push_back('{uncorrectable: plan[n].flips > 1, slot: slot, instrument: 1});
      if (plan[n].flips > 1) fault_expected[ids[n]] = 1'b1;
    end
    purge_hold_left = 0;
    wait_drain();
    purge_hold_min = 1;
    purge_hold_max = 30;
  endtask

  function automatic void expect_counts(input int events, input int faults);
    if (ecc_events != events || faults_seen != faults) begin
      $display("ERROR %0d ECC events and %0d faults, expected %0d and %0d", ecc_events,
               faults_seen, events, faults);
      errors++;
    end
  endfunction

  function automatic damage_t damaged(input msg_type_e msg_type, input int word, input int flips);
    damage_t d;
    d.msg = make_msg(1, msg_type);
    d.is_reanchor = 1'b0;
    d.word = word;
    d.flips = flips;
    return d;
  endfunction

  function automatic damage_t damaged_reanchor(input int word, input int flips);
    damage_t d;
    d.msg = '0;
    d.is_reanchor = 1'b1;
    d.word = word;
    d.flips = flips;
    return d;
  endfunction

  string test_name;
  string scenario;

  initial begin
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    serial = 1;
    tokens_seen = 0;
    records_seen = 0;
    token_ready_percent = 80;
    hold_max = 10;
    msg_valid_percent = 100;
    open_ready_force = 1'b1;
    filter_hold_max = 40;
    filter_hold_forever = 1'b0;
    reanchor_pending = 1'b0;
    commit_wait = 0;
    commit_wait_max = 0;
    foreach (last_epoch_seen[i]) last_epoch_seen[i] = 0;
    hazard_bus.grant_instrument = '0;
    purge_hold_min = 1;
    purge_hold_max = 30;
    drive_in_reset = 1'b0;
    msg_accepts = 0;
    ecc_events = 0;
    faults_seen = 0;
    recovery_opens = 0;
    keep_valid = 1'b0;
    keep_generation = '0;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "dispatch_random";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    do_reset();
    case (scenario)
      "dispatch_latency": begin
        token_ready_percent = 100;
        repeat (5) @(posedge clk);
        msg_queue.push_back(make_msg(1, MSG_ADD));
        wait_drain();
        if (token_cycle - msg_accept_cycle != 3) begin
          $display("ERROR %0d cycles from message to token, budget 3",
                   token_cycle - msg_accept_cycle);
          errors++;
        end
      end
      "dispatch_hazard": begin
        // two messages on one instrument never both out, the second waits
        hold_max = 0;
        token_ready_percent = 100;
        for (int n = 0; n < 40; n++) msg_queue.push_back(make_msg(n % 2, MSG_ADD));
        wait_drain();
        // a re-anchor stays behind an earlier message on its instrument
        hold_max = 60;
        msg_queue.push_back(make_msg(3, MSG_ADD));
        msg_queue.push_back(make_msg(4, MSG_CANCEL));
        repeat (6) @(posedge clk);
        reanchor_id = serial++;
        reanchor_instrument = 3;
        reanchor_cmd = '{side: SIDE_SELL, anchor: 32'(reanchor_id)};
        reanchor_pending = 1'b1;
        msg_queue.push_back(make_msg(3, MSG_CANCEL));
        wait_drain();
        // purge grant only on a free instrument, messages wait behind it
        hold_max = 20;
        for (int n = 0; n < 60; n++) msg_queue.push_back(make_msg(n % 3, MSG_ADD));
        repeat (10) @(posedge clk);
        hazard_bus.grant_instrument = instr_t'(1);
        purge_instrument = 1;
        hazard_bus.grant_req = 1'b1;
        wait_drain();
      end
      "dispatch_reanchor_filter": begin
        // A re-anchor on instrument 3 behind an open mass-cancel filter waits
        // with the later cancel of its instrument. The add on instrument 3
        // ahead of it leaves once the purge lets the instrument go, and the
        // add on instrument 4 passes. The rest go once the filter closes.
        longint first_id;
        longint want[$];
        token_ready_percent = 100;
        hold_max = 2;
        filter_hold_forever = 1'b1;
        purge_hold_min = 100;
        purge_hold_max = 100;
        msg_queue.push_back(make_msg(3, MSG_MASS_CANCEL));
        first_id = serial - 1;
        wait (tokens_seen == 1);
        purge_instrument = 3;
        hazard_bus.grant_instrument = instr_t'(3);
        hazard_bus.grant_req = 1'b1;
        wait (purge_busy);
        msg_queue.push_back(make_msg(3, MSG_ADD));
        wait (msg_queue.size() == 0);
        reanchor_id = serial++;
        reanchor_instrument = 3;
        reanchor_cmd = '{side: SIDE_SELL, anchor: 32'(reanchor_id)};
        reanchor_pending = 1'b1;
        wait (!reanchor_pending);
        msg_queue.push_back(make_msg(3, MSG_CANCEL));
        msg_queue.push_back(make_msg(4, MSG_ADD));
        repeat (300) @(posedge clk);
        want = '{first_id, first_id + 4, first_id + 1};
        if (token_order != want) begin
          $display("ERROR token order %p with the filter open, expected %p", token_order, want);
          errors++;
        end
        filter_hold_forever = 1'b0;
        wait_drain();
        want = '{first_id, first_id + 4, first_id + 1, first_id + 2, first_id + 3};
        if (token_order != want) begin
          $display("ERROR token order %p after the filter closed, expected %p", token_order, want);
          errors++;
        end
        purge_hold_min = 1;
        purge_hold_max = 30;

        // A filter opened after the re-anchor does not hold it
        token_order.delete();
        hold_max = 60;
        filter_hold_forever = 1'b1;
        msg_queue.push_back(make_msg(3, MSG_ADD));
        first_id = serial - 1;
        repeat (6) @(posedge clk);
        reanchor_id = serial++;
        reanchor_pending = 1'b1;
        reanchor_cmd = '{side: SIDE_BUY, anchor: 32'(reanchor_id)};
        wait (!reanchor_pending);
        msg_queue.push_back(make_msg(5, MSG_MASS_CANCEL));
        repeat (200) @(posedge clk);
        begin
          longint got[$];
          got = token_order;
          got.sort();
          want = '{first_id, first_id + 1, first_id + 2};
          if (got != want) begin
            $display("ERROR tokens %p with a newer filter open, expected %p in any order",
                     token_order, want);
            errors++;
          end
        end
        filter_hold_forever = 1'b0;
      end
      "dispatch_recovery_wait": begin
        longint ahead, opener, halted[$], free[$], scope4, late_opener, early[$], late[$];
        token_ready_percent = 100;
        hold_max = 2;
        filter_hold_forever = 1'b1;
        repeat (5) @(posedge clk);

        // Instrument-scope recovery on fault-halted instrument 2. The add
        // ahead of it and the mass cancel itself go, as do messages of
        // instruments 3 and 4. Those of instrument 2 behind it wait.
        fault[2] = 1'b1;
        ahead = send(make_msg(2, MSG_ADD));
        opener = send(mass_cancel(2, MC_INSTRUMENT));
        halted.push_back(send(make_msg(2, MSG_ADD)));
        halted.push_back(send(make_msg(2, MSG_CANCEL)));
        halted.push_back(send(make_msg(2, MSG_MODIFY)));
        free.push_back(send(make_msg(3, MSG_ADD)));
        free.push_back(send(mass_cancel(4, MC_PARTICIPANT)));
        free.push_back(send(make_msg(3, MSG_CANCEL)));
        repeat (300) @(posedge clk);
        expect_issued("first recovery open", '{ahead, opener}, 1'b1);
        expect_issued("first recovery open", free, 1'b1);
        expect_issued("first recovery open", halted, 1'b0);
        if (recovery_opens != 1) begin
          $display("ERROR %0d recovery filters opened, expected 1", recovery_opens);
          errors++;
        end
        filter_hold_forever = 1'b0;
        wait_drain();
        expect_after_close("first recovery closed", halted, opener);

        // Scope 4 with a free instrument in its instrument field, then a
        // second scope-4 recovery named on halted instrument 2. The second
        // waits for the first but not for itself.
        filter_hold_forever = 1'b1;
        scope4 = send(mass_cancel(5, MC_FAULTED));
        early.push_back(send(make_msg(2, MSG_ADD)));
        late_opener = send(mass_cancel(2, MC_FAULTED));
        free.delete();
        free.push_back(send(make_msg(5, MSG_ADD)));
        late.push_back(send(make_msg(2, MSG_CANCEL)));
        repeat (300) @(posedge clk);
        expect_issued("two recoveries open", '{scope4}, 1'b1);
        expect_issued("two recoveries open", free, 1'b1);
        expect_issued("two recoveries open", '{early[0], late_opener, late[0]}, 1'b0);
        if (recovery_opens != 3) begin
          $display("ERROR %0d recovery filters opened, expected 3", recovery_opens);
          errors++;
        end
        keep_generation = expected_by_id[late_opener].generation;
        keep_valid = 1'b1;
        filter_hold_forever = 1'b0;
        repeat (300) @(posedge clk);
        expect_issued("second recovery open", '{early[0], late_opener}, 1'b1);
        expect_issued("second recovery open", late, 1'b0);
        expect_after_close("first scope-4 recovery closed", '{early[0], late_opener}, scope4);
        keep_valid = 1'b0;
        wait_drain();
        expect_after_close("second scope-4 recovery closed", late, late_opener);
        fault[2] = 1'b0;
      end
      "dispatch_wait_release": begin
        // A re-anchor behind an ordinary filter and a fault-halted add behind
        // a recovery, each with nothing else to hold it. The filter closes
        // from the cycle the entry is taken to six cycles later, and the
        // token must come exactly when the later of the take and the close
        // allows.
        int reaches_close[2];
        token_ready_percent = 100;
        hold_max = 0;
        filter_hold_max = 0;
        fault[2] = 1'b1;
        reaches_close = '{0, 0};
        repeat (5) @(posedge clk);
        for (int delay = 0; delay < 7; delay++) begin
          for (int kind = 0; kind < 2; kind++) begin
            logic is_reanchor;
            longint opener;
            longint waiter;
            int taken;
            int closed;
            int want;
            is_reanchor = kind == 0;
            filter_hold_forever = 1'b1;
            opener =
                send(is_reanchor ? mass_cancel(5, MC_PARTICIPANT) : mass_cancel(2, MC_INSTRUMENT));
            while (!issue_cycle.exists(opener)) @(posedge clk);
            repeat (10) @(posedge clk);

            @(negedge clk);
            if (is_reanchor) begin
              waiter = serial++;
              reanchor_id = waiter;
              reanchor_instrument = 3;
              reanchor_cmd = '{side: SIDE_BUY, anchor: 32'(waiter)};
              reanchor_pending = 1'b1;
            end else begin
              waiter = send(make_msg(2, MSG_ADD));
            end
            repeat (delay) @(negedge clk);
            filter_hold_forever = 1'b0;
            wait_drain();

            taken  = is_reanchor ? reanchor_accept_cycle : msg_accept_cycle;
            closed = filter_close[expected_by_id[opener].generation];
            if (is_reanchor) begin
              want = max_of(taken + REANCHOR_AFTER_TAKE, closed + REANCHOR_AFTER_CLOSE);
            end else begin
              want = max_of(taken + HALTED_AFTER_TAKE, closed + HALTED_AFTER_CLOSE);
            end
            if (closed - taken >= 3) reaches_close[kind]++;
            if (!issue_cycle.exists(waiter) || issue_cycle[waiter] != want) begin
              $display(
                  "ERROR %0s taken in cycle %0d, filter closed in %0d: token in %0d, expected %0d",
                  is_reanchor ? "re-anchor" : "halted add", taken, closed, issue_cycle.exists(
                  waiter) ? issue_cycle[waiter] : -1, want);
              errors++;
            end
          end
        end
        if (reaches_close[0] == 0 || reaches_close[1] == 0) begin
          $display("ERROR no wait ended by its close (%0d re-anchors, %0d halted adds)",
                   reaches_close[0], reaches_close[1]);
          errors++;
        end
        fault[2] = 1'b0;
      end
      "dispatch_recovery_random": begin
        // Random traffic with recoveries of both kinds on instruments whose
        // halts change between rounds. The token monitor checks the rule.
        token_ready_percent = 70;
        hold_max = 10;
        filter_hold_max = 120;
        for (int round = 0; round < 8; round++) begin
          for (int n = 0; n < 300; n++) begin
            parsed_msg_t m;
            m = random_msg();
            if (m.msg_type == MSG_MASS_CANCEL) m.mc_scope = mc_scope_e'($urandom_range(0, 4));
            msg_queue.push_back(m);
          end
          wait_drain();
          foreach (fault[i]) fault[i] = $urandom_range(0, 2) == 0;
        end
        if (recovery_opens < 20) begin
          $display("ERROR only %0d recovery filters opened", recovery_opens);
          errors++;
        end
        $display("%0d recovery filters", recovery_opens);
      end
      "dispatch_random": begin
        token_ready_percent = 60;
        hold_max = 25;
        for (int round = 0; round < 6; round++) begin
          for (int n = 0; n < 400; n++) msg_queue.push_back(random_msg());
          for (int n = 0; n < 40; n++) begin
            repeat ($urandom_range(5, 40)) @(posedge clk);
            if (!reanchor_pending && n % 5 == 0) begin
              reanchor_id = serial++;
              reanchor_instrument = $urandom_range(0, INSTRUMENTS - 1);
              reanchor_cmd = '{side: side_e'($urandom_range(0, 1)), anchor: 32'(reanchor_id)};
              reanchor_pending = 1'b1;
            end
            if (!hazard_bus.grant_req && !purge_busy && n % 3 == 0) begin
              purge_instrument = $urandom_range(0, INSTRUMENTS - 1);
              hazard_bus.grant_instrument = instr_t'(purge_instrument);
              hazard_bus.grant_req = 1'b1;
            end
            if (!commit_pending && n % 4 == 0) begin
              random_shadow();
              commit_wait = 0;
              commit_pending = 1'b1;
            end
            open_ready_force = $urandom_range(0, 3) != 0;
          end
          open_ready_force = 1'b1;
          wait_drain();
          fault[round%INSTRUMENTS] = !fault[round%INSTRUMENTS];
        end
        if (commit_wait_max > 8) begin
          $display("ERROR commit waited %0d cycles", commit_wait_max);
          errors++;
        end
      end
      "dispatch_queue_full": begin
        // Update takes nothing, so one token waits, the queue fills and two
        // more messages wait in the input register and its skid
        token_ready_percent = 0;
        hold_max = 0;
        for (int n = 0; n < DISPATCH_DEPTH + 8; n++) msg_queue.push_back(make_msg(n % 5, MSG_ADD));
        repeat (100) @(posedge clk);
        if (msg_accepts != DISPATCH_DEPTH + 3 || tokens_seen != 0) begin
          $display(
              "ERROR %0d messages taken and %0d tokens with update stalled, expected %0d and 0",
              msg_accepts, tokens_seen, DISPATCH_DEPTH + 3);
          errors++;
        end
        token_ready_percent = 100;
        wait_drain();
        if (tokens_seen != DISPATCH_DEPTH + 8) begin
          $display("ERROR %0d tokens after the queue drained", tokens_seen);
          errors++;
        end
      end
      "dispatch_oldest": begin
        // The purge holds instrument 0 while eleven of its messages are
        // queued around messages on the other instruments, which pass them
        token_ready_percent = 100;
        hold_max = 2;
        purge_hold_min = 200;
        purge_hold_max = 200;
        purge_instrument = 0;
        hazard_bus.grant_instrument = '0;
        hazard_bus.grant_req = 1'b1;
        wait (purge_busy);
        for (int n = 0; n < 10; n++) msg_queue.push_back(make_msg(0, MSG_ADD));
        for (int n = 1; n < INSTRUMENTS; n++) msg_queue.push_back(make_msg(n, MSG_ADD));
        msg_queue.push_back(make_msg(0, MSG_CANCEL));
        repeat (150) @(posedge clk);
        if (!purge_busy || tokens_seen != INSTRUMENTS - 1) begin
          $display("ERROR %0d tokens while instrument 0 was held, expected %0d", tokens_seen,
                   INSTRUMENTS - 1);
          errors++;
        end
        wait_drain();
        begin
          longint first_id;
          longint want[$];
          first_id = longint'(serial) - 10 - INSTRUMENTS;
          for (int n = 0; n < INSTRUMENTS - 1; n++) want.push_back(first_id + 10 + n);
          for (int n = 0; n < 10; n++) want.push_back(first_id + n);
          want.push_back(first_id + 10 + INSTRUMENTS - 1);
          if (token_order != want) begin
            $display("ERROR token order %p, expected %p", token_order, want);
            errors++;
          end
        end
      end
      "dispatch_commit": begin
        // Commits land while messages stream in back to back
        token_ready_percent = 100;
        hold_max = 3;
        for (int n = 0; n < 600; n++) msg_queue.push_back(random_msg());
        for (int n = 0; n < 40; n++) begin
          repeat ($urandom_range(3, 15)) @(posedge clk);
          if (!commit_pending) begin
            random_shadow();
            commit_wait = 0;
            commit_pending = 1'b1;
          end
        end
        wait_drain();
        if (commit_wait_max > 8 || epoch < 8'd20) begin
          $display("ERROR %0d commits, longest wait %0d cycles", epoch, commit_wait_max);
          errors++;
        end
      end
      "dispatch_reset": begin
        // Reset lands with messages queued, tokens out and a purge grant held,
        // and a message is waiting on the first cycle after it
        token_ready_percent = 70;
        hold_max = 20;
        for (int n = 0; n < 300; n++) msg_queue.push_back(random_msg());
        repeat (120) @(posedge clk);
        purge_instrument = 2;
        hazard_bus.grant_instrument = instr_t'(2);
        hazard_bus.grant_req = 1'b1;
        repeat (60) @(posedge clk);
        drive_in_reset = 1'b1;
        token_ready_percent = 100;
        msg_accept_cycle = -1;
        fork
          do_reset();
          begin
            wait (!rst_n);
            @(negedge clk);
            msg_queue.push_back(make_msg(3, MSG_ADD));
          end
        join
        begin
          int first_cycle;
          first_cycle = cycle;
          @(posedge clk);
          drive_in_reset = 1'b0;
          #1;
          if (msg_accept_cycle != first_cycle) begin
            $display("ERROR message not taken in the first cycle after reset (%0d, %0d)",
                     msg_accept_cycle, first_cycle);
            errors++;
          end
        end
        wait_drain();
        if (token_cycle - msg_accept_cycle != 3) begin
          $display("ERROR %0d cycles from message to token after reset",
                   token_cycle - msg_accept_cycle);
          errors++;
        end
        token_ready_percent = 60;
        for (int n = 0; n < 300; n++) msg_queue.push_back(random_msg());
        wait_drain();
      end
      "dispatch_ecc_corrected": begin
        // One flipped bit in either word of every kind is corrected, logged
        // and leaves the token as it entered
        damage_t plan[$];
        for (int word = 0; word < 2; word++) begin
          plan.delete();
          plan.push_back(damaged(MSG_ADD, word, 1));
          plan.push_back(damaged(MSG_CANCEL, word, 1));
          plan.push_back(damaged(MSG_MODIFY, word, 1));
          plan.push_back(damaged(MSG_ADD, word, 0));
          plan.push_back(damaged(MSG_MASS_CANCEL, word, 1));
          plan.push_back(damaged_reanchor(word, 1));
          damage_round(plan);
        end
        expect_counts(10, 0);
      end
      "dispatch_ecc_add": begin
        // Two flipped bits in either word of an add, one with an ingress
        // reject, and an undamaged add between them
        damage_t plan[$];
        damage_t rejected;
        for (int word = 0; word < 2; word++) begin
          plan.delete();
          plan.push_back(damaged(MSG_ADD, word, 2));
          plan.push_back(damaged(MSG_ADD, word, 0));
          rejected = damaged(MSG_ADD, word, 2);
          rejected.msg.reject = RJ_QUANTITY;
          plan.push_back(rejected);
          damage_round(plan);
        end
        expect_counts(4, 4);
      end
      "dispatch_ecc_cancel": begin
        damage_t plan[$];
        for (int word = 0; word < 2; word++) begin
          plan.delete();
          plan.push_back(damaged(MSG_CANCEL, word, 2));
          plan.push_back(damaged(MSG_MODIFY, word, 2));
          plan.push_back(damaged(MSG_CANCEL, word, 0));
          damage_round(plan);
        end
        expect_counts(4, 4);
      end
      "dispatch_ecc_mass_cancel": begin
        // The filter opened at entry and stays with the purge model
        damage_t plan[$];
        for (int word = 0; word < 2; word++) begin
          plan.delete();
          plan.push_back(damaged(MSG_MASS_CANCEL, word, 2));
          plan.push_back(damaged(MSG_ADD, word, 0));
          damage_round(plan);
        end
        if (ecc_events != 2 || faults_seen != 2 || model_generation != 2 || generation != 2) begin
          $display("ERROR %0d ECC events, %0d faults, generation %0d, expected 2, 2 and 2",
                   ecc_events, faults_seen, generation);
          errors++;
        end
      end
      "dispatch_ecc_reanchor": begin
        // A re-anchor waiting behind a mass-cancel filter and the held
        // instrument, with the cancel behind it
        damage_t plan[$];
        for (int word = 0; word < 2; word++) begin
          plan.delete();
          plan.push_back(damaged(MSG_MASS_CANCEL, word, 0));
          plan.push_back(damaged_reanchor(word, 2));
          plan.push_back(damaged(MSG_CANCEL, word, 0));
          damage_round(plan);
        end
        expect_counts(2, 2);
      end
      "dispatch_ecc_both_words": begin
        // Neither word of a re-anchor, an add or a cancel decodes. The slot
        // header still decides the kind.
        damage_t plan[$];
        plan.push_back(damaged(MSG_MASS_CANCEL, 0, 0));
        plan.push_back(damaged_reanchor(BOTH_WORDS, 4));
        plan.push_back(damaged(MSG_CANCEL, 0, 0));
        damage_round(plan);
        plan.delete();
        plan.push_back(damaged(MSG_ADD, BOTH_WORDS, 4));
        plan.push_back(damaged(MSG_CANCEL, BOTH_WORDS, 4));
        plan.push_back(damaged(MSG_ADD, 0, 0));
        damage_round(plan);
        expect_counts(3, 3);
      end
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase
    wait_drain();
    if (ecc_expected.size() != 0) begin
      $display("ERROR %0d expected ECC events never came", ecc_expected.size());
      errors++;
    end
    $display("%0d tokens, %0d reject records, %0d cycles, longest commit wait %0d", tokens_seen,
             records_seen, cycle, commit_wait_max);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
