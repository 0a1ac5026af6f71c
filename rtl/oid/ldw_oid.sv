// Order-ID server. Keys {instrument, order ID} live in a two-way cuckoo table
// of four-entry rows, an eight-entry stash and the kick victim register. Every
// operation takes one slot of a four-stage pipeline (issue, RAM, compare,
// decide and write), and a later operation whose rows are still between read
// and write stalls at issue, so the decide stage always sees current rows. A
// recovery sweep removes every entry of its masked instruments through the
// same pipeline while other instruments trade.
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
           ldw_sweep_if.server   sweep,
           ldw_ecc_if.source     ecc,
    output logic                 clear_done,
    output logic                 oid_lost,
    output logic                 oid_lost_background
);

  localparam int PENDING_SOURCES = 1 + SLOT_COUNT;
  // A count stays at or below 11: three operations between issue and decide
  // and the eight deletes held in the delete queue's stages A and B
  localparam int PENDING_COUNT_W = 4;
  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  // Client ports
  logic                                                         upd_head_valid;
  oid_req_t                                                     upd_head_req;
  oid_rows_t                                                    upd_head_rows;
  logic                                                         upd_head_credit;
  logic                                                         upd_issue;
  logic                                                         upd_rsp_push;
  logic                                                         prg_head_valid;
  oid_req_t                                                     prg_head_req;
  oid_rows_t                                                    prg_head_rows;
  logic                                                         prg_head_credit;
  logic                                                         prg_issue;
  logic                                                         prg_rsp_push;
  oid_rsp_t                                                     rsp_data;

  // Delete queue
  logic                                                         delq_head_valid;
  oid_key_t                                                     delq_head_key;
  handle_t                                                      delq_head_handle;
  oid_rows_t                                                    delq_head_rows;
  logic                                                         delq_issue;
  logic              [    INSTR_COUNT-1:0]                      delq_queued;
  logic              [     SLOT_COUNT-1:0]                      delq_drained_valid;
  instr_t            [     SLOT_COUNT-1:0]                      delq_drained_instrument;
  logic                                                         delq_event_valid;
  oid_queue_damage_t                                            delq_event;
  logic                                                         delq_event_room;
  logic                                                         delq_lost;

  // Pending counts
  logic              [PENDING_SOURCES-1:0]                      pending_add_valid;
  instr_t            [PENDING_SOURCES-1:0]                      pending_add_instrument;
  logic                                                         pending_done_valid;
  logic              [    INSTR_COUNT-1:0]                      busy;
  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [    INSTR_COUNT-1:0][PENDING_COUNT_W-1:0] pending_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stash
  logic              [      OID_STASH-1:0]                      stash_hit;
  oid_entry_t        [      OID_STASH-1:0]                      stash_entries;
  oid_rows_t         [      OID_STASH-1:0]                      stash_rows;
  logic                                                         stash_write_valid;
  logic              [  STASH_INDEX_W-1:0]                      stash_write_index;
  oid_entry_t                                                   stash_write_entry;
  oid_rows_t                                                    stash_write_rows;
  logic                                                         stash_fail_valid;
  logic              [       OID_WAYS-1:0]                      freed_valid;
  logic                                                         stash_move_valid;
  logic              [  STASH_INDEX_W-1:0]                      stash_move_index;
  logic              [    STASH_INDEX_W:0]                      stash_free_count;
  logic              [  STASH_INDEX_W-1:0]                      stash_first_free;

  // Kick engine
  logic                                                         victim_hit;
  oid_entry_t                                                   victim;
  logic                                                         kick_request_valid;
  oid_rows_t                                                    kick_request_rows;
  logic                                                         kick_request_from_way;
  logic              [   KICK_COUNT_W-1:0]                      kick_request_kicks;
  logic                                                         kick_issue;
  logic                                                         kick_step_done;
  logic                                                         kick_capture_valid;
  oid_entry_t                                                   kick_capture_entry;
  logic                                                         kick_capture_from_way;
  logic              [   KICK_COUNT_W-1:0]                      kick_capture_kicks;
  logic                                                         kick_end_valid;
  logic                                                         kick_handle_valid;

  // Recovery sweep
  logic              [ (1 << INSTR_W)-1:0]                      sweep_mask;
  logic                                                         sweep_masked_pending;
  logic                                                         sweep_pipeline_empty;
  logic                                                         sweep_row_in_flight;
  logic                                                         sweep_masking;
  logic                                                         sweep_hold;
  logic                                                         sweep_row_valid;
  logic                                                         sweep_row_urgent;
  oid_row_t                                                     sweep_row;
  logic                                                         sweep_issue;
  logic              [      OID_STASH-1:0]                      sweep_stash_drop;

  // Entry RAMs
  logic              [       OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_write_en;
  oid_entry_t        [       OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_write_data;
  oid_entry_t        [       OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_read_data;
  logic              [       OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_corrected;
  logic              [       OID_WAYS-1:0][    OID_ENTRIES-1:0] ram_uncorrectable;

  // Issue and stage registers, partly read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                         issue_valid;
  oid_work_t                                                    issue_work;
  logic                                                         r_valid;
  oid_work_t                                                    r_work;
  logic                                                         c_valid;
  oid_work_t                                                    c_work;
  logic                                                         d_valid;
  oid_work_t                                                    d_work;
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare results
  logic              [       OID_WAYS-1:0][    OID_ENTRIES-1:0] d_hit_row;
  logic              [       OID_WAYS-1:0][    OID_ENTRIES-1:0] d_corrected;
  logic              [       OID_WAYS-1:0][    OID_ENTRIES-1:0] d_uncorrectable;
  logic              [       OID_WAYS-1:0][    OID_ENTRIES-1:0] d_masked;
  logic                                                         d_key_in_mask;
  logic                                                         d_evict_in_mask;
  logic                                                         d_key_masked;
  logic                                                         d_evict_masked;
  logic              [      OID_STASH-1:0]                      d_hit_stash;
  logic                                                         d_hit_victim;
  logic                                                         d_found;
  handle_t                                                      d_found_handle;
  logic                                                         d_handle_match;
  logic                                                         d_place_ok;
  logic                                                         d_place_way;
  logic              [  ENTRY_INDEX_W-1:0]                      d_place_entry;
  logic                                                         d_evict_way;
  logic              [  ENTRY_INDEX_W-1:0]                      d_evict_entry;
  oid_entry_t                                                   d_evict_data;
  logic                                                         d_writes;

  // Decide stage outputs
  oid_status_e                                                  d_status;
  handle_t                                                      d_rsp_handle;
  logic                                                         d_lost;

  // ECC events
  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                         table_event_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [  EVENT_COUNT_W-1:0]                      table_event_count;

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

  ldw_oid_stash #(
      .OID_ROWS(OID_ROWS)
  ) u_stash (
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
      .drop       (sweep_stash_drop),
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
  // Issue and stage registers

  ldw_oid_issue #(
      .INSTR_COUNT(INSTR_COUNT),
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear_done           (clear_done),
      .table_event_count    (table_event_count),
      .busy                 (busy),
      .d_writes             (d_writes),
      .upd_head_valid       (upd_head_valid),
      .upd_head_req         (upd_head_req),
      .upd_head_rows        (upd_head_rows),
      .upd_head_credit      (upd_head_credit),
      .prg_head_valid       (prg_head_valid),
      .prg_head_req         (prg_head_req),
      .prg_head_rows        (prg_head_rows),
      .prg_head_credit      (prg_head_credit),
      .delq_head_valid      (delq_head_valid),
      .delq_head_key        (delq_head_key),
      .delq_head_handle     (delq_head_handle),
      .delq_head_rows       (delq_head_rows),
      .stash_move_valid     (stash_move_valid),
      .stash_move_index     (stash_move_index),
      .stash_entries        (stash_entries),
      .stash_rows           (stash_rows),
      .kick_request_valid   (kick_request_valid),
      .kick_request_rows    (kick_request_rows),
      .kick_request_from_way(kick_request_from_way),
      .kick_request_kicks   (kick_request_kicks),
      .victim               (victim),
      .sweep_hold           (sweep_hold),
      .sweep_row_valid      (sweep_row_valid),
      .sweep_row_urgent     (sweep_row_urgent),
      .sweep_row            (sweep_row),
      .upd_issue            (upd_issue),
      .prg_issue            (prg_issue),
      .delq_issue           (delq_issue),
      .kick_issue           (kick_issue),
      .sweep_issue          (sweep_issue),
      .issue_valid          (issue_valid),
      .issue_work           (issue_work),
      .r_valid              (r_valid),
      .r_work               (r_work),
      .c_valid              (c_valid),
      .c_work               (c_work),
      .d_valid              (d_valid),
      .d_work               (d_work)
  );

  // ---------------------------------------------------------------------------
  // Compare

  ldw_oid_compare u_compare (
      .clk              (clk),
      .rst_n            (rst_n),
      .c_work           (c_work),
      .ram_read_data    (ram_read_data),
      .ram_corrected    (ram_corrected),
      .ram_uncorrectable(ram_uncorrectable),
      .stash_hit        (stash_hit),
      .stash_entries    (stash_entries),
      .victim_hit       (victim_hit),
      .victim           (victim),
      .masking          (sweep_masking),
      .mask             (sweep_mask),
      .d_hit_row        (d_hit_row),
      .d_corrected      (d_corrected),
      .d_uncorrectable  (d_uncorrectable),
      .d_masked         (d_masked),
      .d_key_in_mask    (d_key_in_mask),
      .d_evict_in_mask  (d_evict_in_mask),
      .d_hit_stash      (d_hit_stash),
      .d_hit_victim     (d_hit_victim),
      .d_found          (d_found),
      .d_found_handle   (d_found_handle),
      .d_handle_match   (d_handle_match),
      .d_place_ok       (d_place_ok),
      .d_place_way      (d_place_way),
      .d_place_entry    (d_place_entry),
      .d_evict_way      (d_evict_way),
      .d_evict_entry    (d_evict_entry),
      .d_evict_data     (d_evict_data),
      .d_writes         (d_writes)
  );

  // ---------------------------------------------------------------------------
  // Decide and write

  // The masking flag is taken in the decide cycle, so an operation compared
  // before the sweep rose still drops or overwrites masked keys
  assign d_key_masked   = sweep_masking && d_key_in_mask;
  assign d_evict_masked = sweep_masking && d_evict_in_mask;

  ldw_oid_decide u_decide (
      .valid             (d_valid),
      .work              (d_work),
      .hit_row           (d_hit_row),
      .uncorrectable     (d_uncorrectable),
      .masked            (d_masked),
      .key_masked        (d_key_masked),
      .evict_masked      (d_evict_masked),
      .hit_stash         (d_hit_stash),
      .hit_victim        (d_hit_victim),
      .found             (d_found),
      .found_handle      (d_found_handle),
      .handle_match      (d_handle_match),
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
  // Recovery sweep

  // Mask bits above INSTR_COUNT name no instrument of the server, and the
  // client never sets them. We tie them off so that every mask lookup is an
  // INSTR_COUNT-way mux rather than one over all 256 instrument codes.
  assign sweep_mask = (1 << INSTR_W)'(sweep.mask[INSTR_COUNT-1:0]);

  // Masked deletes still queued or waiting at a delete port
  always_comb begin
    sweep_masked_pending = 1'b0;
    for (int i = 0; i < INSTR_COUNT; i++) begin
      if (busy[i] && sweep_mask[i]) sweep_masked_pending = 1'b1;
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if ((walk_del.valid && walk_del.row[s].valid && sweep_mask[walk_del.row[s].instrument]) ||
          (prg_del.valid && prg_del.row[s].valid && sweep_mask[prg_del.row[s].instrument])) begin
        sweep_masked_pending = 1'b1;
      end
    end
  end

  assign sweep_pipeline_empty = !r_valid && !c_valid && !d_valid;
  assign sweep_row_in_flight = (r_valid && r_work.source == WORK_SWEEP) ||
      (c_valid && c_work.source == WORK_SWEEP) || (d_valid && d_work.source == WORK_SWEEP);

  ldw_oid_sweep #(
      .OID_ROWS(OID_ROWS)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep         (sweep),
      .mask          (sweep_mask),
      .masked_pending(sweep_masked_pending),
      .pipeline_empty(sweep_pipeline_empty),
      .row_in_flight (sweep_row_in_flight),
      .victim        (victim),
      .stash_entries (stash_entries),
      .masking       (sweep_masking),
      .issue_hold    (sweep_hold),
      .row_valid     (sweep_row_valid),
      .row_urgent    (sweep_row_urgent),
      .row_index     (sweep_row),
      .row_issue     (sweep_issue),
      .stash_drop    (sweep_stash_drop)
  );

  // ---------------------------------------------------------------------------
  // Loss flags and ECC events

  ldw_oid_status #(
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_status (
      .clk                (clk),
      .rst_n              (rst_n),
      .d_valid            (d_valid),
      .d_work             (d_work),
      .d_lost             (d_lost),
      .d_corrected        (d_corrected),
      .d_uncorrectable    (d_uncorrectable),
      .delq_event_valid   (delq_event_valid),
      .delq_event         (delq_event),
      .delq_event_room    (delq_event_room),
      .delq_lost          (delq_lost),
      .table_event_valid  (table_event_valid),
      .table_event_count  (table_event_count),
      .oid_lost           (oid_lost),
      .oid_lost_background(oid_lost_background),
      .ecc                (ecc)
  );

endmodule
