// Delete queue. Rows of up to four deletes from the walk and the purge are
// registered, stored with SECDED per delete in a banked FIFO and drained one
// delete at a time into the table pipeline. A marker per instrument remembers
// the last queued row that holds one of its deletes, so the instrument reads
// as busy until that row has been drained even if the row itself comes back
// damaged.
module ldw_oid_delq
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
  import ldw_secded_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT     = ldw_pkg::INSTR_COUNT,
    parameter int OID_ROWS        = ldw_pkg::OID_ROWS,
    parameter int OID_DELETE_ROWS = ldw_pkg::OID_DELETE_ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear_done,
           ldw_oid_del_if.server                   walk_del,
           ldw_oid_del_if.server                   prg_del,
    // Next delete for the table pipeline
    output logic                                   head_valid,
    output oid_key_t                               head_key,
    output handle_t                                head_handle,
    output oid_rows_t                              head_rows,
    input  logic                                   head_issue,
    // Busy state per instrument
    output logic                 [INSTR_COUNT-1:0] queued,
    output logic                 [ SLOT_COUNT-1:0] drained_valid,
    output instr_t               [ SLOT_COUNT-1:0] drained_instrument,
    // Errors found in queued rows, reported while the event buffer has room
    output logic                                   event_valid,
    output oid_queue_damage_t                      event_data,
    input  logic                                   event_room,
    output logic                                   lost
);

  localparam int DELETE_W = $bits(oid_delete_t);
  localparam int DELETE_CODE_W = DELETE_W + ldw_secded_check_bits(DELETE_W);
  localparam int ROW_CODE_W = SLOT_COUNT * DELETE_CODE_W;
  localparam int QUEUE_SEQ_W = $clog2(OID_DELETE_ROWS) + 1;
  localparam int QUEUE_ADDRESS_W = $clog2(OID_DELETE_ROWS);
  localparam int COUNT_W = $clog2(OID_DELETE_ROWS + 1);

  typedef logic [QUEUE_SEQ_W-1:0] queue_seq_t;
  typedef logic [QUEUE_ADDRESS_W-1:0] queue_address_t;

  logic                                                 owner_prg;
  logic                                                 queue_ready;
  logic                                                 accept_ready;
  logic                                                 push;
  oid_delete_row_t                                      push_row;
  logic                                                 held_valid;
  oid_delete_row_t                                      held_row;
  logic            [ SLOT_COUNT-1:0][DELETE_CODE_W-1:0] held_code;
  logic            [ ROW_CODE_W-1:0]                    pop_code;
  queue_address_t                                       pop_address;
  logic                                                 pop_valid;
  logic                                                 pop;
  // Occupancy is left to the FIFO checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    COUNT_W-1:0]                    queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  queue_seq_t                                           write_seq;
  queue_seq_t                                           read_seq;

  oid_delete_t     [ SLOT_COUNT-1:0]                    pop_delete;
  logic            [ SLOT_COUNT-1:0]                    pop_corrected;
  logic            [ SLOT_COUNT-1:0]                    pop_uncorrectable;

  logic                                                 a_valid;
  queue_seq_t                                           a_seq;
  queue_address_t                                       a_address;
  oid_delete_t     [ SLOT_COUNT-1:0]                    a_delete;
  logic            [ SLOT_COUNT-1:0]                    a_corrected;
  logic            [ SLOT_COUNT-1:0]                    a_uncorrectable;
  logic                                                 a_new;
  logic                                                 a_move;

  logic            [ SLOT_COUNT-1:0]                    b_pending;
  oid_delete_t     [ SLOT_COUNT-1:0]                    b_delete;
  logic            [ SLOT_COUNT-1:0]                    b_first;
  logic            [ SLOT_COUNT-1:0]                    b_after_issue;

  logic            [INSTR_COUNT-1:0]                    marker_valid;
  queue_seq_t      [INSTR_COUNT-1:0]                    marker_seq;

  // Push ports take turns. Ownership moves to the purge when it waits, and
  // back as soon as the walk has a row, so a lone walk pushes every cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_prg <= 1'b0;
    end else if (!owner_prg) begin
      owner_prg <= prg_del.valid;
    end else begin
      owner_prg <= prg_del.valid && !walk_del.valid;
    end
  end

  assign accept_ready = (!held_valid || queue_ready) && clear_done && rst_n;
  assign walk_del.ready = accept_ready && !owner_prg;
  assign prg_del.ready = accept_ready && owner_prg;
  assign push = (walk_del.valid && walk_del.ready) || (prg_del.valid && prg_del.ready);
  assign push_row = owner_prg ? prg_del.row : walk_del.row;

  // Push register. A row arrives from the ports, which may change 50 ps after
  // the edge, and the queue RAMs have a late clock, so we register it to keep
  // its hold buffers off the RAM pins. Markers and sequence numbers still
  // count a row from the cycle it is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (push) begin
      held_valid <= 1'b1;
    end else if (queue_ready) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      held_row <= push_row;
    end
  end

  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_encode
    ldw_secded_enc #(
        .DATA_WIDTH(DELETE_W)
    ) u_encoder (
        .data    (held_row[s]),
        .codeword(held_code[s])
    );
  end

  // Queue
  ldw_fifo_banked #(
      .WIDTH(ROW_CODE_W),
      .DEPTH(OID_DELETE_ROWS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (held_valid),
      .s_ready  (queue_ready),
      .s_data   (held_code),
      .m_valid  (pop_valid),
      .m_ready  (pop),
      .m_data   (pop_code),
      .m_address(pop_address),
      .count    (queue_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_seq <= '0;
      read_seq  <= '0;
    end else begin
      if (push) begin
        write_seq <= write_seq + 1'b1;
      end
      if (pop) begin
        read_seq <= read_seq + 1'b1;
      end
    end
  end

  // Decode on the way out
  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_decode
    ldw_secded_dec #(
        .DATA_WIDTH(DELETE_W)
    ) u_decoder (
        .codeword     (pop_code[s*DELETE_CODE_W+:DELETE_CODE_W]),
        .data         (pop_delete[s]),
        .corrected    (pop_corrected[s]),
        .uncorrectable(pop_uncorrectable[s])
    );
  end

  // Stage A holds the decoded row until stage B is free
  assign b_after_issue = head_issue ? (b_pending & ~b_first) : b_pending;
  assign a_move = a_valid && b_after_issue == '0;
  assign pop = pop_valid && (!a_valid || a_move) && event_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_new   <= 1'b0;
    end else begin
      if (pop) begin
        a_valid <= 1'b1;
      end else if (a_move) begin
        a_valid <= 1'b0;
      end
      a_new <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      a_seq <= read_seq;
      a_address <= pop_address;
      a_corrected <= pop_corrected;
      a_uncorrectable <= pop_uncorrectable;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        a_delete[s] <= pop_delete[s];
        a_delete[s].valid <= pop_delete[s].valid && !pop_uncorrectable[s];
      end
    end
  end

  // Stage B issues its deletes in slot order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_pending <= '0;
    end else if (a_move) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        b_pending[s] <= a_delete[s].valid;
      end
    end else begin
      b_pending <= b_after_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (a_move) begin
      b_delete <= a_delete;
    end
  end

  always_comb begin
    b_first = '0;
    for (int s = SLOT_COUNT - 1; s >= 0; s--) begin
      if (b_pending[s]) begin
        b_first = '0;
        b_first[s] = 1'b1;
      end
    end
  end

  always_comb begin
    head_key = '0;
    head_handle = '0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (b_first[s]) begin
        head_key = {b_delete[s].instrument, b_delete[s].order_id};
        head_handle = b_delete[s].handle;
      end
    end
  end

  // Only the head needs its rows, so one hash serves all four slots
  ldw_oid_hash #(
      .OID_ROWS(OID_ROWS)
  ) u_hash (
      .key (head_key),
      .rows(head_rows)
  );

  assign head_valid = b_pending != '0;

  // Drained deletes join the in-progress counts in the cycle their row's
  // marker can clear
  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_drained
    assign drained_valid[s] = a_new && a_delete[s].valid;
    assign drained_instrument[s] = a_delete[s].instrument;
  end

  // Markers of queued rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_valid <= '0;
    end else begin
      for (int i = 0; i < INSTR_COUNT; i++) begin
        logic set;
        set = 1'b0;
        for (int s = 0; s < SLOT_COUNT; s++) begin
          if (push && push_row[s].valid && 32'(push_row[s].instrument) == i) begin
            set = 1'b1;
          end
        end
        if (set) begin
          marker_valid[i] <= 1'b1;
        end else if (a_new && marker_seq[i] == a_seq) begin
          marker_valid[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < INSTR_COUNT; i++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (push && push_row[s].valid && 32'(push_row[s].instrument) == i) begin
          marker_seq[i] <= write_seq;
        end
      end
    end
  end

  assign queued = marker_valid;

  // Damaged deletes of the row, one event each
  always_comb begin
    event_valid = a_new && (a_corrected != '0 || a_uncorrectable != '0);
    event_data = '0;
    event_data.address = RAM_ADDR_W'(a_address);
    event_data.corrected = a_corrected;
    event_data.uncorrectable = a_uncorrectable;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      event_data.instrument[s] = a_delete[s].instrument;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost <= 1'b0;
    end else if (a_new && a_uncorrectable != '0) begin
      lost <= 1'b1;
    end
  end

endmodule
