// MASS_DONE against the MASS_CANCEL records of its generation

// An instrument-scope mass cancel on instrument 0 covers a ladder of asks,
// two later mass cancels of the instrument open behind it, and a train of
// IOC buys walks up the ladder while the background scan works round the
// pool. Some buy then deletes a covered level shortly before the scan would
// have read its record, while the report stream stalls, and MASS_DONE must
// still count that buy's records and come after them.
class ldw_test_mass_done_order extends ldw_test;
  int        rounds  = 16;
  bit [63:0] next_id = 1;

  function new(ldw_env env);
    super.new(env, "mass_done_order");
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  function ldw_msg later_mass_cancel(int variant, int which);
    case ((variant + which) % 3)
      0: return builder.mass_cancel(0, SCOPE_INSTRUMENT, 0);
      1: return builder.mass_cancel(0, SCOPE_PARTICIPANT, 1);
      default: return builder.mass_cancel(0, SCOPE_FIRM, 0);
    endcase
  endfunction

  // Asks from 1001 up, one or two orders a level, with one-order bid levels
  // of instrument 5 between them so that the ladder takes records all over
  // the pool
  task rest_ladder(int index, int levels);
    for (int k = 0; k < levels; k++) begin
      if ((k + index) % 3 == 0) env.send(builder.add(5, next_id++, SIDE_BUY, 32'(100 + k), 1, 9));
      env.send(builder.add(0, next_id++, SIDE_SELL, 32'(1001 + k), 5, 1));
      if (k % 4 == index % 4) env.send(builder.add(0, next_id++, SIDE_SELL, 32'(1001 + k), 6, 2));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
  endtask

  task set_backpressure(int index);
    case (index % 4)
      0: env.reports.ready.set(40, 4, 300);
      1: env.reports.ready.set(25, 8, 600);
      2: env.reports.ready.set(60, 2, 150);
      default: env.reports.ready.set(30, 6, 1000);
    endcase
    env.deltas.ready.set(70, 2, 60);
  endtask

  // Which removals of the round came from the buys, and how long before
  // the first generation's MASS_DONE the last of them left
  function void summarize(int index, bit [31:0] generation);
    bit        open_buy = 1'b0;
    int        by_buys = 0;
    int        by_scan = 0;
    longint    ack_cycle = 0;
    longint    last_buy_cycle = 0;
    ldw_record done = null;
    foreach (env.sb.arrivals[i]) begin
      ldw_record r = env.sb.arrivals[i];
      if (r.instrument != 0) continue;
      if (r.rec_type == REC_ACK_ADD) open_buy = 1'b1;
      else if (r.rec_type == REC_EXPIRE) open_buy = 1'b0;
      else if (r.rec_type == REC_MASS_ACK && r.price[31:0] == generation) ack_cycle = r.seen_cycle;
      else if (r.rec_type == REC_MASS_DONE && r.other[31:0] == generation) done = r;
      else if (r.rec_type == REC_MASS_CANCEL && r.other[31:0] == generation) begin
        if (open_buy) begin
          by_buys++;
          last_buy_cycle = r.seen_cycle;
        end else by_scan++;
      end
    end
    env.sb.arrivals.delete();
    if (done == null) return;
    $display(
        "round %0d: generation %0d, %0d removed by buys (last at cycle %0d), %0d by the scan, MASS_ACK at %0d, MASS_DONE of %0d at %0d",
        index, generation, by_buys, last_buy_cycle, by_scan, ack_cycle, done.quantity,
        done.seen_cycle);
  endfunction

  // Three mass cancels of instrument 5 take the lower filter slots ahead of
  // the one under test and close while it is still open, so the two later
  // mass cancels of instrument 0 can open in slots below its own
  task open_blockers(ref bit [31:0] blockers[$]);
    blockers.delete();
    for (int b = 0; b < 3; b++) begin
      blockers.push_back(env.model.generation + 32'(b + 1));
      env.send(builder.mass_cancel(5, SCOPE_PARTICIPANT, 9));
    end
    env.wait_cycles(200);
  endtask

  task wait_blockers(bit [31:0] blockers[$], bit [31:0] generation);
    int waited = 0;
    while (env.model.generation < generation) @(posedge env.ctrl.clk);
    foreach (blockers[b])
      while (env.sb.mass_done.exists(
          blockers[b]
      ) && waited < 20000) begin
        @(posedge env.ctrl.clk);
        waited++;
      end
    if (!env.sb.mass_done.exists(generation))
      $display("round under test: generation %0d closed before its blockers", generation);
  endtask

  task round(int index);
    bit     [31:0] generation;
    bit     [31:0] blockers                       [$];
    bit            rotated = index % 2 == 1;
    int            levels = 60 + 20 * (index % 3);
    int            spacing = 6 + 5 * (index % 5);
    ldw_msg        buy;

    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    rest_ladder(index, levels);

    set_backpressure(index);
    generation = env.model.generation + (rotated ? 4 : 1);
    if (rotated) open_blockers(blockers);
    env.send(builder.mass_cancel(0, SCOPE_INSTRUMENT, 0));
    if (rotated) wait_blockers(blockers, generation);
    env.send(later_mass_cancel(index, 0));
    env.send(later_mass_cancel(index, 1));
    for (int k = 0; k < levels; k++) begin
      buy = builder.add(0, next_id++, SIDE_BUY, 32'(1001 + k), 1, 7, OT_IOC);
      buy.gap_before = spacing;
      env.send(buy);
      while (env.ingress.pending.size() > 4) @(posedge env.ctrl.clk);
    end
    env.settle(40000);
    summarize(index, generation);

    // Empty both books for the next round
    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    env.send(builder.mass_cancel(0, SCOPE_INSTRUMENT, 0));
    env.send(builder.mass_cancel(5, SCOPE_INSTRUMENT, 0));
    env.settle();
  endtask

  task body();
    env.epoch_timeout = 40000;
    env.sb.keep_log   = 1'b1;
    for (int r = 0; r < rounds; r++) round(r);
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
  endtask
endclass

// A deeper book than the usual mix, with more crossing adds and mass cancels
class ldw_msg_item_mass_done extends ldw_msg_item;
  function new(ldw_stim_context stim);
    super.new(stim);
    weight_add         = 65;
    weight_cancel      = 8;
    weight_modify      = 12;
    weight_mass_cancel = 2;
    weight_passive     = 60;
    weight_crossing    = 30;
  endfunction
endclass

// Random traffic on three instruments with mass cancels of every scope,
// commits, framing and field faults, and a report stream that stalls for up
// to 2,500 cycles, so filters close and open again while report beats wait
class ldw_test_mass_done_random extends ldw_test_random_all;
  int unsigned bursts;

  function new(ldw_env env);
    super.new(env, "mass_done_random");
    messages = 3000;
    void'($value$plusargs("messages=%d", messages));
    instruments = 3;
    stim        = new(env.model, env.builder, instruments);
  endfunction

  virtual function ldw_msg_item create_item();
    ldw_msg_item_mass_done item = new(stim);
    return item;
  endfunction

  function ldw_msg any_mass_cancel();
    bit [7:0] instrument = 8'($urandom_range(instruments - 1));
    int       scope_pick = $urandom_range(9);
    case (scope_pick)
      0, 1, 2:
      return builder.mass_cancel(
          instrument, SCOPE_PARTICIPANT, 16'($urandom_range(stim.participants - 1))
      );
      3, 4: return builder.mass_cancel(instrument, SCOPE_FIRM, 16'($urandom_range(stim.firms - 1)));
      5, 6:
      return builder.mass_cancel(
          instrument, SCOPE_STP_GROUP, 16'($urandom_range(stim.stp_keys - 1, 1))
      );
      7: return builder.mass_cancel(instrument, SCOPE_INSTRUMENT, 0);
      default: return builder.mass_cancel(instrument, SCOPE_FAULT_HALTED, 0);
    endcase
  endfunction

  // Six to nine mass cancels in a row hold every filter, so each one that
  // closes is opened again at once, and the reports stall meanwhile
  task filter_burst(int unsigned count);
    int n = 6 + $urandom_range(3);
    bursts++;
    traffic(count / 2);
    env.reports.ready.set(0);
    fork
      begin
        env.wait_cycles($urandom_range(1500, 200));
        env.reports.ready.set(20 + $urandom_range(60), 5, 800);
      end
      repeat (n) begin
        env.send(any_mass_cancel());
        sent++;
        if ($urandom_range(1)) send_item(create_item());
      end
    join
    traffic(count / 2);
  endtask

  // Closed and halted instruments reject most adds, so the books would stay
  // thin without a commit that opens them again now and then
  task reopen();
    int latency;
    for (int i = 0; i < int'(instruments); i++) env.write_instrument(i, STATE_OPEN, 2'(i % 3));
    env.commit(latency);
  endtask

  task body();
    ldw_stim_phase phase = new(instruments);
    int            action_pick;
    env.epoch_timeout = 40000;
    setup_tables();
    while (sent < messages) begin
      if (!phase.randomize()) env.error("phase randomization failed");
      env.reports.ready.set(int'(phase.report_ready), 1 + int'(phase.report_stall) / 8,
                            500 + 10 * int'(phase.stall_max));
      env.deltas.ready.set(int'(phase.delta_ready), int'(phase.delta_stall), int'(phase.stall_max));
      env.ingress.gap_max = int'(phase.ingress_gap);
      action_pick = $urandom_range(9);
      case (action_pick)
        0: begin
          random_commit(phase.messages);
          if ($urandom_range(1)) reopen();
        end
        1, 2, 3: filter_burst(phase.messages);
        5, 6: sweep(phase.messages);
        default: traffic(phase.messages);
      endcase
    end

    env.reports.ready.set(100);
    env.deltas.ready.set(100);
    env.settle(40000);
    env.check_counters();
    $display("%0d messages sent, %0d filter bursts, %0d commits", sent, bursts, traffic_commits);
  endtask
endclass

// An instrument-scope mass cancel on instrument 0 covers two asks at 1001,
// and two later mass cancels of the instrument open behind it. A buy on
// instrument 0 meets the two covered asks and deletes their level while the
// report stream is held, with up to three rejected cancels of the
// instrument ahead of it. At one of those depths its MASS_CANCEL records
// are still inside the block when the scan finds the level record free and
// the filter retires, and MASS_DONE must still count them.
class ldw_test_mass_done_late extends ldw_test;
  bit [31:0] key_price = 1001;
  int        hold      = 1500;
  bit [63:0] next_id   = 1;

  function new(ldw_env env);
    super.new(env, "mass_done_late");
  endfunction

  // Records seen so far, compared or still in the checker's lag
  function int count_acks();
    ldw_record seen[$] = {env.sb.arrivals, env.seen_records};
    int n = 0;
    foreach (seen[i]) if (seen[i].rec_type == REC_MASS_ACK) n++;
    return n;
  endfunction

  function void summarize(int index, int fillers, bit [31:0] generation, longint held_from);
    string     removals = "";
    ldw_record done = null;
    foreach (env.sb.arrivals[i]) begin
      ldw_record r = env.sb.arrivals[i];
      if (r.rec_type == REC_MASS_DONE && r.other[31:0] == generation) done = r;
      if (r.rec_type == REC_MASS_CANCEL && r.other[31:0] == generation)
        removals = {removals, $sformatf(" %0d", r.seen_cycle)};
    end
    env.sb.arrivals.delete();
    if (done == null) return;
    $display(
        "round %0d: %0d cancels ahead, generation %0d, key asks removed at%s, reports held from %0d to %0d, MASS_DONE of %0d at %0d",
        index, fillers, generation, removals, held_from, held_from + hold, done.quantity,
        done.seen_cycle);
  endfunction

  // Odd rounds add an uncovered ask at the key price after the mass
  // cancels, which the buy trades, so its ACK_ADD comes first
  task round(int index);
    bit            trade = index % 2 == 1;
    int            fillers = index / 2;
    bit     [31:0] generation;
    longint        held_from;

    env.reports.ready.set(100);
    env.send(builder.add(0, next_id, SIDE_SELL, key_price, 5, 1));
    env.send(builder.add(0, next_id + 1, SIDE_SELL, key_price, 6, 2));
    next_id += 2;
    env.settle();

    generation = env.model.generation + 1;
    env.send(builder.mass_cancel(0, SCOPE_INSTRUMENT, 0));
    env.send(builder.mass_cancel(0, SCOPE_INSTRUMENT, 0));
    env.send(builder.mass_cancel(0, SCOPE_PARTICIPANT, 1));
    if (trade) env.send(builder.add(0, next_id++, SIDE_SELL, key_price, 3, 4));
    while (count_acks() < 3) @(posedge env.ctrl.clk);

    // Hold the reports behind cancels of unknown IDs and the buy
    held_from = env.ctrl.cycle;
    env.reports.ready.set(0);
    for (int k = 0; k < fillers; k++) env.send(builder.cancel(0, 64'h1_0000_0000 + 64'(k)));
    env.send(builder.add(0, next_id++, SIDE_BUY, key_price, 7, 7, OT_IOC));
    env.wait_cycles(hold);
    env.reports.ready.set(100);
    env.settle();
    summarize(index, fillers, generation, held_from);
  endtask

  task body();
    env.epoch_timeout = 20000;
    env.sb.keep_log   = 1'b1;
    for (int r = 0; r < 8; r++) round(r);
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
  endtask
endclass

// Four participant mass cancels over a deep book keep every filter open for a
// whole scan pass of removals, and a fifth one waits at the sequence point
// with the ingress held behind it. The add sent after it gets its first
// record only once a filter closes, later than the model's usual wait for a
// first record, while both output streams keep moving.
class ldw_test_fifth_mass_cancel extends ldw_test;
  localparam int Orders = 1200;
  localparam int Covering = 4;
  localparam bit [15:0] FirstParticipant = 10;

  function new(ldw_env env);
    super.new(env, "fifth_mass_cancel");
  endfunction

  // Buys from 990 and sells from 1001, ten prices a side on every
  // instrument, with the covered participants taking turns at each level
  task rest_book();
    for (int n = 0; n < Orders; n++) begin
      bit [7:0] instrument = 8'(n % int'(env.instr_count));
      bit [7:0] side = 8'((n / int'(env.instr_count)) % 2);
      int step = (n / (2 * int'(env.instr_count))) % 10;
      bit [31:0] price = side == SIDE_BUY ? 32'(990 + step) : 32'(1001 + step);
      env.send(builder.add(
               instrument,
               64'(n + 1),
               side,
               price,
               32'(1 + n % 9),
               FirstParticipant + 16'(n / (20 * int'(env.instr_count)) % Covering)
               ));
      while (env.ingress.pending.size() > 8) @(posedge env.ctrl.clk);
    end
    env.settle();
  endtask

  task body();
    ldw_msg    add;
    ldw_record ack = null;
    bit [31:0] generation;
    longint    hold;

    rest_book();
    env.sb.keep_log = 1'b1;
    env.reports.ready.set(70, 5, 40);
    env.deltas.ready.set(70, 5, 40);
    for (int f = 0; f < Covering; f++)
      env.send(builder.mass_cancel(8'(f), SCOPE_PARTICIPANT, FirstParticipant + 16'(f)));
    env.send(builder.mass_cancel(8'(Covering), SCOPE_PARTICIPANT, FirstParticipant + 16'(Covering)
             ));
    add = builder.add(8'(Covering + 1), 64'(Orders + 1), SIDE_BUY, 995, 3, 2);
    env.send(add);

    // Four filters open and the fifth mass cancel not yet sequenced, or the
    // case is not reached
    env.wait_cycles(1000);
    env.read_reg(REG_GENERATION, generation);
    if (!env.loopback && generation != Covering)
      env.error($sformatf(
                "GENERATION %0d with the fifth mass cancel sent, so none was waiting", generation));

    env.settle();
    foreach (env.sb.arrivals[i])
      if (env.sb.arrivals[i].rec_type == REC_ACK_ADD && env.sb.arrivals[i].order_id == add.order_id)
        ack = env.sb.arrivals[i];
    if (ack == null) begin
      env.error("no ACK_ADD for the add behind the fifth mass cancel");
    end else begin
      hold = ack.seen_cycle - add.accept_cycle;
      $display("fifth_mass_cancel: add acknowledged %0d cycles after it was taken", hold);
      if (!env.loopback && hold <= env.epoch_timeout)
        env.error($sformatf(
                  "add acknowledged %0d cycles after it was taken, within the %0d-cycle wait, so the case is not reached",
                  hold,
                  env.epoch_timeout
                  ));
    end
    env.expect_reg(REG_GENERATION, env.model.generation, "GENERATION");
    env.check_counters();
  endtask
endclass

function automatic ldw_test make_mass_done_test(string name, ldw_env env);
  ldw_test_mass_done_order   mass_done_order;
  ldw_test_mass_done_random  mass_done_random;
  ldw_test_mass_done_late    mass_done_late;
  ldw_test_fifth_mass_cancel fifth_mass_cancel;
  case (name)
    "mass_done_order": begin
      mass_done_order = new(env);
      return mass_done_order;
    end
    "mass_done_random": begin
      mass_done_random = new(env);
      return mass_done_random;
    end
    "mass_done_late": begin
      mass_done_late = new(env);
      return mass_done_late;
    end
    "fifth_mass_cancel": begin
      fifth_mass_cancel = new(env);
      return fifth_mass_cancel;
    end
    default: return null;
  endcase
endfunction
