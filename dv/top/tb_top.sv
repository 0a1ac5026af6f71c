// Top-level testbench harness
module tb_top #(
    parameter int INSTR_COUNT  = 16,
    parameter int PART_COUNT   = 64,
    parameter int BUCKET_COUNT = 1024,
    parameter int LEVEL_COUNT  = 512,
    parameter int LEVEL_SETS   = 64,
    parameter int OID_ROWS     = 512
);
  import ldw_tb_pkg::*;

  logic clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  ldw_tb_ctrl_if ctrl (.clk(clk));
  ldw_tb_axis_if msg_if (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ldw_tb_axis_if rpt_if (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ldw_tb_axis_if dlt_if (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ldw_tb_axil_if axil_if (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  ldw_top #(
      .INSTR_COUNT (INSTR_COUNT),
      .PART_COUNT  (PART_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT),
      .LEVEL_COUNT (LEVEL_COUNT),
      .LEVEL_SETS  (LEVEL_SETS),
      .OID_ROWS    (OID_ROWS)
  ) dut (
      .clk              (clk),
      .rst_n            (ctrl.rst_n),
      .s_axis_msg_tdata (msg_if.tdata[127:0]),
      .s_axis_msg_tkeep (msg_if.tkeep[15:0]),
      .s_axis_msg_tlast (msg_if.tlast),
      .s_axis_msg_tvalid(msg_if.tvalid),
      .s_axis_msg_tready(msg_if.tready),
      .m_axis_rpt_tdata (rpt_if.tdata),
      .m_axis_rpt_tkeep (rpt_if.tkeep),
      .m_axis_rpt_tlast (rpt_if.tlast),
      .m_axis_rpt_tvalid(rpt_if.tvalid),
      .m_axis_rpt_tready(rpt_if.tready),
      .m_axis_dlt_tdata (dlt_if.tdata[127:0]),
      .m_axis_dlt_tlast (dlt_if.tlast),
      .m_axis_dlt_tvalid(dlt_if.tvalid),
      .m_axis_dlt_tready(dlt_if.tready),
      .s_axil_awaddr    (axil_if.awaddr),
      .s_axil_awprot    (axil_if.awprot),
      .s_axil_awvalid   (axil_if.awvalid),
      .s_axil_awready   (axil_if.awready),
      .s_axil_wdata     (axil_if.wdata),
      .s_axil_wstrb     (axil_if.wstrb),
      .s_axil_wvalid    (axil_if.wvalid),
      .s_axil_wready    (axil_if.wready),
      .s_axil_bresp     (axil_if.bresp),
      .s_axil_bvalid    (axil_if.bvalid),
      .s_axil_bready    (axil_if.bready),
      .s_axil_araddr    (axil_if.araddr),
      .s_axil_arprot    (axil_if.arprot),
      .s_axil_arvalid   (axil_if.arvalid),
      .s_axil_arready   (axil_if.arready),
      .s_axil_rdata     (axil_if.rdata),
      .s_axil_rresp     (axil_if.rresp),
      .s_axil_rvalid    (axil_if.rvalid),
      .s_axil_rready    (axil_if.rready),
      .irq_error        (ctrl.irq_error)
  );

  assign dlt_if.tkeep = '1;

  // Cycle count, advanced on the falling edge so that it is stable whenever
  // the agents sample on the rising edge
  initial ctrl.cycle = 0;
  always @(negedge clk) ctrl.cycle <= ctrl.cycle + 1;

  // Every port must be idle while rst_n is low
  always @(posedge clk) begin
    if (!ctrl.rst_n) begin
      if (msg_if.tready || rpt_if.tvalid || dlt_if.tvalid || axil_if.awready ||
          axil_if.wready || axil_if.arready || axil_if.bvalid || axil_if.rvalid ||
          ctrl.irq_error) begin
        ctrl.reset_violations <= ctrl.reset_violations + 1;
        $display("[%0t] ERROR: port active while rst_n is low", $time);
      end
    end
  end

  // Backdoor access to the RAM wrappers, by RAM identifier and copy (way and
  // entry, bank or slot)
  task automatic ram_flip(int ram, int copy, int unsigned address, int unsigned bit_index);
    case (ram * 16 + copy)
      16: dut.u_oid.u_ways.g_way[0].g_entry[0].u_ram.flip_bit(address, bit_index);
      17: dut.u_oid.u_ways.g_way[0].g_entry[1].u_ram.flip_bit(address, bit_index);
      18: dut.u_oid.u_ways.g_way[0].g_entry[2].u_ram.flip_bit(address, bit_index);
      19: dut.u_oid.u_ways.g_way[0].g_entry[3].u_ram.flip_bit(address, bit_index);
      20: dut.u_oid.u_ways.g_way[1].g_entry[0].u_ram.flip_bit(address, bit_index);
      21: dut.u_oid.u_ways.g_way[1].g_entry[1].u_ram.flip_bit(address, bit_index);
      22: dut.u_oid.u_ways.g_way[1].g_entry[2].u_ram.flip_bit(address, bit_index);
      23: dut.u_oid.u_ways.g_way[1].g_entry[3].u_ram.flip_bit(address, bit_index);
      32: dut.u_oid.u_delq.u_queue.g_bank[0].u_ram.flip_bit(address, bit_index);
      33: dut.u_oid.u_delq.u_queue.g_bank[1].u_ram.flip_bit(address, bit_index);
      48: dut.u_level.g_bank[0].u_hash.flip_bit(address, bit_index);
      49: dut.u_level.g_bank[1].u_hash.flip_bit(address, bit_index);
      64: dut.u_level.u_records.flip_body_bit(address, bit_index);
      80: dut.u_level.u_bitmap.flip_bit(address, bit_index);
      112: dut.u_bucket.u_link_ram.flip_bit(address, bit_index);
      128: dut.u_bucket.g_slot_ram[0].u_attr_ram.flip_bit(address, bit_index);
      129: dut.u_bucket.g_slot_ram[1].u_attr_ram.flip_bit(address, bit_index);
      130: dut.u_bucket.g_slot_ram[2].u_attr_ram.flip_bit(address, bit_index);
      131: dut.u_bucket.g_slot_ram[3].u_attr_ram.flip_bit(address, bit_index);
      144: dut.u_bucket.g_slot_ram[0].u_status_ram.flip_bit(address, bit_index);
      145: dut.u_bucket.g_slot_ram[1].u_status_ram.flip_bit(address, bit_index);
      146: dut.u_bucket.g_slot_ram[2].u_status_ram.flip_bit(address, bit_index);
      147: dut.u_bucket.g_slot_ram[3].u_status_ram.flip_bit(address, bit_index);
      176: dut.u_level.u_side.flip_bit(address, bit_index);
      192: dut.u_dispatch.u_payload.u_ram.flip_bit(address, bit_index);
      208: dut.u_level.u_records.flip_identity_bit(address, bit_index);
      default: $fatal(1, "no backdoor path for RAM %0d copy %0d", ram, copy);
    endcase
  endtask

  function automatic logic [511:0] ram_read(int ram, int copy, int unsigned address);
    case (ram * 16 + copy)
      16: return 512'(dut.u_oid.u_ways.g_way[0].g_entry[0].u_ram.backdoor_read_codeword(address));
      17: return 512'(dut.u_oid.u_ways.g_way[0].g_entry[1].u_ram.backdoor_read_codeword(address));
      18: return 512'(dut.u_oid.u_ways.g_way[0].g_entry[2].u_ram.backdoor_read_codeword(address));
      19: return 512'(dut.u_oid.u_ways.g_way[0].g_entry[3].u_ram.backdoor_read_codeword(address));
      20: return 512'(dut.u_oid.u_ways.g_way[1].g_entry[0].u_ram.backdoor_read_codeword(address));
      21: return 512'(dut.u_oid.u_ways.g_way[1].g_entry[1].u_ram.backdoor_read_codeword(address));
      22: return 512'(dut.u_oid.u_ways.g_way[1].g_entry[2].u_ram.backdoor_read_codeword(address));
      23: return 512'(dut.u_oid.u_ways.g_way[1].g_entry[3].u_ram.backdoor_read_codeword(address));
      32: return 512'(dut.u_oid.u_delq.u_queue.g_bank[0].u_ram.backdoor_read(address));
      33: return 512'(dut.u_oid.u_delq.u_queue.g_bank[1].u_ram.backdoor_read(address));
      48: return 512'(dut.u_level.g_bank[0].u_hash.backdoor_read_codeword(address));
      49: return 512'(dut.u_level.g_bank[1].u_hash.backdoor_read_codeword(address));
      64: return 512'(dut.u_level.u_records.backdoor_read_body(address));
      80: return 512'(dut.u_level.u_bitmap.backdoor_read_codeword(address));
      112: return 512'(dut.u_bucket.u_link_ram.backdoor_read_codeword(address));
      128: return 512'(dut.u_bucket.g_slot_ram[0].u_attr_ram.backdoor_read_codeword(address));
      129: return 512'(dut.u_bucket.g_slot_ram[1].u_attr_ram.backdoor_read_codeword(address));
      130: return 512'(dut.u_bucket.g_slot_ram[2].u_attr_ram.backdoor_read_codeword(address));
      131: return 512'(dut.u_bucket.g_slot_ram[3].u_attr_ram.backdoor_read_codeword(address));
      144: return 512'(dut.u_bucket.g_slot_ram[0].u_status_ram.backdoor_read_codeword(address));
      145: return 512'(dut.u_bucket.g_slot_ram[1].u_status_ram.backdoor_read_codeword(address));
      146: return 512'(dut.u_bucket.g_slot_ram[2].u_status_ram.backdoor_read_codeword(address));
      147: return 512'(dut.u_bucket.g_slot_ram[3].u_status_ram.backdoor_read_codeword(address));
      176: return 512'(dut.u_level.u_side.backdoor_read_codeword(address));
      192: return 512'(dut.u_dispatch.u_payload.u_ram.backdoor_read(address));
      208: return 512'(dut.u_level.u_records.backdoor_read_identity(address));
      default: return '0;
    endcase
  endfunction

  // Words as they were left by the last flip, so a restore can flip back
  // exactly the words that the block has not written since
  logic [511:0] flipped_words[bit [47:0]];

  // Flips are served on the falling edge, away from every RAM access
  always @(negedge clk) begin
    logic [ 47:0] key;
    logic [511:0] word_before;
    logic [511:0] word_after;
    logic [511:0] mask;
    if (!ctrl.flip_request) begin
      ctrl.flip_done <= 1'b0;
    end else if (!ctrl.flip_done) begin
      // The delete queue's FIFO checker compares data bit for bit, so it is
      // off from a flip of the queue to its restore. The simulator turns off
      // every assertion, whatever the scope given.
      if (ctrl.flip_ram == RAM_OID_DELETE && !ctrl.flip_restore)
        $assertoff(0, dut.u_oid.u_delq.u_queue);
      if (ctrl.flip_ram == RAM_OID_DELETE && ctrl.flip_restore)
        $asserton(0, dut.u_oid.u_delq.u_queue);
      mask = '0;
      mask[ctrl.flip_bit] = 1'b1;
      if (ctrl.flip_second_bit >= 0) mask[ctrl.flip_second_bit] = 1'b1;
      ctrl.flip_words = 0;
      for (
          int address = ctrl.flip_address; address < ctrl.flip_address + ctrl.flip_count; address++
      ) begin
        key    = {8'(ctrl.flip_ram), 8'(ctrl.flip_copy), 32'(address)};
        word_before = ram_read(ctrl.flip_ram, ctrl.flip_copy, address);
        if (ctrl.flip_restore && (!flipped_words.exists(key) || flipped_words[key] !== word_before))
          continue;
        ram_flip(ctrl.flip_ram, ctrl.flip_copy, address, ctrl.flip_bit);
        if (ctrl.flip_second_bit >= 0)
          ram_flip(ctrl.flip_ram, ctrl.flip_copy, address, ctrl.flip_second_bit);
        word_after = ram_read(ctrl.flip_ram, ctrl.flip_copy, address);
        if (word_after !== (word_before ^ mask)) begin
          ctrl.flip_failures++;
          $display("[%0t] ERROR: flip in RAM %0d copy %0d address %0d did not take", $time,
                   ctrl.flip_ram, ctrl.flip_copy, address);
        end
        if (ctrl.flip_restore) flipped_words.delete(key);
        else flipped_words[key] = word_after;
        ctrl.flip_words++;
      end
      ctrl.flip_done <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (!ctrl.peek_request) begin
      ctrl.peek_done <= 1'b0;
    end else if (!ctrl.peek_done) begin
      if (ctrl.flip_ram == PEEK_BUCKET_FREE_LIST)
        ctrl.peek_word = 512'({
          32'(dut.u_bucket.u_freelist.high_water),
          31'(0),
          dut.u_bucket.u_freelist.list_valid,
          32'(dut.u_bucket.u_freelist.list_count),
          32'(dut.u_bucket.u_freelist.list_head)
        });
      else ctrl.peek_word = ram_read(ctrl.flip_ram, ctrl.flip_copy, ctrl.flip_address);
      ctrl.peek_done <= 1'b1;
    end
  end

  `include "dv/top/tb_top_audit.svh"

  // Watchdog
  longint max_cycles;
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    forever begin
      @(posedge clk);
      if (ctrl.cycle > max_cycles)
        $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
    end
  end

  initial begin
    string   test_name;
    ldw_env  env;
    ldw_test test;
    int      seed;

    ctrl.rst_n            = 1'b0;
    ctrl.flip_request     = 1'b0;
    ctrl.flip_failures    = 0;
    ctrl.peek_request     = 1'b0;
    ctrl.audit_request    = 1'b0;
    ctrl.reset_violations = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "main_path";
    env = new(
        ctrl,
        msg_if,
        rpt_if,
        dlt_if,
        axil_if,
        INSTR_COUNT,
        PART_COUNT,
        BUCKET_COUNT,
        LEVEL_COUNT,
        OID_ROWS
    );
    env.level_sets = LEVEL_SETS;
    env.loopback = $test$plusargs("loopback");
    env.show_expected = $test$plusargs("show_expected");
    env.show_seen = $test$plusargs("show_seen");
    void'($value$plusargs("max_errors=%d", env.sb.max_errors));
    test = make_test(test_name, env);
    if (test == null) test = make_random_test(test_name, env);
    if (test == null) test = make_scoreboard_test(test_name, env);
    if (test == null) test = make_containment_test(test_name, env);
    if (test == null) test = make_probe_cfg_test(test_name, env);
    if (test == null) test = make_probe_flow_test(test_name, env);
    if (test == null) test = make_purge_load_test(test_name, env);
    if (test == null) test = make_delete_load_test(test_name, env);
    if (test == null) test = make_free_order_test(test_name, env);
    if (test == null) test = make_reanchor_order_test(test_name, env);
    if (test == null) test = make_payload_test(test_name, env);
    if (test == null) test = make_level_age_test(test_name, env);
    if (test == null) test = make_commit_order_test(test_name, env);
    if (test == null) test = make_shared_test(test_name, env);
    if (test == null) test = make_recovery_test(test_name, env);
    if (test == null) test = make_held_test(test_name, env);
    if (test == null) test = make_covered_cross_test(test_name, env);
    if (test == null) test = make_mass_done_test(test_name, env);
    if (test == null) test = make_cross_rate_test(test_name, env);
    if (test == null) test = make_done_hold_test(test_name, env);
    if (test == null) test = make_sweep_span_test(test_name, env);
    if (test == null) test = make_counters_test(test_name, env);
    if (test == null) test = make_hash_set_test(test_name, env);
    if (test == null) $fatal(1, "unknown test %s", test_name);
    if ($value$plusargs("test_name=%s", test_name)) test.name = test_name;
    test.run();
    $finish;
  end
endmodule
