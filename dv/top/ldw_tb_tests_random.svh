// Constrained-random top-level tests, and directed cases reduced from them

// Message mixes
class ldw_msg_item_mass extends ldw_msg_item;
  function new(ldw_stim_context stim);
    super.new(stim);
    weight_scope_fault = 8;
  endfunction

  constraint c_msg_type {msg_type == MSG_MASS_CANCEL;}
endclass

class ldw_msg_item_sweep extends ldw_msg_item;
  function new(ldw_stim_context stim);
    super.new(stim);
    weight_limit      = 40;
    weight_market     = 15;
    weight_ioc        = 30;
    weight_fok        = 15;
    weight_post_only  = 0;
    weight_passive    = 0;
    weight_crossing   = 80;
    weight_low_edge   = 10;
    weight_high_edge  = 10;
    weight_below_band = 0;
    weight_above_band = 0;
    weight_five       = 0;
    weight_ten        = 30;
    weight_small      = 0;
    weight_large      = 70;
  endfunction

  constraint c_msg_type {msg_type == MSG_ADD;}
endclass

// Crossing adds that take the participant, firm and STP key of a resting
// order they reach, and modifies that move an order onto an own order of
// the other side, so that own orders meet in every scope
class ldw_msg_item_own extends ldw_msg_item;
  function new(ldw_stim_context stim);
    super.new(stim);
    weight_add          = 45;
    weight_cancel       = 0;
    weight_modify       = 55;
    weight_mass_cancel  = 0;
    weight_unknown_type = 0;
    weight_limit        = 30;
    weight_market       = 20;
    weight_ioc          = 25;
    weight_fok          = 25;
    weight_post_only    = 0;
    weight_no_override  = 40;
    weight_override     = 60;
  endfunction

  constraint c_fault {fault == FAULT_NONE;}
  constraint c_defect {defect == FRAME_OK;}
  constraint c_post_only_modify {post_only_modify == 1'b0;}

  function void post_randomize();
    ldw_order resting;
    ldw_order partner;
    super.post_randomize();

    // Add
    if (msg_type == MSG_ADD) begin
      resting = stim.resting(instrument, !side[0], pick);
      if (resting == null || resting.side == side[0]) return;
      participant = resting.participant;
      firm        = resting.firm;
      stp_key     = resting.stp_key;
      price       = side[0] ? resting.price - price_offset : resting.price + price_offset;
      return;
    end

    // Modify, whose sweep would rarely get past the levels ahead of a
    // resting order drawn from the whole side
    resting = stim.touch_with_partner(instrument, !side[0]);
    if (resting == null) resting = stim.touch_with_partner(instrument, side[0]);
    if (resting == null) return;
    partner  = stim.own_partner(resting);
    order_id = partner.order_id;
    price    = partner.side ? resting.price - price_offset : resting.price + price_offset;
  endfunction
endclass

// Table changes for one commit: two instruments and maybe one participant
class ldw_stim_tables;
  int unsigned        instruments;
  int unsigned        participants;

  rand bit     [ 7:0] first;
  rand bit     [ 7:0] second;
  rand bit     [ 1:0] first_state;
  rand bit     [ 1:0] second_state;
  rand bit     [ 1:0] first_scope;
  rand bit     [ 1:0] second_scope;
  rand bit            participant_change;
  rand bit     [15:0] participant;
  rand bit     [ 2:0] policy;

  function new(int unsigned instruments, int unsigned participants);
    this.instruments  = instruments;
    this.participants = participants;
  endfunction

  constraint c_instruments {
    first < instruments;
    second < instruments;
    second != first;
  }
  constraint c_state {
    first_state dist {
      STATE_OPEN   := 5,
      STATE_HALTED := 3,
      STATE_CLOSED := 2
    };
    second_state dist {
      STATE_OPEN   := 5,
      STATE_HALTED := 3,
      STATE_CLOSED := 2
    };
  }
  constraint c_scope {
    first_scope dist {
      SCOPE_PARTICIPANT := 1,
      SCOPE_FIRM        := 1,
      SCOPE_STP_GROUP   := 1
    };
    second_scope dist {
      SCOPE_PARTICIPANT := 1,
      SCOPE_FIRM        := 1,
      SCOPE_STP_GROUP   := 1
    };
  }
  constraint c_participant {
    participant_change dist {
      0 := 1,
      1 := 1
    };
    participant < participants;
    policy dist {
      POL_CANCEL_NEWEST := 1,
      POL_CANCEL_OLDEST := 1,
      POL_CANCEL_BOTH   := 1,
      POL_DECREMENT     := 1,
      POL_SKIP          := 1
    };
  }
endclass

// Table changes that may also take a participant out of the table
class ldw_stim_tables_traffic extends ldw_stim_tables;
  rand bit participant_valid;

  function new(int unsigned instruments, int unsigned participants);
    super.new(instruments, participants);
  endfunction

  constraint c_valid {
    participant_valid dist {
      1 := 4,
      0 := 1
    };
  }
endclass

// Halts the first instrument, ahead of a re-anchor
class ldw_stim_halt extends ldw_stim_tables;
  function new(int unsigned instruments, int unsigned participants);
    super.new(instruments, participants);
  endfunction

  constraint c_state {
    first_state == STATE_HALTED;
    second_state inside {STATE_OPEN, STATE_HALTED};
  }
endclass

typedef enum int {
  ACTION_TRAFFIC,
  ACTION_COMMIT,
  ACTION_REANCHOR,
  ACTION_ECC,
  ACTION_MASS_BURST,
  ACTION_SWEEP,
  ACTION_SELF_TRADE
} stim_action_e;

// One stretch of traffic: what runs beside it and how the streams are paced
class ldw_stim_phase;
  rand stim_action_e        action;
  rand int unsigned         messages;
  rand int unsigned         report_ready;
  rand int unsigned         report_stall;
  rand int unsigned         delta_ready;
  rand int unsigned         delta_stall;
  rand int unsigned         stall_max;
  rand int unsigned         ingress_gap;

  // Re-anchor
  rand bit           [ 7:0] instrument;
  rand bit                  side;
  rand bit           [31:0] anchor;
  rand bit                  halt_first;

  // Bit flip
  rand bit           [15:0] ram_pick;
  rand int unsigned         flip_delay;

  int unsigned              instruments;

  function new(int unsigned instruments);
    this.instruments = instruments;
  endfunction

  constraint c_action {
    action dist {
      ACTION_TRAFFIC    := 10,
      ACTION_COMMIT     := 25,
      ACTION_REANCHOR   := 12,
      ACTION_ECC        := 10,
      ACTION_MASS_BURST := 10,
      ACTION_SWEEP      := 12,
      ACTION_SELF_TRADE := 25
    };
  }
  constraint c_messages {messages inside {[30 : 120]};}
  constraint c_ready {
    report_ready dist {
      100 := 3,
      [20 : 99] :/ 7
    };
    delta_ready dist {
      100 := 3,
      [20 : 99] :/ 7
    };
    report_stall dist {
      0 := 1,
      [1 : 20] :/ 1
    };
    delta_stall dist {
      0 := 1,
      [1 : 20] :/ 1
    };
    stall_max inside {[1 : 200]};
    ingress_gap inside {[0 : 8]};
  }

  // Anchors that keep the centre of the book in band, and one that does
  // not, which is refused whenever the side holds an order below it
  constraint c_reanchor {
    instrument < instruments;
    anchor dist {
      0    := 3,
      256  := 2,
      512  := 2,
      960  := 2,
      1100 := 1
    };
    halt_first dist {
      0 := 1,
      1 := 4
    };
  }
  constraint c_flip {flip_delay inside {[0 : 300]};}
endclass

// Every kind of traffic at once, with commits of both tables, state changes,
// re-anchors, mass-cancel bursts, corrected ECC errors, malformed messages
// and random backpressure on both egress streams
class ldw_test_random_all extends ldw_test;
  int unsigned     messages                            = 3000;
  int unsigned     instruments;
  ldw_stim_context stim;
  backdoor_ram_t   rams               [            $];

  // Messages beside a re-anchor keep off its instrument
  int              frozen_instrument                   = -1;

  // Instrument for the next message, or for the next mass cancel, unless it
  // draws an unknown one
  int              chosen_instrument                   = -1;
  int              closed_instrument                   = -1;

  // Commits in a row, half of the phases, and participants that leave
  bit              commit_traffic;
  int              focus_first                         = -1;
  int              focus_second                        = -1;
  int              focus_participant                   = -1;
  int unsigned     traffic_commits;

  int unsigned     sent;
  int unsigned     action_count       [stim_action_e];
  int unsigned     reanchor_results   [            4];
  int unsigned     randomize_failures;

  function new(ldw_env env, string name = "random_all");
    super.new(env, name);
    void'($value$plusargs("messages=%d", messages));
    instruments = env.instr_count < 8 ? env.instr_count : 8;
    stim        = new(env.model, env.builder, instruments);
  endfunction

  virtual function ldw_msg_item create_item();
    ldw_msg_item item = new(stim);
    return item;
  endfunction

  // Half of the mass cancels go to a closed instrument when there is one,
  // because instruments are seldom closed
  task send_item(ldw_msg_item item);
    closed_instrument = $urandom_range(1) ? pick_instrument(STATE_CLOSED) : -1;
    if (!item.randomize() with {
          instrument != frozen_instrument;
          chosen_instrument < 0 || fault == FAULT_INSTRUMENT || instrument == chosen_instrument;
          msg_type != MSG_MASS_CANCEL || closed_instrument < 0 || fault == FAULT_INSTRUMENT ||
          instrument == closed_instrument;
        }) begin
      randomize_failures++;
      env.error("message randomization failed");
      return;
    end
    env.send(item);
    sent++;
    while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
  endtask

  task traffic(int unsigned count);
    repeat (count) send_item(create_item());
  endtask

  task wait_ingress_idle();
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
  endtask

  // Bands start at 512, so that prices below the band can be sent
  task setup_tables();
    int latency;
    for (int i = 0; i < int'(instruments); i++) env.write_instrument(i, STATE_HALTED, 2'(i % 3));
    env.commit(latency);
    env.wait_cycles(env.lag + 1);
    for (int i = 0; i < int'(instruments); i++) begin
      env.reanchor(i, SIDE_BUY, 512);
      env.reanchor(i, SIDE_SELL, 512);
    end
    env.settle();
    for (int i = 0; i < int'(instruments); i++) env.write_instrument(i, STATE_OPEN, 2'(i % 3));
    for (int p = 0; p < int'(stim.participants); p++) env.write_participant(p, 1'b1, 3'(1 + p % 5));
    env.write_participant(int'(stim.refused_participant), 1'b0, POL_CANCEL_NEWEST);
    env.commit(latency);
  endtask

  // Shadow writes for one commit, and traffic aimed at what they change
  task write_tables(ldw_stim_tables tables, bit participant_valid);
    env.write_instrument(tables.first, tables.first_state, tables.first_scope);
    env.write_instrument(tables.second, tables.second_state, tables.second_scope);
    if (tables.participant_change)
      env.write_participant(int'(tables.participant), participant_valid, tables.policy);
    focus_first       = tables.first;
    focus_second      = tables.second;
    focus_participant = tables.participant_change ? int'(tables.participant) : -1;
  endtask

  function void unfocus();
    focus_first       = -1;
    focus_second      = -1;
    focus_participant = -1;
  endfunction

  // One commit, written at a random point of the traffic on its tables
  task commit_tables(ldw_stim_tables tables, int unsigned count);
    bit committing = 1'b1;
    write_tables(tables, 1'b1);
    fork
      begin
        int latency;
        env.wait_cycles($urandom_range(4 * count));
        env.commit(latency);
        if (latency > 64) env.error($sformatf("commit latency %0d cycles is above 64", latency));
        traffic_commits++;
        committing = 1'b0;
      end
      begin
        for (int n = 0; n < int'(count) || committing; n++) send_focus_item();
      end
    join
    unfocus();
  endtask

  task random_commit(int unsigned count);
    ldw_stim_tables tables = new(instruments, stim.participants);
    if (commit_traffic) begin
      commit_under_traffic(count);
      return;
    end
    if (!tables.randomize()) env.error("table randomization failed");
    commit_tables(tables, count);
  endtask

  // One to three commits in a row while traffic goes on, two thirds of it on
  // the instruments and the participant that change. The next shadows are
  // written as soon as STATUS shows the last commit applied, because the
  // block copies the shadow when a commit lands, not when it is written.
  task commit_under_traffic(int unsigned count);
    bit committing = 1'b1;
    int rounds = 1 + $urandom_range(2);
    fork
      begin
        for (int round = 0; round < rounds; round++) begin
          ldw_stim_tables_traffic tables = new(instruments, stim.participants);
          int                     latency;
          if (!tables.randomize()) env.error("table randomization failed");
          write_tables(tables, tables.participant_valid);
          env.wait_cycles(round == 0 ? $urandom_range(4 * count) : $urandom_range(48));
          env.commit(latency);
          if (latency > 64) env.error($sformatf("commit latency %0d cycles is above 64", latency));
          traffic_commits++;
        end
        committing = 1'b0;
      end
      begin
        for (int n = 0; n < int'(count) || committing; n++) send_focus_item();
      end
    join
    unfocus();
  endtask

  task send_focus_item();
    ldw_msg_item item = create_item();
    int          target_instrument = -1;
    int          target_participant = -1;
    int          pick = $urandom_range(5);
    case (pick)
      0, 1: target_instrument = focus_first;
      2, 3: target_instrument = focus_second;
      default: ;
    endcase
    if ($urandom_range(1)) target_participant = focus_participant;
    if (!item.randomize() with {
          target_instrument < 0 || fault != FAULT_NONE || instrument == target_instrument;
          target_participant < 0 || fault != FAULT_NONE || participant == target_participant;
        }) begin
      randomize_failures++;
      env.error("message randomization failed");
      return;
    end
    env.send(item);
    sent++;
    while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
  endtask

  // The model's result is compared with REANCHOR_CTRL by the environment
  task random_reanchor(ldw_stim_phase phase);
    ldw_stim_halt        halt = new(instruments, stim.participants);
    int                  target = int'(phase.instrument);
    bit           [31:0] result;
    if (phase.halt_first && env.model.effective_state(target) != STATE_HALTED) begin
      if (!halt.randomize() with {first == target;}) env.error("table randomization failed");
      commit_tables(halt, phase.messages / 2);
      env.wait_cycles(env.lag + 1);
    end
    frozen_instrument = target;
    wait_ingress_idle();
    fork
      begin
        env.reanchor(target, phase.side, phase.anchor);
        env.read_reg(REG_REANCHOR_CTRL, result);
        reanchor_results[result[5:4]]++;
      end
      traffic(phase.messages / 2);
    join
    frozen_instrument = -1;
  endtask

  task random_flip(ldw_stim_phase phase);
    backdoor_ram_t ram = rams[phase.ram_pick%rams.size()];
    int            copy = int'(phase.ram_pick / 16) % ram.copies;
    fork
      traffic(phase.messages);
      begin
        env.wait_cycles(int'(phase.flip_delay));
        env.flip(ram.ram, copy, 0, ram.words, 0);
      end
    join
  endtask

  // A random instrument in the given state, or -1 when none is in it
  function int pick_instrument(bit [1:0] state);
    int candidates[$];
    for (int i = 0; i < int'(instruments); i++) begin
      if (i == frozen_instrument) continue;
      if (env.model.effective_state(i) == state) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task mass_burst(int unsigned count);
    ldw_msg_item_mass mass;
    repeat (5) begin
      mass = new(stim);
      send_item(mass);
    end
    traffic(count);
  endtask

  task sweep(int unsigned count);
    ldw_msg_item_sweep aggressor;
    traffic(count);
    repeat (4) begin
      aggressor = new(stim);
      send_item(aggressor);
    end
  endtask

  // Own orders meet only on an open instrument, so the own messages go to one
  task self_trade(int unsigned count);
    ldw_msg_item_own own;
    for (int n = 0; n < int'(count); n++) begin
      if (n % 2 == 0) begin
        own = new(stim);
        chosen_instrument = pick_instrument(STATE_OPEN);
        send_item(own);
        chosen_instrument = -1;
      end else begin
        send_item(create_item());
      end
    end
  endtask

  // Only corrected errors were made, so nothing may be uncorrectable, and
  // the sticky flags must agree with what was sent
  task check_status();
    bit [31:0] data;
    bit [31:0] low;
    bit [31:0] entries;
    for (int r = 0; r < 16; r++)
      env.expect_reg(REG_CNT_ECC_UNCORRECTABLE + 16'(4 * r), 0, $sformatf(
                     "CNT_ECC_UNCORRECTABLE[%0d]", r));
    for (int k = 0; k < 8; k++) env.expect_reg(REG_FAULT_HALT + 16'(4 * k), 0, "FAULT_HALT");
    env.read_reg(REG_STATUS, data);
    if (!env.loopback && data[2]) env.error("STATUS.OID_LOST set without an uncorrectable error");
    env.read_reg(REG_INT_STATUS, data);
    if (!env.loopback) begin
      if (data[0]) env.error("INT_STATUS.ECC_UNCORRECTABLE set by single-bit flips");
      if (data[2] != (env.model.cnt_seq_gaps != 0))
        env.error($sformatf("INT_STATUS.SEQ_GAP %0d after %0d gaps", data[2], env.model.cnt_seq_gaps
                  ));
      if (data[3] != (env.model.cnt_framing != 0))
        env.error($sformatf(
                  "INT_STATUS.FRAMING %0d after %0d framing errors", data[3], env.model.cnt_framing
                  ));
    end
    env.read_reg(REG_ERRLOG_COUNT, entries);
    for (int i = 0; i < int'(entries); i++) begin
      env.read_reg(REG_ERRLOG_DATA0, data);
      env.read_reg(REG_ERRLOG_DATA1, low);
      if (!(data[7:0] inside {8'd1, 8'd3, 8'd4}))
        env.error($sformatf(
                  "error log entry %0d: kind %0d RAM %0d address %0d", i, data[7:0], data[15:8], low
                  ));
      env.write_reg(REG_ERRLOG_POP, 0);
    end
  endtask

  task body();
    ldw_stim_phase phase = new(instruments);
    env.backdoor_rams(rams);
    setup_tables();
    while (sent < messages) begin
      if (!phase.randomize()) env.error("phase randomization failed");
      if (commit_traffic && $urandom_range(1)) phase.action = ACTION_COMMIT;
      env.reports.ready.set(int'(phase.report_ready), int'(phase.report_stall),
                            int'(phase.stall_max));
      env.deltas.ready.set(int'(phase.delta_ready), int'(phase.delta_stall), int'(phase.stall_max));
      env.ingress.gap_max = int'(phase.ingress_gap);
      action_count[phase.action]++;
      case (phase.action)
        ACTION_COMMIT: random_commit(phase.messages);
        ACTION_REANCHOR: random_reanchor(phase);
        ACTION_ECC: random_flip(phase);
        ACTION_MASS_BURST: mass_burst(phase.messages);
        ACTION_SWEEP: sweep(phase.messages);
        ACTION_SELF_TRADE: self_trade(phase.messages);
        default: traffic(phase.messages);
      endcase
    end

    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    env.settle();
    env.check_counters();
    check_status();
    foreach (action_count[a]) $display("%s: %0d phases", a.name(), action_count[a]);
    $display("re-anchors: %0d applied, %0d refused as not halted, %0d refused as out of band",
             reanchor_results[REANCHOR_APPLIED], reanchor_results[REANCHOR_NOT_HALTED],
             reanchor_results[REANCHOR_OUT_OF_BAND]);
    $display("%0d messages sent, %0d words flipped, %0d STP meetings sampled", sent,
             env.flip_words, env.stim_cover.stp_samples);
    $display(
        "%0d commits under traffic, %0d messages on changed tables ran before one and %0d after",
        traffic_commits, env.decided_old, env.decided_new);
    if (commit_traffic && (env.decided_old == 0 || env.decided_new == 0))
      env.error("no commit held messages on changed tables on both sides");
  endtask
endclass

class ldw_test_commit_traffic extends ldw_test_random_all;
  function new(ldw_env env);
    super.new(env, "random_commit_traffic");
    commit_traffic = 1'b1;
    messages       = 700;
    void'($value$plusargs("messages=%d", messages));
  endfunction
endclass

// A re-anchor right behind a mass cancel that covers every order of the side.
// The covered orders count as gone from the mass cancel's sequence point on,
// so the new band must be applied although they are still being removed.
class ldw_test_reanchor_covered extends ldw_test;
  function new(ldw_env env);
    super.new(env, "reanchor_covered");
  endfunction

  task body();
    int latency;
    env.write_instrument(3, STATE_HALTED, SCOPE_PARTICIPANT);
    env.commit(latency);
    env.wait_cycles(env.lag + 1);

    // Sells below the new band
    for (int i = 0; i < 300; i++) begin
      env.send(builder.add(3, 64'(1 + i), SIDE_SELL, 32'(10 + i % 50), 5, 1));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();

    // Re-anchor as soon as the mass cancel is taken
    env.send(builder.mass_cancel(3, SCOPE_PARTICIPANT, 1));
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
    env.reanchor(3, SIDE_SELL, 100);
    env.settle();
  endtask
endclass

// A re-anchor written while the mass cancel ahead of it still sits in the
// ingress FIFO. Five mass cancels on an empty instrument hold the four filters
// and the dispatch input, so the next message waits in the skid and the mass
// cancel on instrument 3 waits in the ingress. The mass cancel arrived first,
// so its covered sells must not count against the new band.
class ldw_test_reanchor_behind_ingress extends ldw_test;
  function new(ldw_env env);
    super.new(env, "reanchor_behind_ingress");
  endfunction

  task body();
    int latency;
    env.write_instrument(3, STATE_HALTED, SCOPE_PARTICIPANT);
    env.commit(latency);
    env.wait_cycles(env.lag + 1);

    // Sells below the new band
    for (int i = 0; i < 50; i++) begin
      env.send(builder.add(3, 64'(1 + i), SIDE_SELL, 32'(10 + i), 5, 1));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();

    // Fill the filters, then back the dispatch input up into the ingress
    for (int i = 0; i < 5; i++) env.send(builder.mass_cancel(0, SCOPE_INSTRUMENT, 0));
    env.send(builder.cancel(1, 999));
    env.send(builder.mass_cancel(3, SCOPE_PARTICIPANT, 1));
    while (env.ingress.busy()) @(posedge env.ctrl.clk);
    env.reanchor_polls = 5000;
    env.reanchor(3, SIDE_SELL, 100);
    env.settle();
  endtask
endclass

// Bursts on an instrument and a participant whose tables change, with the
// commit written at a later cycle of each burst, so the boundary falls
// between different pairs of messages
class ldw_test_commit_boundary extends ldw_test;
  int rounds = 24;

  function new(ldw_env env);
    super.new(env, "commit_boundary");
  endfunction

  // Each set turns the crossing buy below into another outcome: a trade, an
  // STP decrement, a HALTED reject and a PARTICIPANT reject
  task write_tables(int set);
    case (set)
      0: begin
        env.write_instrument(2, STATE_OPEN, SCOPE_PARTICIPANT);
        env.write_participant(3, 1'b1, POL_CANCEL_NEWEST);
      end
      1: begin
        env.write_instrument(2, STATE_OPEN, SCOPE_FIRM);
        env.write_participant(3, 1'b1, POL_DECREMENT);
      end
      2: begin
        env.write_instrument(2, STATE_HALTED, SCOPE_FIRM);
        env.write_participant(3, 1'b1, POL_DECREMENT);
      end
      default: begin
        env.write_instrument(2, STATE_OPEN, SCOPE_FIRM);
        env.write_participant(3, 1'b0, POL_CANCEL_NEWEST);
      end
    endcase
  endtask

  task body();
    bit [63:0] id = 1;
    bit [63:0] passive_id;
    int        latency;
    int        worst = 0;

    // Deep resting sell of participant 1, firm 10
    env.send(builder.add(2, id++, SIDE_SELL, 100, 1000000, 1, OT_LIMIT, 0, 10, 0));
    env.settle();
    env.ingress.gap_max = 0;

    for (int round = 0; round < rounds; round++) begin
      write_tables((round + 1) % 4);
      while (env.ingress.busy()) @(posedge env.ctrl.clk);
      fork
        for (int n = 0; n < 12; n++) begin
          case (n % 3)
            0: env.send(builder.add(2, id++, SIDE_BUY, 100, 1, 3, OT_LIMIT, 0, 10, 0));
            1: begin
              passive_id = id++;
              env.send(builder.add(2, passive_id, SIDE_BUY, 90, 5, 3, OT_LIMIT, 0, 10, 0));
            end
            default: env.send(builder.cancel(2, passive_id));
          endcase
        end
        begin
          env.wait_cycles(2 * round);
          env.commit(latency);
          if (latency > worst) worst = latency;
        end
      join
    end
    if (worst > 64) env.error($sformatf("commit latency %0d cycles is above 64", worst));

    env.settle();
    env.wait_cycles(env.lag + 2);
    env.expect_reg(REG_EPOCH, 32'(env.model.epoch), "EPOCH");
    env.check_counters();
    $display("%0d messages on changed tables ran before a commit and %0d after", env.decided_old,
             env.decided_new);
    if (env.decided_old == 0 || env.decided_new == 0) env.error("no commit fell inside a burst");
  endtask
endclass

// A requeueing modify that meets an own order under decrement and cancel and
// rests again at its old price with its old quantity, so the totals of its
// level end as they were. Reduced from a random failure.
class ldw_test_requeue_totals extends ldw_test;
  function new(ldw_env env);
    super.new(env, "requeue_same_totals");
  endfunction

  task body();
    // Own bid of 5 and an own ask of 3 below it, resting across under skip
    env.send(builder.add(4, 1, SIDE_BUY, 1011, 5, 1));
    env.send(builder.add(4, 2, SIDE_SELL, 512, 3, 1, OT_LIMIT, POL_SKIP));
    env.settle();

    // Up to 8 lots at the same price, and the sweep takes 5 off both orders
    env.send(builder.modify(4, 2, 512, 8, OT_LIMIT, POL_DECREMENT, 1));
    env.settle();
  endtask
endclass

function automatic ldw_test make_random_test(string name, ldw_env env);
  ldw_test_random_all              random_all;
  ldw_test_reanchor_covered        reanchor_covered;
  ldw_test_reanchor_behind_ingress reanchor_behind_ingress;
  ldw_test_commit_traffic          commit_traffic;
  ldw_test_commit_boundary         commit_boundary;
  ldw_test_requeue_totals          requeue_totals;
  case (name)
    "random_all": begin
      random_all = new(env);
      return random_all;
    end
    "random_commit_traffic": begin
      commit_traffic = new(env);
      return commit_traffic;
    end
    "commit_boundary": begin
      commit_boundary = new(env);
      return commit_boundary;
    end
    "requeue_same_totals": begin
      requeue_totals = new(env);
      return requeue_totals;
    end
    "reanchor_covered": begin
      reanchor_covered = new(env);
      return reanchor_covered;
    end
    "reanchor_behind_ingress": begin
      reanchor_behind_ingress = new(env);
      return reanchor_behind_ingress;
    end
    default: return null;
  endcase
endfunction
