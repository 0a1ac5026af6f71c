// Environment: agents, model, scoreboard and the software-side tasks

localparam int CLOCK_PERIOD = 10;

class ldw_event;
  bit            is_reanchor;
  ldw_msg        msg;
  longint        stamp;
  int            instrument;
  bit            side;
  bit     [31:0] price;
  bit     [ 2:0] result;
  bit            done;
endclass

// A requested commit until the model has applied it
class ldw_commit_window;
  bit     [7:0] old_epoch;
  longint       write_cycle;
  longint       clear_cycle;
endclass

class ldw_env;
  virtual ldw_tb_ctrl_if        ctrl;
  ldw_ingress_driver            ingress;
  ldw_report_monitor            reports;
  ldw_delta_monitor             deltas;
  ldw_axil_bfm                  axil;
  ldw_model                     model;
  ldw_scoreboard                sb;
  ldw_msg_builder               builder;
  ldw_stim_cover                stim_cover;

  int unsigned                  instr_count;
  int unsigned                  part_count;

  // The model runs this many cycles behind the ingress, and the block's
  // records and deltas are checked one cycle after that, so every message a
  // record can belong to has been modelled before the record is compared.
  int                           lag                   = 32;
  // A re-anchor waits for every filter opened before it, so a test that
  // queues mass cancels ahead of it needs more polls
  int                           reanchor_polls        = 100000;

  ldw_event                     events           [$];
  ldw_record                    seen_records     [$];
  ldw_delta                     seen_deltas      [$];
  int                           next_index;

  // Terminal record of one order, for latency figures
  bit                    [63:0] watch_order_id;
  bit                    [ 7:0] watch_instrument;
  longint                       watch_cycle;

  ldw_commit_window             commits          [$];
  bit                           commit_pending;

  // Outcomes in model order, for a test that counts them
  bit                           keep_outcomes;
  ldw_outcome                   outcomes         [$];

  // A message that reads the tables waits for the block's first sequenced
  // record of it, whose epoch decides the tables it uses
  longint                       wait_start;
  int                           epoch_timeout         = 4000;
  int                           decided_old;
  int                           decided_new;

  // Tables that the last applied commit replaced, for the counts above
  ldw_tables                    replaced;
  longint                       replaced_cycle;

  string                        errors           [$];
  bit                           started;
  int                           flip_words;
  int                           level_sets;
  bit                    [15:0] counter_addresses[$];

  // Loopback feeds the model's own output back as the block's, which checks
  // the testbench without a design. Register accesses are skipped.
  bit                           loopback;
  bit                           show_expected;
  bit                           show_seen;

  function new(virtual ldw_tb_ctrl_if ctrl, virtual ldw_tb_axis_if msg_vif,
               virtual ldw_tb_axis_if rpt_vif, virtual ldw_tb_axis_if dlt_vif,
               virtual ldw_tb_axil_if axil_vif, int unsigned instr_count, int unsigned part_count,
               int unsigned bucket_count, int unsigned level_count, int unsigned oid_rows);
    this.ctrl        = ctrl;
    this.instr_count = instr_count;
    this.part_count  = part_count;
    ingress          = new(msg_vif, ctrl);
    reports          = new(rpt_vif, ctrl);
    deltas           = new(dlt_vif, ctrl);
    axil             = new(axil_vif);
    model            = new(instr_count, part_count, bucket_count, level_count, oid_rows);
    sb               = new(model, instr_count);
    sb.track_epochs  = 1'b1;
    builder          = new();
    stim_cover       = new();
    counter_layout();
  endfunction

  function void error(string text);
    errors.push_back(text);
    $display("[%0t] ERROR: %s", $time, text);
  endfunction

  task start();
    if (started) return;
    started = 1'b1;
    axil.idle();
    fork
      ingress.run();
      reports.run();
      deltas.run();
      tick_loop();
    join_none
  endtask

  // Model and scoreboard clock

  task tick_loop();
    forever begin
      @(negedge ctrl.clk);
      tick();
    end
  endtask

  function void tick();
    ldw_event ev;
    while (ingress.accepted.size() > 0) begin
      ev           = new();
      ev.msg       = ingress.accepted.pop_front();
      ev.stamp     = ev.msg.accept_cycle;
      ev.msg.index = next_index++;
      events.push_back(ev);
    end
    while (reports.seen.size() > 0) begin
      ldw_record r = reports.seen.pop_front();
      if (watch_cycle == 0 && r.order_id == watch_order_id && r.instrument == watch_instrument &&
          r.flags[0])
        watch_cycle = r.seen_cycle;
      seen_records.push_back(r);
    end
    while (deltas.seen.size() > 0) seen_deltas.push_back(deltas.seen.pop_front());

    while (events.size() > 0 && events[0].stamp + lag <= ctrl.cycle) begin
      if (!run_event(events[0])) break;
      void'(events.pop_front());
    end

    // Nothing is compared while the model waits, because the records of the
    // messages behind the waiting one have no expectation yet
    if (wait_start != 0) return;
    while (commits.size() > 0 && commits[0].clear_cycle != 0 &&
           ctrl.cycle > commits[0].clear_cycle + lag) begin
      apply_commit();
    end

    while (seen_records.size() > 0 && seen_records[0].seen_cycle + lag < ctrl.cycle) begin
      if (show_seen) $display("seen %s", seen_records[0].describe());
      sb.on_record(seen_records.pop_front());
    end
    while (seen_deltas.size() > 0 && seen_deltas[0].seen_cycle + lag < ctrl.cycle) begin
      if (show_seen) $display("seen %s", seen_deltas[0].describe());
      sb.on_delta(seen_deltas.pop_front());
    end
  endfunction

  function void apply_commit();
    replaced       = model.active_tables();
    replaced_cycle = commits[0].clear_cycle;
    if (replaced_cycle == 0) replaced_cycle = 64'h7fff_ffff_ffff_ffff;
    model.commit();
    void'(commits.pop_front());
  endfunction

  // Commits that the block showed applied before the cycle
  function void apply_commits_before(longint stamp);
    while (commits.size() > 0 && commits[0].clear_cycle != 0 && stamp > commits[0].clear_cycle) begin
      apply_commit();
    end
  endfunction

  // A fifth mass cancel holds the ingress until a filter closes, which can
  // take a whole scan pass of removals, and the specification gives that no
  // bound. While more of the model's generations than there are filters have
  // no MASS_DONE from the block, the wait for a first record starts again.
  function bit mass_cancel_waiting();
    bit closed[bit [31:0]];
    int open = 0;
    if (model.generation <= ldw_pkg::FILTER_COUNT) return 1'b0;
    foreach (seen_records[i])
    if (seen_records[i].rec_type == REC_MASS_DONE) closed[seen_records[i].other[31:0]] = 1'b1;
    for (bit [31:0] g = 1; g <= model.generation; g++)
    if (!closed.exists(g) && !sb.mass_done_seen.exists(g)) open++;
    return open > ldw_pkg::FILTER_COUNT;
  endfunction

  // Epoch of the block's first sequenced record of an add or modify, or -1
  // while it has not come out
  function int block_epoch(ldw_msg m);
    foreach (seen_records[i]) begin
      ldw_record r = seen_records[i];
      if (r.instrument != m.instrument || r.other != m.seq_num || r.order_id != m.order_id)
        continue;
      if (r.rec_type == REC_ACK_ADD || r.rec_type == REC_ACK_MODIFY || r.rec_type == REC_EXPIRE ||
          r.rec_type == REC_FAULT ||
          (r.rec_type == REC_REJECT && r.code != RJ_FRAMING && r.code != RJ_INSTRUMENT))
        return int'(r.epoch);
    end
    return -1;
  endfunction

  // Returns 0 while the message must wait for the block's epoch
  function bit run_event(ldw_event ev);
    if (ev.is_reanchor) begin
      apply_commits_before(ev.stamp);
      apply_commits_written_before(ev.stamp);
      ev.result = model.reanchor(ev.instrument, ev.side, ev.price);
      ev.done   = 1'b1;
      return 1'b1;
    end
    apply_commits_before(ev.stamp);
    return run_tracked(ev);
  endfunction

  // A commit written before a GO write lands ahead of the re-anchor
  function void apply_commits_written_before(longint stamp);
    while (commits.size() > 0 && commits[0].write_cycle < stamp) apply_commit();
  endfunction

  // Every message that reads the tables waits for its first record, whatever
  // the commits, because a message held in the ingress long before a commit
  // write can still be sequenced after it. The others take any epoch from the
  // one in force when they were taken up to the last one requested.
  function bit run_tracked(ldw_event ev);
    ldw_outcome o;
    bit         exact;
    bit         differ;
    int         seen;
    int         steps;
    exact = ev.msg.defect == FRAME_OK && model.reads_tables(ev.msg) &&
        !sb.by_rule.exists(ev.msg.instrument);
    if (exact) begin
      seen = loopback ? int'(model.epoch) : block_epoch(ev.msg);
      if (seen < 0) begin
        if (wait_start == 0 || mass_cancel_waiting()) wait_start = ctrl.cycle;
        if (ctrl.cycle - wait_start < epoch_timeout) return 1'b0;
        error($sformatf("no record of message %s", ev.msg.describe()));
        seen = int'(model.epoch);
      end
      wait_start = 0;
      steps = int'(8'(seen - int'(model.epoch)));
      if (steps > commits.size()) begin
        error($sformatf(
              "message %s ran in epoch %0d, not one from %0d to %0d",
              ev.msg.describe(),
              seen,
              model.epoch,
              model.latest_epoch()
              ));
      end else begin
        check_reanchor_order(ev, steps);
        repeat (steps) apply_commit();
      end
    end

    // Messages on changed tables taken before the block showed the commit
    // applied, on either side of it
    if (exact) begin
      differ = replaced != null && ev.stamp <= replaced_cycle &&
          !model.tables_agree(ev.msg, replaced);
      if (commits.size() > 0 && !model.tables_agree(ev.msg)) decided_old++;
      else if (differ) decided_new++;
    end

    stim_cover.sample(ev.msg, model);
    if (ev.msg.defect != FRAME_OK) o = model.framing(ev.msg, !exact);
    else o = model.process(ev.msg, !exact);
    sb.add_outcome(o);
    if (keep_outcomes) outcomes.push_back(o);
    if (show_expected) print_outcome(o);
    if (loopback) echo(o);
    return 1'b1;
  endfunction

  // A commit written after a GO write lands behind the re-anchor, so a
  // message sequenced ahead of the re-anchor never runs under it
  function void check_reanchor_order(ldw_event ev, int steps);
    for (int c = 0; c < steps; c++)
    foreach (events[e])
    if (events[e].is_reanchor && events[e].stamp < commits[c].write_cycle)
      error($sformatf(
            "message %s ahead of a re-anchor ran in epoch %0d, of a commit written after GO",
            ev.msg.describe(),
            int'(model.epoch) + c + 1
            ));
  endfunction

  function void print_outcome(ldw_outcome o);
    $display("model %s", o.msg.describe());
    foreach (o.records[i]) $display("    %s", o.records[i].describe());
    foreach (o.unordered[i]) $display("    unordered %s", o.unordered[i].describe());
    foreach (o.mass_cancels[i]) $display("    background %s", o.mass_cancels[i].describe());
    foreach (o.mass_done[i]) $display("    background %s", o.mass_done[i].describe());
    foreach (o.deltas[i]) $display("    %s", o.deltas[i].describe());
  endfunction

  function void echo(ldw_outcome o);
    ldw_delta d;
    bit       echoed[bit [40:0]];
    foreach (o.records[i]) echo_record(o.records[i]);
    foreach (o.unordered[i]) echo_record(o.unordered[i]);
    foreach (o.mass_cancels[i]) echo_record(o.mass_cancels[i]);
    foreach (o.mass_done[i]) echo_record(o.mass_done[i]);
    foreach (o.deltas[i]) begin
      d            = new();
      d.side       = o.deltas[i].side;
      d.instrument = o.deltas[i].instrument;
      d.epoch      = o.deltas[i].epoch;
      d.price      = o.deltas[i].price;
      d.total      = o.deltas[i].total;
      d.count      = o.deltas[i].count;
      d.seen_cycle = ctrl.cycle;
      deltas.seen.push_back(d);
    end
    foreach (o.covered[i]) begin
      bit [40:0] k = o.covered[i].level;
      if (echoed.exists(k)) continue;
      echoed[k]    = 1'b1;
      d            = new();
      d.instrument = k[40:33];
      d.side       = k[32];
      d.price      = k[31:0];
      d.epoch      = model.epoch;
      if (model.levels.exists(k)) begin
        d.total = model.levels[k].total();
        d.count = 16'(model.levels[k].orders.size());
      end
      d.seen_cycle = ctrl.cycle;
      deltas.seen.push_back(d);
    end
  endfunction

  function void echo_record(ldw_record e);
    ldw_record r = new();
    r.unpack({
             e.quantity,
             e.price,
             e.other,
             e.order_id,
             e.aux,
             e.detail,
             e.instrument,
             e.epoch,
             e.code,
             e.flags,
             e.rec_type
             });
    r.seen_cycle = ctrl.cycle;
    reports.seen.push_back(r);
  endfunction

  // Traffic

  function void send(ldw_msg m);
    if (loopback) begin
      m.accept_cycle = ctrl.cycle + 1;
      ingress.accepted.push_back(m);
      return;
    end
    ingress.push(m);
  endfunction

  function void watch(bit [7:0] instrument, bit [63:0] order_id);
    watch_instrument = instrument;
    watch_order_id   = order_id;
    watch_cycle      = 0;
  endfunction

  // Sends one message and returns the cycle its last beat was taken
  task send_now(ldw_msg m, output longint accept_cycle);
    send(m);
    while (ingress.busy()) @(posedge ctrl.clk);
    @(posedge ctrl.clk);
    accept_cycle = m.accept_cycle;
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge ctrl.clk);
  endtask

  // Waits until everything sent so far has been taken and checked, and fails
  // when nothing moves for the given number of cycles
  task settle(int timeout = 20000);
    int     waited = 0;
    longint progress;
    longint last_progress = -1;
    while (ingress.busy() || ingress.accepted.size() > 0 || events.size() > 0 ||
           seen_records.size() > 0 || seen_deltas.size() > 0 || sb.outstanding() > 0) begin
      @(posedge ctrl.clk);
      progress = ingress.beats_taken + reports.beats + deltas.beats + events.size() +
          seen_records.size() + seen_deltas.size();
      if (progress != last_progress) waited = 0;
      else waited++;
      last_progress = progress;
      if (waited > timeout) begin
        error($sformatf(
              "settle: nothing moved for %0d cycles (%0d outstanding)", timeout, sb.outstanding()));
        return;
      end
    end
  endtask

  task drain(int timeout = 20000);
    settle(timeout);
    wait_cycles(4 * lag);
    settle(timeout);
  endtask

  // Registers

  task write_reg(bit [15:0] address, bit [31:0] data, bit [1:0] expected_resp = RESP_OKAY,
                 bit [3:0] strobe = 4'hf);
    bit [1:0] resp;
    if (loopback) return;
    axil.write(address, data, resp, strobe);
    if (resp != expected_resp)
      error($sformatf(
            "write 0x%04h = 0x%08h: resp %0d, expected %0d", address, data, resp, expected_resp));
  endtask

  task read_reg(bit [15:0] address, output bit [31:0] data,
                input bit [1:0] expected_resp = RESP_OKAY);
    bit [1:0] resp;
    data = 0;
    if (loopback) return;
    axil.read(address, data, resp);
    if (resp != expected_resp)
      error($sformatf("read 0x%04h: resp %0d, expected %0d", address, resp, expected_resp));
  endtask

  task expect_reg(bit [15:0] address, bit [31:0] expected, string what = "");
    bit [31:0] data;
    if (loopback) return;
    read_reg(address, data);
    if (data != expected)
      error($sformatf(
            "register 0x%04h %s: read 0x%08h, expected 0x%08h", address, what, data, expected));
  endtask

  task write_instrument(int instrument, bit [1:0] state, bit [1:0] scope);
    if (commit_pending)
      error($sformatf("instrument %0d shadow written while a commit is pending", instrument));
    write_reg(REG_INST_SHADOW + 16'(4 * instrument), {28'b0, scope, state});
    model.write_inst_shadow(instrument, state, scope);
  endtask

  task write_participant(int participant, bit valid, bit [2:0] policy);
    if (commit_pending)
      error($sformatf("participant %0d shadow written while a commit is pending", participant));
    write_reg(REG_PART_SHADOW + 16'(4 * participant), {28'b0, policy, valid});
    model.write_part_shadow(participant, valid, policy);
  endtask

  // Returns the cycles from the commit write to the first status read that
  // shows it applied, so the figure includes up to one polling interval.
  task commit(output int latency);
    ldw_commit_window        window = new();
    bit               [31:0] status;
    int                      polls = 0;

    window.old_epoch   = model.request_commit();
    window.write_cycle = ctrl.cycle;
    commits.push_back(window);
    commit_pending = 1'b1;
    if (loopback) begin
      wait_cycles(8);
      latency = 8;
    end else begin
      write_reg(REG_CTRL, 32'h1);
      do begin
        read_reg(REG_STATUS, status);
        polls++;
        if (polls > 1000) begin
          error("commit never completed");
          break;
        end
      end while (status[1]);
      latency = int'((axil.last_read_time - axil.last_write_time) / CLOCK_PERIOD);
    end
    window.clear_cycle = ctrl.cycle;
    commit_pending     = 1'b0;
  endtask

  task wait_clear_done(int timeout_polls = 4000);
    bit [31:0] status;
    int        polls = 0;
    if (loopback) return;

    // The clear takes about OID_ROWS cycles and a poll at least one, so the
    // full-size block needs more polls than the reduced one
    if (timeout_polls < 2 * int'(model.oid_rows)) timeout_polls = 2 * int'(model.oid_rows);
    do begin
      read_reg(REG_STATUS, status);
      polls++;
      if (polls > timeout_polls) begin
        error("CLEAR_DONE never set");
        return;
      end
    end while (!status[0]);
  endtask

  task reanchor(int instrument, bit side, bit [31:0] price);
    ldw_event        ev = new();
    bit       [31:0] data;
    int              polls = 0;
    write_reg(REG_REANCHOR_TARGET, {23'b0, side, 8'(instrument)});
    write_reg(REG_REANCHOR_PRICE, price);
    ev.is_reanchor = 1'b1;
    ev.instrument  = instrument;
    ev.side        = side;
    ev.price       = price;
    ev.stamp       = ctrl.cycle;
    events.push_back(ev);
    write_reg(REG_REANCHOR_CTRL, 32'h1);
    if (loopback) begin
      while (!ev.done) @(posedge ctrl.clk);
      return;
    end
    do begin
      read_reg(REG_REANCHOR_CTRL, data);
      polls++;
      if (polls > reanchor_polls) begin
        error("re-anchor never finished");
        return;
      end
    end while (data[0] || !data[1]);
    while (!ev.done) @(posedge ctrl.clk);
    if (data[6:4] != ev.result)
      error($sformatf(
            "re-anchor i%0d side %0d to %0d: result %0d, expected %0d",
            instrument,
            side,
            price,
            data[6:4],
            ev.result
            ));
  endtask

  task check_counters();
    expect_reg(REG_CNT_MSG_ADD, model.cnt_msg[1], "CNT_MSG_ADD");
    expect_reg(REG_CNT_MSG_CANCEL, model.cnt_msg[2], "CNT_MSG_CANCEL");
    expect_reg(REG_CNT_MSG_MODIFY, model.cnt_msg[3], "CNT_MSG_MODIFY");
    expect_reg(REG_CNT_MSG_MASS_CANCEL, model.cnt_msg[4], "CNT_MSG_MASS_CANCEL");
    expect_reg(REG_CNT_TRADES, model.cnt_trades, "CNT_TRADES");
    expect_reg(REG_CNT_SEQ_GAPS, model.cnt_seq_gaps, "CNT_SEQ_GAPS");
    expect_reg(REG_CNT_FRAMING, model.cnt_framing, "CNT_FRAMING");
    expect_reg(REG_CNT_MASS_REMOVED, model.cnt_mass_removed, "CNT_MASS_REMOVED");
    expect_reg(REG_CNT_ACKS, model.cnt_acks, "CNT_ACKS");
    for (int c = 0; c < 32; c++)
      expect_reg(REG_CNT_REJECT + 16'(4 * c), model.cnt_reject[c], $sformatf("CNT_REJECT[%0d]", c));
    for (int p = 0; p < 8; p++)
      expect_reg(REG_CNT_STP + 16'(4 * p), model.cnt_stp[p], $sformatf("CNT_STP[%0d]", p));
  endtask

  // Fault halts and loss counters against the model

  task expect_fault_halts(string what = "");
    bit [31:0] expected;
    for (int k = 0; k < 8; k++) begin
      expected = 0;
      for (int j = 0; j < 32; j++) expected[j] = model.fault_halt[32*k+j];
      expect_reg(REG_FAULT_HALT + 16'(4 * k), expected, $sformatf("FAULT_HALT[%0d] %s", k, what));
    end
  endtask

  // Writes ones over every bit the model holds set. A write refused while a
  // recovery is open changes nothing, in the block and in the model.
  task clear_fault_halts(bit [1:0] expected_resp = RESP_OKAY);
    bit [31:0] bits;
    for (int k = 0; k < 8; k++) begin
      bits = 0;
      for (int j = 0; j < 32; j++) bits[j] = model.fault_halt[32*k+j];
      if (bits == 0) continue;
      write_reg(REG_FAULT_HALT + 16'(4 * k), bits, expected_resp);
      if (expected_resp == RESP_OKAY) for (int j = 0; j < 32; j++) model.fault_halt[32*k+j] = 1'b0;
    end
  endtask

  task check_losses();
    expect_reg(REG_LOST_BUCKETS, model.lost_buckets, "LOST_BUCKETS");
    expect_reg(REG_LOST_ORDERS, model.lost_orders, "LOST_ORDERS");
    expect_reg(REG_LOST_OID_ENTRIES, model.lost_oid_entries, "LOST_OID_ENTRIES");
    expect_reg(REG_LOST_LEVELS, model.lost_levels, "LOST_LEVELS");
  endtask

  // STATUS.SHARED_FAULT is sticky. INT_STATUS.SHARED_FAULT is checked set
  // right after a shared fault, which is_new says, and then cleared, because
  // software clears it.
  task check_shared_fault(bit is_new = 1'b1);
    bit [31:0] data;
    if (loopback) return;
    read_reg(REG_STATUS, data);
    if (data[STATUS_SHARED_FAULT] != model.shared_fault_seen)
      error($sformatf(
            "STATUS.SHARED_FAULT %0d, expected %0d",
            data[STATUS_SHARED_FAULT],
            model.shared_fault_seen
            ));
    read_reg(REG_INT_STATUS, data);
    if (is_new && model.shared_fault_seen && !data[INT_SHARED_FAULT])
      error("INT_STATUS.SHARED_FAULT not set after a shared fault");
    if (is_new && model.shared_fault_seen && !data[INT_ECC_UNCORRECTABLE])
      error("INT_STATUS.ECC_UNCORRECTABLE not set after a shared fault");
    if (!is_new && data[INT_SHARED_FAULT])
      error("INT_STATUS.SHARED_FAULT set again with no new shared fault");
    if (!model.shared_fault_seen && data[INT_SHARED_FAULT])
      error("INT_STATUS.SHARED_FAULT set with no shared fault");

    // irq_error follows the bit alone when only it is enabled
    write_reg(REG_INT_STATUS, 32'h3f);
    write_reg(REG_INT_ENABLE, 32'(1) << INT_SHARED_FAULT);
    wait_cycles(2);
    if (ctrl.irq_error != data[INT_SHARED_FAULT])
      error($sformatf(
            "irq_error %0d with only INT_STATUS.SHARED_FAULT enabled, expected %0d",
            ctrl.irq_error,
            data[INT_SHARED_FAULT]
            ));
    write_reg(REG_INT_STATUS, 32'h7f);
    wait_cycles(2);
    if (ctrl.irq_error) error("irq_error still set after INT_STATUS was cleared");
    write_reg(REG_INT_ENABLE, 32'h7f);
  endtask

  // Backdoor bit flips, served by the harness on the falling edge. A restore
  // flips back only the words that the block has not written since the flip.
  task flip(int ram, int copy, int first, int count, int bit_index, int second_bit = -1,
            bit restore = 1'b0);
    if (loopback) return;
    @(posedge ctrl.clk);
    ctrl.flip_ram        = ram;
    ctrl.flip_copy       = copy;
    ctrl.flip_address    = first;
    ctrl.flip_count      = count;
    ctrl.flip_bit        = bit_index;
    ctrl.flip_second_bit = second_bit;
    ctrl.flip_restore    = restore;
    ctrl.flip_request    = 1'b1;
    do @(posedge ctrl.clk); while (!ctrl.flip_done);
    ctrl.flip_request = 1'b0;
    flip_words += ctrl.flip_words;
  endtask

  task peek(int ram, int copy, int address, output logic [511:0] word);
    word = '0;
    if (loopback) return;
    @(posedge ctrl.clk);
    ctrl.flip_ram     = ram;
    ctrl.flip_copy    = copy;
    ctrl.flip_address = address;
    ctrl.peek_request = 1'b1;
    do @(posedge ctrl.clk); while (!ctrl.peek_done);
    ctrl.peek_request = 1'b0;
    word = ctrl.peek_word;
  endtask

  // Every RAM that the backdoor reaches, with its copies and the words flipped
  function void backdoor_rams(ref backdoor_ram_t rams[$]);
    rams.delete();
    rams.push_back('{RAM_OID_ENTRY, 8, int'(model.oid_rows)});
    rams.push_back('{RAM_LEVEL_HASH, 2, level_sets});
    rams.push_back('{RAM_LEVEL_POOL, 1, int'(model.level_count)});
    rams.push_back('{RAM_LEVEL_BITMAP, 1, int'(instr_count)});
    rams.push_back('{RAM_BUCKET_LINK, 1, int'(model.bucket_count)});
    rams.push_back('{RAM_BUCKET_ATTR, 4, int'(model.bucket_count)});
    rams.push_back('{RAM_BUCKET_STATUS, 4, int'(model.bucket_count)});
    rams.push_back('{RAM_LEVEL_SIDE, 1, int'(instr_count)});
  endfunction

  // Counters at a point in time, block and model, for checks relative to it
  task read_counters(output bit [31:0] values[$]);
    bit [31:0] data;
    values.delete();
    for (int i = 0; i < counter_addresses.size(); i++) begin
      read_reg(counter_addresses[i], data);
      values.push_back(data);
    end
  endtask

  function void model_counters(output bit [31:0] values[$]);
    values.delete();
    for (int m = 1; m <= 4; m++) values.push_back(model.cnt_msg[m]);
    values.push_back(model.cnt_trades);
    values.push_back(model.cnt_seq_gaps);
    values.push_back(model.cnt_framing);
    values.push_back(model.cnt_mass_removed);
    values.push_back(model.cnt_acks);
    for (int c = 0; c < 32; c++) values.push_back(model.cnt_reject[c]);
    for (int p = 0; p < 8; p++) values.push_back(model.cnt_stp[p]);
  endfunction

  function void counter_layout();
    counter_addresses.delete();
    for (int a = REG_CNT_MSG_ADD; a <= REG_CNT_ACKS; a += 4) counter_addresses.push_back(16'(a));
    for (int c = 0; c < 32; c++) counter_addresses.push_back(REG_CNT_REJECT + 16'(4 * c));
    for (int p = 0; p < 8; p++) counter_addresses.push_back(REG_CNT_STP + 16'(4 * p));
  endfunction

  // Counters must have moved exactly as the model's since the snapshot
  task check_counters_since(bit [31:0] block_base[$], bit [31:0] model_base[$]);
    bit [31:0] block_now[$];
    bit [31:0] model_now[$];
    if (loopback) return;
    read_counters(block_now);
    model_counters(model_now);
    foreach (block_now[i])
      if (block_now[i] - block_base[i] != model_now[i] - model_base[i])
        error($sformatf(
              "counter 0x%04h moved by %0d, expected %0d",
              counter_addresses[i],
              block_now[i] - block_base[i],
              model_now[i] - model_base[i]
              ));
  endtask

  // Reset

  function void on_reset();
    model.reset();
    sb.reset();
    events.delete();
    seen_records.delete();
    seen_deltas.delete();
    reports.seen.delete();
    deltas.seen.delete();
    ingress.accepted.delete();
    commits.delete();
    outcomes.delete();
    replaced       = null;
    commit_pending = 1'b0;
    wait_start     = 0;
  endfunction

  // Drives rst_n low from one falling edge for the given number of cycles
  task pulse_reset(int cycles);
    if (loopback) begin
      on_reset();
      return;
    end
    @(negedge ctrl.clk);
    ctrl.rst_n = 1'b0;
    @(negedge ctrl.clk);
    on_reset();
    repeat (cycles) @(negedge ctrl.clk);
    ctrl.rst_n = 1'b1;
  endtask

  task bring_up();
    start();
    pulse_reset(8);
    wait_clear_done();
  endtask

  // Verdict

  function bit finish(string name);
    int count;
    if (ctrl.cycle > 0) sb.final_check();
    foreach (reports.protocol_errors[i]) error(reports.protocol_errors[i]);
    foreach (deltas.protocol_errors[i]) error(deltas.protocol_errors[i]);
    if (ctrl.flip_failures != 0)
      error($sformatf("%0d backdoor flips did not change the codeword", ctrl.flip_failures));
    if (ctrl.reset_violations != 0)
      error($sformatf("%0d cycles with a port active while rst_n was low", ctrl.reset_violations));
    if (ingress.taken_in_reset != 0)
      error($sformatf("%0d message beats taken while rst_n was low", ingress.taken_in_reset));
    if (model.near_capacity_warnings != 0)
      $display("note: %0d operations ran near capacity", model.near_capacity_warnings);
    sb.print_summary();
    $display("model peak: %0d resting orders, %0d levels", model.peak_orders, model.peak_levels);
    $display("%0d messages taken in %0d cycles", next_index, ctrl.cycle);
    count = errors.size() + sb.errors.size();
    $display("%s: %0d records, %0d deltas checked (%0d background deltas), %0d trades", name,
             sb.records_checked, sb.deltas_checked, sb.purge_deltas, sb.trades_seen);
    if (count == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, count);
    return count == 0;
  endfunction
endclass
