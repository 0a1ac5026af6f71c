// Level answer and ECC event queues against the FIFO-based reference
`timescale 1ns / 1ps

module tb_level_queues;
  import ldw_pkg::*;
  import ldw_level_pkg::*;

  // Depths as ldw_level and ldw_level_events build them
  localparam int SOURCES = 7;
  localparam int EVENT_DEPTHS[SOURCES] = '{10, 10, 6, 7, 8, 10, 8};
  localparam int EVENT_MAX_DEPTH = 10;
  localparam int UPD_DEPTH = 7;
  localparam int WALK_DEPTH = 4;
  localparam int PRG_DEPTH = 3;
  localparam int PORT_DEPTHS[PORT_COUNT] = '{UPD_DEPTH, WALK_DEPTH, PRG_DEPTH};
  localparam int EVENT_COUNT_W = $clog2(EVENT_MAX_DEPTH + 1);
  localparam int RSP_COUNT_W = $clog2(UPD_DEPTH + 1);

  localparam int STAGE_W = $bits(stage_op_t);
  localparam int TRACK_W = $bits(track_t);
  localparam int RECORD_W = $bits(level_rec_t);
  localparam int EVENTS_W = $bits(ecc_event_t) * SOURCES;

  typedef logic [1023:0] wide_t;

  logic clk;
  logic rst_n;
  longint cycle;
  string test_name;
  string test;
  int errors;
  longint checks;

  // Event queues
  logic [SOURCES-1:0] source_valid;
  ecc_event_t [SOURCES-1:0] source_event;
  logic dut_hold;
  logic ref_hold;
  logic dut_out_valid;
  logic ref_out_valid;
  ecc_event_t dut_out_event;
  ecc_event_t ref_out_event;
  logic [7:0] dut_dropped;
  logic [7:0] ref_dropped;

  ldw_level_ecc #(
      .SOURCE_COUNT(SOURCES),
      .MAX_DEPTH   (EVENT_MAX_DEPTH),
      .QUEUE_DEPTHS(EVENT_DEPTHS)
  ) u_dut_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (source_valid),
      .source_event (source_event),
      .hold         (dut_hold),
      .out_valid    (dut_out_valid),
      .out_event    (dut_out_event),
      .dropped_count(dut_dropped)
  );

  ref_level_ecc #(
      .SOURCE_COUNT(SOURCES),
      .MAX_DEPTH   (EVENT_MAX_DEPTH),
      .QUEUE_DEPTHS(EVENT_DEPTHS)
  ) u_ref_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (source_valid),
      .source_event (source_event),
      .hold         (ref_hold),
      .out_valid    (ref_out_valid),
      .out_event    (ref_out_event),
      .dropped_count(ref_dropped)
  );

  // Answer queues
  stage_op_t short_stage;
  track_t short_track;
  level_rec_t pool_record;
  logic pool_held;
  stage_op_t long_stage;
  track_t long_track;
  logic [PORT_COUNT-1:0] rsp_ready;
  logic [PORT_COUNT-1:0] dut_rsp_valid;
  logic [PORT_COUNT-1:0] ref_rsp_valid;
  level_rsp_t [PORT_COUNT-1:0] dut_rsp_data;
  level_rsp_t [PORT_COUNT-1:0] ref_rsp_data;
  logic [PORT_COUNT-1:0] dut_rsp_push;
  logic [PORT_COUNT-1:0] ref_rsp_push;
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] dut_rsp_room;
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] ref_rsp_room;
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] dut_rsp_free;
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] ref_rsp_free;

  ldw_level_respond #(
      .UPD_DEPTH (UPD_DEPTH),
      .WALK_DEPTH(WALK_DEPTH),
      .PRG_DEPTH (PRG_DEPTH)
  ) u_dut_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .short_stage(short_stage),
      .short_track(short_track),
      .pool_record(pool_record),
      .pool_held  (pool_held),
      .long_stage (long_stage),
      .long_track (long_track),
      .rsp_valid  (dut_rsp_valid),
      .rsp_data   (dut_rsp_data),
      .rsp_ready  (rsp_ready),
      .rsp_push   (dut_rsp_push),
      .rsp_room   (dut_rsp_room),
      .rsp_free   (dut_rsp_free)
  );

  ref_level_respond #(
      .UPD_DEPTH (UPD_DEPTH),
      .WALK_DEPTH(WALK_DEPTH),
      .PRG_DEPTH (PRG_DEPTH)
  ) u_ref_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .short_stage(short_stage),
      .short_track(short_track),
      .pool_record(pool_record),
      .pool_held  (pool_held),
      .long_stage (long_stage),
      .long_track (long_track),
      .rsp_valid  (ref_rsp_valid),
      .rsp_data   (ref_rsp_data),
      .rsp_ready  (rsp_ready),
      .rsp_push   (ref_rsp_push),
      .rsp_room   (ref_rsp_room),
      .rsp_free   (ref_rsp_free)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Slot contents are not reset, so a head that is not valid is only compared
  // once every slot has been written in both queues. The event register takes
  // its head a cycle later.
  logic [PORT_COUNT-1:0] ref_rsp_taken;

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_taken
    assign ref_rsp_taken[p] = u_ref_rsp.g_port[p].ready;
  end

  int event_writes[SOURCES];
  int answer_writes[PORT_COUNT];
  logic event_slots_written;
  logic event_slots_taken;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int s = 0; s < SOURCES; s++) begin
      if (source_valid[s] && u_ref_ecc.queue_ready[s]) event_writes[s]++;
    end
    for (int p = 0; p < PORT_COUNT; p++) begin
      if (ref_rsp_push[p] && ref_rsp_taken[p]) answer_writes[p]++;
    end
    event_slots_taken   <= event_writes[0] >= EVENT_DEPTHS[0];
    event_slots_written <= event_slots_taken;
  end

  // Occupancy seen, to show that every count from empty to full was reached
  bit [SOURCES-1:0][EVENT_MAX_DEPTH:0] event_counts_seen;
  bit [PORT_COUNT-1:0][UPD_DEPTH:0] answer_counts_seen;
  int event_drops;
  int answer_refusals;
  int push_with_pop;

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle, what);
  endfunction

  function automatic void compare_events();
    checks++;
    if (dut_hold !== ref_hold) error($sformatf("hold %b, reference %b", dut_hold, ref_hold));
    if (dut_out_valid !== ref_out_valid) begin
      error($sformatf("event valid %b, reference %b", dut_out_valid, ref_out_valid));
    end
    if ((ref_out_valid || event_slots_written) && dut_out_event !== ref_out_event) begin
      error($sformatf(
            "event %h, reference %h (valid %b)", dut_out_event, ref_out_event, ref_out_valid));
    end
    if (dut_dropped !== ref_dropped) begin
      error($sformatf("dropped %0d, reference %0d", dut_dropped, ref_dropped));
    end
    for (int s = 0; s < SOURCES; s++) begin
      int count;
      count = int'(u_ref_ecc.queue_count[s]);
      if (rst_n) event_counts_seen[s][count] = 1'b1;
      if (u_dut_ecc.queue_count[s] !== u_ref_ecc.queue_count[s]) begin
        error($sformatf("source %0d count %0d, reference %0d", s, u_dut_ecc.queue_count[s], count));
      end
      if (u_dut_ecc.queue_ready[s] !== u_ref_ecc.queue_ready[s] ||
          u_dut_ecc.queue_valid[s] !== u_ref_ecc.queue_valid[s]) begin
        error($sformatf(
              "source %0d ready/valid %b%b, reference %b%b",
              s,
              u_dut_ecc.queue_ready[s],
              u_dut_ecc.queue_valid[s],
              u_ref_ecc.queue_ready[s],
              u_ref_ecc.queue_valid[s]
              ));
      end
      if (u_ref_ecc.queue_valid[s] && u_dut_ecc.queue_event[s] !== u_ref_ecc.queue_event[s]) begin
        error($sformatf(
              "source %0d head %h, reference %h",
              s,
              u_dut_ecc.queue_event[s],
              u_ref_ecc.queue_event[s]
              ));
      end
      if (rst_n && source_valid[s] && !u_ref_ecc.queue_ready[s]) event_drops++;
      if (rst_n && source_valid[s] && u_ref_ecc.queue_ready[s] && u_ref_ecc.queue_pop[s]) begin
        push_with_pop++;
      end
    end
  endfunction

  function automatic void compare_answers();
    for (int p = 0; p < PORT_COUNT; p++) begin
      int count;
      count = PORT_DEPTHS[p] - int'(ref_rsp_room[p]);
      if (rst_n) answer_counts_seen[p][count] = 1'b1;
      if (dut_rsp_valid[p] !== ref_rsp_valid[p]) begin
        error($sformatf("port %0d valid %b, reference %b", p, dut_rsp_valid[p], ref_rsp_valid[p]));
      end
      if ((ref_rsp_valid[p] || answer_writes[p] >= PORT_DEPTHS[p]) &&
          dut_rsp_data[p] !== ref_rsp_data[p]) begin
        error($sformatf(
              "port %0d answer %p, reference %p (valid %b)",
              p,
              dut_rsp_data[p],
              ref_rsp_data[p],
              ref_rsp_valid[p]
              ));
      end
      if (dut_rsp_push[p] !== ref_rsp_push[p]) begin
        error($sformatf("port %0d push %b, reference %b", p, dut_rsp_push[p], ref_rsp_push[p]));
      end
      if (dut_rsp_room[p] !== ref_rsp_room[p] || dut_rsp_free[p] !== ref_rsp_free[p]) begin
        error($sformatf(
              "port %0d room/free %0d/%0d, reference %0d/%0d",
              p,
              dut_rsp_room[p],
              dut_rsp_free[p],
              ref_rsp_room[p],
              ref_rsp_free[p]
              ));
      end
      if (rst_n && ref_rsp_push[p] && !ref_rsp_taken[p]) answer_refusals++;
      if (rst_n && ref_rsp_push[p] && ref_rsp_valid[p] && rsp_ready[p]) push_with_pop++;
    end
  endfunction

  // Stimulus
  function automatic wide_t random_wide();
    wide_t bits;
    for (int i = 0; i < 32; i++) bits[i*32+:32] = $urandom;
    return bits;
  endfunction

  function automatic level_op_e random_op(bit long_op);
    level_op_e op;
    do op = level_op_e'($urandom_range(15)); while (is_long(op) != long_op);
    return op;
  endfunction

  // Events on the sources whose bit is set, each with the chance given
  task automatic drive_events(logic [SOURCES-1:0] sources, int percent);
    source_event = EVENTS_W'(random_wide());
    for (int s = 0; s < SOURCES; s++) begin
      source_valid[s] = sources[s] && $urandom_range(99) < percent;
    end
  endtask

  // One short and one long answer at most. With credits kept, a port is only
  // pushed while it reports a free entry, as the issue stage does.
  task automatic drive_answers(int short_percent, int long_percent, int ready_percent,
                               bit keep_credits);
    int short_port;
    int long_port;
    rsp_ready = '0;
    for (int p = 0; p < PORT_COUNT; p++) rsp_ready[p] = $urandom_range(99) < ready_percent;
    short_stage = STAGE_W'(random_wide());
    long_stage = STAGE_W'(random_wide());
    short_track = TRACK_W'(random_wide());
    long_track = TRACK_W'(random_wide());
    pool_record = RECORD_W'(random_wide());
    pool_held = 1'($urandom);
    short_stage.op.op = random_op(1'b0);
    long_stage.op.op = random_op(1'b1);
    short_port = $urandom_range(PORT_COUNT - 1);
    long_port = $urandom_range(PORT_COUNT - 1);
    // Port 3 does not exist and takes nothing
    if ($urandom_range(49) == 0) short_port = 3;
    short_stage.op.port = PORT_W'(short_port);
    long_stage.op.port = PORT_W'(long_port);
    short_stage.valid = $urandom_range(99) < short_percent;
    long_stage.valid = $urandom_range(99) < long_percent;
    #1;
    if (keep_credits) begin
      if (long_stage.valid && ref_rsp_free[long_port] == '0) long_stage.valid = 1'b0;
      if (short_stage.valid && short_port < PORT_COUNT) begin
        if (ref_rsp_free[short_port] == '0 || (long_stage.valid && long_port == short_port)) begin
          short_stage.valid = 1'b0;
        end
      end
    end
  endtask

  task automatic idle_inputs();
    source_valid = '0;
    short_stage.valid = 1'b0;
    long_stage.valid = 1'b0;
  endtask

  // One cycle: inputs after the falling edge, compare once they settle
  task automatic step_compare();
    #2;
    compare_events();
    compare_answers();
    @(negedge clk);
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      idle_inputs();
      drive_events('1, 50);
      drive_answers(50, 50, 50, 1'b0);
      step_compare();
    end
    rst_n = 1'b1;
  endtask

  // Tests
  task automatic test_ecc_random(int cycles);
    int percents[5] = '{3, 15, 30, 60, 95};
    for (int n = 0; n < cycles; n++) begin
      idle_inputs();
      drive_events('1, percents[(n/500)%5]);
      step_compare();
    end
  endtask

  // Each source alone with bursts of every length up to two past its depth,
  // then all sources together. A drain between bursts moves the pointers on,
  // so the bursts start at every slot.
  task automatic test_ecc_burst();
    for (int s = 0; s < SOURCES; s++) begin
      for (int round = 0; round < 3; round++) begin
        for (int length = 1; length <= EVENT_DEPTHS[s] + 2; length++) begin
          for (int n = 0; n < length; n++) begin
            idle_inputs();
            drive_events(SOURCES'(1) << s, 100);
            step_compare();
          end
          repeat (round) begin
            idle_inputs();
            step_compare();
          end
        end
      end
      repeat (16) begin
        idle_inputs();
        step_compare();
      end
    end
    for (int length = 1; length <= 24; length++) begin
      for (int n = 0; n < length; n++) begin
        idle_inputs();
        drive_events('1, 100);
        step_compare();
      end
      repeat ((length % 3) * 20) begin
        idle_inputs();
        drive_events('1, 30);
        step_compare();
      end
      repeat (80) begin
        idle_inputs();
        step_compare();
      end
    end
  endtask

  task automatic test_ecc_reset(int cycles);
    int until_reset;
    until_reset = $urandom_range(200, 5);
    for (int n = 0; n < cycles; n++) begin
      if (until_reset-- == 0) begin
        reset_dut($urandom_range(3, 1));
        until_reset = $urandom_range(200, 5);
      end
      idle_inputs();
      drive_events('1, (n % 1000 < 500) ? 90 : 20);
      step_compare();
    end
  endtask

  task automatic test_rsp_random(int cycles);
    int readies[4] = '{100, 70, 30, 5};
    for (int n = 0; n < cycles; n++) begin
      idle_inputs();
      drive_answers(60, 40, readies[(n/1000)%4], 1'b1);
      step_compare();
    end
  endtask

  // Each port filled to full with nothing taken, pushed twice more, then
  // drained while pushing, starting at every slot
  task automatic test_rsp_full();
    for (int p = 0; p < PORT_COUNT; p++) begin
      for (int start = 0; start < PORT_DEPTHS[p]; start++) begin
        for (int n = 0; n < PORT_DEPTHS[p] + 2; n++) begin
          idle_inputs();
          drive_answers(0, 0, 0, 1'b0);
          rsp_ready = '0;
          short_stage.op.port = PORT_W'(p);
          short_stage.valid = 1'b1;
          step_compare();
        end
        for (int n = 0; n < 2 * PORT_DEPTHS[p]; n++) begin
          idle_inputs();
          drive_answers(0, 0, 100, 1'b0);
          long_stage.op.port = PORT_W'(p);
          long_stage.valid   = n % 2 == 0;
          step_compare();
        end
        repeat (PORT_DEPTHS[p] + 2) begin
          idle_inputs();
          drive_answers(0, 0, 100, 1'b0);
          step_compare();
        end
        // Move the pointers on by one
        for (int n = 0; n <= start; n++) begin
          idle_inputs();
          drive_answers(0, 0, 0, 1'b0);
          short_stage.op.port = PORT_W'(p);
          short_stage.valid   = 1'b1;
          step_compare();
        end
        repeat (PORT_DEPTHS[p] + 2) begin
          idle_inputs();
          drive_answers(0, 0, 100, 1'b0);
          step_compare();
        end
      end
    end
    // Pushes on every cycle, credits ignored, random takes
    for (int n = 0; n < 4000; n++) begin
      idle_inputs();
      drive_answers(90, 90, 50, 1'b0);
      step_compare();
    end
  endtask

  task automatic test_rsp_reset(int cycles);
    int until_reset;
    until_reset = $urandom_range(200, 5);
    for (int n = 0; n < cycles; n++) begin
      if (until_reset-- == 0) begin
        reset_dut($urandom_range(3, 1));
        until_reset = $urandom_range(200, 5);
      end
      idle_inputs();
      drive_answers(70, 50, (n % 1000 < 500) ? 20 : 80, n % 2000 < 1000);
      step_compare();
    end
  endtask

  // Every count from empty to full seen on the queues the test fills
  function automatic void expect_counts(bit events, bit answers);
    if (events) begin
      for (int s = 0; s < SOURCES; s++) begin
        for (int c = 0; c <= EVENT_DEPTHS[s]; c++) begin
          if (!event_counts_seen[s][c]) error($sformatf("source %0d never held %0d", s, c));
        end
      end
    end
    if (answers) begin
      for (int p = 0; p < PORT_COUNT; p++) begin
        for (int c = 0; c <= PORT_DEPTHS[p]; c++) begin
          if (!answer_counts_seen[p][c]) error($sformatf("port %0d never held %0d", p, c));
        end
      end
    end
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "ecc_random";
    if (!$value$plusargs("test_name=%s", test_name)) test_name = test;
    cycle  = 0;
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    @(negedge clk);
    reset_dut(4);
    case (test)
      "ecc_random": begin
        test_ecc_random(20000);
        expect_counts(1'b1, 1'b0);
      end
      "ecc_burst": begin
        test_ecc_burst();
        expect_counts(1'b1, 1'b0);
      end
      "ecc_reset": test_ecc_reset(20000);
      "rsp_random": begin
        test_rsp_random(20000);
        expect_counts(1'b0, 1'b1);
      end
      "rsp_full": begin
        test_rsp_full();
        expect_counts(1'b0, 1'b1);
      end
      "rsp_reset": test_rsp_reset(20000);
      default: $fatal(1, "FAIL unknown test %s", test);
    endcase
    $display("%s: %0d cycles compared, %0d events dropped, %0d answers refused, %0d push with pop",
             test_name, checks, event_drops, answer_refusals, push_with_pop);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
