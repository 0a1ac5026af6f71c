// Order-ID server. Keys {instrument, order ID} live in a two-way cuckoo table
// of four-entry rows, an eight-entry stash and the kick victim register. Every
// operation takes one slot of a four-stage pipeline (issue, RAM, compare,
// decide and write), and a later operation whose rows are still between read
// and write stalls at issue, so the decide stage always sees current rows.
module ldw_oid
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT     = ldw_pkg::INSTR_COUNT,
    parameter int OID_ROWS        = ldw_pkg::OID_ROWS,
    parameter int OID_DELETE_ROWS = ldw_pkg::OID_DELETE_ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                 clk,
    input  logic                 rst_n,
           ldw_oid_if.server     upd,
           ldw_oid_if.server     prg,
           ldw_oid_del_if.server walk_del,
           ldw_oid_del_if.server prg_del,
           ldw_ecc_if.source     ecc,
    output logic                 clear_done,
    output logic                 oid_lost,
    output logic                 oid_lost_background
);

  localparam int PENDING_SOURCES = 1 + SLOT_COUNT;
  localparam int PENDING_COUNT_W = 6;
  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  // Round-robin order of the issue candidates below the kick engine
  localparam int CAND_UPD = 0;
  localparam int CAND_PRG = 1;
  localparam int CAND_DELQ = 2;
  localparam int CAND_MOVE = 3;
  localparam int CANDIDATES = 4;

  // Client ports
  logic                                                            upd_head_valid;
  oid_req_t                                                        upd_head_req;
  oid_rows_t                                                       upd_head_rows;
  logic                                                            upd_head_credit;
  logic                                                            upd_issue;
  logic                                                            upd_rsp_push;
  logic                                                            prg_head_valid;
  oid_req_t                                                        prg_head_req;
  oid_rows_t                                                       prg_head_rows;
  logic                                                            prg_head_credit;
  logic                                                            prg_issue;
  logic                                                            prg_rsp_push;
  oid_rsp_t                                                        rsp_data;

  // Delete queue
  logic                                                            delq_head_valid;
  oid_key_t                                                        delq_head_key;
  handle_t                                                         delq_head_handle;
  oid_rows_t                                                       delq_head_rows;
  logic                                                            delq_issue;
  logic              [       INSTR_COUNT-1:0]                      delq_queued;
  logic              [        SLOT_COUNT-1:0]                      delq_drained_valid;
  instr_t            [        SLOT_COUNT-1:0]                      delq_drained_instrument;
  logic                                                            delq_event_valid;
  oid_queue_damage_t                                               delq_event;
  logic                                                            delq_event_room;
  logic                                                            delq_lost;

  // Pending counts
  logic              [   PENDING_SOURCES-1:0]                      pending_add_valid;
  instr_t            [   PENDING_SOURCES-1:0]                      pending_add_instrument;
  logic                                                            pending_done_valid;
  logic              [       INSTR_COUNT-1:0]                      busy;
  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [       INSTR_COUNT-1:0][PENDING_COUNT_W-1:0] pending_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stash
  logic              [         OID_STASH-1:0]                      stash_hit;
  oid_entry_t        [         OID_STASH-1:0]                      stash_entries;
  oid_rows_t         [         OID_STASH-1:0]                      stash_rows;
  logic                                                            stash_write_valid;
  logic              [     STASH_INDEX_W-1:0]                      stash_write_index;
  oid_entry_t                                                      stash_write_entry;
  oid_rows_t                                                       stash_write_rows;
  logic                                                            stash_fail_valid;
  logic              [          OID_WAYS-1:0]                      freed_valid;
  logic                                                            stash_move_valid;
  logic              [     STASH_INDEX_W-1:0]                      stash_move_index;
  logic              [       STASH_INDEX_W:0]                      stash_free_count;
  logic              [     STASH_INDEX_W-1:0]                      stash_first_free;

  // Kick engine
  logic                                                            victim_hit;
  oid_entry_t                                                      victim;
  logic                                                            kick_request_valid;
  oid_rows_t                                                       kick_request_rows;
  logic                                                            kick_request_from_way;
  logic              [      KICK_COUNT_W-1:0]                      kick_request_kicks;
  logic                                                            kick_issue;
  logic                                                            kick_step_done;
  logic                                                            kick_capture_valid;
  oid_entry_t                                                      kick_capture_entry;
  logic                                                            kick_capture_from_way;
  logic              [      KICK_COUNT_W-1:0]                      kick_capture_kicks;
  logic                                                            kick_end_valid;
  logic                                                            kick_handle_valid;

  // Entry RAMs
  logic              [          OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_write_en;
  oid_entry_t        [          OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_write_data;
  oid_entry_t        [          OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_read_data;
  logic              [          OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_corrected;
  logic              [          OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_uncorrectable;

  // Issue
  logic              [        CANDIDATES-1:0]                      candidate_ready;
  logic              [        CANDIDATES-1:0]                      grant;
  logic              [$clog2(CANDIDATES)-1:0]                      rr_pointer;
  logic                                                            issue_open;
  logic                                                            issue_valid;
  oid_work_t                                                       issue_work;
  logic                                                            upd_waits;
  logic                                                            prg_waits;

  // Pipeline stages
  logic                                                            r_valid;
  oid_work_t                                                       r_work;
  logic                                                            c_valid;
  oid_work_t                                                       c_work;
  logic                                                            d_valid;
  oid_work_t                                                       d_work;

  // Compare stage results
  logic              [          OID_WAYS-1:0][    OID_ENTRIES-1:0] c_hit_row;
  logic              [          OID_WAYS-1:0][    OID_ENTRIES-1:0] c_free;
  logic              [         OID_STASH-1:0]                      c_hit_stash;
  logic                                                            c_hit_victim;
  logic                                                            c_found;
  handle_t                                                         c_found_handle;
  logic                                                            c_place_ok;
  logic                                                            c_place_way;
  logic              [     ENTRY_INDEX_W-1:0]                      c_place_entry;
  logic                                                            c_evict_way;
  oid_entry_t                                                      c_evict_data;
  logic                                                            c_writes;
  logic              [                   2:0]                      evict_counter;

  logic              [          OID_WAYS-1:0][    OID_ENTRIES-1:0] d_hit_row;
  logic              [          OID_WAYS-1:0][    OID_ENTRIES-1:0] d_corrected;
  logic              [          OID_WAYS-1:0][    OID_ENTRIES-1:0] d_uncorrectable;
  logic              [         OID_STASH-1:0]                      d_hit_stash;
  logic                                                            d_hit_victim;
  logic                                                            d_found;
  handle_t                                                         d_found_handle;
  logic                                                            d_place_ok;
  logic                                                            d_place_way;
  logic              [     ENTRY_INDEX_W-1:0]                      d_place_entry;
  logic                                                            d_evict_way;
  logic              [     ENTRY_INDEX_W-1:0]                      d_evict_entry;
  oid_entry_t                                                      d_evict_data;
  logic                                                            d_writes;

  // Decide stage outputs
  oid_status_e                                                     d_status;
  handle_t                                                         d_rsp_handle;
  logic                                                            d_lost;
  logic                                                            table_lost;
  logic                                                            table_lost_background;

  // ECC events
  logic                                                            table_event_valid;
  oid_table_damage_t                                               table_event;
  logic              [     EVENT_COUNT_W-1:0]                      table_event_count;
  logic              [     EVENT_COUNT_W-1:0]                      queue_event_count;
  logic                                                            event_room;

  // ---------------------------------------------------------------------------
  // Units

  ldw_oid_port #(
      .OID_ROWS(OID_ROWS)
  ) u_upd (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_done (clear_done),
      .port       (upd),
      .head_valid (upd_head_valid),
      .head_req   (upd_head_req),
      .head_rows  (upd_head_rows),
      .head_credit(upd_head_credit),
      .head_issue (upd_issue),
      .rsp_push   (upd_rsp_push),
      .rsp_data   (rsp_data)
  );

  ldw_oid_port #(
      .OID_ROWS(OID_ROWS)
  ) u_prg (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_done (clear_done),
      .port       (prg),
      .head_valid (prg_head_valid),
      .head_req   (prg_head_req),
      .head_rows  (prg_head_rows),
      .head_credit(prg_head_credit),
      .head_issue (prg_issue),
      .rsp_push   (prg_rsp_push),
      .rsp_data   (rsp_data)
  );

  ldw_oid_delq #(
      .INSTR_COUNT    (INSTR_COUNT),
      .OID_ROWS       (OID_ROWS),
      .OID_DELETE_ROWS(OID_DELETE_ROWS)
  ) u_delq (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_done        (clear_done),
      .walk_del          (walk_del),
      .prg_del           (prg_del),
      .head_valid        (delq_head_valid),
      .head_key          (delq_head_key),
      .head_handle       (delq_head_handle),
      .head_rows         (delq_head_rows),
      .head_issue        (delq_issue),
      .queued            (delq_queued),
      .drained_valid     (delq_drained_valid),
      .drained_instrument(delq_drained_instrument),
      .event_valid       (delq_event_valid),
      .event_data        (delq_event),
      .event_room        (delq_event_room),
      .lost              (delq_lost)
  );

  ldw_oid_pending #(
      .INSTR_COUNT(INSTR_COUNT),
      .SOURCES    (PENDING_SOURCES),
      .COUNT_W    (PENDING_COUNT_W)
  ) u_pending (
      .clk            (clk),
      .rst_n          (rst_n),
      .add_valid      (pending_add_valid),
      .add_instrument (pending_add_instrument),
      .done_valid     (pending_done_valid),
      .done_instrument(d_work.key.instrument),
      .queued         (delq_queued),
      .busy           (busy),
      .count          (pending_count)
  );

  ldw_oid_stash u_stash (
      .clk        (clk),
      .rst_n      (rst_n),
      .compare_key(c_work.key),
      .hit        (stash_hit),
      .entries    (stash_entries),
      .entry_rows (stash_rows),
      .write_valid(stash_write_valid),
      .write_index(stash_write_index),
      .write_entry(stash_write_entry),
      .write_rows (stash_write_rows),
      .fail_valid (stash_fail_valid),
      .fail_index (d_work.stash_index),
      .freed_valid(freed_valid),
      .freed_rows (d_work.rows),
      .move_valid (stash_move_valid),
      .move_index (stash_move_index),
      .free_count (stash_free_count),
      .first_free (stash_first_free)
  );

  ldw_oid_kick #(
      .OID_ROWS(OID_ROWS)
  ) u_kick (
      .clk             (clk),
      .rst_n           (rst_n),
      .compare_key     (c_work.key),
      .hit             (victim_hit),
      .victim          (victim),
      .request_valid   (kick_request_valid),
      .request_rows    (kick_request_rows),
      .request_from_way(kick_request_from_way),
      .request_kicks   (kick_request_kicks),
      .issue           (kick_issue),
      .step_done       (kick_step_done),
      .capture_valid   (kick_capture_valid),
      .capture_entry   (kick_capture_entry),
      .capture_from_way(kick_capture_from_way),
      .capture_kicks   (kick_capture_kicks),
      .end_valid       (kick_end_valid),
      .handle_valid    (kick_handle_valid),
      .handle_value    (d_work.handle)
  );

  ldw_oid_ways #(
      .OID_ROWS(OID_ROWS)
  ) u_ways (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_done   (clear_done),
      .read_en      (issue_valid),
      .read_rows    (issue_work.rows),
      .write_en     (ram_write_en),
      .write_rows   (d_work.rows),
      .write_data   (ram_write_data),
      .read_data    (ram_read_data),
      .corrected    (ram_corrected),
      .uncorrectable(ram_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Issue

  function automatic logic rows_conflict(oid_rows_t rows, logic r_busy, oid_rows_t r_rows,
                                         logic c_busy, oid_rows_t c_rows, logic d_busy,
                                         oid_rows_t d_rows);
    logic conflict;
    conflict = 1'b0;
    for (int w = 0; w < OID_WAYS; w++) begin
      if ((r_busy && rows[w] == r_rows[w]) || (c_busy && rows[w] == c_rows[w]) ||
          (d_busy && rows[w] == d_rows[w])) begin
        conflict = 1'b1;
      end
    end
    return conflict;
  endfunction

  function automatic logic waits_for_instrument(oid_op_e op, instr_t instrument,
                                                logic [INSTR_COUNT-1:0] busy_now);
    logic [(1 << INSTR_W)-1:0] padded;
    padded = (1 << INSTR_W)'(busy_now);
    return (op == OID_INSERT || op == OID_LOOKUP) && padded[instrument];
  endfunction

  // Issue stalls while the decide stage writes, because the entry RAMs are
  // single-port and every issue reads all eight of them. It also stalls
  // while the operations in flight could fill the event buffer.
  assign event_room = 32'(table_event_count) + 32'(r_valid) + 32'(c_valid) + 32'(d_valid) <
      EVENT_DEPTH;
  assign issue_open = clear_done && event_room && !(d_valid && d_writes);

  assign upd_waits = waits_for_instrument(upd_head_req.op, upd_head_req.instrument, busy);
  assign prg_waits = waits_for_instrument(prg_head_req.op, prg_head_req.instrument, busy);

  assign candidate_ready[CAND_UPD] = upd_head_valid && upd_head_credit && !upd_waits &&
      !rows_conflict(
      upd_head_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );
  assign candidate_ready[CAND_PRG] = prg_head_valid && prg_head_credit && !prg_waits &&
      !rows_conflict(
      prg_head_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );
  assign candidate_ready[CAND_DELQ] = delq_head_valid && !rows_conflict(
      delq_head_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );
  assign candidate_ready[CAND_MOVE] = stash_move_valid && !rows_conflict(
      stash_rows[stash_move_index], r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );

  assign kick_issue = issue_open && kick_request_valid && !rows_conflict(
      kick_request_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );

  // Kick steps first, then round robin
  always_comb begin
    logic [$clog2(CANDIDATES)-1:0] index;
    grant = '0;
    index = '0;
    if (issue_open && !kick_issue) begin
      for (int k = CANDIDATES - 1; k >= 0; k--) begin
        index = rr_pointer + $clog2(CANDIDATES)'(k);
        if (candidate_ready[index]) begin
          grant = '0;
          grant[index] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_pointer <= '0;
    end else begin
      for (int k = 0; k < CANDIDATES; k++) begin
        if (grant[k]) begin
          rr_pointer <= $clog2(CANDIDATES)'((k + 1) % CANDIDATES);
        end
      end
    end
  end

  assign upd_issue   = grant[CAND_UPD];
  assign prg_issue   = grant[CAND_PRG];
  assign delq_issue  = grant[CAND_DELQ];
  assign issue_valid = kick_issue || grant != '0;

  always_comb begin
    issue_work = '0;
    if (kick_issue) begin
      issue_work.source = WORK_KICK;
      issue_work.key = victim.key;
      issue_work.handle = victim.handle;
      issue_work.rows = kick_request_rows;
      issue_work.from_way = kick_request_from_way;
      issue_work.kicks = kick_request_kicks;
    end else if (grant[CAND_UPD]) begin
      issue_work.source = WORK_UPD;
      issue_work.op = upd_head_req.op;
      issue_work.tag = upd_head_req.tag;
      issue_work.key = {upd_head_req.instrument, upd_head_req.order_id};
      issue_work.handle = upd_head_req.handle;
      issue_work.rows = upd_head_rows;
    end else if (grant[CAND_PRG]) begin
      issue_work.source = WORK_PRG;
      issue_work.op = prg_head_req.op;
      issue_work.tag = prg_head_req.tag;
      issue_work.key = {prg_head_req.instrument, prg_head_req.order_id};
      issue_work.handle = prg_head_req.handle;
      issue_work.rows = prg_head_rows;
    end else if (grant[CAND_DELQ]) begin
      issue_work.source = WORK_DELQ;
      issue_work.op = OID_DELETE;
      issue_work.key = delq_head_key;
      issue_work.handle = delq_head_handle;
      issue_work.rows = delq_head_rows;
    end else begin
      issue_work.source = WORK_MOVE;
      issue_work.key = stash_entries[stash_move_index].key;
      issue_work.handle = stash_entries[stash_move_index].handle;
      issue_work.rows = stash_rows[stash_move_index];
      issue_work.stash_index = stash_move_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      r_valid <= issue_valid;
      c_valid <= r_valid;
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    r_work <= issue_work;
    c_work <= r_work;
    d_work <= c_work;
  end

  // ---------------------------------------------------------------------------
  // Compare stage

  always_comb begin
    for (int w = 0; w < OID_WAYS; w++) begin
      for (int e = 0; e < OID_ENTRIES; e++) begin
        c_hit_row[w][e] = ram_read_data[w][e].valid && !ram_uncorrectable[w][e] &&
            ram_read_data[w][e].key == c_work.key;
        c_free[w][e] = !ram_read_data[w][e].valid || ram_uncorrectable[w][e];
      end
    end
  end

  // The moving entry and the victim are the key itself, not a second copy
  assign c_hit_stash  = (c_work.source == WORK_MOVE || c_work.source == WORK_KICK) ? '0 : stash_hit;
  assign c_hit_victim = c_work.source != WORK_KICK && victim_hit;

  always_comb begin
    c_found = c_hit_victim || c_hit_stash != '0 || c_hit_row != '0;
    c_found_handle = c_hit_victim ? victim.handle : '0;
    for (int s = 0; s < OID_STASH; s++) begin
      if (c_hit_stash[s]) begin
        c_found_handle = stash_entries[s].handle;
      end
    end
    for (int w = 0; w < OID_WAYS; w++) begin
      for (int e = 0; e < OID_ENTRIES; e++) begin
        if (c_hit_row[w][e]) begin
          c_found_handle = ram_read_data[w][e].handle;
        end
      end
    end
  end

  // Placement goes to the emptier row, a kick step to the other way on a tie
  always_comb begin
    int free_count[OID_WAYS];
    logic [ENTRY_INDEX_W-1:0] first_free[OID_WAYS];
    for (int w = 0; w < OID_WAYS; w++) begin
      free_count[w] = 0;
      first_free[w] = '0;
      for (int e = OID_ENTRIES - 1; e >= 0; e--) begin
        if (c_free[w][e]) begin
          free_count[w] = free_count[w] + 1;
          first_free[w] = ENTRY_INDEX_W'(e);
        end
      end
    end
    c_place_ok = free_count[0] != 0 || free_count[1] != 0;
    if (free_count[0] == free_count[1] && c_work.source == WORK_KICK) begin
      c_place_way = !c_work.from_way;
    end else begin
      c_place_way = free_count[1] > free_count[0];
    end
    c_place_entry = first_free[c_place_way];
  end

  assign c_evict_way  = (c_work.source == WORK_KICK) ? !c_work.from_way : evict_counter[2];
  assign c_evict_data = ram_read_data[c_evict_way][evict_counter[ENTRY_INDEX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_counter <= '0;
    end else begin
      evict_counter <= evict_counter + 1'b1;
    end
  end

  // Whether the decide stage may write a RAM, so issue can stay off the ports
  always_comb begin
    logic row_hit;
    logic any_unc;
    row_hit  = c_hit_row != '0;
    any_unc  = ram_uncorrectable != '0;
    c_writes = 1'b0;
    case (c_work.source)
      WORK_UPD, WORK_PRG: begin
        if (any_unc) begin
          c_writes = 1'b1;
        end else begin
          case (c_work.op)
            OID_INSERT: c_writes = !c_found;
            OID_SET_HANDLE: c_writes = row_hit;
            OID_DELETE: c_writes = row_hit && c_found_handle == c_work.handle;
            default: c_writes = 1'b0;
          endcase
        end
      end
      WORK_DELQ: c_writes = any_unc || (row_hit && c_found_handle == c_work.handle);
      WORK_KICK: c_writes = 1'b1;
      default:   c_writes = c_place_ok || any_unc;
    endcase
  end

  always_ff @(posedge clk) begin
    d_hit_row <= c_hit_row;
    d_corrected <= ram_corrected;
    d_uncorrectable <= ram_uncorrectable;
    d_hit_stash <= c_hit_stash;
    d_hit_victim <= c_hit_victim;
    d_found <= c_found;
    d_found_handle <= c_found_handle;
    d_place_ok <= c_place_ok;
    d_place_way <= c_place_way;
    d_place_entry <= c_place_entry;
    d_evict_way <= c_evict_way;
    d_evict_entry <= evict_counter[ENTRY_INDEX_W-1:0];
    d_evict_data <= c_evict_data;
    d_writes <= c_writes;
  end

  // ---------------------------------------------------------------------------
  // Decide and write

  ldw_oid_decide u_decide (
      .valid             (d_valid),
      .work              (d_work),
      .hit_row           (d_hit_row),
      .uncorrectable     (d_uncorrectable),
      .hit_stash         (d_hit_stash),
      .hit_victim        (d_hit_victim),
      .found             (d_found),
      .found_handle      (d_found_handle),
      .place_ok          (d_place_ok),
      .place_way         (d_place_way),
      .place_entry       (d_place_entry),
      .evict_way         (d_evict_way),
      .evict_entry       (d_evict_entry),
      .evict_data        (d_evict_data),
      .victim_active     (victim.valid),
      .stash_rows        (stash_rows),
      .stash_free_count  (stash_free_count),
      .stash_first_free  (stash_first_free),
      .ram_write_en      (ram_write_en),
      .ram_write_data    (ram_write_data),
      .freed_valid       (freed_valid),
      .stash_write_valid (stash_write_valid),
      .stash_write_index (stash_write_index),
      .stash_write_entry (stash_write_entry),
      .stash_write_rows  (stash_write_rows),
      .stash_fail_valid  (stash_fail_valid),
      .kick_step_done    (kick_step_done),
      .kick_capture_valid(kick_capture_valid),
      .kick_capture_entry(kick_capture_entry),
      .kick_capture_way  (kick_capture_from_way),
      .kick_capture_kicks(kick_capture_kicks),
      .kick_end_valid    (kick_end_valid),
      .kick_handle_valid (kick_handle_valid),
      .status            (d_status),
      .rsp_handle        (d_rsp_handle),
      .lost              (d_lost)
  );

  assign upd_rsp_push = d_valid && d_work.source == WORK_UPD;
  assign prg_rsp_push = d_valid && d_work.source == WORK_PRG;
  assign rsp_data = '{tag: d_work.tag, status: d_status, handle: d_rsp_handle};

  // Lost entries. Only an update request answers its loss with a record. The
  // purge port carries the handle moves of compaction, which send none, so
  // a loss there is background like the queue and the kick engine.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_lost <= 1'b0;
      table_lost_background <= 1'b0;
    end else if (d_lost) begin
      table_lost <= 1'b1;
      if (d_work.source != WORK_UPD) table_lost_background <= 1'b1;
    end
  end

  assign oid_lost = table_lost || delq_lost;
  assign oid_lost_background = table_lost_background || delq_lost;

  // ---------------------------------------------------------------------------
  // Pending counts. Port operations count from issue, so an insert or lookup
  // never waits for an operation queued behind it on its own port.

  always_comb begin
    pending_add_valid[0] = upd_issue || prg_issue;
    pending_add_instrument[0] = issue_work.key.instrument;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      pending_add_valid[1+s] = delq_drained_valid[s];
      pending_add_instrument[1+s] = delq_drained_instrument[s];
    end
  end

  assign pending_done_valid = d_valid &&
      (d_work.source == WORK_UPD || d_work.source == WORK_PRG || d_work.source == WORK_DELQ);

  // ---------------------------------------------------------------------------
  // ECC events

  assign table_event_valid = d_valid && (d_corrected != '0 || d_uncorrectable != '0);
  assign table_event = '{
          instrument: d_work.key.instrument,
          rows: d_work.rows,
          corrected: d_corrected,
          uncorrectable: d_uncorrectable
      };

  // A queued row reaches the buffer the cycle after its pop, so a pop needs
  // room for two
  assign delq_event_room = 32'(queue_event_count) + 2 <= EVENT_DEPTH;

  ldw_oid_events #(
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .table_valid (table_event_valid),
      .table_damage(table_event),
      .table_count (table_event_count),
      .queue_valid (delq_event_valid),
      .queue_damage(delq_event),
      .queue_count (queue_event_count),
      .ecc         (ecc)
  );

endmodule
