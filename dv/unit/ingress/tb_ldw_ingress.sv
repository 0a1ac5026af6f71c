// Ingress unit testbench
module tb_ldw_ingress;
  import ldw_pkg::*;

  localparam int TB_INSTR_COUNT = 16;
  localparam int TB_PART_COUNT = 64;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                    clk;
  logic                    rst_n;
  logic                    clear_done;
  logic [  MSG_BEAT_W-1:0] tdata;
  logic [MSG_BEAT_W/8-1:0] tkeep;
  logic                    tlast;
  logic                    tvalid;
  logic                    tready;
  logic                    framing_error;
  logic                    sequence_gap;
  seq_t                    gap_sequence;
  logic [             3:0] msg_count;
  seq_t                    last_sequence;

  logic [             2:0] held_count;
  logic                    held_left;

  ldw_msg_if msg_bus ();

  ldw_ingress #(
      .INSTR_COUNT(TB_INSTR_COUNT),
      .PART_COUNT (TB_PART_COUNT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_done       (clear_done),
      .s_axis_msg_tdata (tdata),
      .s_axis_msg_tkeep (tkeep),
      .s_axis_msg_tlast (tlast),
      .s_axis_msg_tvalid(tvalid),
      .s_axis_msg_tready(tready),
      .msg_out          (msg_bus.source),
      .framing_error    (framing_error),
      .sequence_gap     (sequence_gap),
      .gap_sequence     (gap_sequence),
      .msg_count        (msg_count),
      .last_sequence    (last_sequence),
      .held_count       (held_count),
      .held_left        (held_left)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus beats
  typedef struct {
    logic [MSG_BEAT_W-1:0]   data;
    logic [MSG_BEAT_W/8-1:0] keep;
    logic                    last;
  } beat_t;

  beat_t                   beat_queue         [$];

  // Reference model state
  parsed_msg_t             expected_msgs      [$];
  seq_t                    expected_gaps      [$];
  int                      expected_framing;
  int                      expected_type_count[4];
  logic                    model_baseline;
  seq_t                    model_last;
  int                      model_index;
  logic                    model_discard;
  logic                    model_keep_bad;
  logic        [MSG_W-1:0] model_bytes;

  // Observed
  int                      seen_framing;
  int                      seen_type_count    [4];
  int                      seen_msgs;
  int                      errors;
  int                      ready_percent;
  int                      valid_percent;
  int                      cycle;
  int                      last_beat_cycle;
  int                      latency;

  // Message building
  function automatic logic [MSG_W-1:0] build(
      input int msg_type, input int order_type, input int side, input int policy,
      input int instrument, input int mc_scope, input seq_t seq_num, input order_id_t order_id,
      input price_t price, input qty_t quantity, input int participant, input int firm,
      input int stp_key, input int mc_value);
    logic [7:0] bytes[64];
    logic [MSG_W-1:0] flat;
    foreach (bytes[i]) bytes[i] = 8'($urandom());
    bytes[0] = 8'(msg_type);
    bytes[1] = 8'(order_type);
    bytes[2] = 8'(side);
    bytes[3] = 8'(policy);
    bytes[4] = 8'(instrument);
    bytes[5] = 8'(mc_scope);
    for (int i = 0; i < 8; i++) bytes[8+i] = seq_num[8*i+:8];
    for (int i = 0; i < 8; i++) bytes[16+i] = order_id[8*i+:8];
    for (int i = 0; i < 4; i++) bytes[24+i] = price[8*i+:8];
    for (int i = 0; i < 4; i++) bytes[28+i] = quantity[8*i+:8];
    for (int i = 0; i < 2; i++) bytes[32+i] = 8'(participant >> (8 * i));
    for (int i = 0; i < 2; i++) bytes[34+i] = 8'(firm >> (8 * i));
    for (int i = 0; i < 2; i++) bytes[36+i] = 8'(stp_key >> (8 * i));
    for (int i = 0; i < 2; i++) bytes[38+i] = 8'(mc_value >> (8 * i));
    foreach (bytes[i]) flat[8*i+:8] = bytes[i];
    return flat;
  endfunction

  function automatic logic [MSG_W-1:0] good_add(seq_t seq_num);
    return build(1, 0, 0, 0, 3, 0, seq_num, 64'h1234, 100, 10, 5, 6, 7, 0);
  endfunction

  task automatic send(input logic [MSG_W-1:0] flat);
    beat_t beat;
    for (int b = 0; b < MSG_BEATS; b++) begin
      beat.data = flat[MSG_BEAT_W*b+:MSG_BEAT_W];
      beat.keep = '1;
      beat.last = b == MSG_BEATS - 1;
      beat_queue.push_back(beat);
    end
  endtask

  task automatic send_beat(input logic [MSG_BEAT_W-1:0] data, input logic [MSG_BEAT_W/8-1:0] keep,
                           input logic last);
    beat_t beat;
    beat.data = data;
    beat.keep = keep;
    beat.last = last;
    beat_queue.push_back(beat);
  endtask

  // Expected parse of a complete message, from the field rules
  function automatic parsed_msg_t model_parse(input logic [MSG_W-1:0] m);
    parsed_msg_t p;
    logic [7:0] msg_type;
    logic [7:0] order_type;
    logic [7:0] side;
    logic [7:0] policy;
    logic [7:0] instrument;
    logic [7:0] mc_scope;
    seq_t seq_num;
    logic [15:0] participant;
    qty_t quantity;
    logic stale;
    logic is_add;
    logic is_modify;
    msg_type = m[7:0];
    order_type = m[15:8];
    side = m[23:16];
    policy = m[31:24];
    instrument = m[39:32];
    mc_scope = m[47:40];
    seq_num = m[127:64];
    quantity = m[255:224];
    participant = m[271:256];
    is_add = msg_type == 1;
    is_modify = msg_type == 3;
    p = '0;
    p.msg_type = msg_type_e'(msg_type);
    p.order_type = order_type_e'(order_type);
    p.side = side_e'(side[0]);
    p.policy = policy_e'(policy[2:0]);
    p.instrument = instrument;
    p.mc_scope = mc_scope_e'(mc_scope[2:0]);
    p.seq_num = seq_num;
    p.order_id = m[191:128];
    p.price = m[223:192];
    p.quantity = quantity;
    p.participant = participant;
    p.firm = m[287:272];
    p.stp_key = m[303:288];
    p.mc_value = m[319:304];
    p.unordered = instrument >= TB_INSTR_COUNT;
    stale = model_baseline && seq_num <= model_last;
    if (stale) p.reject = RJ_SEQUENCE;
    else if (msg_type < 1 || msg_type > 4) p.reject = RJ_MSG_TYPE;
    else if (instrument >= TB_INSTR_COUNT) p.reject = RJ_INSTRUMENT;
    else if ((is_add || is_modify) && participant >= TB_PART_COUNT) p.reject = RJ_PARTICIPANT;
    else if (is_add && side > 1) p.reject = RJ_SIDE;
    else if (is_add && order_type > 4) p.reject = RJ_ORDER_TYPE;
    else if (is_modify && order_type != 0 && order_type != 4) p.reject = RJ_ORDER_TYPE;
    else if ((is_add || is_modify) && policy > 5) p.reject = RJ_POLICY;
    else if ((is_add || is_modify) && quantity == 0) p.reject = RJ_QUANTITY;
    else if (msg_type == 4 && mc_scope > 4) p.reject = RJ_SCOPE;
    else p.reject = RJ_NONE;
    if (msg_type >= 1 && msg_type <= 4) expected_type_count[msg_type-1]++;
    if (!stale) begin
      if (model_baseline && seq_num != model_last + 1) expected_gaps.push_back(seq_num);
      model_baseline = 1'b1;
      model_last = seq_num;
    end
    return p;
  endfunction

  function automatic void model_framing();
    parsed_msg_t p;
    p = '0;
    p.reject = RJ_FRAMING;
    p.unordered = 1'b1;
    expected_msgs.push_back(p);
    expected_framing++;
  endfunction

  // Framing model, one accepted beat at a time
  function automatic void model_beat(input beat_t beat);
    if (model_discard) begin
      if (beat.last) model_discard = 1'b0;
      return;
    end
    model_bytes[MSG_BEAT_W*model_index+:MSG_BEAT_W] = beat.data;
    if (beat.keep != '1) model_keep_bad = 1'b1;
    if (beat.last || model_index == MSG_BEATS - 1) begin
      if (model_keep_bad || !beat.last || model_index != MSG_BEATS - 1) model_framing();
      else expected_msgs.push_back(model_parse(model_bytes));
      if (!beat.last) model_discard = 1'b1;
      model_index = 0;
      model_keep_bad = 1'b0;
    end else begin
      model_index++;
    end
  endfunction

  function automatic void model_reset();
    expected_msgs.delete();
    expected_gaps.delete();
    expected_framing = 0;
    foreach (expected_type_count[i]) expected_type_count[i] = 0;
    model_baseline = 1'b0;
    model_last = '0;
    model_index = 0;
    model_discard = 1'b0;
    model_keep_bad = 1'b0;
    seen_framing = 0;
    foreach (seen_type_count[i]) seen_type_count[i] = 0;
    seen_msgs = 0;
  endfunction

  // Beat driver
  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
    end else begin
      if (tvalid && tready) begin
        model_beat(beat_queue.pop_front());
        last_beat_cycle <= cycle;
      end
      if (tvalid && !tready) begin
        tvalid <= 1'b1;
      end else if (beat_queue.size() != 0 && $urandom_range(99) < valid_percent) begin
        tvalid <= 1'b1;
        tdata  <= beat_queue[0].data;
        tkeep  <= beat_queue[0].keep;
        tlast  <= beat_queue[0].last;
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

  function automatic string show(input parsed_msg_t p);
    return $sformatf(
        "type %0d ot %0d side %0d pol %0d instr %0d scope %0d seq %0d oid %0h price %0d qty %0d part %0d firm %0d key %0d mcv %0d reject %0d unordered %0b",
        p.msg_type,
        p.order_type,
        p.side,
        p.policy,
        p.instrument,
        p.mc_scope,
        p.seq_num,
        p.order_id,
        p.price,
        p.quantity,
        p.participant,
        p.firm,
        p.stp_key,
        p.mc_value,
        p.reject,
        p.unordered
    );
  endfunction

  // Sink and compare
  always @(posedge clk) begin
    msg_bus.ready <= ($urandom_range(99) < ready_percent);
    if (rst_n) begin
      cycle <= cycle + 1;
      if (msg_bus.valid && msg_bus.ready) begin
        seen_msgs <= seen_msgs + 1;
        latency   <= cycle - last_beat_cycle;
        if (expected_msgs.size() == 0) begin
          $display("ERROR unexpected message %s", show(msg_bus.msg));
          errors <= errors + 1;
        end else begin
          if (msg_bus.msg !== expected_msgs[0]) begin
            $display("ERROR message %0d\n  got      %s\n  expected %s", seen_msgs, show(msg_bus.msg
                     ), show(expected_msgs[0]));
            errors <= errors + 1;
          end
          void'(expected_msgs.pop_front());
        end
      end
      if (framing_error) seen_framing <= seen_framing + 1;
      for (int t = 0; t < 4; t++) begin
        if (msg_count[t]) seen_type_count[t] <= seen_type_count[t] + 1;
      end
      if (sequence_gap) begin
        if (expected_gaps.size() == 0 || expected_gaps[0] != gap_sequence) begin
          $display("ERROR gap at %0d not expected", gap_sequence);
          errors <= errors + 1;
        end
        if (expected_gaps.size() != 0) void'(expected_gaps.pop_front());
      end
    end
  end

  // Held count against the framing model. A message is held from the edge
  // that takes its last beat to the edge that passes it on, and the model
  // queue moves at the same edges, so we compare between edges.
  logic popped;
  logic out_of_reset;
  int   held_checks;

  always @(posedge clk) begin
    popped <= rst_n && msg_bus.valid && msg_bus.ready;
    out_of_reset <= rst_n;
  end

  always @(negedge clk) begin
    if (rst_n && out_of_reset) begin
      held_checks++;
      if (int'(held_count) != expected_msgs.size() || held_left !== popped) begin
        $display("ERROR held count %0d left %0b, expected %0d left %0b", held_count, held_left,
                 expected_msgs.size(), popped);
        errors++;
      end
    end
  end

  task automatic wait_drain();
    int guard;
    guard = 0;
    while ((beat_queue.size() != 0 || expected_msgs.size() != 0) && guard < WATCHDOG_CYCLES) begin
      @(posedge clk);
      guard++;
    end
    repeat (10) @(posedge clk);
    if (guard >= WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d beats and %0d messages left", beat_queue.size(),
               expected_msgs.size());
      errors++;
    end
  endtask

  task automatic check_counts();
    if (seen_framing != expected_framing) begin
      $display("ERROR framing pulses %0d expected %0d", seen_framing, expected_framing);
      errors++;
    end
    foreach (expected_type_count[t]) begin
      if (seen_type_count[t] != expected_type_count[t]) begin
        $display("ERROR type %0d count %0d expected %0d", t + 1, seen_type_count[t],
                 expected_type_count[t]);
        errors++;
      end
    end
    if (expected_gaps.size() != 0) begin
      $display("ERROR %0d gaps not reported", expected_gaps.size());
      errors++;
    end
    if (model_baseline && last_sequence != model_last) begin
      $display("ERROR last sequence %0d expected %0d", last_sequence, model_last);
      errors++;
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    clear_done = 1'b0;
    beat_queue.delete();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every reject code and the precedence between them
  task automatic test_fields();
    seq_t s;
    s = 64'd1000;
    send(build(1, 0, 0, 0, 3, 0, s, 1, 100, 10, 5, 6, 7, 0));
    s++;
    send(build(2, 9, 9, 9, 3, 9, s, 2, 0, 0, 999, 0, 0, 0));
    s++;
    send(build(3, 4, 9, 5, 3, 9, s, 3, 100, 1, 999, 0, 0, 0));
    s++;
    send(build(4, 9, 9, 9, 3, 3, s, 0, 0, 0, 999, 0, 0, 77));
    s++;
    // stale beats every other check
    send(build(0, 9, 9, 9, 200, 9, s - 2, 4, 0, 0, 999, 0, 0, 0));
    send(build(1, 0, 0, 0, 3, 0, s - 1, 4, 1, 1, 1, 0, 0, 0));
    send(build(0, 9, 9, 9, 200, 9, s, 5, 0, 0, 999, 0, 0, 0));
    s++;
    send(build(5, 0, 0, 0, 3, 0, s, 6, 1, 1, 1, 0, 0, 0));
    s++;
    send(build(1, 9, 9, 9, TB_INSTR_COUNT, 0, s, 7, 1, 0, 999, 0, 0, 0));
    s++;
    send(build(2, 0, 0, 0, 255, 0, s, 7, 1, 0, 999, 0, 0, 0));
    s++;
    send(build(1, 9, 9, 9, TB_INSTR_COUNT - 1, 0, s, 8, 1, 0, TB_PART_COUNT, 0, 0, 0));
    s++;
    send(build(1, 9, 2, 9, 2, 0, s, 9, 1, 0, TB_PART_COUNT - 1, 0, 0, 0));
    s++;
    send(build(1, 5, 1, 9, 2, 0, s, 10, 1, 0, 0, 0, 0, 0));
    s++;
    send(build(3, 1, 7, 9, 2, 0, s, 11, 1, 0, 9999, 0, 0, 0));
    s++;
    send(build(3, 2, 0, 0, 2, 0, s, 11, 1, 1, 0, 0, 0, 0));
    s++;
    send(build(1, 4, 1, 6, 2, 0, s, 12, 1, 0, 0, 0, 0, 0));
    s++;
    send(build(3, 4, 1, 6, 2, 0, s, 12, 1, 0, 0, 0, 0, 0));
    s++;
    send(build(1, 3, 1, 5, 2, 0, s, 13, 1, 0, 0, 0, 0, 0));
    s++;
    send(build(3, 0, 1, 5, 2, 0, s, 13, 1, 0, 0, 0, 0, 0));
    s++;
    send(build(4, 0, 0, 0, 2, 4, s, 14, 1, 0, 0, 0, 0, 0));
    s++;
    send(build(4, 9, 9, 9, 2, 255, s, 14, 1, 0, 0, 0, 0, 0));
    s++;
    send(build(2, 9, 9, 9, 2, 255, s, 14, 0, 0, 9999, 0, 0, 0));
    s++;
    for (int t = 0; t <= 4; t++) begin
      send(build(1, t, 1, 5, 1, 0, s, 20 + t, 5, 1, TB_PART_COUNT - 1, 1, 2, 3));
      s++;
    end
    for (int sc = 0; sc <= 3; sc++) begin
      send(build(4, 0, 0, 0, 1, sc, s, 0, 0, 0, 0, 0, 0, 44));
      s++;
    end
  endtask

  // Broken framing in every position
  task automatic test_framing();
    logic [MSG_W-1:0] m;
    seq_t s;
    s = 64'd5;
    send(good_add(s++));
    for (int b = 0; b < 3; b++) begin
      m = good_add(s);
      for (int k = 0; k <= b; k++) send_beat(m[MSG_BEAT_W*k+:MSG_BEAT_W], '1, k == b);
      send(good_add(s++));
    end
    // fourth beat without tlast, then discarded beats
    m = good_add(s);
    for (int k = 0; k < 4; k++) send_beat(m[MSG_BEAT_W*k+:MSG_BEAT_W], '1, 1'b0);
    for (int k = 0; k < 3; k++) send_beat('1, '1, 1'b0);
    send_beat('0, '0, 1'b1);
    send(good_add(s++));
    m = good_add(s);
    for (int k = 0; k < 4; k++) send_beat(m[MSG_BEAT_W*k+:MSG_BEAT_W], '1, 1'b0);
    send_beat('0, '1, 1'b1);
    send(good_add(s++));
    // tkeep errors on each beat, with and without tlast problems
    for (int b = 0; b < 4; b++) begin
      m = good_add(s);
      for (int k = 0; k < 4; k++) begin
        send_beat(m[MSG_BEAT_W*k+:MSG_BEAT_W], (k == b) ? 16'h7fff : '1, k == 3);
      end
      send(good_add(s++));
    end
    m = good_add(s);
    send_beat(m[MSG_BEAT_W-1:0], 16'h0001, 1'b1);
    send(good_add(s++));
    // back-to-back single-beat messages
    for (int k = 0; k < 12; k++) send_beat('0, '1, 1'b1);
    send(good_add(s++));
  endtask

  // Baseline, gaps, stale and repeated numbers, wrap at the top
  task automatic test_sequence();
    send(good_add(64'd77));
    send(good_add(64'd78));
    send(good_add(64'd78));
    send(good_add(64'd10));
    send(good_add(64'd79));
    send(good_add(64'd85));
    send(good_add(64'd84));
    send(build(9, 0, 0, 0, 3, 0, 64'd90, 1, 1, 1, 1, 0, 0, 0));
    send(good_add(64'd91));
    send(build(2, 0, 0, 0, 250, 0, 64'd95, 1, 1, 1, 1, 0, 0, 0));
    send(good_add(64'd95));
    send(good_add(64'hFFFF_FFFF_FFFF_FFFE));
    send(good_add(64'hFFFF_FFFF_FFFF_FFFF));
    send(good_add(64'd0));
    send(good_add(64'hFFFF_FFFF_FFFF_FFFF));
  endtask

  // Random mix with framing faults
  task automatic test_random(input int count);
    seq_t s;
    logic [MSG_W-1:0] m;
    int kind;
    int len;
    s = 64'($urandom());
    for (int n = 0; n < count; n++) begin
      kind = $urandom_range(99);
      if (kind < 8) begin
        m   = good_add(s);
        len = $urandom_range(1, 3);
        for (int k = 0; k < len; k++) send_beat(m[MSG_BEAT_W*k+:MSG_BEAT_W], '1, k == len - 1);
      end else if (kind < 12) begin
        m = good_add(s);
        for (int k = 0; k < 4; k++) send_beat(m[MSG_BEAT_W*k+:MSG_BEAT_W], '1, 1'b0);
        len = $urandom_range(0, 5);
        for (int k = 0; k < len; k++) send_beat('1, 16'($urandom()), 1'b0);
        send_beat('1, '1, 1'b1);
      end else if (kind < 15) begin
        m   = good_add(s);
        len = $urandom_range(0, 3);
        for (int k = 0; k < 4; k++) begin
          send_beat(m[MSG_BEAT_W*k+:MSG_BEAT_W], (k == len) ? 16'($urandom() | 1) & 16'hfff7 : '1,
                    k == 3);
        end
      end else begin
        if (kind < 20) s = s - seq_t'($urandom_range(0, 3));
        else if (kind < 25) s = s + seq_t'($urandom_range(2, 9));
        send(build(
             ($urandom_range(
                 99
             ) < 90) ? $urandom_range(
                 1, 4
             ) : $urandom_range(
                 0, 255
             ),
             ($urandom_range(
                 99
             ) < 85) ? $urandom_range(
                 0, 4
             ) : $urandom_range(
                 0, 255
             ),
             ($urandom_range(
                 99
             ) < 90) ? $urandom_range(
                 0, 1
             ) : $urandom_range(
                 0, 255
             ),
             ($urandom_range(
                 99
             ) < 90) ? $urandom_range(
                 0, 5
             ) : $urandom_range(
                 0, 255
             ),
             ($urandom_range(
                 99
             ) < 90) ? $urandom_range(
                 0, TB_INSTR_COUNT - 1
             ) : $urandom_range(
                 0, 255
             ),
             ($urandom_range(
                 99
             ) < 90) ? $urandom_range(
                 0, 3
             ) : $urandom_range(
                 0, 255
             ),
             s,
             {
               $urandom(), $urandom()
             },
             $urandom(),
             ($urandom_range(
                 99
             ) < 90) ? $urandom_range(
                 1, 1000
             ) : 0,
             ($urandom_range(
                 99
             ) < 90) ? $urandom_range(
                 0, TB_PART_COUNT - 1
             ) : $urandom_range(
                 0, 65535
             ),
             $urandom(),
             $urandom(),
             $urandom()
             ));
        s++;
      end
    end
  endtask

  // Port stays closed until the clear and reopens after reset in traffic
  task automatic test_clear();
    int accepted;
    @(negedge clk);
    rst_n = 1'b0;
    clear_done = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    send(good_add(64'd1));
    accepted = 0;
    repeat (50) begin
      @(posedge clk);
      if (tvalid && tready) accepted++;
    end
    if (accepted != 0) begin
      $display("ERROR beats taken before the clear");
      errors++;
    end
    clear_done = 1'b1;
    send(good_add(64'd2));
    send(good_add(64'd3));
    repeat (6) @(posedge clk);
    // reset in mid-traffic, then a message in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    beat_queue.delete();
    model_reset();
    rst_n = 1'b1;
    send(good_add(64'd500));
    send(good_add(64'd502));
  endtask

  string test_name;
  string scenario;

  initial begin
    rst_n = 1'b0;
    clear_done = 1'b0;
    errors = 0;
    cycle = 0;
    last_beat_cycle = 0;
    ready_percent = 100;
    valid_percent = 100;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "ingress_random";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    do_reset();
    clear_done = 1'b1;
    case (scenario)
      "ingress_fields": begin
        test_fields();
        wait_drain();
        ready_percent = 40;
        valid_percent = 60;
        model_reset();
        do_reset();
        clear_done = 1'b1;
        test_fields();
      end
      "ingress_framing": begin
        test_framing();
        wait_drain();
        ready_percent = 30;
        valid_percent = 70;
        test_framing();
      end
      "ingress_sequence": test_sequence();
      "ingress_latency": begin
        send(good_add(64'd1));
        wait_drain();
        if (latency != 3) begin
          $display("ERROR latency %0d cycles, budget 3", latency);
          errors++;
        end
        // one message every four beats never stalls with the sink always ready
        for (int n = 0; n < 200; n++) send(good_add(seq_t'(n + 2)));
        begin
          int stalls;
          stalls = 0;
          while (beat_queue.size() != 0) begin
            @(posedge clk);
            if (tvalid && !tready) stalls++;
          end
          if (stalls != 0) begin
            $display("ERROR %0d stalled beats at full rate", stalls);
            errors++;
          end
        end
      end
      "ingress_clear": test_clear();
      "ingress_random": begin
        ready_percent = 50;
        valid_percent = 80;
        test_random(3000);
        wait_drain();
        ready_percent = 10;
        valid_percent = 100;
        test_random(1000);
        wait_drain();
        ready_percent = 100;
        valid_percent = 100;
        test_random(1000);
      end
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase
    wait_drain();
    check_counts();
    if (held_checks == 0) begin
      $display("ERROR held count never compared");
      errors++;
    end
    $display("%0d messages, %0d framing errors, %0d cycles", seen_msgs, seen_framing, cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
