// Configuration unit testbench with an AXI4-Lite BFM
module tb_ldw_cfg #(
    parameter int INSTRUMENTS  = 16,
    parameter int PARTICIPANTS = 32
);
  import ldw_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic                          clk;
  logic                          rst_n;
  logic      [  AXIL_ADDR_W-1:0] awaddr;
  logic                          awvalid;
  logic                          awready;
  logic      [  AXIL_DATA_W-1:0] wdata;
  logic      [AXIL_DATA_W/8-1:0] wstrb;
  logic                          wvalid;
  logic                          wready;
  logic      [              1:0] bresp;
  logic                          bvalid;
  logic                          bready;
  logic      [  AXIL_ADDR_W-1:0] araddr;
  logic                          arvalid;
  logic                          arready;
  logic      [  AXIL_DATA_W-1:0] rdata;
  logic      [              1:0] rresp;
  logic                          rvalid;
  logic                          rready;
  logic                          irq_error;
  logic                          clear_done;
  logic                          oid_lost;
  logic                          background_loss;
  logic                          oid_entry_lost;
  logic                          purge_lost_valid;
  logic      [CHAIN_COUNT_W-1:0] purge_lost_buckets;
  logic      [LEVEL_COUNT_W-1:0] purge_lost_orders;
  logic                          level_loss_valid;
  loss_t                         level_loss;
  logic                          bucket_loss_valid;
  loss_t                         bucket_loss;
  logic      [  INSTRUMENTS-1:0] fault_halt_mask;
  logic                          recovery_open;
  gen_t                          generation;
  logic                          framing_error;
  logic                          sequence_gap;
  seq_t                          gap_sequence;
  logic      [              3:0] msg_count;
  seq_t                          last_sequence;
  logic                          rpt_snoop_valid;
  rec_beat_t                     rpt_snoop_beat;
  logic      [              2:0] held_count;
  logic                          held_left;

  ldw_table_if table_bus ();
  ldw_reanchor_if reanchor_bus ();
  ldw_msg_if ingress_bus ();
  ldw_ecc_if oid_ecc ();
  ldw_ecc_if level_ecc ();
  ldw_ecc_if bucket_ecc ();
  ldw_ecc_if dispatch_ecc ();

  ldw_cfg #(
      .INSTR_COUNT(INSTRUMENTS),
      .PART_COUNT (PARTICIPANTS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (awaddr),
      .s_axil_awprot    (3'b000),
      .s_axil_awvalid   (awvalid),
      .s_axil_awready   (awready),
      .s_axil_wdata     (wdata),
      .s_axil_wstrb     (wstrb),
      .s_axil_wvalid    (wvalid),
      .s_axil_wready    (wready),
      .s_axil_bresp     (bresp),
      .s_axil_bvalid    (bvalid),
      .s_axil_bready    (bready),
      .s_axil_araddr    (araddr),
      .s_axil_arprot    (3'b000),
      .s_axil_arvalid   (arvalid),
      .s_axil_arready   (arready),
      .s_axil_rdata     (rdata),
      .s_axil_rresp     (rresp),
      .s_axil_rvalid    (rvalid),
      .s_axil_rready    (rready),
      .irq_error        (irq_error),
      .tables           (table_bus.owner),
      .reanchor         (reanchor_bus.cfg),
      .oid_ecc          (oid_ecc.sink),
      .level_ecc        (level_ecc.sink),
      .bucket_ecc       (bucket_ecc.sink),
      .dispatch_ecc     (dispatch_ecc.sink),
      .clear_done       (clear_done),
      .oid_lost         (oid_lost),
      .background_loss  (background_loss),
      .oid_entry_lost   (oid_entry_lost),
      .lost_valid       (purge_lost_valid),
      .lost_buckets     (purge_lost_buckets),
      .lost_orders      (purge_lost_orders),
      .level_loss_valid (level_loss_valid),
      .level_loss       (level_loss),
      .bucket_loss_valid(bucket_loss_valid),
      .bucket_loss      (bucket_loss),
      .fault_halt_mask  (fault_halt_mask),
      .recovery_open    (recovery_open),
      .generation       (generation),
      .framing_error    (framing_error),
      .sequence_gap     (sequence_gap),
      .gap_sequence     (gap_sequence),
      .msg_count        (msg_count),
      .last_sequence    (last_sequence),
      .held_count       (held_count),
      .held_left        (held_left),
      .msg_watch        (ingress_bus.monitor),
      .rpt_snoop_valid  (rpt_snoop_valid),
      .rpt_snoop_beat   (rpt_snoop_beat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int   errors;
  int   cycle;
  int   aw_delay;
  int   w_delay;
  int   b_delay;
  int   ar_delay;
  int   r_delay;
  logic random_timing;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog");
      $display("FAIL watchdog");
      $finish;
    end
  end

  task automatic pick_timing();
    if (random_timing) begin
      aw_delay = $urandom_range(0, 3);
      w_delay  = $urandom_range(0, 3);
      b_delay  = $urandom_range(0, 3);
      ar_delay = $urandom_range(0, 2);
      r_delay  = $urandom_range(0, 3);
    end
  endtask

  // BFM, driven on the falling edge and sampled on the rising edge
  task automatic axi_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] resp);
    pick_timing();
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = address;
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 16'($urandom());
      end
      begin
        repeat (w_delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strobe;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom();
      end
      begin
        do @(posedge clk); while (!bvalid);
        repeat (b_delay) @(posedge clk);
        @(negedge clk);
        bready = 1'b1;
        @(posedge clk);
        if (!bvalid) begin
          $display("ERROR bvalid dropped before bready");
          errors++;
        end
        resp = bresp;
        @(negedge clk);
        bready = 1'b0;
      end
    join
  endtask

  task automatic axi_read(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data,
                          output logic [1:0] resp);
    pick_timing();
    repeat (ar_delay) @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 16'($urandom());
    while (!rvalid) @(negedge clk);
    repeat (r_delay) @(negedge clk);
    rready = 1'b1;
    @(posedge clk);
    if (!rvalid) begin
      $display("ERROR rvalid dropped before rready");
      errors++;
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, input logic [1:0] want);
    logic [1:0] resp;
    axi_write(address, data, strobe, resp);
    if (resp !== want) begin
      $display("ERROR write %h: resp %0d expected %0d", address, resp, want);
      errors++;
    end
  endtask

  task automatic expect_read(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] want,
                             input logic [1:0] want_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(address, data, resp);
    if (resp !== want_resp || data !== want) begin
      $display("ERROR read %h: %h resp %0d, expected %h resp %0d", address, data, resp, want,
               want_resp);
      errors++;
    end
  endtask

  task automatic read_value(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(address, data, resp);
  endtask

  // Dispatch side: applies a pending commit after a few cycles
  int commit_delay;
  int commits_applied;

  always @(negedge clk) begin
    table_bus.commit_apply = 1'b0;
    if (rst_n && table_bus.commit_pending) begin
      if (commit_delay == 0) begin
        table_bus.commit_apply = 1'b1;
        commits_applied++;
        commit_delay = $urandom_range(0, 5);
      end else begin
        commit_delay--;
      end
    end
  end

  // Update side for the re-anchor command
  logic             reanchor_always_ready;
  logic             reanchor_taken;
  reanchor_cmd_t    reanchor_seen;
  instr_t           reanchor_seen_instrument;
  reanchor_result_e reanchor_answer;
  int               reanchor_answer_delay;

  // The command is taken at a rising edge with both valid and ready high.
  // Like dispatch, the model keeps cmd_ready low from the next cycle until
  // the command has issued. The command takes its snapshot in one of those
  // cycles, between reanchor_snap_min and reanchor_snap_max after the take,
  // and the snapshot sees the epoch from before any commit applied in the
  // same cycle. sequenced is high for the cycle after the snapshot.
  logic             reanchor_fire;
  int               reanchor_hold_min;
  int               reanchor_hold_max;
  int               reanchor_snap_min;
  int               reanchor_snap_max;
  int               sequenced_cycle;
  int               apply_cycle;
  int               reanchor_hold;
  int               reanchor_snap_left;
  int               take_cycle;
  int               snap_cycle;
  epoch_t           snap_epoch;
  int               applies_in_hold;

  always @(posedge clk) begin
    reanchor_fire <= rst_n && reanchor_bus.cmd_valid && reanchor_bus.cmd_ready;
    if (rst_n && reanchor_bus.cmd_valid && reanchor_bus.cmd_ready) take_cycle = cycle;
    if (rst_n && reanchor_snap_left == 0) begin
      snap_cycle = cycle;
      snap_epoch = table_bus.epoch;
    end
    if (rst_n && reanchor_bus.sequenced) sequenced_cycle = cycle;
    if (rst_n && table_bus.commit_apply) apply_cycle = cycle;
    if (rst_n && table_bus.commit_apply && take_cycle >= 0 && cycle >= take_cycle
        && (snap_cycle < take_cycle || cycle < snap_cycle)) begin
      applies_in_hold++;
    end
  end

  always @(negedge clk) begin
    reanchor_bus.result_valid = 1'b0;
    reanchor_bus.sequenced = rst_n && reanchor_snap_left == 0;
    if (reanchor_snap_left >= 0) reanchor_snap_left--;
    if (!rst_n) begin
      reanchor_taken = 1'b0;
      reanchor_hold = 0;
      reanchor_snap_left = -1;
      reanchor_bus.cmd_ready = 1'b0;
    end else begin
      if (reanchor_taken && reanchor_hold == 0) begin
        if (reanchor_answer_delay == 0) begin
          reanchor_bus.result_valid = 1'b1;
          reanchor_bus.result = reanchor_answer;
          reanchor_taken = 1'b0;
        end else begin
          reanchor_answer_delay--;
        end
      end
      if (reanchor_hold > 0) reanchor_hold--;
      if (reanchor_fire) begin
        reanchor_seen = reanchor_bus.cmd;
        reanchor_seen_instrument = reanchor_bus.cmd_instrument;
        reanchor_taken = 1'b1;
        reanchor_answer_delay = 4;
        reanchor_hold = $urandom_range(reanchor_hold_min, reanchor_hold_max);
        reanchor_snap_left = $urandom_range(
            reanchor_snap_min < reanchor_hold ? reanchor_snap_min : reanchor_hold - 1,
            reanchor_snap_max < reanchor_hold ? reanchor_snap_max : reanchor_hold - 1
        );
      end
      reanchor_bus.cmd_ready = reanchor_hold == 0 &&
          (reanchor_always_ready || $urandom_range(0, 1));
    end
  end

  // One-cycle event pulses
  task automatic pulse_ecc(input int port, input logic uncorrectable, input int ram_id,
                           input int address, input logic instrument_valid, input int instrument);
    ecc_event_t e;
    e.uncorrectable = uncorrectable;
    e.ram_id = 8'(ram_id);
    e.address = 16'(address);
    e.instrument_valid = instrument_valid;
    e.instrument = 8'(instrument);
    case (port)
      0: begin
        oid_ecc.valid = 1'b1;
        oid_ecc.ecc   = e;
      end
      1: begin
        level_ecc.valid = 1'b1;
        level_ecc.ecc   = e;
      end
      3: begin
        dispatch_ecc.valid = 1'b1;
        dispatch_ecc.ecc   = e;
      end
      default: begin
        bucket_ecc.valid = 1'b1;
        bucket_ecc.ecc   = e;
      end
    endcase
  endtask

  task automatic end_pulses();
    @(negedge clk);
    oid_ecc.valid = 1'b0;
    level_ecc.valid = 1'b0;
    bucket_ecc.valid = 1'b0;
    dispatch_ecc.valid = 1'b0;
    framing_error = 1'b0;
    sequence_gap = 1'b0;
    msg_count = '0;
    rpt_snoop_valid = 1'b0;
  endtask

  function automatic record_t make_record(input rec_type_e rec_type, input int code);
    record_t r;
    r = record_t'({8{$urandom()}});
    r.rec_type = rec_type;
    r.code = 8'(code);
    return r;
  endfunction

  task automatic snoop(input record_t first, input record_t second, input int count);
    rpt_snoop_valid = 1'b1;
    rpt_snoop_beat.count = 2'(count);
    rpt_snoop_beat.records[0] = first;
    rpt_snoop_beat.records[1] = second;
    end_pulses();
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset values, access types and unmapped addresses
  task automatic test_reset_values();
    expect_read(16'h0000, 32'h4C44_5701);
    expect_read(16'h0004, 0);
    expect_read(16'h0008, 32'h1);
    expect_read(16'h000C, 0);
    expect_read(16'h0010, 0);
    expect_read(16'h0014, 0);
    expect_read(16'h0018, generation);
    expect_read(16'h001C, last_sequence[31:0]);
    expect_read(16'h0020, last_sequence[63:32]);
    expect_read(16'h0030, 0);
    expect_read(16'h0034, 0);
    expect_read(16'h0038, 0);
    expect_read(16'h0040, 0);
    expect_read(16'h0044, 0);
    expect_read(16'h0048, 0);
    expect_read(16'h004C, 0);
    expect_read(16'h0050, 0);
    expect_read(16'h0054, 0);
    expect_read(16'h0058, 0);
    expect_read(16'h005C, 0);
    for (int k = 0; k < 8; k++) expect_read(16'(16'h0100 + 4 * k), 0);
    for (int a = 16'h0200; a <= 16'h0220; a += 4) expect_read(16'(a), 0);
    for (int a = 16'h0280; a < 16'h0400; a += 4) begin
      if (a < 16'h0320 || a >= 16'h0380) expect_read(16'(a), 0);
    end
    for (int i = 0; i < INSTRUMENTS; i++) begin
      expect_read(16'(16'h1000 + 4 * i), 0);
      expect_read(16'(16'h1400 + 4 * i), 0);
    end
    for (int p = 0; p < PARTICIPANTS; p++) begin
      expect_read(16'(16'h2000 + 4 * p), 32'h3);
      expect_read(16'(16'h3000 + 4 * p), 32'h3);
    end
    // unmapped
    foreach (unmapped[u]) begin
      expect_read(unmapped[u], 0, SLVERR);
      expect_write(unmapped[u], 32'hFFFF_FFFF, 4'hF, SLVERR);
    end
    // read-only registers refuse writes and keep their value
    foreach (read_only[u]) expect_write(read_only[u], 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_read(16'h0000, 32'h4C44_5701);
    expect_read(16'h0008, 32'h1);
    expect_read(16'h000C, 0);
    expect_read(16'h0204, 0);
    expect_read(16'h1400, 0);
    expect_read(16'h3000, 32'h3);
  endtask

  logic [AXIL_ADDR_W-1:0] unmapped [$];
  logic [AXIL_ADDR_W-1:0] read_only[$];

  function automatic void build_lists();
    unmapped = '{
        16'h0024,
        16'h0028,
        16'h002C,
        16'h003C,
        16'h0060,
        16'h00FC,
        16'h0120,
        16'h01FC,
        16'h0224,
        16'h027C,
        16'h0320,
        16'h037C,
        16'h0400,
        16'h0FFC,
        16'(16'h1000 + 4 * INSTRUMENTS),
        16'(16'h1400 + 4 * INSTRUMENTS),
        16'(16'h2000 + 4 * PARTICIPANTS),
        16'(16'h3000 + 4 * PARTICIPANTS),
        16'h4000,
        16'h8000,
        16'hFFFC
    };
    if (INSTRUMENTS == 256) begin
      unmapped.delete(14);
      unmapped.delete(14);
      unmapped.insert(14, 16'h1800);
    end
    if (PARTICIPANTS == 1024) begin
      unmapped = unmapped.find(a) with (a != 16'h3000 && a != 16'h4000);
    end
    read_only = '{
        16'h0000,
        16'h0008,
        16'h000C,
        16'h0018,
        16'h001C,
        16'h0020,
        16'h0040,
        16'h0044,
        16'h0048,
        16'h0050,
        16'h0054,
        16'h0058,
        16'h005C,
        16'h0200,
        16'h0220,
        16'h0280,
        16'h02FC,
        16'h0300,
        16'h03FC,
        16'h1400,
        16'h3000
    };
  endfunction

  // Register behaviour
  task automatic test_access();
    logic [31:0] value;
    // read-write with strobes
    expect_write(16'h0014, 32'hFFFF_FFFF, 4'hF, OKAY);
    expect_read(16'h0014, 32'h7F);
    expect_write(16'h0014, 32'h0000_0000, 4'h0, OKAY);
    expect_read(16'h0014, 32'h7F);
    expect_write(16'h0014, 32'h0000_0005, 4'h1, OKAY);
    expect_read(16'h0014, 32'h05);
    expect_write(16'h0034, 32'h1122_3344, 4'hF, OKAY);
    expect_write(16'h0034, 32'hAABB_CCDD, 4'b0101, OKAY);
    expect_read(16'h0034, 32'h11BB_33DD);
    expect_write(16'h0030, 32'h0000_0103, 4'h3, OKAY);
    expect_read(16'h0030, 32'h103);
    expect_write(16'h0030, 32'h0000_00FF, 4'h1, (INSTRUMENTS < 256) ? SLVERR : OKAY);
    expect_read(16'h0030, (INSTRUMENTS < 256) ? 32'h103 : 32'h1FF);
    expect_write(16'h0030, 32'h0000_0002, 4'hF, OKAY);

    // shadow tables, invalid values refused
    expect_write(16'h1004, 32'h0000_0006, 4'h1, OKAY);
    expect_read(16'h1004, 32'h6);
    expect_write(16'h1004, 32'h0000_0003, 4'h1, SLVERR);
    expect_write(16'h1004, 32'h0000_000C, 4'h1, SLVERR);
    expect_write(16'h1004, 32'h0000_0000, 4'h2, OKAY);
    expect_read(16'h1004, 32'h6);
    expect_write(16'h1008, 32'hFFFF_FFF9, 4'hF, OKAY);
    expect_read(16'h1008, 32'h9);
    expect_write(16'h2008, 32'h0000_000A, 4'h1, OKAY);
    expect_read(16'h2008, 32'hA);
    expect_write(16'h2008, 32'h0000_0001, 4'h1, SLVERR);
    expect_write(16'h2008, 32'h0000_000C, 4'h1, SLVERR);
    expect_write(16'h2008, 32'h0000_000E, 4'h1, SLVERR);
    expect_read(16'h2008, 32'hA);
    expect_read(16'h1404, 0);
    expect_read(16'h3008, 32'h3);

    // commit waits for the clear
    clear_done = 1'b0;
    expect_write(16'h0004, 32'h1, 4'h1, OKAY);
    repeat (20) @(negedge clk);
    expect_read(16'h0004, 32'h1);
    expect_read(16'h0008, 32'h2);
    expect_read(16'h000C, 0);
    expect_read(16'h1404, 0);
    clear_done = 1'b1;
    repeat (10) @(negedge clk);
    expect_read(16'h0004, 0);
    expect_read(16'h0008, 32'h1);
    expect_read(16'h000C, 1);
    expect_read(16'h1404, 32'h6);
    expect_read(16'h1408, 32'h9);
    expect_read(16'h3008, 32'hA);
    expect_write(16'h0004, 32'h1, 4'h1, OKAY);
    repeat (10) @(negedge clk);
    expect_read(16'h000C, 2);

    // table lookups at the snapshot port
    table_bus.inst_index = 8'd2;
    table_bus.part_index = 10'd2;
    #1;
    if (table_bus.inst_entry.state != INST_HALTED || table_bus.inst_entry.scope != SCOPE_STP_GROUP
        || table_bus.part_entry.valid || table_bus.part_entry.policy != POL_SKIP
        || table_bus.epoch != 8'd2) begin
      $display("ERROR table lookup %p %p", table_bus.inst_entry, table_bus.part_entry);
      errors++;
    end

    // fault halts from uncorrectable errors, cleared by write one
    @(negedge clk);
    pulse_ecc(0, 1'b1, 5, 16'h1234, 1'b1, 5);
    pulse_ecc(1, 1'b0, 4, 16'h0042, 1'b1, 6);
    pulse_ecc(2, 1'b1, 9, 16'h0077, 1'b0, 7);
    end_pulses();
    pulse_ecc(2, 1'b1, 8, 16'h0078, 1'b1, INSTRUMENTS - 1);
    end_pulses();
    expect_read(16'h0100, (32'h1 << 5) | (32'h1 << ((INSTRUMENTS - 1) % 32)));
    table_bus.inst_index = 8'd5;
    #1;
    if (!table_bus.fault_halt) begin
      $display("ERROR fault halt not seen at the snapshot");
      errors++;
    end
    expect_write(16'h0100, 32'h0000_0020, 4'h2, OKAY);
    expect_read(16'h0100, (32'h1 << 5) | (32'h1 << ((INSTRUMENTS - 1) % 32)));
    expect_write(16'h0100, 32'h0000_0020, 4'h1, OKAY);
    expect_read(16'h0100, (32'h1 << ((INSTRUMENTS - 1) % 32)));
    expect_write(16'h0100, 32'hFFFF_FFFF, 4'hF, OKAY);
    expect_read(16'h0100, 0);

    // error log in arrival order, ECC counters and interrupts
    expect_read(16'h0040, 4);
    expect_read(16'h0044, {7'd0, 1'b1, 8'd5, 8'd5, 8'd2});
    expect_read(16'h0048, 32'h1234);
    expect_write(16'h004C, 0, 4'h0, OKAY);
    expect_read(16'h0044, {7'd0, 1'b1, 8'd6, 8'd4, 8'd1});
    expect_read(16'h0048, 32'h42);
    expect_write(16'h004C, 0, 4'hF, OKAY);
    expect_read(16'h0044, {7'd0, 1'b0, 8'd7, 8'd9, 8'd2});
    expect_write(16'h004C, 0, 4'hF, OKAY);
    expect_read(16'h0044, {7'd0, 1'b1, 8'(INSTRUMENTS - 1), 8'd8, 8'd2});
    expect_read(16'h0048, 32'h78);
    expect_write(16'h004C, 0, 4'hF, OKAY);
    expect_read(16'h0040, 0);
    expect_read(16'h0044, 0);
    expect_read(16'h0048, 0);
    expect_write(16'h004C, 0, 4'hF, OKAY);
    expect_read(16'h0040, 0);
    expect_read(16'h03D4, 1);
    expect_read(16'h0390, 1);
    expect_read(16'h03E4, 1);
    expect_read(16'h03E0, 1);
    expect_read(16'h0010, 32'h3);
    expect_write(16'h0014, 32'h0, 4'h1, OKAY);
    repeat (2) @(negedge clk);
    if (irq_error) begin
      $display("ERROR interrupt with ECC bits masked");
      errors++;
    end
    expect_write(16'h0014, 32'h1, 4'h1, OKAY);
    repeat (2) @(negedge clk);
    if (!irq_error) begin
      $display("ERROR no interrupt");
      errors++;
    end
    expect_write(16'h0010, 32'h1, 4'h1, OKAY);
    repeat (2) @(negedge clk);
    if (irq_error) begin
      $display("ERROR interrupt not cleared");
      errors++;
    end
    expect_read(16'h0010, 32'h2);
    expect_write(16'h0010, 32'h7F, 4'h1, OKAY);

    // sequence gap, framing and background loss
    sequence_gap  = 1'b1;
    gap_sequence  = 64'h0000_0007_89AB_CDEF;
    framing_error = 1'b0;
    end_pulses();
    framing_error = 1'b1;
    end_pulses();
    oid_lost = 1'b1;
    repeat (3) @(negedge clk);
    expect_read(16'h0010, 32'h2C);
    expect_read(16'h0008, 32'h5);
    expect_read(16'h0040, 2);
    background_loss = 1'b1;
    repeat (3) @(negedge clk);
    expect_read(16'h0040, 3);
    expect_read(16'h0044, 32'h3);
    expect_read(16'h0048, 32'h89AB_CDEF);
    expect_write(16'h004C, 0, 4'hF, OKAY);
    expect_read(16'h0044, 32'h4);
    expect_write(16'h004C, 0, 4'hF, OKAY);
    expect_read(16'h0044, {8'd0, 8'd0, 8'd1, 8'd5});
    expect_write(16'h004C, 0, 4'hF, OKAY);
    expect_read(16'h0214, 1);
    expect_read(16'h0218, 1);
    expect_write(16'h0010, 32'h20, 4'h1, OKAY);
    expect_read(16'h0010, 32'h0C);
    expect_read(16'h0008, 32'h5);

    // overflow of the error log, sticky until INT_STATUS bit 4 is written
    for (int n = 0; n < 6; n++) begin
      pulse_ecc(0, 1'b0, 1, n, 1'b0, 0);
      pulse_ecc(1, 1'b0, 2, n, 1'b0, 0);
      pulse_ecc(2, 1'b0, 3, n, 1'b0, 0);
      end_pulses();
    end
    expect_read(16'h0040, 16);
    expect_read(16'h0008, 32'hD);
    expect_read(16'h0010, 32'h1E);
    expect_read(16'h0380 + 4 * 1, 6);
    expect_read(16'h0380 + 4 * 2, 6);
    expect_read(16'h0380 + 4 * 3, 6);
    expect_write(16'h0010, 32'h10, 4'h1, OKAY);
    expect_read(16'h0008, 32'h5);
    for (int n = 0; n < 16; n++) begin
      expect_read(16'h0048, n / 3);
      expect_write(16'h004C, 0, 4'hF, OKAY);
    end
    expect_read(16'h0040, 0);

    // counters from ingress pulses and the report snoop
    msg_count = 4'b0101;
    end_pulses();
    msg_count = 4'b1111;
    end_pulses();
    snoop(make_record(REC_TRADE, 0), make_record(REC_TRADE, 0), 2);
    snoop(make_record(REC_TRADE, 0), make_record(REC_ACK_ADD, 0), 1);
    snoop(make_record(REC_ACK_ADD, 0), make_record(REC_MASS_CANCEL, 0), 2);
    snoop(make_record(REC_REJECT, 31), make_record(REC_REJECT, 6), 2);
    snoop(make_record(REC_REJECT, 32), make_record(REC_STP, 5), 2);
    snoop(make_record(REC_STP, 7), make_record(REC_STP, 9), 2);
    snoop(make_record(REC_STP, 0), make_record(REC_CANCEL, 6), 2);
    rpt_snoop_valid = 1'b0;
    snoop(make_record(REC_TRADE, 0), make_record(REC_TRADE, 0), 0);
    repeat (3) @(negedge clk);
    expect_read(16'h0200, 2);
    expect_read(16'h0204, 1);
    expect_read(16'h0208, 2);
    expect_read(16'h020C, 1);
    expect_read(16'h0210, 3);
    expect_read(16'h021C, 1);
    expect_read(16'h0220, 1);
    expect_read(16'h0280 + 4 * 31, 1);
    expect_read(16'h0280 + 4 * 6, 1);
    expect_read(16'h0300 + 4 * 5, 1);
    expect_read(16'h0300 + 4 * 7, 1);
    expect_read(16'h0300, 1);
    // a clear empties every counter
    expect_write(16'h0004, 32'h2, 4'h1, OKAY);
    expect_read(16'h0004, 0);
    for (int a = 16'h0200; a <= 16'h0220; a += 4) expect_read(16'(a), 0);
    expect_read(16'h02FC, 0);
    expect_read(16'h0314, 0);
    expect_read(16'h0384, 0);
    expect_read(16'h03CC, 0);
  endtask

  // Loss counters: one pulse per cycle, each read after its pulses settle
  task automatic lose(input int buckets, input int orders, input logic entry);
    @(negedge clk);
    purge_lost_valid = 1'b1;
    purge_lost_buckets = CHAIN_COUNT_W'(buckets);
    purge_lost_orders = LEVEL_COUNT_W'(orders);
    oid_entry_lost = entry;
    @(negedge clk);
    purge_lost_valid = 1'b0;
    purge_lost_buckets = '1;
    purge_lost_orders = '1;
    oid_entry_lost = 1'b0;
  endtask

  task automatic test_loss_counters();
    longint orders;
    expect_read(16'h0050, 0);
    expect_read(16'h0054, 0);
    expect_read(16'h0058, 0);

    // Increments of one pass each, then an entry lost alone
    lose(1, 3, 1'b1);
    lose(0, 2, 1'b0);
    lose(2, 0, 1'b1);
    @(negedge clk);
    oid_entry_lost = 1'b1;
    repeat (4) @(negedge clk);
    oid_entry_lost = 1'b0;
    repeat (3) @(negedge clk);
    expect_read(16'h0050, 3);
    expect_read(16'h0054, 5);
    expect_read(16'h0058, 6);

    // Read only, and left alone by COUNTER_CLEAR
    expect_write(16'h0050, 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_write(16'h0054, 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_write(16'h0058, 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_write(16'h0004, 32'h2, 4'h1, OKAY);
    repeat (3) @(negedge clk);
    expect_read(16'h0050, 3);
    expect_read(16'h0054, 5);
    expect_read(16'h0058, 6);

    // LOST_ORDERS saturates at the largest per-pass step
    orders = 5;
    @(negedge clk);
    purge_lost_valid   = 1'b1;
    purge_lost_buckets = '0;
    purge_lost_orders  = '1;
    while (orders < 64'hFFFF_FFFF) begin
      @(negedge clk);
      orders += (1 << LEVEL_COUNT_W) - 1;
    end
    repeat (10) @(negedge clk);
    purge_lost_valid = 1'b0;
    repeat (3) @(negedge clk);
    expect_read(16'h0054, 32'hFFFF_FFFF);
    expect_read(16'h0050, 3);
    lose(1, 1, 1'b0);
    repeat (3) @(negedge clk);
    expect_read(16'h0054, 32'hFFFF_FFFF);
    expect_read(16'h0050, 4);

    // Reset clears them
    do_reset(3);
    expect_read(16'h0050, 0);
    expect_read(16'h0054, 0);
    expect_read(16'h0058, 0);
  endtask

  // Re-anchor command and status
  task automatic test_reanchor();
    expect_write(16'h0030, {23'd0, 1'b1, 8'(INSTRUMENTS - 2)}, 4'hF, OKAY);
    expect_write(16'h0034, 32'd12345, 4'hF, OKAY);
    clear_done = 1'b0;
    reanchor_answer = REANCHOR_OUT_OF_BAND;
    expect_write(16'h0038, 32'h1, 4'h1, OKAY);
    expect_read(16'h0038, 32'h1);
    expect_write(16'h0038, 32'h1, 4'h1, SLVERR);
    expect_write(16'h0034, 32'd99, 4'hF, OKAY);
    repeat (10) @(negedge clk);
    if (reanchor_bus.cmd_valid) begin
      $display("ERROR re-anchor sent before the clear");
      errors++;
    end
    clear_done = 1'b1;
    repeat (30) @(negedge clk);
    expect_read(16'h0038, {26'd0, 2'(REANCHOR_OUT_OF_BAND), 2'b00, 1'b1, 1'b0});
    if (reanchor_seen.anchor != 32'd12345 || reanchor_seen.side != SIDE_SELL
        || reanchor_seen_instrument != 8'(INSTRUMENTS - 2)) begin
      $display("ERROR re-anchor command %p", reanchor_seen);
      errors++;
    end
    expect_write(16'h0038, 32'h0, 4'h1, OKAY);
    expect_read(16'h0038, {26'd0, 2'(REANCHOR_OUT_OF_BAND), 2'b00, 1'b1, 1'b0});
    reanchor_answer = REANCHOR_APPLIED;
    expect_write(16'h0038, 32'h1, 4'h1, OKAY);
    expect_read(16'h0038, {26'd0, 2'(REANCHOR_OUT_OF_BAND), 2'b00, 1'b0, 1'b1});
    repeat (30) @(negedge clk);
    expect_read(16'h0038, {26'd0, 2'(REANCHOR_APPLIED), 2'b00, 1'b1, 1'b0});
    if (reanchor_seen.anchor != 32'd99) begin
      $display("ERROR second re-anchor command %p", reanchor_seen);
      errors++;
    end
  endtask

  // Ingress side. Each message is held from the cycle after its last beat is
  // taken until the cycle after it leaves, in arrival order.
  localparam int INGRESS_DEPTH = 4;

  typedef struct {
    int arrived;
    int left;
  } held_msg_t;

  held_msg_t ingress        [$];
  logic      ingress_wiggle;

  // The handshake that cfg watches is exactly a departure
  assign ingress_bus.valid = depart;
  assign ingress_bus.ready = depart || ingress_wiggle;

  always @(negedge clk) ingress_wiggle = $urandom_range(0, 1);

  int   ingress_head;
  logic arrive;
  logic depart;
  int   go_cycle;
  int   sent_cycle;
  logic go_written;
  logic bvalid_q;
  int   same_cycle_hits;
  int   order_trials;
  int   trial_start;
  int   release_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      held_left  <= 1'b0;
      ingress.delete();
      ingress_head = 0;
      bvalid_q <= 1'b0;
    end else begin
      held_count <= held_count + 3'(arrive) - 3'(depart);
      held_left  <= depart;
      if (depart) ingress[ingress_head++].left = cycle;
      if (arrive) ingress.push_back('{arrived: cycle, left: -1});
      bvalid_q <= bvalid;
      if (go_written && bvalid && !bvalid_q && go_cycle < 0) go_cycle = cycle - 1;
      if (reanchor_bus.cmd_valid && reanchor_bus.cmd_ready && sent_cycle < 0) sent_cycle = cycle;

      // A message that arrived before GO must have left before the command
      // is offered, because dispatch takes the command first
      if (reanchor_bus.cmd_valid && go_cycle >= 0) begin
        foreach (ingress[m]) begin
          if (ingress[m].arrived < go_cycle && (ingress[m].left < 0 || ingress[m].left >= cycle))
          begin
            $display("ERROR re-anchor offered in cycle %0d ahead of message %0d (arrived %0d)",
                     cycle, m, ingress[m].arrived);
            errors++;
          end
        end
      end
    end
  end

  function automatic int held_now();
    return ingress.size() - ingress_head;
  endfunction

  // Lets counted messages leave one at a time with random gaps. Messages that
  // arrived at or after GO stay until the command is sent, to show they do
  // not hold it back.
  task automatic drain_counted(input int max_gap);
    int limit;
    limit = 0;
    while (sent_cycle < 0 && limit < 200) begin
      @(negedge clk);
      limit++;
      depart = 1'b0;
      if (held_now() == 0) continue;
      if (ingress[ingress_head].arrived < (go_cycle < 0 ? trial_start : go_cycle) && $urandom_range(
              0, max_gap
          ) == 0) begin
        depart = 1'b1;
      end
    end
    @(negedge clk);
    depart = 1'b0;
    if (sent_cycle < 0) begin
      $display("ERROR re-anchor never sent, %0d messages held", held_now());
      errors++;
    end
  endtask

  task automatic drain_all();
    while (held_now() != 0) begin
      depart = 1'b1;
      @(negedge clk);
      depart = 1'b0;
    end
    repeat (2) @(negedge clk);
  endtask

  // The command must follow the last counted message closely once the
  // dispatch side is always ready
  task automatic check_sent(input int trial, input int start);
    int last_counted;
    last_counted = start;
    foreach (ingress[m]) begin
      if (ingress[m].arrived < go_cycle && ingress[m].left > last_counted) begin
        last_counted = ingress[m].left;
      end
    end
    if (sent_cycle < 0 || (reanchor_always_ready && sent_cycle > last_counted + 3)) begin
      $display("ERROR trial %0d: re-anchor sent in cycle %0d, last counted message left in %0d",
               trial, sent_cycle, last_counted);
      errors++;
    end
  endtask

  task automatic wait_result();
    logic [31:0] data;
    int polls;
    polls = 0;
    do begin
      read_value(16'h0038, data);
      polls++;
    end while (data[0] && polls < 50);
    if (data[0]) begin
      $display("ERROR re-anchor still busy");
      errors++;
    end
  endtask

  // GO with N complete messages held, and one message whose last beat is
  // taken a few cycles either side of the GO write
  task automatic order_trial(input int trial, input int ahead, input int offset);
    logic [1:0] resp;
    go_cycle   = -1;
    sent_cycle = -1;
    go_written = 1'b0;
    ingress.delete();
    ingress_head = 0;
    @(negedge clk);
    for (int n = 0; n < ahead; n++) begin
      arrive = 1'b1;
      @(negedge clk);
      arrive = 1'b0;
    end
    trial_start = cycle;
    fork
      begin
        go_written = 1'b1;
        axi_write(16'h0038, 32'h1, 4'h1, resp);
        if (resp !== OKAY) begin
          $display("ERROR trial %0d: GO resp %0d", trial, resp);
          errors++;
        end
      end
      begin
        repeat (offset) @(negedge clk);
        if (held_now() < INGRESS_DEPTH) begin
          arrive = 1'b1;
          @(negedge clk);
          arrive = 1'b0;
        end
      end
    join_none
    drain_counted(3);
    wait fork;
    foreach (ingress[m]) if (ingress[m].arrived == go_cycle) same_cycle_hits++;
    check_sent(trial, go_cycle);
    order_trials++;
    wait_result();
    drain_all();
  endtask

  task automatic test_reanchor_order();
    logic [1:0] resp;
    random_timing = 1'b0;
    reanchor_always_ready = 1'b1;
    reanchor_answer = REANCHOR_APPLIED;
    expect_write(16'h0030, {23'd0, 1'b0, 8'd3}, 4'hF, OKAY);

    // Held messages leaving one at a time
    for (int ahead = 0; ahead <= INGRESS_DEPTH - 1; ahead++) begin
      for (int offset = 0; offset <= 4; offset++) order_trial(ahead * 5 + offset, ahead, offset);
    end
    if (same_cycle_hits == 0) begin
      $display("ERROR no message had its last beat taken in the GO cycle");
      errors++;
    end

    // GO written during the clear, messages taken once it is done
    clear_done = 1'b0;
    go_cycle   = -1;
    sent_cycle = -1;
    go_written = 1'b1;
    ingress.delete();
    ingress_head = 0;
    axi_write(16'h0038, 32'h1, 4'h1, resp);
    repeat (10) @(negedge clk);
    if (sent_cycle >= 0) begin
      $display("ERROR re-anchor sent during the clear");
      errors++;
    end
    clear_done = 1'b1;
    release_cycle = cycle;
    arrive = 1'b1;
    @(negedge clk);
    @(negedge clk);
    arrive = 1'b0;
    drain_counted(0);
    check_sent(100, release_cycle);
    wait_result();
    drain_all();

    // The dispatch side with random ready
    reanchor_always_ready = 1'b0;
    for (int trial = 0; trial < 40; trial++) begin
      order_trial(200 + trial, $urandom_range(0, INGRESS_DEPTH - 1), $urandom_range(0, 6));
    end
    $display("%0d order trials, %0d messages in the GO cycle", order_trials, same_cycle_hits);
  endtask

  // Departures in the cycle of the AW and W handshakes and in the next one,
  // in which the GO write takes effect. The first is already out of the
  // count, the second is not.
  task automatic depart_at_go(input int trial);
    logic [1:0] resp;
    go_cycle   = -1;
    sent_cycle = -1;
    go_written = 1'b0;
    ingress.delete();
    ingress_head = 0;
    @(negedge clk);
    repeat (3) begin
      arrive = 1'b1;
      @(negedge clk);
      arrive = 1'b0;
    end
    trial_start = cycle;
    aw_delay = 0;
    w_delay = 0;
    fork
      begin
        go_written = 1'b1;
        axi_write(16'h0038, 32'h1, 4'h1, resp);
      end
      begin
        depart = 1'b1;
        @(negedge clk);
        if (!dut.write_fire) begin
          $display("ERROR trial %0d: GO write not in the cycle after its handshakes", trial);
          errors++;
        end
        @(negedge clk);
        depart = 1'b0;
      end
    join_none
    repeat (8) @(negedge clk);
    if (sent_cycle >= 0) begin
      $display("ERROR trial %0d: re-anchor sent with a counted message still held", trial);
      errors++;
    end
    drain_counted(0);
    wait fork;
    check_sent(trial, go_cycle);
    wait_result();
    drain_all();
  endtask

  task automatic test_reanchor_held();
    logic [1:0] resp;
    random_timing = 1'b0;
    reanchor_always_ready = 1'b1;
    reanchor_answer = REANCHOR_APPLIED;
    expect_write(16'h0030, {23'd0, 1'b0, 8'd5}, 4'hF, OKAY);

    // Every entry of the ingress held at the write
    for (int offset = 0; offset <= 4; offset++) order_trial(300 + offset, INGRESS_DEPTH, offset);

    depart_at_go(310);

    // A refused second GO after two more arrivals must not load the count again
    go_cycle   = -1;
    sent_cycle = -1;
    ingress.delete();
    ingress_head = 0;
    repeat (2) begin
      arrive = 1'b1;
      @(negedge clk);
      arrive = 1'b0;
    end
    go_written = 1'b1;
    axi_write(16'h0038, 32'h1, 4'h1, resp);
    repeat (2) begin
      arrive = 1'b1;
      @(negedge clk);
      arrive = 1'b0;
    end
    expect_write(16'h0038, 32'h1, 4'h1, SLVERR);
    drain_counted(0);
    check_sent(320, go_cycle);
    wait_result();
    drain_all();

    // Reset with three counted, then a GO with nothing held
    go_cycle   = -1;
    sent_cycle = -1;
    ingress.delete();
    ingress_head = 0;
    repeat (3) begin
      arrive = 1'b1;
      @(negedge clk);
      arrive = 1'b0;
    end
    axi_write(16'h0038, 32'h1, 4'h1, resp);
    do_reset(3);
    expect_read(16'h0038, 32'h0);
    expect_write(16'h0030, {23'd0, 1'b0, 8'd5}, 4'hF, OKAY);
    order_trial(330, 0, 6);
  endtask

  // The command must never change between a falling edge, where the
  // testbench drives the ingress handshake, and the next rising edge
  logic cmd_valid_at_fall;

  always @(negedge clk) cmd_valid_at_fall = reanchor_bus.cmd_valid;

  always @(posedge clk) begin
    if (rst_n && cycle > 0 && reanchor_bus.cmd_valid !== cmd_valid_at_fall) begin
      $display("ERROR cycle %0d: cmd_valid changed inside the cycle", cycle);
      errors++;
    end
  end

  // Commit order against a re-anchor GO. Expected epochs follow the rule
  // that a commit written before GO lands ahead of the re-anchor's snapshot
  // and one written after GO lands behind it.
  task automatic read_epoch(output int value);
    logic [31:0] data;
    read_value(16'h000C, data);
    value = int'(data[7:0]);
  endtask

  task automatic write_commit();
    expect_write(16'h0004, 32'h1, 4'h1, OKAY);
  endtask

  task automatic write_go();
    logic [1:0] resp;
    go_cycle = -1;
    sent_cycle = -1;
    take_cycle = -1;
    snap_cycle = -1;
    applies_in_hold = 0;
    go_written = 1'b1;
    axi_write(16'h0038, 32'h1, 4'h1, resp);
    if (resp !== OKAY) begin
      $display("ERROR GO resp %0d", resp);
      errors++;
    end
  endtask

  task automatic hold_messages(input int count);
    ingress.delete();
    ingress_head = 0;
    repeat (count) begin
      arrive = 1'b1;
      @(negedge clk);
      arrive = 1'b0;
    end
    @(negedge clk);
  endtask

  task automatic release_one();
    depart = 1'b1;
    @(negedge clk);
    depart = 1'b0;
  endtask

  // Waits for DONE and a few cycles more, then checks the epoch the
  // re-anchor saw, the final epoch and that no commit is left pending
  task automatic finish_order(input string name, input int snap_want, input int final_want);
    int epoch_now;
    wait_result();
    repeat (12) @(negedge clk);
    if (snap_cycle < 0 || snap_cycle < take_cycle) begin
      $display("ERROR %s: no snapshot seen", name);
      errors++;
    end else if (int'(snap_epoch) != snap_want) begin
      $display("ERROR %s: re-anchor saw epoch %0d, expected %0d", name, snap_epoch, snap_want);
      errors++;
    end
    read_epoch(epoch_now);
    if (epoch_now != final_want) begin
      $display("ERROR %s: epoch %0d after the re-anchor, expected %0d", name, epoch_now,
               final_want);
      errors++;
    end
    expect_read(16'h0004, 32'h0);
    expect_read(16'h0008, 32'h1);
    if (applies_in_hold != 0) begin
      $display("ERROR %s: %0d commits applied between the take and the snapshot", name,
               applies_in_hold);
      errors++;
    end
    $display("%s: take %0d, snapshot %0d, epoch %0d then %0d", name, take_cycle, snap_cycle,
             snap_epoch, epoch_now);
  endtask

  task automatic test_commit_order();
    int e0;
    random_timing = 1'b0;
    reanchor_always_ready = 1'b1;
    reanchor_answer = REANCHOR_APPLIED;
    expect_write(16'h0030, {23'd0, 1'b0, 8'd4}, 4'hF, OKAY);

    for (int round = 0; round < 2; round++) begin
      // A late snapshot in dispatch in the second round
      reanchor_hold_min = round == 0 ? 1 : 6;
      reanchor_hold_max = round == 0 ? 2 : 12;

      // Commit after GO with two messages held
      read_epoch(e0);
      hold_messages(2);
      write_go();
      write_commit();
      expect_read(16'h0004, 32'h1);
      expect_read(16'h0008, 32'h3);
      repeat (2) release_one();
      finish_order("commit after GO, two held", e0, e0 + 1);

      // Commit written while the count runs down
      read_epoch(e0);
      hold_messages(3);
      write_go();
      release_one();
      repeat ($urandom_range(0, 3)) @(negedge clk);
      write_commit();
      release_one();
      expect_read(16'h0004, 32'h1);
      release_one();
      finish_order("commit during the count", e0, e0 + 1);

      // Commit before GO, still pending at the GO write
      read_epoch(e0);
      hold_messages(1);
      commit_delay = 12;
      write_commit();
      write_go();
      release_one();
      finish_order("commit before GO", e0 + 1, e0 + 1);

      // Commit before GO with nothing held, applied at once
      read_epoch(e0);
      commit_delay = 0;
      write_commit();
      write_go();
      finish_order("commit before GO, nothing held", e0 + 1, e0 + 1);

      // GO and commit with nothing held
      read_epoch(e0);
      write_go();
      write_commit();
      finish_order("GO then commit, nothing held", e0, e0 + 1);

      // Commits on both sides of GO take one epoch each, and two after GO
      // merge
      read_epoch(e0);
      hold_messages(2);
      commit_delay = 12;
      write_commit();
      write_go();
      write_commit();
      write_commit();
      repeat (2) release_one();
      finish_order("commits both sides of GO", e0 + 1, e0 + 2);
    end

    // The storage clear holds both, and the commit from before GO still
    // lands first
    reanchor_hold_min = 1;
    reanchor_hold_max = 4;
    read_epoch(e0);
    clear_done   = 1'b0;
    commit_delay = 0;
    write_commit();
    write_go();
    write_commit();
    repeat (6) @(negedge clk);
    expect_read(16'h0004, 32'h1);
    if (sent_cycle >= 0) begin
      $display("ERROR re-anchor sent during the clear");
      errors++;
    end
    clear_done = 1'b1;
    finish_order("commits both sides of GO in the clear", e0 + 1, e0 + 2);

    // A commit that waits for dispatch shows in CTRL and STATUS
    reanchor_hold_min = 30;
    reanchor_hold_max = 30;
    reanchor_snap_min = 20;
    read_epoch(e0);
    write_go();
    write_commit();
    repeat (8) @(negedge clk);
    if (take_cycle < 0) begin
      $display("ERROR re-anchor not taken");
      errors++;
    end
    expect_read(16'h0004, 32'h1);
    expect_read(16'h0008, 32'h3);
    finish_order("commit behind a held command", e0, e0 + 1);
    reanchor_snap_min = 0;

    // Reset while a commit waits behind the command
    reanchor_hold_min = 1;
    reanchor_hold_max = 2;
    hold_messages(2);
    write_go();
    write_commit();
    expect_read(16'h0004, 32'h1);
    do_reset(2);
    ingress.delete();
    ingress_head = 0;
    expect_read(16'h0004, 32'h0);
    expect_read(16'h0008, 32'h1);
    expect_read(16'h0038, 32'h0);
    repeat (10) @(negedge clk);
    expect_read(16'h000C, 32'h0);
    if (reanchor_bus.cmd_valid) begin
      $display("ERROR re-anchor offered after reset");
      errors++;
    end
    write_commit();
    repeat (10) @(negedge clk);
    expect_read(16'h000C, 32'h1);
    expect_write(16'h0030, {23'd0, 1'b0, 8'd4}, 4'hF, OKAY);
    write_go();
    write_commit();
    finish_order("GO then commit after reset", 1, 2);
  endtask

  // A re-anchor that snapshots early and then waits thousands of cycles in
  // dispatch for its filters and instrument. The commit written after GO
  // must land within 64 cycles of the sequencing pulse, long before the
  // result, and never between the take and the pulse.
  task automatic wait_long_result();
    logic [31:0] data;
    int polls;
    polls = 0;
    do begin
      read_value(16'h0038, data);
      polls++;
    end while (data[0] && polls < 5000);
    if (data[0]) begin
      $display("ERROR re-anchor still busy");
      errors++;
    end
  endtask

  task automatic sequenced_trial(input string name, input int held, input int snap_at,
                                 input int commit_gap);
    int e0;
    int epoch_now;
    logic [31:0] status;
    read_epoch(e0);
    reanchor_hold_min = 3000;
    reanchor_hold_max = 3000;
    reanchor_snap_min = snap_at;
    reanchor_snap_max = snap_at;
    sequenced_cycle = -1;
    apply_cycle = -1;
    if (held > 0) hold_messages(held);
    write_go();
    repeat (commit_gap) @(negedge clk);
    write_commit();
    repeat (held) release_one();
    while (sequenced_cycle < 0 && (take_cycle < 0 || cycle < take_cycle + snap_at + 10)) begin
      @(negedge clk);
    end
    repeat (80) @(negedge clk);
    read_epoch(epoch_now);
    if (sequenced_cycle < 0 || sequenced_cycle != snap_cycle + 1) begin
      $display("ERROR %s: pulse in cycle %0d, snapshot in %0d", name, sequenced_cycle, snap_cycle);
      errors++;
    end else if (epoch_now != e0 + 1 || apply_cycle <= snap_cycle
                 || apply_cycle > sequenced_cycle + 64) begin
      $display("ERROR %s: epoch %0d (from %0d), commit in cycle %0d, pulse in %0d", name,
               epoch_now, e0, apply_cycle, sequenced_cycle);
      errors++;
    end
    if (reanchor_bus.cmd_ready || !reanchor_taken) begin
      $display("ERROR %s: the re-anchor left dispatch before the check", name);
      errors++;
    end
    read_value(16'h0038, status);
    if (status[1:0] != 2'b01) begin
      $display("ERROR %s: re-anchor status %h before the result", name, status);
      errors++;
    end
    wait_long_result();
    repeat (12) @(negedge clk);
    if (int'(snap_epoch) != e0) begin
      $display("ERROR %s: re-anchor saw epoch %0d, expected %0d", name, snap_epoch, e0);
      errors++;
    end
    if (applies_in_hold != 0) begin
      $display("ERROR %s: %0d commits applied between the take and the snapshot", name,
               applies_in_hold);
      errors++;
    end
    read_epoch(epoch_now);
    if (epoch_now != e0 + 1) begin
      $display("ERROR %s: epoch %0d after the re-anchor, expected %0d", name, epoch_now, e0 + 1);
      errors++;
    end
    $display("%s: take %0d, snapshot %0d, pulse %0d, commit %0d", name, take_cycle, snap_cycle,
             sequenced_cycle, apply_cycle);
  endtask

  task automatic test_commit_sequenced();
    random_timing = 1'b0;
    reanchor_always_ready = 1'b1;
    reanchor_answer = REANCHOR_APPLIED;
    expect_write(16'h0030, {23'd0, 1'b0, 8'd4}, 4'hF, OKAY);
    sequenced_trial("commit after GO, early snapshot", 0, 2, 0);
    sequenced_trial("commit after GO, two held", 2, 0, 1);
    sequenced_trial("commit before a late snapshot", 1, 400, 2);
    reanchor_snap_min = 0;
    reanchor_snap_max = WATCHDOG_CYCLES;
  endtask

  // The registered command follows the last counted departure by exactly
  // one cycle when dispatch is ready, as it did when it was decoded from
  // held_left
  task automatic test_reanchor_registered();
    random_timing = 1'b0;
    reanchor_always_ready = 1'b1;
    reanchor_answer = REANCHOR_APPLIED;
    expect_write(16'h0030, {23'd0, 1'b0, 8'd2}, 4'hF, OKAY);
    for (int trial = 0; trial < 30; trial++) begin
      int ahead;
      int last_left;
      ahead = 1 + trial % INGRESS_DEPTH;
      hold_messages(ahead);
      write_go();
      repeat ($urandom_range(0, 3)) @(negedge clk);
      for (int n = 0; n < ahead; n++) begin
        release_one();
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
      repeat (4) @(negedge clk);
      last_left = -1;
      foreach (ingress[m]) if (ingress[m].left > last_left) last_left = ingress[m].left;
      if (sent_cycle != last_left + 1 && !(sent_cycle == go_cycle + 1 && last_left < go_cycle)) begin
        $display("ERROR trial %0d: sent in cycle %0d, last departure in %0d, GO in %0d", trial,
                 sent_cycle, last_left, go_cycle);
        errors++;
      end
      wait_result();
    end
  endtask

  // Random register traffic against a model of the read-write registers
  logic [31:0] model_value[logic [AXIL_ADDR_W-1:0]];

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old_value[8*b+:8] = data[8*b+:8];
    return old_value;
  endfunction

  task automatic test_random(input int count);
    logic [AXIL_ADDR_W-1:0] address;
    logic [31:0] data;
    logic [31:0] merged;
    logic [3:0] strobe;
    logic [1:0] want;
    int pick;
    model_value.delete();
    model_value[16'h0014] = 0;
    model_value[16'h0034] = 0;
    for (int i = 0; i < INSTRUMENTS; i++) model_value[16'(16'h1000+4*i)] = 0;
    for (int p = 0; p < PARTICIPANTS; p++) model_value[16'(16'h2000+4*p)] = 3;
    for (int n = 0; n < count; n++) begin
      pick = $urandom_range(0, 3);
      if (pick == 0) address = 16'h0014;
      else if (pick == 1) address = 16'h0034;
      else if (pick == 2) address = 16'(16'h1000 + 4 * $urandom_range(0, INSTRUMENTS - 1));
      else address = 16'(16'h2000 + 4 * $urandom_range(0, PARTICIPANTS - 1));
      if ($urandom_range(0, 1) == 0) begin
        expect_read(address, model_value[address]);
      end else begin
        data = $urandom();
        if ($urandom_range(0, 1) == 0) data[31:4] = '0;
        strobe = 4'($urandom());
        merged = merge(model_value[address], data, strobe);
        want   = OKAY;
        if (address == 16'h0014) begin
          merged = merged & 32'h7F;
        end else if (address >= 16'h2000) begin
          merged = merged & 32'hF;
          if (merged[3:1] == 0 || merged[3:1] > 5) want = SLVERR;
        end else if (address >= 16'h1000) begin
          merged = merged & 32'hF;
          if (merged[1:0] == 3 || merged[3:2] == 3) want = SLVERR;
        end
        expect_write(address, data, strobe, want);
        if (want == OKAY) model_value[address] = merged;
      end
    end
    // commit and compare every active entry
    expect_write(16'h0004, 32'h1, 4'h1, OKAY);
    repeat (10) @(negedge clk);
    for (int i = 0; i < INSTRUMENTS; i++) begin
      expect_read(16'(16'h1400 + 4 * i), model_value[16'(16'h1000+4*i)]);
    end
    for (int p = 0; p < PARTICIPANTS; p++) begin
      expect_read(16'(16'h3000 + 4 * p), model_value[16'(16'h2000+4*p)]);
    end
  endtask

  // Channel timing: back to back, AW before W and W before AW, backpressure
  task automatic test_timing();
    logic [31:0] value;
    random_timing = 1'b0;
    foreach (timing_cases[c]) begin
      aw_delay = timing_cases[c][0];
      w_delay  = timing_cases[c][1];
      b_delay  = timing_cases[c][2];
      ar_delay = timing_cases[c][3];
      r_delay  = timing_cases[c][4];
      expect_write(16'h0034, 32'(c * 7 + 1), 4'hF, OKAY);
      expect_read(16'h0034, 32'(c * 7 + 1));
      expect_write(16'h0060, 0, 4'hF, SLVERR);
      expect_read(16'h0060, 0, SLVERR);
    end
    // reads and writes in flight together
    aw_delay = 0;
    w_delay  = 0;
    b_delay  = 2;
    ar_delay = 0;
    r_delay  = 2;
    fork
      for (int n = 0; n < 40; n++)
      expect_write(16'(16'h2000 + 4 * (n % PARTICIPANTS)), 32'h5, 4'h1, OKAY);
      for (int n = 0; n < 40; n++) expect_read(16'h0000, 32'h4C44_5701);
    join
    // an access in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    aw_delay = 0;
    w_delay = 0;
    ar_delay = 0;
    fork
      expect_write(16'h0014, 32'h3, 4'hF, OKAY);
      expect_read(16'h0000, 32'h4C44_5701);
    join
    expect_read(16'h0014, 32'h3);
    expect_read(16'h2000, 32'h3);
    random_timing = 1'b1;
  endtask
  // Fault halts of shared words
  localparam int SHARED_RAMS[4] = '{1, 2, 3, 13};
  localparam int SINGLE_RAMS[7] = '{4, 5, 6, 7, 8, 9, 11};

  function automatic logic [31:0] halt_word_all(input int k);
    logic [31:0] value;
    for (int b = 0; b < 32; b++) value[b] = 32 * k + b < INSTRUMENTS;
    return value;
  endfunction

  task automatic expect_halts_all();
    for (int k = 0; k < 8; k++) expect_read(16'(16'h0100 + 4 * k), halt_word_all(k));
  endtask

  task automatic clear_halts();
    for (int k = 0; k < 8; k++) expect_write(16'(16'h0100 + 4 * k), 32'hFFFF_FFFF, 4'hF, OKAY);
    for (int k = 0; k < 8; k++) expect_read(16'(16'h0100 + 4 * k), 0);
  endtask

  task automatic drain_log();
    logic [31:0] count;
    read_value(16'h0040, count);
    repeat (count) expect_write(16'h004C, 0, 4'hF, OKAY);
    expect_read(16'h0040, 0);
  endtask

  task automatic test_shared_fault();
    int port;
    int instrument;
    // a corrected error on a shared word halts nothing
    foreach (SHARED_RAMS[r]) begin
      @(negedge clk);
      pulse_ecc(r % 4, 1'b0, SHARED_RAMS[r], 16'h10 + r, 1'b1, 1);
      end_pulses();
    end
    repeat (2) @(negedge clk);
    for (int k = 0; k < 8; k++) expect_read(16'(16'h0100 + 4 * k), 0);
    expect_read(16'h0008, 32'h1);
    expect_read(16'h0010, 32'h2);
    expect_write(16'h0010, 32'h7F, 4'h1, OKAY);

    // an uncorrectable error in a word of one instrument halts that one only
    foreach (SINGLE_RAMS[r]) begin
      port = r % 4;
      instrument = (3 * r + 1) % INSTRUMENTS;
      @(negedge clk);
      pulse_ecc(port, 1'b1, SINGLE_RAMS[r], 16'h20 + r, 1'b1, instrument);
      end_pulses();
      repeat (2) @(negedge clk);
      for (int k = 0; k < 8; k++) begin
        expect_read(16'(16'h0100 + 4 * k), (k == instrument / 32) ? 32'h1 << (instrument % 32) : 0);
      end
      expect_read(16'h0008, 32'h1);
      expect_read(16'h0010, 32'h1);
      expect_write(16'h0010, 32'h7F, 4'h1, OKAY);
      clear_halts();
    end

    // every shared RAM, from every port, with and without an instrument
    drain_log();
    expect_write(16'h0014, 32'h40, 4'h1, OKAY);
    for (int v = 0; v < 2; v++) begin
      foreach (SHARED_RAMS[r]) begin
        port = (r + v) % 4;
        @(negedge clk);
        pulse_ecc(port, 1'b1, SHARED_RAMS[r], 16'h30 + r, 1'(v), 2);
        end_pulses();
        repeat (2) @(negedge clk);
        expect_halts_all();
        expect_read(16'h0008, 32'h11);
        expect_read(16'h0010, 32'h41);
        if (!irq_error) begin
          $display("ERROR no interrupt from SHARED_FAULT");
          errors++;
        end
        // the log entry is an ordinary uncorrectable one
        expect_read(16'h0040, 1);
        expect_read(16'h0044, {7'd0, 1'(v), 8'd2, 8'(SHARED_RAMS[r]), 8'd2});
        expect_read(16'h0048, 32'h30 + r);
        expect_write(16'h004C, 0, 4'hF, OKAY);
        // write one to clear, the status bit stays
        expect_write(16'h0010, 32'h40, 4'h1, OKAY);
        repeat (2) @(negedge clk);
        expect_read(16'h0010, 32'h1);
        if (irq_error) begin
          $display("ERROR interrupt left after SHARED_FAULT clear");
          errors++;
        end
        expect_write(16'h0010, 32'h1, 4'h1, OKAY);
        clear_halts();
        expect_read(16'h0008, 32'h11);
      end
    end

    // a shared error together with single ones in the same cycle
    @(negedge clk);
    pulse_ecc(0, 1'b1, 5, 16'h40, 1'b1, 3);
    pulse_ecc(1, 1'b1, 13, 16'h41, 1'b0, 0);
    pulse_ecc(2, 1'b1, 7, 16'h42, 1'b0, 0);
    end_pulses();
    repeat (2) @(negedge clk);
    expect_halts_all();
    expect_read(16'h0040, 3);
    clear_halts();

    // the status bit holds until reset
    do_reset(3);
    expect_read(16'h0008, 32'h1);
    expect_read(16'h0010, 32'h0);
  endtask

  // Loss counters fed from every source
  task automatic lose_all(input int purge_buckets, input int purge_orders, input logic level,
                          input int level_buckets, input int level_orders, input int cut_buckets);
    @(negedge clk);
    purge_lost_valid = purge_buckets >= 0;
    purge_lost_buckets = CHAIN_COUNT_W'(purge_buckets);
    purge_lost_orders = LEVEL_COUNT_W'(purge_orders);
    level_loss_valid = level_buckets >= 0;
    level_loss.level = level;
    level_loss.buckets = (BUCKET_W + 1)'(level_buckets);
    level_loss.orders = LEVEL_COUNT_W'(level_orders);
    bucket_loss_valid = cut_buckets >= 0;
    bucket_loss.level = 1'b0;
    bucket_loss.buckets = (BUCKET_W + 1)'(cut_buckets);
    bucket_loss.orders = '1;
    @(negedge clk);
    purge_lost_valid = 1'b0;
    level_loss_valid = 1'b0;
    bucket_loss_valid = 1'b0;
    purge_lost_buckets = '1;
    purge_lost_orders = '1;
    level_loss = '1;
    bucket_loss = '1;
  endtask

  task automatic test_lost_levels();
    longint buckets;
    longint orders;
    longint levels;
    expect_read(16'h005C, 0);

    // one source at a time
    lose_all(-1, 0, 1'b1, 0, 0, -1);
    lose_all(-1, 0, 1'b1, 4, 9, -1);
    lose_all(-1, 0, 1'b0, 2, 1, -1);
    lose_all(-1, 0, 1'b0, 0, 0, 7);
    repeat (3) @(negedge clk);
    expect_read(16'h005C, 2);
    expect_read(16'h0050, 13);
    expect_read(16'h0054, 10);

    // all sources in one cycle, and back to back
    lose_all(3, 5, 1'b1, 6, 11, 20);
    lose_all(1, 1, 1'b1, 1, 1, 1);
    @(negedge clk);
    purge_lost_valid = 1'b1;
    purge_lost_buckets = 15'd2;
    purge_lost_orders = 17'd3;
    level_loss_valid = 1'b1;
    level_loss = '{level: 1'b1, buckets: 15'd4, orders: 17'd5};
    bucket_loss_valid = 1'b1;
    bucket_loss = '{level: 1'b0, buckets: 15'd6, orders: 17'd0};
    oid_entry_lost = 1'b1;
    repeat (3) @(negedge clk);
    purge_lost_valid = 1'b0;
    level_loss_valid = 1'b0;
    bucket_loss_valid = 1'b0;
    oid_entry_lost = 1'b0;
    repeat (3) @(negedge clk);
    buckets = 13 + (3 + 6 + 20) + 3 + 3 * 12;
    orders  = 10 + (5 + 11) + 2 + 3 * 8;
    levels  = 2 + 2 + 3;
    expect_read(16'h0050, 32'(buckets));
    expect_read(16'h0054, 32'(orders));
    expect_read(16'h0058, 3);
    expect_read(16'h005C, 32'(levels));

    // read only, and left alone by COUNTER_CLEAR
    expect_write(16'h005C, 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_write(16'h0004, 32'h2, 4'h1, OKAY);
    repeat (3) @(negedge clk);
    expect_read(16'h005C, 32'(levels));

    // LOST_BUCKETS and LOST_ORDERS saturate on steps from several sources
    @(negedge clk);
    purge_lost_valid = 1'b1;
    purge_lost_buckets = '1;
    purge_lost_orders = '1;
    level_loss_valid = 1'b1;
    level_loss = '{level: 1'b0, buckets: '1, orders: '1};
    bucket_loss_valid = 1'b1;
    bucket_loss = '{level: 1'b0, buckets: '1, orders: '0};
    while (buckets < 64'hFFFF_FFFF) begin
      @(negedge clk);
      buckets += ((1 << CHAIN_COUNT_W) - 1) + 2 * ((1 << (BUCKET_W + 1)) - 1);
      orders += 2 * ((1 << LEVEL_COUNT_W) - 1);
    end
    repeat (10) @(negedge clk);
    if (orders < 64'hFFFF_FFFF) begin
      $display("ERROR LOST_ORDERS step too small to saturate");
      errors++;
    end
    purge_lost_valid  = 1'b0;
    level_loss_valid  = 1'b0;
    bucket_loss_valid = 1'b0;
    repeat (3) @(negedge clk);
    expect_read(16'h0050, 32'hFFFF_FFFF);
    expect_read(16'h0054, 32'hFFFF_FFFF);
    expect_read(16'h005C, 32'(levels));

    // LOST_LEVELS saturates, from a value near the top set by force
    @(negedge clk);
    force dut.u_losses.level_losses = 32'hFFFF_FFFD;
    @(negedge clk);
    release dut.u_losses.level_losses;
    expect_read(16'h005C, 32'hFFFF_FFFD);
    for (int n = 0; n < 5; n++) lose_all(-1, 0, 1'b1, 0, 0, -1);
    repeat (3) @(negedge clk);
    expect_read(16'h005C, 32'hFFFF_FFFF);

    // reset clears it
    do_reset(3);
    expect_read(16'h005C, 0);
    expect_read(16'h0050, 0);
    expect_read(16'h0054, 0);
  endtask

  // FAULT_HALT clears while a recovery is open
  task automatic test_recovery_lock();
    @(negedge clk);
    pulse_ecc(0, 1'b1, 5, 0, 1'b1, 2);
    pulse_ecc(1, 1'b1, 4, 0, 1'b1, 5);
    pulse_ecc(2, 1'b1, 8, 0, 1'b1, INSTRUMENTS - 1);
    end_pulses();
    recovery_open = 1'b1;
    repeat (2) @(negedge clk);
    expect_read(16'h0100, 32'h24 | ((INSTRUMENTS <= 32) ? 32'h1 << (INSTRUMENTS - 1) : 0));
    // a clear of any set bit is refused whole
    expect_write(16'h0100, 32'h04, 4'h1, SLVERR);
    expect_write(16'h0100, 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_write(16'h0100, 32'h0000_0024, 4'hF, SLVERR);
    expect_write(16'(16'h0100 + 4 * ((INSTRUMENTS - 1) / 32)), 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_read(16'h0100, 32'h24 | ((INSTRUMENTS <= 32) ? 32'h1 << (INSTRUMENTS - 1) : 0));
    // a write that clears nothing is taken
    expect_write(16'h0100, 32'h0000_0100, 4'hF, OKAY);
    expect_write(16'h0100, 32'h0000_0024, 4'h0, OKAY);
    expect_write(16'h0100, 32'h0000_2400, 4'h1, OKAY);
    expect_read(16'h0100, 32'h24 | ((INSTRUMENTS <= 32) ? 32'h1 << (INSTRUMENTS - 1) : 0));
    // a shared fault while it is open still halts every instrument
    @(negedge clk);
    pulse_ecc(3, 1'b1, 1, 0, 1'b0, 0);
    end_pulses();
    repeat (2) @(negedge clk);
    expect_halts_all();
    expect_write(16'h0104, 32'hFFFF_FFFF, 4'hF, (INSTRUMENTS > 32) ? SLVERR : OKAY);
    expect_halts_all();
    // once it closes the clears go through
    @(negedge clk);
    recovery_open = 1'b0;
    expect_write(16'h0100, 32'h04, 4'h1, OKAY);
    expect_read(16'h0100, halt_word_all(0) & ~32'h4);
    clear_halts();
  endtask

  // Mask next value against a clear in the same cycle as a shared set or a
  // filter open. Each posedge of a trial is logged, and the expected halts
  // are stepped from the logged stimulus and the write's own firing cycle,
  // which is the cycle before bvalid rises.
  logic                   trial_logging;
  logic [INSTRUMENTS-1:0] log_mask      [$];
  logic                   log_bvalid    [$];
  logic                   log_shared    [$];
  logic                   log_open      [$];
  logic                   log_recovery  [$];
  logic                   open_now;

  always @(posedge clk) begin
    if (trial_logging) begin
      log_mask.push_back(fault_halt_mask);
      log_bvalid.push_back(bvalid);
      log_shared.push_back(
          (oid_ecc.valid && oid_ecc.ecc.uncorrectable && oid_ecc.ecc.ram_id == 8'd1)
          || (level_ecc.valid && level_ecc.ecc.uncorrectable && level_ecc.ecc.ram_id == 8'd3));
      log_open.push_back(open_now);
      log_recovery.push_back(recovery_open);
    end
  end

  int race_seen[string];

  task automatic race_trial(input string kind, input int offset);
    localparam int CLEARED = 3;
    localparam int KEPT = 9 % INSTRUMENTS;
    logic [INSTRUMENTS-1:0] model;
    logic [INSTRUMENTS-1:0] model_next;
    logic [INSTRUMENTS-1:0] clear;
    logic [INSTRUMENTS-1:0] latched;
    logic [1:0] resp;
    logic [1:0] want;
    int fire;
    int opened;
    logic [31:0] value;

    @(negedge clk);
    pulse_ecc(0, 1'b1, 5, 0, 1'b1, CLEARED);
    pulse_ecc(1, 1'b1, 5, 0, 1'b1, KEPT);
    end_pulses();
    @(negedge clk);
    log_mask.delete();
    log_bvalid.delete();
    log_shared.delete();
    log_open.delete();
    log_recovery.delete();
    trial_logging = 1'b1;
    fork
      axi_write(16'h0100, 32'h1 << CLEARED, 4'hF, resp);
      begin
        repeat (offset) @(negedge clk);
        if (kind == "shared") begin
          pulse_ecc(0, 1'b1, 1, 0, 1'b0, 0);
          end_pulses();
        end else begin
          open_now = 1'b1;
          @(negedge clk);
          open_now = 1'b0;
          recovery_open = 1'b1;
        end
      end
    join
    repeat (3) @(negedge clk);
    trial_logging = 1'b0;

    // step the rule over the logged cycles
    model = '0;
    model[CLEARED] = 1'b1;
    model[KEPT] = 1'b1;
    fire = -1;
    opened = -1;
    want = OKAY;
    latched = '0;
    for (int k = 0; k + 1 < log_mask.size(); k++) begin
      if (log_bvalid[k+1] && !log_bvalid[k] && fire < 0) fire = k;
    end
    if (fire < 0) begin
      $display("ERROR %s trial %0d: write never answered", kind, offset);
      errors++;
    end
    for (int k = 0; k < log_mask.size(); k++) begin
      clear = '0;
      if (k == fire) begin
        clear[CLEARED] = 1'b1;
        if (log_recovery[k] && (clear & model) != '0) begin
          want  = SLVERR;
          clear = '0;
        end
      end
      model_next = (model & ~clear) | (log_shared[k] ? '1 : '0);
      if (log_mask[k] !== model_next) begin
        $display("ERROR %s trial %0d cycle %0d: mask %h expected %h", kind, offset, k, log_mask[k],
                 model_next);
        errors++;
      end
      if (log_open[k]) begin
        opened  = k;
        latched = log_mask[k];
      end
      model = model_next;
    end
    if (resp !== want) begin
      $display("ERROR %s trial %0d: resp %0d expected %0d", kind, offset, resp, want);
      errors++;
    end
    for (int w = 0; w < (INSTRUMENTS + 31) / 32; w++) begin
      read_value(16'(16'h0100 + 4 * w), value);
      if (value !== 32'(model >> (32 * w))) begin
        $display("ERROR %s trial %0d: FAULT_HALT word %0d %h expected %h", kind, offset, w, value,
                 32'(model >> (32 * w)));
        errors++;
      end
      // every masked instrument is still halted
      if ((32'(latched >> (32 * w)) & ~value) != 0) begin
        $display("ERROR %s trial %0d: masked instrument no longer halted", kind, offset);
        errors++;
      end
    end
    $display("%s trial %0d: write fired in logged cycle %0d, open in %0d", kind, offset, fire,
             opened);
    if (fire >= 0) begin
      if (kind == "shared") begin
        for (int k = 0; k < log_shared.size(); k++) begin
          if (log_shared[k]) race_seen[$sformatf("%s%0d", kind, int'(k>fire)-int'(k<fire))] = 1;
        end
      end else if (opened >= 0) begin
        race_seen[$sformatf("%s%0d", kind, int'(opened>fire)-int'(opened<fire))] = 1;
      end
    end
    @(negedge clk);
    recovery_open = 1'b0;
    clear_halts();
    expect_write(16'h0010, 32'h7F, 4'h1, OKAY);
  endtask

  string race_cases[6] = '{"shared-1", "shared0", "shared1", "open-1", "open0", "open1"};

  task automatic test_halt_race();
    for (int offset = 0; offset < 6; offset++) begin
      race_trial("shared", offset);
      race_trial("open", offset);
    end
    // the trials must have put each event before, on and after the clear
    foreach (race_seen[key]) $display("race case %s", key);
    foreach (race_cases[c]) begin
      if (!race_seen.exists(race_cases[c])) begin
        $display("ERROR race case %s never reached", race_cases[c]);
        errors++;
      end
    end
  endtask


  int timing_cases[$][5];

  string test_name;
  string scenario;

  initial begin
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    random_timing = 1'b0;
    aw_delay = 0;
    w_delay = 0;
    b_delay = 0;
    ar_delay = 0;
    r_delay = 0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    clear_done = 1'b1;
    oid_lost = 1'b0;
    background_loss = 1'b0;
    oid_entry_lost = 1'b0;
    purge_lost_valid = 1'b0;
    purge_lost_buckets = '0;
    purge_lost_orders = '0;
    level_loss_valid = 1'b0;
    level_loss = '0;
    bucket_loss_valid = 1'b0;
    bucket_loss = '0;
    recovery_open = 1'b0;
    trial_logging = 1'b0;
    open_now = 1'b0;
    generation = 32'h0000_1234;
    last_sequence = 64'hDEAD_BEEF_0000_0042;
    framing_error = 1'b0;
    sequence_gap = 1'b0;
    gap_sequence = '0;
    msg_count = '0;
    rpt_snoop_valid = 1'b0;
    rpt_snoop_beat = '0;
    arrive = 1'b0;
    depart = 1'b0;
    go_written = 1'b0;
    go_cycle = -1;
    sent_cycle = -1;
    same_cycle_hits = 0;
    order_trials = 0;
    reanchor_always_ready = 1'b0;
    reanchor_hold_min = 1;
    reanchor_hold_max = 2;
    reanchor_snap_left = -1;
    reanchor_snap_min = 0;
    reanchor_snap_max = WATCHDOG_CYCLES;
    reanchor_bus.sequenced = 1'b0;
    take_cycle = -1;
    snap_cycle = -1;
    applies_in_hold = 0;
    ingress_wiggle = 1'b0;
    oid_ecc.valid = 1'b0;
    level_ecc.valid = 1'b0;
    bucket_ecc.valid = 1'b0;
    dispatch_ecc.valid = 1'b0;
    table_bus.inst_index = '0;
    table_bus.part_index = '0;
    table_bus.commit_apply = 1'b0;
    commit_delay = 0;
    commits_applied = 0;
    timing_cases = '{
        '{0, 0, 0, 0, 0},
        '{3, 0, 0, 0, 0},
        '{0, 3, 0, 0, 0},
        '{0, 0, 4, 0, 3},
        '{5, 1, 2, 2, 5},
        '{1, 6, 0, 1, 0}
    };
    build_lists();
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "cfg_reset_values";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    do_reset(3);
    case (scenario)
      "cfg_reset_values": begin
        test_reset_values();
        random_timing = 1'b1;
        test_reset_values();
      end
      "cfg_access": test_access();
      "cfg_reanchor": test_reanchor();
      "cfg_reanchor_order": test_reanchor_order();
      "cfg_reanchor_held": test_reanchor_held();
      "cfg_commit_order": test_commit_order();
      "cfg_reanchor_registered": test_reanchor_registered();
      "cfg_commit_sequenced": test_commit_sequenced();
      "cfg_timing": test_timing();
      "cfg_loss_counters": test_loss_counters();
      "cfg_shared_fault": test_shared_fault();
      "cfg_lost_levels": test_lost_levels();
      "cfg_recovery_lock": test_recovery_lock();
      "cfg_halt_race": test_halt_race();
      "cfg_random": begin
        random_timing = 1'b1;
        test_random(3000);
      end
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase
    repeat (5) @(negedge clk);
    $display("%0d cycles, %0d commits", cycle, commits_applied);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
