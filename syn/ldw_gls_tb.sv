// Gate-level smoke test of the synthesized ldw_top
`timescale 1ns / 1ps

module ldw_gls_tb;

  localparam int RESET_CYCLES = 16;
  localparam int CLEAR_TIMEOUT = 20000;
  localparam int MESSAGE_TIMEOUT = 2000;
  localparam int QUIET_CYCLES = 200;
  localparam int QUEUE_DEPTH = 16;

  // Message and record codes
  localparam logic [7:0] MSG_ADD = 8'd1;
  localparam logic [7:0] MSG_CANCEL = 8'd2;
  localparam logic [7:0] SIDE_BUY = 8'd0;
  localparam logic [7:0] SIDE_SELL = 8'd1;
  localparam logic [7:0] REC_ACK_ADD = 8'd1;
  localparam logic [7:0] REC_CANCEL = 8'd3;
  localparam logic [7:0] REC_TRADE = 8'd5;
  localparam logic [7:0] FLAG_TERMINAL = 8'h01;
  localparam logic [7:0] FLAG_TERMINAL_OTHER = 8'h02;
  localparam logic [7:0] FLAG_SELL = 8'h04;
  localparam logic [7:0] INSTRUMENT = 8'd2;

  // Registers
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [31:0] ID_VALUE = 32'h4C44_5701;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [127:0] s_axis_msg_tdata = '0;
  logic [ 15:0] s_axis_msg_tkeep = '0;
  logic         s_axis_msg_tlast = 1'b0;
  logic         s_axis_msg_tvalid = 1'b0;
  logic         s_axis_msg_tready;
  logic [511:0] m_axis_rpt_tdata;
  logic [ 63:0] m_axis_rpt_tkeep;
  logic         m_axis_rpt_tlast;
  logic         m_axis_rpt_tvalid;
  logic         m_axis_rpt_tready = 1'b0;
  logic [127:0] m_axis_dlt_tdata;
  logic         m_axis_dlt_tlast;
  logic         m_axis_dlt_tvalid;
  logic         m_axis_dlt_tready = 1'b0;
  logic [ 15:0] s_axil_awaddr = '0;
  logic [  2:0] s_axil_awprot = '0;
  logic         s_axil_awvalid = 1'b0;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata = '0;
  logic [  3:0] s_axil_wstrb = '0;
  logic         s_axil_wvalid = 1'b0;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready = 1'b0;
  logic [ 15:0] s_axil_araddr = '0;
  logic [  2:0] s_axil_arprot = '0;
  logic         s_axil_arvalid = 1'b0;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready = 1'b0;
  logic         irq_error;

  logic [  8:0] control_outputs;
  logic         checking_outputs = 1'b0;
  logic [255:0] records                  [QUEUE_DEPTH];
  logic [127:0] deltas                   [QUEUE_DEPTH];
  int           record_count = 0;
  int           delta_count = 0;
  int           errors = 0;

  always #1.5625 clk = ~clk;

  ldw_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_msg_tdata (s_axis_msg_tdata),
      .s_axis_msg_tkeep (s_axis_msg_tkeep),
      .s_axis_msg_tlast (s_axis_msg_tlast),
      .s_axis_msg_tvalid(s_axis_msg_tvalid),
      .s_axis_msg_tready(s_axis_msg_tready),
      .m_axis_rpt_tdata (m_axis_rpt_tdata),
      .m_axis_rpt_tkeep (m_axis_rpt_tkeep),
      .m_axis_rpt_tlast (m_axis_rpt_tlast),
      .m_axis_rpt_tvalid(m_axis_rpt_tvalid),
      .m_axis_rpt_tready(m_axis_rpt_tready),
      .m_axis_dlt_tdata (m_axis_dlt_tdata),
      .m_axis_dlt_tlast (m_axis_dlt_tlast),
      .m_axis_dlt_tvalid(m_axis_dlt_tvalid),
      .m_axis_dlt_tready(m_axis_dlt_tready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq_error        (irq_error)
  );

  assign control_outputs = {
    s_axis_msg_tready,
    m_axis_rpt_tvalid,
    m_axis_dlt_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq_error
  };

  task automatic fail(input string message);
    $display("ERROR %0t: %s", $time, message);
    errors++;
  endtask

  // Field packing
  function automatic logic [511:0] order_message(
      input logic [7:0] msg_type, input logic [7:0] side, input logic [63:0] sequence_number,
      input logic [63:0] order_id, input logic [31:0] price, input logic [31:0] quantity,
      input logic [15:0] participant);
    logic [511:0] message;
    message          = '0;
    message[7:0]     = msg_type;
    message[23:16]   = side;
    message[39:32]   = INSTRUMENT;
    message[127:64]  = sequence_number;
    message[191:128] = order_id;
    message[223:192] = price;
    message[255:224] = quantity;
    message[271:256] = participant;
    message[287:272] = participant;
    message[303:288] = participant;
    return message;
  endfunction

  function automatic logic [255:0] report_record(
      input logic [7:0] rec_type, input logic [7:0] flags, input logic [63:0] order_id,
      input logic [63:0] other, input logic [31:0] price, input logic [31:0] quantity);
    logic [255:0] record;
    record          = '0;
    record[7:0]     = rec_type;
    record[15:8]    = flags;
    record[39:32]   = INSTRUMENT;
    record[127:64]  = order_id;
    record[191:128] = other;
    record[223:192] = price;
    record[255:224] = quantity;
    return record;
  endfunction

  function automatic logic [127:0] level_delta(input logic [7:0] side, input logic [31:0] price,
                                               input logic [47:0] total, input logic [15:0] count);
    logic [127:0] delta;
    delta          = '0;
    delta[7:0]     = side;
    delta[15:8]    = INSTRUMENT;
    delta[63:32]   = price;
    delta[111:64]  = total;
    delta[127:112] = count;
    return delta;
  endfunction

  // Control outputs stay known from the end of reset
  always @(posedge clk) begin
    if (checking_outputs && $isunknown(control_outputs)) begin
      fail($sformatf("control output unknown: %b", control_outputs));
    end
  end

  // Report and delta monitors
  always @(posedge clk) begin
    if (checking_outputs && m_axis_rpt_tvalid === 1'b1 && m_axis_rpt_tready) begin
      if (m_axis_rpt_tkeep === {64{1'b1}}) begin
        records[record_count]   <= m_axis_rpt_tdata[255:0];
        records[record_count+1] <= m_axis_rpt_tdata[511:256];
        record_count            <= record_count + 2;
      end else if (m_axis_rpt_tkeep === {32'h0, {32{1'b1}}}) begin
        records[record_count] <= m_axis_rpt_tdata[255:0];
        record_count          <= record_count + 1;
      end else begin
        fail($sformatf("report tkeep %h", m_axis_rpt_tkeep));
      end
    end
    if (checking_outputs && m_axis_dlt_tvalid === 1'b1 && m_axis_dlt_tready) begin
      deltas[delta_count] <= m_axis_dlt_tdata;
      delta_count         <= delta_count + 1;
    end
  end

  task automatic send_message(input logic [511:0] message);
    for (int beat = 0; beat < 4; beat++) begin
      s_axis_msg_tdata  <= message[beat*128+:128];
      s_axis_msg_tkeep  <= '1;
      s_axis_msg_tlast  <= beat == 3;
      s_axis_msg_tvalid <= 1'b1;
      @(posedge clk);
      while (s_axis_msg_tready !== 1'b1) @(posedge clk);
    end
    s_axis_msg_tvalid <= 1'b0;
    s_axis_msg_tlast  <= 1'b0;
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] data);
    s_axil_araddr  <= address;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    @(posedge clk);
    while (s_axil_arready !== 1'b1) @(posedge clk);
    s_axil_arvalid <= 1'b0;
    while (s_axil_rvalid !== 1'b1) @(posedge clk);
    data = s_axil_rdata;
    if (s_axil_rresp !== 2'b00) fail($sformatf("read of %h answered %b", address, s_axil_rresp));
    s_axil_rready <= 1'b0;
    @(posedge clk);
  endtask

  // Sends one message, then waits for its records in order and its deltas in any order
  task automatic exchange(input logic [511:0] message, input logic [255:0] expected_records[],
                          input logic [127:0] expected_deltas[]);
    int first_record;
    int first_delta;
    int cycles;
    bit matched[QUEUE_DEPTH];

    first_record = record_count;
    first_delta  = delta_count;
    send_message(message);

    cycles = 0;
    while ((record_count < first_record + expected_records.size() ||
            delta_count < first_delta + expected_deltas.size()) && cycles < MESSAGE_TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    repeat (QUIET_CYCLES) @(posedge clk);

    if (record_count != first_record + expected_records.size()) begin
      fail($sformatf(
           "message %h: %0d records, expected %0d",
           message[127:0],
           record_count - first_record,
           expected_records.size()
           ));
    end
    if (delta_count != first_delta + expected_deltas.size()) begin
      fail($sformatf(
           "message %h: %0d deltas, expected %0d",
           message[127:0],
           delta_count - first_delta,
           expected_deltas.size()
           ));
    end

    foreach (expected_records[i]) begin
      if (first_record + i < record_count && records[first_record+i] !== expected_records[i]) begin
        fail($sformatf(
             "record %0d is %h, expected %h",
             first_record + i,
             records[first_record+i],
             expected_records[i]
             ));
      end
    end

    foreach (matched[i]) matched[i] = 1'b0;
    foreach (expected_deltas[i]) begin
      bit found;
      found = 1'b0;
      for (int d = first_delta; d < delta_count; d++) begin
        if (!found && !matched[d] && deltas[d] === expected_deltas[i]) begin
          matched[d] = 1'b1;
          found = 1'b1;
        end
      end
      if (!found) fail($sformatf("delta %h not seen", expected_deltas[i]));
    end
  endtask

  initial begin
    logic [ 31:0] data;
    logic [255:0] add_records  [];
    logic [127:0] add_deltas   [];
    logic [255:0] cross_records[];
    logic [127:0] cross_deltas [];
    int           cycles;

    // Reset from unknown state
    repeat (RESET_CYCLES) @(posedge clk);
    if (control_outputs !== '0) fail($sformatf("control outputs in reset: %b", control_outputs));
    checking_outputs = 1'b1;
    rst_n <= 1'b1;
    m_axis_rpt_tready <= 1'b1;
    m_axis_dlt_tready <= 1'b1;

    // Clear
    cycles = 0;
    while (s_axis_msg_tready !== 1'b1 && cycles < CLEAR_TIMEOUT) begin
      @(posedge clk);
      cycles++;
    end
    if (s_axis_msg_tready !== 1'b1) fail("tready never rose after reset");
    $display("clear took %0d cycles", cycles);

    read_register(REG_ID, data);
    if (data !== ID_VALUE) fail($sformatf("ID reads %h", data));
    read_register(REG_STATUS, data);
    if (data[0] !== 1'b1) fail($sformatf("STATUS reads %h", data));

    // Two resting sells
    add_records = new[1];
    add_deltas = new[1];
    add_records[0] = report_record(REC_ACK_ADD, FLAG_SELL, 40, 1, 1010, 100);
    add_deltas[0] = level_delta(SIDE_SELL, 1010, 100, 1);
    exchange(order_message(MSG_ADD, SIDE_SELL, 1, 40, 1010, 100, 9), add_records, add_deltas);

    add_records[0] = report_record(REC_ACK_ADD, FLAG_SELL, 41, 2, 1012, 50);
    add_deltas[0]  = level_delta(SIDE_SELL, 1012, 50, 1);
    exchange(order_message(MSG_ADD, SIDE_SELL, 2, 41, 1012, 50, 9), add_records, add_deltas);

    // Buy 300 at 1011 takes order 40 and rests 200
    cross_records = new[2];
    cross_deltas = new[2];
    cross_records[0] = report_record(REC_ACK_ADD, 8'h00, 77, 3, 1011, 300);
    cross_records[1] = report_record(REC_TRADE, FLAG_TERMINAL_OTHER, 77, 40, 1010, 100);
    cross_deltas[0] = level_delta(SIDE_SELL, 1010, 0, 0);
    cross_deltas[1] = level_delta(SIDE_BUY, 1011, 200, 1);
    exchange(order_message(MSG_ADD, SIDE_BUY, 3, 77, 1011, 300, 5), cross_records, cross_deltas);

    // Cancel of the remainder
    add_records[0] = report_record(REC_CANCEL, FLAG_TERMINAL, 77, 4, 1011, 200);
    add_deltas[0]  = level_delta(SIDE_BUY, 1011, 0, 0);
    exchange(order_message(MSG_CANCEL, SIDE_BUY, 4, 77, 0, 0, 0), add_records, add_deltas);

    if (errors == 0) begin
      $display("PASS gls");
    end else begin
      $display("FAIL gls: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #1ms;
    $display("FAIL gls: time-out");
    $finish;
  end

endmodule
