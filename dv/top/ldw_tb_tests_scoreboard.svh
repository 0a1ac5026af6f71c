// Scoreboard self-checks on hand-made delta and record streams

// Ask level 100 of instrument 1 was published at message 10 with orders of
// 1 and 2 lots, which the mass cancel at message 20 covers. The sell at
// message 30 is expected to leave one order of 2 lots there, and message 31
// one order of 5 lots at ask 101. In some cases message 30 is a modify that
// also empties ask 105, and bid 95 holds one covered order of 4 lots. Each
// stream is fed to a scoreboard of its own, so the block plays no part and
// the errors that the scoreboard prints here are the ones each case asks for.
// In some cases message 25 is a cancel that names the covered 2-lot order
// (order 7), and message 35 a buy in epoch 2 that is rejected as a halted
// cross after meeting the covered asks.
class ldw_test_delta_readings extends ldw_test;
  bit [7:0] instrument      = 8'd1;

  // Epoch of messages 30 and 31, after a commit behind the mass cancel
  bit [7:0] later_epoch;
  bit       modify;
  bit       bid_covered;
  bit       cancel_covered;
  bit       halted_buy;

  function new(ldw_env env);
    super.new(env, "delta_readings");
  endfunction

  function ldw_delta delta(int price, int count, int total, bit [7:0] epoch = 0, int msg_index = 0);
    ldw_delta d = new();
    d.instrument = instrument;
    d.side       = price < 100 ? SIDE_BUY[0] : SIDE_SELL[0];
    d.price      = 32'(price);
    d.count      = 16'(count);
    d.total      = 48'(total);
    d.epoch      = epoch;
    d.msg_index  = msg_index;
    return d;
  endfunction

  function void publish_covered(ldw_scoreboard sb, int price, int count, int total,
                                bit [31:0] quantities[$], int covered_by[$]);
    ldw_delta         level = delta(price, 0, 0);
    ldw_quantity_list list = new();
    sb.published_total[level.key()] = 48'(total);
    sb.published_count[level.key()] = 16'(count);
    sb.published_index[level.key()] = 10;
    foreach (quantities[i]) begin
      list.items.push_back(quantities[i]);
      list.covered_by.push_back(covered_by[i]);
    end
    sb.covered[level.key()] = list;
  endfunction

  function ldw_scoreboard scoreboard(int second_covered_by);
    ldw_model       model = new(env.instr_count, env.part_count, 64, 64, 64);
    ldw_scoreboard  sb = new(model, env.instr_count);
    ldw_delta_group group = new();

    sb.max_errors = 1000;
    publish_covered(sb, 100, 2, 3, '{1, 2}, '{20, second_covered_by});
    if (bid_covered) publish_covered(sb, 95, 1, 4, '{4}, '{20});

    // Sells at 10, 30 and 31, which sweep bids, and the mass cancels
    sb.note_message(instrument, 10, 0, 1'b0, 1'b1, SIDE_BUY[0]);
    sb.note_message(instrument, 20, 0, 1'b0, 1'b0, 1'b0);
    sb.note_message(instrument, 30, later_epoch, 1'b0, 1'b1, SIDE_BUY[0]);
    sb.note_message(instrument, 31, later_epoch, 1'b0, 1'b1, SIDE_BUY[0]);
    sb.note_message(instrument, 40, later_epoch, 1'b0, 1'b0, 1'b0);
    if (halted_buy) sb.note_message(instrument, 35, 8'd2, 1'b0, 1'b1, SIDE_SELL[0]);
    if (cancel_covered) begin
      sb.note_message(instrument, 25, later_epoch, 1'b0, 1'b0, 1'b0, 1'b1, order_key(instrument, 7
                      ));
      sb.covered_level[order_key(instrument, 7)] = delta(100, 0, 0).key();
    end

    group.msg_index = 30;
    group.by_level[delta(100, 0, 0).key()] = delta(100, 1, 2, later_epoch, 30);
    if (modify) group.by_level[delta(105, 0, 0).key()] = delta(105, 0, 0, later_epoch, 30);
    sb.groups[instrument] = new();
    sb.groups[instrument].items.push_back(group);
    group = new();
    group.msg_index = 31;
    group.by_level[delta(101, 0, 0).key()] = delta(101, 1, 5, later_epoch, 31);
    sb.groups[instrument].items.push_back(group);
    return sb;
  endfunction

  function bit starts_with(string text, string prefix);
    return prefix != "" && text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // Feeds a stream and checks the matching errors, those at the end
  // included: the expected kind must be among them, and the allowed kind is
  // the only other one. The published levels are dropped before the end,
  // because this scoreboard's model holds no book to compare them with.
  function void expect_stream(string name, ldw_delta stream[$], string expected,
                              string allowed = "", int second_covered_by = 20);
    ldw_scoreboard sb = scoreboard(second_covered_by);
    string kinds[4] = '{"delta mismatch", "unexpected", "missing", "delta epoch"};
    int wanted = 0;
    int other = 0;

    $display("delta_readings: %s, expecting %s", name, expected == "" ? "no error" : expected);
    foreach (stream[i]) sb.on_delta(stream[i]);
    sb.last_seen.delete();
    sb.final_check();
    foreach (sb.errors[i]) begin
      if (starts_with(sb.errors[i], expected)) wanted++;
      else if (!starts_with(sb.errors[i], allowed))
        foreach (kinds[j]) if (starts_with(sb.errors[i], kinds[j])) other++;
    end
    if (other != 0 || (expected != "") != (wanted != 0))
      env.error($sformatf(
                "scoreboard self-check %s: %0d errors of the expected kind, %0d others",
                name,
                wanted,
                other
                ));
  endfunction

  function ldw_record record(bit [7:0] rec_type, int msg_index, bit [7:0] epoch,
                             bit [63:0] order_id = 0);
    ldw_record r = new();
    r.rec_type   = rec_type;
    r.instrument = instrument;
    r.epoch      = epoch;
    r.msg_index  = msg_index;
    r.order_id   = order_id == 0 ? 64'(msg_index) : order_id;
    r.other      = 64'(msg_index);
    case (rec_type)
      REC_ACK_ADD: r.flags = FLAG_SIDE;
      REC_REJECT: begin
        r.flags  = FLAG_TERMINAL;
        r.code   = RJ_HALTED;
        r.detail = MSG_ADD;
      end
      REC_MASS_ACK: begin
        r.order_id = 0;
        r.price    = 1;
      end
      REC_MASS_CANCEL: begin
        r.flags    = FLAG_TERMINAL | FLAG_SIDE;
        r.other    = 1;
        r.price    = 100;
        r.quantity = 2;
      end
      default: ;
    endcase
    return r;
  endfunction

  // The same messages on the report stream, with the MASS_CANCEL record of
  // the covered 2-lot order placed among them. Deltas and the lives of the
  // orders are left out.
  function void expect_records(string name, ldw_record stream[$], string expected);
    ldw_scoreboard sb = scoreboard(20);
    ldw_record mass = record(REC_MASS_CANCEL, 20, 0, 7);
    ldw_life covered = new();
    string kinds[4] = '{"mass-cancel record mismatch", "record mismatch", "unexpected", "missing"};
    int wanted = 0;
    int other = 0;

    $display("delta_readings: %s, expecting %s", name, expected == "" ? "no error" : expected);
    sb.groups.delete();
    sb.expected[instrument] = new();
    sb.expected[instrument].items.push_back(record(REC_MASS_ACK, 20, 0));
    sb.expected[instrument].items.push_back(record(REC_ACK_ADD, 30, later_epoch));
    sb.expected[instrument].items.push_back(record(REC_ACK_ADD, 31, later_epoch));
    if (halted_buy) sb.expected[instrument].items.push_back(record(REC_REJECT, 35, 8'd2));
    sb.mass_cancels[sb.mass_key(mass)] = mass;
    sb.mass_open[1] = 1;
    covered.quantity_in = 2;
    sb.lives[order_key(instrument, 7)] = covered;
    foreach (stream[i]) sb.on_record(stream[i]);
    sb.lives.delete();
    sb.final_check();
    foreach (sb.errors[i]) begin
      if (starts_with(sb.errors[i], expected)) wanted++;
      else foreach (kinds[j]) if (starts_with(sb.errors[i], kinds[j])) other++;
    end
    if (other != 0 || (expected != "") != (wanted != 0))
      env.error($sformatf(
                "scoreboard self-check %s: %0d errors of the expected kind, %0d others",
                name,
                wanted,
                other
                ));
  endfunction

  task body();
    // Purge of the 1-lot order, a sweep that removes the 2-lot order, then
    // the add and the message at 101
    expect_stream("background delta equal to the next message's",
                  '{delta(100, 1, 2), delta(100, 0, 0), delta(100, 1, 2), delta(101, 1, 5)}, "");
    expect_stream("add's own delta first", '{delta(100, 2, 4), delta(100, 1, 2), delta(101, 1, 5)},
                  "");

    // Wrong values
    expect_stream("add's delta one lot off",
                  '{delta(100, 1, 2), delta(100, 0, 0), delta(100, 1, 3), delta(101, 1, 5)},
                  "delta mismatch", "missing");
    expect_stream("delta without covered orders one lot off", '{delta(100, 1, 2), delta(101, 1, 4)},
                  "delta mismatch", "missing");

    // A covered order shown resting again after a delta proved it gone
    expect_stream("removed order back", '{delta(100, 1, 2), delta(100, 3, 5), delta(101, 1, 5)},
                  "delta mismatch");
    expect_stream(
        "background delta repeated",
        '{delta(100, 1, 2), delta(100, 0, 0), delta(100, 0, 0), delta(100, 1, 2), delta(101, 1, 5)},
        "delta mismatch");
    expect_stream(
        "add's delta repeated",
        '{delta(100, 1, 2), delta(100, 0, 0), delta(100, 1, 2), delta(100, 1, 2), delta(101, 1, 5)},
        "delta mismatch");

    // The background delta leaves the 2-lot order, so the add's delta can
    // show that one still resting but not the 1-lot order in its place
    expect_stream("add's delta shows the order the background delta left",
                  '{delta(100, 1, 2), delta(100, 2, 4), delta(100, 1, 2), delta(101, 1, 5)}, "");
    expect_stream("add's delta shows the order the background delta removed",
                  '{delta(100, 1, 2), delta(100, 2, 3), delta(101, 1, 5)}, "delta mismatch",
                  "missing");

    // Deltas left out or added
    expect_stream("add's delta left out", '{delta(100, 1, 2), delta(100, 0, 0)}, "missing");
    expect_stream("extra delta at 101", '{delta(100, 1, 2), delta(101, 1, 5), delta(101, 1, 5)},
                  "unexpected");

    // The 2-lot order is covered by a mass cancel after the add, so its
    // removal cannot come before the add's delta
    expect_stream("removal before its mass cancel", '{delta(100, 1, 1)}, "delta mismatch",
                  "missing", 40);

    // A commit between the mass cancel and the add. The first delta can only
    // be the background removal of the 2-lot order, so it carries the mass
    // cancel's epoch, and so does the removal of the 1-lot order after the add.
    later_epoch = 8'd1;
    expect_stream(
        "background deltas in the mass cancel's epoch",
        '{delta(100, 1, 1, 0), delta(100, 2, 3, 1), delta(100, 1, 2, 0), delta(101, 1, 5, 1)}, "");
    expect_stream(
        "background delta in the add's epoch",
        '{delta(100, 1, 1, 1), delta(100, 2, 3, 1), delta(100, 1, 2, 0), delta(101, 1, 5, 1)},
        "delta epoch");
    expect_stream(
        "background delta after the add in the add's epoch",
        '{delta(100, 1, 1, 0), delta(100, 2, 3, 1), delta(100, 1, 2, 1), delta(101, 1, 5, 1)},
        "delta epoch");

    // With the cancel at 25 naming the 2-lot order, the first delta of the
    // second case above is the cancel's own, in the cancel's epoch
    cancel_covered = 1'b1;
    expect_stream(
        "removal by the cancel that names the order",
        '{delta(100, 1, 1, 1), delta(100, 2, 3, 1), delta(100, 1, 2, 0), delta(101, 1, 5, 1)}, "");
    cancel_covered = 1'b0;

    // A halted buy rejected for crossing has met the covered asks on the way,
    // so after message 31 their removal can carry its epoch 2
    halted_buy = 1'b1;
    expect_stream("removal by a halted buy rejected for crossing",
                  '{delta(100, 3, 5, 1), delta(101, 1, 5, 1), delta(100, 1, 2, 2)}, "");
    halted_buy = 1'b0;
    expect_stream("removal in the epoch of no message that met the orders",
                  '{delta(100, 3, 5, 1), delta(101, 1, 5, 1), delta(100, 1, 2, 2)}, "delta epoch");

    // The MASS_CANCEL record of the 2-lot order, in the mass cancel's epoch
    // between messages after the mass cancel, or in the halted buy's epoch
    // next to its reject
    expect_records("background record in the mass cancel's epoch",
                   '{
                       record(REC_MASS_ACK, 20, 0),
                       record(REC_ACK_ADD, 30, 1),
                       record(REC_MASS_CANCEL, 20, 0, 7),
                       record(REC_ACK_ADD, 31, 1)
                   },
                   "");
    expect_records("background record in the next add's epoch",
                   '{
                       record(REC_MASS_ACK, 20, 0),
                       record(REC_ACK_ADD, 30, 1),
                       record(REC_MASS_CANCEL, 20, 1, 7),
                       record(REC_ACK_ADD, 31, 1)
                   },
                   "mass-cancel record mismatch");
    expect_records("background record before its mass cancel",
                   '{
                       record(REC_MASS_CANCEL, 20, 0, 7),
                       record(REC_MASS_ACK, 20, 0),
                       record(REC_ACK_ADD, 30, 1),
                       record(REC_ACK_ADD, 31, 1)
                   },
                   "mass-cancel record mismatch");
    halted_buy = 1'b1;
    expect_records("record before the halted buy's reject in its epoch",
                   '{
                       record(REC_MASS_ACK, 20, 0),
                       record(REC_ACK_ADD, 30, 1),
                       record(REC_ACK_ADD, 31, 1),
                       record(REC_MASS_CANCEL, 20, 2, 7),
                       record(REC_REJECT, 35, 2)
                   },
                   "");
    expect_records("record in the halted buy's epoch away from its reject",
                   '{
                       record(REC_MASS_ACK, 20, 0),
                       record(REC_ACK_ADD, 30, 1),
                       record(REC_MASS_CANCEL, 20, 2, 7),
                       record(REC_ACK_ADD, 31, 1),
                       record(REC_REJECT, 35, 2)
                   },
                   "mass-cancel record mismatch");
    halted_buy = 1'b0;
    later_epoch = 8'd0;

    // Message 30 is a modify from ask 105. A background delta can come
    // before its deltas, not between them.
    modify = 1'b1;
    expect_stream("background delta before the modify's deltas",
                  '{delta(100, 1, 1), delta(105, 0, 0), delta(100, 2, 3), delta(101, 1, 5)}, "");
    expect_stream("background delta among the modify's deltas",
                  '{delta(105, 0, 0), delta(100, 1, 1), delta(100, 2, 3), delta(101, 1, 5)},
                  "delta mismatch");

    // The modify meets the covered bid, which its own delta for bid 95
    // removes, in its own epoch, before or among its other deltas
    bid_covered = 1'b1;
    later_epoch = 8'd1;
    expect_stream(
        "modify meets a covered bid",
        '{delta(105, 0, 0, 1), delta(95, 0, 0, 1), delta(100, 1, 2, 1), delta(101, 1, 5, 1)}, "");
    expect_stream(
        "modify meets a covered bid first",
        '{delta(95, 0, 0, 1), delta(105, 0, 0, 1), delta(100, 1, 2, 1), delta(101, 1, 5, 1)}, "");
    expect_stream(
        "modify's bid delta in the mass cancel's epoch",
        '{delta(105, 0, 0, 1), delta(95, 0, 0, 0), delta(100, 1, 2, 1), delta(101, 1, 5, 1)},
        "delta epoch");
    later_epoch = 8'd0;
    bid_covered = 1'b0;
    modify = 1'b0;
  endtask
endclass

function automatic ldw_test make_scoreboard_test(string name, ldw_env env);
  ldw_test_delta_readings delta_readings;
  case (name)
    "delta_readings": begin
      delta_readings = new(env);
      return delta_readings;
    end
    default: return null;
  endcase
endfunction
