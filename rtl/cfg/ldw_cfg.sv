// Configuration and status. An AXI4-Lite slave with independent AW and W
// holding registers executes one write when both are present and one read
// per address, each answered from a registered response. The control and
// status registers live here, and the tables, counters and error log are
// separate blocks that decode their own address ranges.
module ldw_cfg
  import ldw_pkg::*;
#(
    // Reduced sizes shadow the package's full sizes on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    parameter int PART_COUNT = ldw_pkg::PART_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int INGRESS_DEPTH = 4,
    localparam int HELD_W = $clog2(INGRESS_DEPTH + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic               [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    // Protection bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [              2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   s_axil_awvalid,
    output logic                                   s_axil_awready,
    input  logic               [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic               [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                                   s_axil_wvalid,
    output logic                                   s_axil_wready,
    output logic               [              1:0] s_axil_bresp,
    output logic                                   s_axil_bvalid,
    input  logic                                   s_axil_bready,
    input  logic               [  AXIL_ADDR_W-1:0] s_axil_araddr,
    // Protection bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   s_axil_arvalid,
    output logic                                   s_axil_arready,
    output logic               [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic               [              1:0] s_axil_rresp,
    output logic                                   s_axil_rvalid,
    input  logic                                   s_axil_rready,
    output logic                                   irq_error,
           ldw_table_if.owner                      tables,
           ldw_reanchor_if.cfg                     reanchor,
           ldw_ecc_if.sink                         oid_ecc,
           ldw_ecc_if.sink                         level_ecc,
           ldw_ecc_if.sink                         bucket_ecc,
           ldw_ecc_if.sink                         dispatch_ecc,
    input  logic                                   clear_done,
    input  logic                                   oid_lost,
    input  logic                                   background_loss,
    input  logic                                   oid_entry_lost,
    input  logic                                   lost_valid,
    input  logic               [CHAIN_COUNT_W-1:0] lost_buckets,
    input  logic               [LEVEL_COUNT_W-1:0] lost_orders,
    input  logic                                   level_loss_valid,
    input  loss_t                                  level_loss,
    input  logic                                   bucket_loss_valid,
    input  loss_t                                  bucket_loss,
    output logic               [  INSTR_COUNT-1:0] fault_halt_mask,
    input  logic                                   recovery_open,
    input  gen_t                                   generation,
    input  logic                                   framing_error,
    input  logic                                   sequence_gap,
    input  seq_t                                   gap_sequence,
    input  logic               [              3:0] msg_count,
    input  seq_t                                   last_sequence,
    input  logic               [       HELD_W-1:0] held_count,
    // Only the checker reads this, because msg_watch shows each departure a
    // cycle earlier
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                   held_left,
    /* verilator lint_on UNUSEDSIGNAL */
           ldw_msg_if.monitor                      msg_watch,
    input  logic                                   rpt_snoop_valid,
    input  rec_beat_t                              rpt_snoop_beat
);

  localparam int ECC_PORTS = 4;
  localparam int INT_BITS = 7;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [AXIL_DATA_W-1:0] BLOCK_ID = 32'h4C44_5701;

  // Register addresses
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTRL = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EPOCH = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_INT_STATUS = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_INT_ENABLE = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_GENERATION = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LAST_SEQ_LO = 16'h001C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LAST_SEQ_HI = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REANCHOR_TARGET = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REANCHOR_PRICE = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REANCHOR_CTRL = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LOST_BUCKETS = 16'h0050;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LOST_ORDERS = 16'h0054;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LOST_OID_ENTRIES = 16'h0058;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LOST_LEVELS = 16'h005C;

  // Interrupt bits
  localparam int INT_ECC_UNCORRECTABLE = 0;
  localparam int INT_ECC_CORRECTED = 1;
  localparam int INT_SEQ_GAP = 2;
  localparam int INT_FRAMING = 3;
  localparam int INT_ERRLOG_OVERFLOW = 4;
  localparam int INT_OID_LOST = 5;
  localparam int INT_SHARED_FAULT = 6;

  function automatic logic [AXIL_DATA_W-1:0] merge(logic [AXIL_DATA_W-1:0] old_value,
                                                   logic [AXIL_DATA_W-1:0] new_value,
                                                   logic [AXIL_DATA_W/8-1:0] strobe);
    logic [AXIL_DATA_W-1:0] value;
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      value[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return value;
  endfunction

  // ECC sinks as arrays
  logic       [ECC_PORTS-1:0] ecc_valid;
  ecc_event_t [ECC_PORTS-1:0] ecc_event;

  assign ecc_valid = {dispatch_ecc.valid, bucket_ecc.valid, level_ecc.valid, oid_ecc.valid};
  assign ecc_event = {dispatch_ecc.ecc, bucket_ecc.ecc, level_ecc.ecc, oid_ecc.ecc};

  // Write channel holding registers
  logic                     aw_full;
  logic [  AXIL_ADDR_W-1:0] aw_address;
  logic                     w_full;
  logic [  AXIL_DATA_W-1:0] w_data;
  logic [AXIL_DATA_W/8-1:0] w_strobe;
  logic                     b_full;
  logic [              1:0] b_resp;
  logic                     write_fire;
  logic                     write_error;

  assign s_axil_awready = rst_n && !aw_full;
  assign s_axil_wready = rst_n && !w_full;
  assign s_axil_bvalid = rst_n && b_full;
  assign s_axil_bresp = b_resp;

  // A write waits for an empty response register rather than for bready, to
  // keep the port's input off the paths into the register banks. The next
  // address cannot arrive sooner, so with bready high the rate is unchanged.
  assign write_fire = aw_full && w_full && !b_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      b_full  <= 1'b0;
      b_resp  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full <= 1'b1;
      end else if (write_fire) begin
        aw_full <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full <= 1'b1;
      end else if (write_fire) begin
        w_full <= 1'b0;
      end
      if (write_fire) begin
        b_full <= 1'b1;
        b_resp <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        b_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_address <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data   <= s_axil_wdata;
      w_strobe <= s_axil_wstrb;
    end
  end

  // Read channel
  logic                   ar_full;
  logic [AXIL_ADDR_W-1:0] ar_address;
  logic                   r_full;
  logic [AXIL_DATA_W-1:0] r_data;
  logic [            1:0] r_resp;
  logic                   read_fire;
  logic                   read_hit;
  logic [AXIL_DATA_W-1:0] read_data;

  assign s_axil_arready = rst_n && !ar_full;
  assign s_axil_rvalid = rst_n && r_full;
  assign s_axil_rdata = r_data;
  assign s_axil_rresp = r_resp;
  assign read_fire = ar_full && (!r_full || s_axil_rready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
      r_full  <= 1'b0;
      r_data  <= '0;
      r_resp  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full <= 1'b1;
      end else if (read_fire) begin
        ar_full <= 1'b0;
      end
      if (read_fire) begin
        r_full <= 1'b1;
        r_data <= read_hit ? read_data : '0;
        r_resp <= read_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        r_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_address <= s_axil_araddr;
    end
  end

  // Control registers
  logic                               commit_request;
  logic                               commit_pending;
  logic                               commit_write;
  logic                               commit_behind;
  logic                               commit_blocked;
  epoch_t                             epoch;
  logic                               counter_clear;
  logic             [   INT_BITS-1:0] int_status;
  logic             [   INT_BITS-1:0] int_enable;
  logic             [   INT_BITS-1:0] int_set;
  logic             [   INT_BITS-1:0] int_clear;
  logic                               oid_lost_q;
  logic                               oid_lost_sticky;
  logic                               loss_event;
  logic                               background_lost_q;
  logic                               background_loss_event;
  logic                               errlog_overflow;
  logic                               overflow_sticky;
  logic                               shared_fault;
  logic                               shared_sticky;
  logic                               irq_q;
  logic             [    INSTR_W-1:0] target_instrument;
  side_e                              target_side;
  price_t                             target_price;
  logic                               reanchor_busy;
  logic                               reanchor_done;
  logic                               reanchor_sent;
  reanchor_result_e                   reanchor_result;

  // Write decode of the control registers
  logic                               misc_write_hit;
  logic                               misc_write_error;
  logic             [   INT_BITS-1:0] strobed;
  logic             [AXIL_DATA_W-1:0] target_value;
  logic                               go;

  assign strobed = INT_BITS'(merge('0, w_data, w_strobe));
  assign target_value = merge({23'd0, target_side, target_instrument}, w_data, w_strobe);
  assign go = strobed[0];

  always_comb begin
    misc_write_hit   = 1'b1;
    misc_write_error = 1'b0;
    case (aw_address[AXIL_ADDR_W-1:2])
      ADDR_ID[AXIL_ADDR_W-1:2], ADDR_STATUS[AXIL_ADDR_W-1:2], ADDR_EPOCH[AXIL_ADDR_W-1:2],
          ADDR_GENERATION[AXIL_ADDR_W-1:2], ADDR_LAST_SEQ_LO[AXIL_ADDR_W-1:2],
          ADDR_LAST_SEQ_HI[AXIL_ADDR_W-1:2], ADDR_LOST_BUCKETS[AXIL_ADDR_W-1:2],
          ADDR_LOST_ORDERS[AXIL_ADDR_W-1:2], ADDR_LOST_OID_ENTRIES[AXIL_ADDR_W-1:2],
          ADDR_LOST_LEVELS[AXIL_ADDR_W-1:2]:
      misc_write_error = 1'b1;
      ADDR_CTRL[AXIL_ADDR_W-1:2], ADDR_INT_STATUS[AXIL_ADDR_W-1:2],
          ADDR_INT_ENABLE[AXIL_ADDR_W-1:2], ADDR_REANCHOR_PRICE[AXIL_ADDR_W-1:2]:
      ;
      ADDR_REANCHOR_TARGET[AXIL_ADDR_W-1:2]:
      misc_write_error = int'(target_value[INSTR_W-1:0]) >= INSTR_COUNT;
      ADDR_REANCHOR_CTRL[AXIL_ADDR_W-1:2]: misc_write_error = go && reanchor_busy;
      default: misc_write_hit = 1'b0;
    endcase
  end

  // The byte offset inside a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic write_to(logic [AXIL_ADDR_W-1:0] address);
    /* verilator lint_on UNUSEDSIGNAL */
    return write_fire && !write_error && aw_address[AXIL_ADDR_W-1:2] == address[AXIL_ADDR_W-1:2];
  endfunction

  assign counter_clear = write_to(ADDR_CTRL) && strobed[1];
  assign commit_write  = write_to(ADDR_CTRL) && strobed[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_request <= 1'b0;
      int_enable <= '0;
      target_instrument <= '0;
      target_side <= SIDE_BUY;
      target_price <= '0;
    end else begin
      if ((commit_write || commit_behind) && !commit_blocked) begin
        commit_request <= 1'b1;
      end else if (tables.commit_apply) begin
        commit_request <= 1'b0;
      end
      if (write_to(ADDR_INT_ENABLE)) begin
        int_enable <= INT_BITS'(merge(AXIL_DATA_W'(int_enable), w_data, w_strobe));
      end
      if (write_to(ADDR_REANCHOR_TARGET)) begin
        target_instrument <= target_value[INSTR_W-1:0];
        target_side <= side_e'(target_value[INSTR_W]);
      end
      if (write_to(ADDR_REANCHOR_PRICE)) begin
        target_price <= merge(target_price, w_data, w_strobe);
      end
    end
  end

  // Interrupt status, a new event wins over a clear
  assign loss_event = oid_lost && !oid_lost_q;

  // A foreground loss is reported by its FAULT record, so only a background
  // loss gets an error log entry of its own
  assign background_loss_event = background_loss && !background_lost_q;

  always_comb begin
    int_set = '0;
    for (int p = 0; p < ECC_PORTS; p++) begin
      if (ecc_valid[p]) begin
        int_set[INT_ECC_UNCORRECTABLE] |= ecc_event[p].uncorrectable;
        int_set[INT_ECC_CORRECTED] |= !ecc_event[p].uncorrectable;
      end
    end
    int_set[INT_SEQ_GAP] = sequence_gap;
    int_set[INT_FRAMING] = framing_error;
    int_set[INT_ERRLOG_OVERFLOW] = errlog_overflow;
    int_set[INT_OID_LOST] = loss_event;
    int_set[INT_SHARED_FAULT] = shared_fault;
    int_clear = write_to(ADDR_INT_STATUS) ? strobed : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status <= '0;
      oid_lost_q <= 1'b0;
      oid_lost_sticky <= 1'b0;
      background_lost_q <= 1'b0;
      overflow_sticky <= 1'b0;
      shared_sticky <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
      oid_lost_q <= oid_lost;
      background_lost_q <= background_loss;
      oid_lost_sticky <= oid_lost_sticky || oid_lost;
      shared_sticky <= shared_sticky || shared_fault;
      if (errlog_overflow) begin
        overflow_sticky <= 1'b1;
      end else if (int_clear[INT_ERRLOG_OVERFLOW]) begin
        overflow_sticky <= 1'b0;
      end
      irq_q <= |(int_status & int_enable);
    end
  end

  assign irq_error = irq_q && rst_n;

  // Re-anchor command, sent once the clear is done, result from update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reanchor_busy   <= 1'b0;
      reanchor_done   <= 1'b0;
      reanchor_sent   <= 1'b0;
      reanchor_result <= reanchor_result_e'(3'd0);
    end else begin
      if (write_to(ADDR_REANCHOR_CTRL) && go) begin
        reanchor_busy <= 1'b1;
        reanchor_done <= 1'b0;
        reanchor_sent <= 1'b0;
      end else begin
        if (reanchor.cmd_valid && reanchor.cmd_ready) begin
          reanchor_sent <= 1'b1;
        end
        if (reanchor.result_valid && reanchor_busy) begin
          reanchor_busy   <= 1'b0;
          reanchor_done   <= 1'b1;
          reanchor_result <= reanchor.result;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_to(ADDR_REANCHOR_CTRL) && go) begin
      reanchor.cmd_instrument <= target_instrument;
      reanchor.cmd.side <= target_side;
      reanchor.cmd.anchor <= target_price;
    end
  end

  // Messages ahead of the re-anchor. A message complete in the ingress at the
  // GO write must enter dispatch first, so we load the ingress count at the
  // write and send the command once that many have left. Messages taken
  // later are not counted and cannot hold the command back.
  //
  // cmd_valid leaves from a register, so we count each departure in the
  // cycle of its handshake rather than on held_left a cycle later. The
  // command is then offered in the cycle after the last counted message
  // went, as with the count taken from held_left, and no later message can
  // get ahead of it.
  logic              held_pop;
  logic              reanchor_go;
  logic              command_next;
  logic              commit_before_go;
  logic [HELD_W-1:0] ahead;
  logic [HELD_W-1:0] ahead_start;
  logic [HELD_W-1:0] ahead_next;
  logic              command_valid;

  assign held_pop = msg_watch.valid && msg_watch.ready;
  assign reanchor_go = write_to(ADDR_REANCHOR_CTRL) && go;
  assign ahead_start = reanchor_go ? held_count : ahead;
  assign ahead_next = ahead_start - HELD_W'(held_pop && ahead_start != '0);
  assign command_next = reanchor_go || (reanchor_busy && !reanchor_sent
      && !(reanchor.cmd_valid && reanchor.cmd_ready) && !reanchor.result_valid);

  // A commit written before GO lands ahead of the command
  assign commit_before_go = commit_request && !tables.commit_apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead <= '0;
      command_valid <= 1'b0;
    end else begin
      ahead <= ahead_next;
      command_valid <= command_next && clear_done && ahead_next == '0 && !commit_before_go;
    end
  end

  assign reanchor.cmd_valid = command_valid;

  // Commits behind the re-anchor. A commit written after GO waits until the
  // command has its snapshot. Taking the command is not enough, because it
  // can wait in the dispatch input register or skid and snapshots only when
  // it enters the queue. Dispatch pulses sequenced in the cycle after the
  // snapshot, and we release the commit then, or at the result.
  logic reanchor_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reanchor_passed <= 1'b0;
    end else if (reanchor_go) begin
      reanchor_passed <= 1'b0;
    end else if (reanchor.sequenced) begin
      reanchor_passed <= 1'b1;
    end
  end

  assign commit_blocked = reanchor_busy && !reanchor_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_behind <= 1'b0;
    end else if (commit_write && commit_blocked) begin
      commit_behind <= 1'b1;
    end else if (!commit_blocked) begin
      commit_behind <= 1'b0;
    end
  end

  // Storage loss counters
  logic [AXIL_DATA_W-1:0] bucket_losses;
  logic [AXIL_DATA_W-1:0] order_losses;
  logic [AXIL_DATA_W-1:0] entry_losses;
  logic [AXIL_DATA_W-1:0] level_losses;

  ldw_cfg_losses u_losses (
      .clk              (clk),
      .rst_n            (rst_n),
      .lost_valid       (lost_valid),
      .lost_buckets     (lost_buckets),
      .lost_orders      (lost_orders),
      .oid_entry_lost   (oid_entry_lost),
      .level_loss_valid (level_loss_valid),
      .level_loss       (level_loss),
      .bucket_loss_valid(bucket_loss_valid),
      .bucket_loss      (bucket_loss),
      .bucket_losses    (bucket_losses),
      .order_losses     (order_losses),
      .entry_losses     (entry_losses),
      .level_losses     (level_losses)
  );

  // Read mux of the control registers
  logic                   misc_read_hit;
  logic [AXIL_DATA_W-1:0] misc_read_data;

  always_comb begin
    misc_read_hit  = 1'b1;
    misc_read_data = '0;
    case (ar_address[AXIL_ADDR_W-1:2])
      ADDR_ID[AXIL_ADDR_W-1:2]: misc_read_data = BLOCK_ID;
      ADDR_CTRL[AXIL_ADDR_W-1:2]: misc_read_data[0] = commit_request || commit_behind;
      ADDR_STATUS[AXIL_ADDR_W-1:2]: begin
        misc_read_data[4:0] = {
          shared_sticky,
          overflow_sticky,
          oid_lost_sticky,
          commit_pending || commit_behind,
          clear_done
        };
      end
      ADDR_EPOCH[AXIL_ADDR_W-1:2]: misc_read_data[EPOCH_W-1:0] = epoch;
      ADDR_INT_STATUS[AXIL_ADDR_W-1:2]: misc_read_data[INT_BITS-1:0] = int_status;
      ADDR_INT_ENABLE[AXIL_ADDR_W-1:2]: misc_read_data[INT_BITS-1:0] = int_enable;
      ADDR_GENERATION[AXIL_ADDR_W-1:2]: misc_read_data = generation;
      ADDR_LAST_SEQ_LO[AXIL_ADDR_W-1:2]: misc_read_data = last_sequence[31:0];
      ADDR_LAST_SEQ_HI[AXIL_ADDR_W-1:2]: misc_read_data = last_sequence[63:32];
      ADDR_LOST_BUCKETS[AXIL_ADDR_W-1:2]: misc_read_data = bucket_losses;
      ADDR_LOST_ORDERS[AXIL_ADDR_W-1:2]: misc_read_data = order_losses;
      ADDR_LOST_OID_ENTRIES[AXIL_ADDR_W-1:2]: misc_read_data = entry_losses;
      ADDR_LOST_LEVELS[AXIL_ADDR_W-1:2]: misc_read_data = level_losses;
      ADDR_REANCHOR_TARGET[AXIL_ADDR_W-1:2]: begin
        misc_read_data[INSTR_W:0] = {target_side, target_instrument};
      end
      ADDR_REANCHOR_PRICE[AXIL_ADDR_W-1:2]: misc_read_data = target_price;
      ADDR_REANCHOR_CTRL[AXIL_ADDR_W-1:2]: begin
        misc_read_data[6:0] = {reanchor_result, 2'b00, reanchor_done, reanchor_busy};
      end
      default: misc_read_hit = 1'b0;
    endcase
  end

  // Tables, counters and error log
  logic                   tables_write_hit;
  logic                   tables_write_error;
  logic                   tables_read_hit;
  logic [AXIL_DATA_W-1:0] tables_read_data;
  logic                   counters_write_hit;
  logic                   counters_read_hit;
  logic [AXIL_DATA_W-1:0] counters_read_data;
  logic                   errlog_write_hit;
  logic                   errlog_write_error;
  logic                   errlog_read_hit;
  logic [AXIL_DATA_W-1:0] errlog_read_data;

  ldw_cfg_tables #(
      .INSTR_COUNT(INSTR_COUNT),
      .PART_COUNT (PART_COUNT),
      .ECC_PORTS  (ECC_PORTS)
  ) u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .tables         (tables),
      .clear_done     (clear_done),
      .commit_request (commit_request),
      .commit_pending (commit_pending),
      .epoch          (epoch),
      .ecc_valid      (ecc_valid),
      .ecc_event      (ecc_event),
      .shared_fault   (shared_fault),
      .recovery_open  (recovery_open),
      .fault_halt_mask(fault_halt_mask),
      .write_enable   (write_fire),
      .write_address  (aw_address),
      .write_data     (w_data),
      .write_strobe   (w_strobe),
      .write_hit      (tables_write_hit),
      .write_error    (tables_write_error),
      .read_address   (ar_address),
      .read_hit       (tables_read_hit),
      .read_data      (tables_read_data)
  );

  ldw_cfg_counters #(
      .ECC_PORTS(ECC_PORTS)
  ) u_counters (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (counter_clear),
      .msg_count      (msg_count),
      .sequence_gap   (sequence_gap),
      .framing_error  (framing_error),
      .rpt_snoop_valid(rpt_snoop_valid),
      .rpt_snoop_beat (rpt_snoop_beat),
      .ecc_valid      (ecc_valid),
      .ecc_event      (ecc_event),
      .write_address  (aw_address),
      .write_hit      (counters_write_hit),
      .read_address   (ar_address),
      .read_hit       (counters_read_hit),
      .read_data      (counters_read_data)
  );

  ldw_cfg_errlog #(
      .ECC_PORTS(ECC_PORTS)
  ) u_errlog (
      .clk          (clk),
      .rst_n        (rst_n),
      .ecc_valid    (ecc_valid),
      .ecc_event    (ecc_event),
      .sequence_gap (sequence_gap),
      .gap_sequence (gap_sequence),
      .framing_error(framing_error),
      .loss_event   (background_loss_event),
      .overflow     (errlog_overflow),
      .write_enable (write_fire),
      .write_address(aw_address),
      .write_hit    (errlog_write_hit),
      .write_error  (errlog_write_error),
      .read_address (ar_address),
      .read_hit     (errlog_read_hit),
      .read_data    (errlog_read_data)
  );

  // Responses. Counters take no writes, and any address no block claims is
  // unmapped.
  assign write_error = misc_write_error || tables_write_error || errlog_write_error
      || counters_write_hit
      || !(misc_write_hit || tables_write_hit || counters_write_hit || errlog_write_hit);

  assign read_hit = misc_read_hit || tables_read_hit || counters_read_hit || errlog_read_hit;
  assign read_data = misc_read_data | tables_read_data | counters_read_data | errlog_read_data;

endmodule
