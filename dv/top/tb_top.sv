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

  // Backdoor bit flips, routed by RAM identifier
  always @(posedge clk) begin
    ctrl.flip_done <= 1'b0;
    if (ctrl.flip_request) begin
      case (ctrl.flip_ram)
        default: $display("[%0t] note: no backdoor path for RAM %0d", $time, ctrl.flip_ram);
      endcase
      ctrl.flip_done <= 1'b1;
    end
  end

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
    env.loopback = $test$plusargs("loopback");
    env.show_expected = $test$plusargs("show_expected");
    env.show_seen = $test$plusargs("show_seen");
    void'($value$plusargs("max_errors=%d", env.sb.max_errors));
    test = make_test(test_name, env);
    if (test == null) $fatal(1, "unknown test %s", test_name);
    if ($value$plusargs("test_name=%s", test_name)) test.name = test_name;
    test.run();
    $finish;
  end
endmodule
