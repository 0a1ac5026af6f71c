// Report unit testbench
module tb_ldw_report;
  import ldw_pkg::*;

  localparam int REC_PORTS = 4;
  localparam int DLT_PORTS = 3;
  localparam int WATCHDOG_CYCLES = 400000;

  logic                             clk;
  logic                             rst_n;
  logic      [      RPT_BEAT_W-1:0] rpt_tdata;
  logic      [    RPT_BEAT_W/8-1:0] rpt_tkeep;
  logic                             rpt_tlast;
  logic                             rpt_tvalid;
  logic                             rpt_tready;
  logic      [         DELTA_W-1:0] dlt_tdata;
  logic                             dlt_tlast;
  logic                             dlt_tvalid;
  logic                             dlt_tready;
  logic                             rpt_snoop_valid;
  rec_beat_t                        rpt_snoop_beat;
  logic      [RECORDS_PER_BEAT-1:0] mc_seen_valid;
  gen_t      [RECORDS_PER_BEAT-1:0] mc_seen_generation;

  ldw_rec_if rec_port[REC_PORTS] ();
  ldw_dlt_if dlt_port[DLT_PORTS] ();

  ldw_report dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dispatch_rec      (rec_port[0].consumer),
      .update_rec        (rec_port[1].consumer),
      .walk_rec          (rec_port[2].consumer),
      .purge_rec         (rec_port[3].consumer),
      .update_dlt        (dlt_port[0].consumer),
      .walk_dlt          (dlt_port[1].consumer),
      .purge_dlt         (dlt_port[2].consumer),
      .m_axis_rpt_tdata  (rpt_tdata),
      .m_axis_rpt_tkeep  (rpt_tkeep),
      .m_axis_rpt_tlast  (rpt_tlast),
      .m_axis_rpt_tvalid (rpt_tvalid),
      .m_axis_rpt_tready (rpt_tready),
      .m_axis_dlt_tdata  (dlt_tdata),
      .m_axis_dlt_tlast  (dlt_tlast),
      .m_axis_dlt_tvalid (dlt_tvalid),
      .m_axis_dlt_tready (dlt_tready),
      .rpt_snoop_valid   (rpt_snoop_valid),
      .rpt_snoop_beat    (rpt_snoop_beat),
      .mc_seen_valid     (mc_seen_valid),
      .mc_seen_generation(mc_seen_generation)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Traffic state
  rec_beat_t rec_to_send      [REC_PORTS][$];
  rec_beat_t rec_expected     [REC_PORTS][$];
  delta_t    dlt_to_send      [DLT_PORTS][$];
  delta_t    dlt_expected     [DLT_PORTS][$];
  int        accept_cycle     [longint];
  int        producer_percent;
  int        ready_percent;
  int        cycle;
  int        errors;
  int        rec_out;
  int        dlt_out;
  int        last_rec_accept;
  int        last_dlt_accept;
  int        out_beats;
  int        busy_cycles;
  int        min_latency;
  logic      in_reset;

  // Producers
  for (genvar p = 0; p < REC_PORTS; p++) begin : g_rec
    always @(posedge clk) begin
      if (in_reset) begin
        rec_port[p].valid <= 1'b0;
      end else begin
        if (rec_port[p].valid && rec_port[p].ready) begin
          rec_expected[p].push_back(rec_to_send[p].pop_front());
          for (int r = 0; r < rec_port[p].beat.count; r++) begin
            accept_cycle[longint'(rec_port[p].beat.records[r].order_id)] = cycle;
          end
        end
        if (rec_port[p].valid && !rec_port[p].ready) begin
          rec_port[p].valid <= 1'b1;
        end else if (rec_to_send[p].size() != 0 && $urandom_range(99) < producer_percent) begin
          rec_port[p].valid <= 1'b1;
          rec_port[p].beat  <= rec_to_send[p][0];
        end else begin
          rec_port[p].valid <= 1'b0;
          rec_port[p].beat  <= rec_beat_t'({$urandom(), $urandom()});
        end
      end
    end
  end

  for (genvar p = 0; p < DLT_PORTS; p++) begin : g_dlt
    always @(posedge clk) begin
      if (in_reset) begin
        dlt_port[p].valid <= 1'b0;
      end else begin
        if (dlt_port[p].valid && dlt_port[p].ready) begin
          dlt_expected[p].push_back(dlt_to_send[p].pop_front());
          accept_cycle[longint'({1'b1, dlt_port[p].delta.price})] = cycle;
        end
        if (dlt_port[p].valid && !dlt_port[p].ready) begin
          dlt_port[p].valid <= 1'b1;
        end else if (dlt_to_send[p].size() != 0 && $urandom_range(99) < producer_percent) begin
          dlt_port[p].valid <= 1'b1;
          dlt_port[p].delta <= dlt_to_send[p][0];
        end else begin
          dlt_port[p].valid <= 1'b0;
        end
      end
    end
  end

  // MASS_CANCEL snoop in the cycle after acceptance, at most one producer
  // beat per cycle
  logic [RECORDS_PER_BEAT-1:0] want_valid;
  gen_t [RECORDS_PER_BEAT-1:0] want_generation;

  always @(posedge clk) begin
    if (!rst_n) begin
      want_valid = '0;
    end else begin
      int accepted;
      for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
        if (mc_seen_valid[r] != want_valid[r]
            || (want_valid[r] && mc_seen_generation[r] != want_generation[r])) begin
          $display("ERROR mass-cancel snoop lane %0d", r);
          errors++;
        end
      end
      accepted = 0;
      want_valid = '0;
      want_generation = '0;
      for (int p = 0; p < REC_PORTS; p++) begin
        rec_beat_t beat;
        logic handshake;
        case (p)
          0: begin
            handshake = rec_port[0].valid && rec_port[0].ready;
            beat = rec_port[0].beat;
          end
          1: begin
            handshake = rec_port[1].valid && rec_port[1].ready;
            beat = rec_port[1].beat;
          end
          2: begin
            handshake = rec_port[2].valid && rec_port[2].ready;
            beat = rec_port[2].beat;
          end
          default: begin
            handshake = rec_port[3].valid && rec_port[3].ready;
            beat = rec_port[3].beat;
          end
        endcase
        if (handshake) begin
          accepted++;
          for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
            want_valid[r] = r < int'(beat.count) && beat.records[r].rec_type == REC_MASS_CANCEL;
            want_generation[r] = beat.records[r].other[GEN_W-1:0];
          end
        end
      end
      if (accepted > 1) begin
        $display("ERROR %0d record beats accepted in one cycle", accepted);
        errors++;
      end
    end
  end

  // Snoop, one cycle after each transfer
  logic      snoop_due;
  rec_beat_t snoop_want;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_due <= 1'b0;
    end else begin
      if (snoop_due) begin
        if (!rpt_snoop_valid || rpt_snoop_beat.count != snoop_want.count
            || rpt_snoop_beat.records[0] != snoop_want.records[0]
            || (snoop_want.count == 2 && rpt_snoop_beat.records[1] != snoop_want.records[1])) begin
          $display("ERROR report snoop differs");
          errors++;
        end
      end else if (rpt_snoop_valid) begin
        $display("ERROR report snoop without a transfer");
        errors++;
      end
      snoop_due <= rpt_tvalid && rpt_tready;
      snoop_want.count <= (rpt_tkeep == '1) ? 2'd2 : 2'd1;
      snoop_want.records <= rpt_tdata;
    end
  end

  // Output checks
  function automatic int producer_of(order_id_t id);
    return int'(id[63:56]);
  endfunction

  always @(posedge clk) begin
    rpt_tready <= $urandom_range(99) < ready_percent;
    dlt_tready <= $urandom_range(99) < ready_percent;
    if (rst_n) begin
      cycle <= cycle + 1;
      if (rpt_tvalid) busy_cycles <= busy_cycles + 1;
      if (rpt_tvalid && rpt_tready) begin
        rec_beat_t got;
        int count;
        int p;
        out_beats <= out_beats + 1;
        count = (rpt_tkeep == '1) ? 2 : 1;
        if (rpt_tkeep != '1 && rpt_tkeep != {32'h0, 32'hFFFF_FFFF}) begin
          $display("ERROR tkeep %h", rpt_tkeep);
          errors++;
        end
        if (count == 1 && rpt_tdata[RPT_BEAT_W-1:RECORD_W] != '0) begin
          $display("ERROR upper half not clear on a single record");
          errors++;
        end
        if (rpt_tlast !== 1'b1) begin
          $display("ERROR tlast low");
          errors++;
        end
        got.count   = 2'(count);
        got.records = rpt_tdata;
        if (count == 1) got.records[1] = '0;
        p = producer_of(got.records[0].order_id);
        if (p >= REC_PORTS || rec_expected[p].size() == 0) begin
          $display("ERROR record %h not expected", got.records[0].order_id);
          errors++;
        end else begin
          rec_beat_t want;
          want = rec_expected[p].pop_front();
          if (want.count == 1) want.records[1] = '0;
          if (got != want) begin
            $display("ERROR port %0d beat %h expected %h", p, got.records[0].order_id,
                     want.records[0].order_id);
            errors++;
          end
          if (accept_cycle[longint'(got.records[0].order_id)] < last_rec_accept) begin
            $display("ERROR record %h taken in cycle %0d left after one taken in %0d",
                     got.records[0].order_id, accept_cycle[longint'(got.records[0].order_id)],
                     last_rec_accept);
            errors++;
          end
          last_rec_accept <= accept_cycle[longint'(got.records[0].order_id)];
          if (cycle - accept_cycle[longint'(got.records[0].order_id)] < min_latency) begin
            min_latency <= cycle - accept_cycle[longint'(got.records[0].order_id)];
          end
        end
        rec_out <= rec_out + count;
      end
      if (dlt_tvalid && dlt_tready) begin
        delta_t got;
        int p;
        got = delta_t'(dlt_tdata);
        p   = int'(got.instrument);
        if (p >= DLT_PORTS || dlt_expected[p].size() == 0) begin
          $display("ERROR delta %h not expected", got.price);
          errors++;
        end else begin
          if (got != dlt_expected[p][0]) begin
            $display("ERROR delta port %0d %h expected %h", p, got.price, dlt_expected[p][0].price);
            errors++;
          end
          void'(dlt_expected[p].pop_front());
          if (accept_cycle[longint'({1'b1, got.price})] < last_dlt_accept) begin
            $display("ERROR delta out of acceptance order");
            errors++;
          end
          last_dlt_accept <= accept_cycle[longint'({1'b1, got.price})];
        end
        if (dlt_tlast !== 1'b1) begin
          $display("ERROR delta tlast low");
          errors++;
        end
        dlt_out <= dlt_out + 1;
      end
    end
  end

  // Stimulus
  int serial;

  function automatic void queue_records(input int beats_per_port, input int one_percent);
    rec_beat_t beat;
    for (int n = 0; n < beats_per_port; n++) begin
      for (int p = 0; p < REC_PORTS; p++) begin
        beat = '0;
        beat.count = ($urandom_range(99) < one_percent) ? 2'd1 : 2'd2;
        for (int r = 0; r < 2; r++) begin
          beat.records[r] = record_t'({
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom()
          });
          beat.records[r].order_id = {8'(p), 24'(r), 32'(serial)};
          beat.records[r].rec_type = 8'($urandom_range(1, 11));
          beat.records[r].flags = 8'($urandom_range(0, 7));
          if ($urandom_range(0, 3) == 0) beat.records[r].rec_type = REC_MASS_CANCEL;
        end
        if (beat.count == 1) beat.records[1] = record_t'({8{$urandom()}});
        serial++;
        rec_to_send[p].push_back(beat);
      end
    end
  endfunction

  function automatic void queue_deltas(input int deltas_per_port);
    delta_t delta;
    for (int n = 0; n < deltas_per_port; n++) begin
      for (int p = 0; p < DLT_PORTS; p++) begin
        delta = delta_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        delta.instrument = 8'(p);
        delta.side = 8'($urandom_range(0, 1));
        delta.reserved = '0;
        delta.price = 32'(serial);
        serial++;
        dlt_to_send[p].push_back(delta);
      end
    end
  endfunction

  function automatic int outstanding();
    int total;
    total = 0;
    for (int p = 0; p < REC_PORTS; p++) total += rec_to_send[p].size() + rec_expected[p].size();
    for (int p = 0; p < DLT_PORTS; p++) total += dlt_to_send[p].size() + dlt_expected[p].size();
    return total;
  endfunction

  task automatic wait_drain();
    int guard;
    guard = 0;
    while (outstanding() != 0 && guard < WATCHDOG_CYCLES) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= WATCHDOG_CYCLES) begin
      $display("ERROR watchdog with %0d beats outstanding", outstanding());
      errors++;
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    for (int p = 0; p < REC_PORTS; p++) begin
      rec_to_send[p].delete();
      rec_expected[p].delete();
    end
    for (int p = 0; p < DLT_PORTS; p++) begin
      dlt_to_send[p].delete();
      dlt_expected[p].delete();
    end
    last_rec_accept = 0;
    last_dlt_accept = 0;
    @(negedge clk);
    in_reset = 1'b0;
    rst_n = 1'b1;
  endtask

  string test_name;
  string scenario;

  initial begin
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    serial = 1;
    rec_out = 0;
    dlt_out = 0;
    out_beats = 0;
    busy_cycles = 0;
    min_latency = 1000;
    producer_percent = 50;
    ready_percent = 50;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "report_order";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    apply_reset(4);
    case (scenario)
      "report_order": begin
        queue_records(500, 30);
        queue_deltas(500);
        wait_drain();
        producer_percent = 100;
        ready_percent = 20;
        queue_records(300, 50);
        queue_deltas(300);
        wait_drain();
        producer_percent = 20;
        ready_percent = 95;
        queue_records(300, 10);
        queue_deltas(300);
      end
      "report_rate": begin
        producer_percent = 100;
        ready_percent = 100;
        queue_records(500, 0);
        queue_deltas(100);
        wait_drain();
        if (busy_cycles > out_beats + 2) begin
          $display("ERROR %0d busy cycles for %0d beats", busy_cycles, out_beats);
          errors++;
        end
      end
      "report_reset": begin
        producer_percent = 80;
        ready_percent = 30;
        queue_records(200, 30);
        queue_deltas(200);
        repeat (300) @(posedge clk);
        apply_reset(3);
        queue_records(100, 30);
        queue_deltas(100);
        wait_drain();
        queue_records(50, 30);
        queue_deltas(50);
        repeat (40) @(posedge clk);
        apply_reset(1);
        queue_records(100, 30);
        queue_deltas(100);
      end
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase
    wait_drain();
    $display("%0d records and %0d deltas out in %0d cycles, shortest latency %0d cycles", rec_out,
             dlt_out, cycle, min_latency);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
