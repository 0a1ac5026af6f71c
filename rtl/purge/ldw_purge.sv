// Mass-cancel purge. We keep the open filters, scan the level pool while a
// filter is joined or while buckets run low and some instrument has new holes,
// and remove covered orders one level at a time under the instrument's
// hazard. MASS_DONE follows a filter's full turn of the scan, and for a
// recovery filter the order-ID and level sweeps of its mask as well.
module ldw_purge
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
#(
    // Reduced sizes shadow the package's full sizes on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT  = ldw_pkg::INSTR_COUNT,
    parameter int LEVEL_COUNT  = ldw_pkg::LEVEL_COUNT,
    parameter int BUCKET_COUNT = ldw_pkg::BUCKET_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int LOW_WATER    = BUCKET_COUNT / 16,
    parameter int SCAN_DEPTH   = 8,
    parameter int SEEN_LANES   = RECORDS_PER_BEAT
) (
    input logic clk,
    input logic rst_n,

    ldw_hazard_if.purge hazard,
    output filter_t filters[FILTER_COUNT],

    ldw_level_if.client   lvl,
    ldw_bucket_if.client  bkt,
    ldw_oid_if.client     oid,
    ldw_oid_del_if.client del,
    ldw_rec_if.producer   rec,
    ldw_dlt_if.producer   dlt,

    input  logic               [INSTR_COUNT-1:0] fault_halt_mask,
    output logic                                 recovery_open,
           ldw_sweep_if.client                   oid_sweep,
           ldw_sweep_if.client                   level_sweep,

    input logic   [SEEN_LANES-1:0] seen_valid,
    input gen_t   [SEEN_LANES-1:0] seen_generation,
    input logic   [ TAG_COUNT-1:0] busy,
    input logic   [    BUCKET_W:0] free_count,
    input epoch_t                  active_epoch,

    // Bucket requests of update and the walks, of which only the operation,
    // instrument and status fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              upd_bucket_valid,
    input bucket_req_t                       upd_bucket_req,
    input logic             [WALK_COUNT-1:0] walk_bucket_valid,
    input bucket_walk_req_t [WALK_COUNT-1:0] walk_bucket_req,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                     lost_valid,
    output logic [CHAIN_COUNT_W-1:0] lost_buckets,
    output logic [LEVEL_COUNT_W-1:0] lost_orders
);

  localparam int HOLE_PORTS = 2 + WALK_COUNT;

  filter_mask_t                                     joined;
  filter_mask_t                                     retire;
  filter_mask_t                                     finished;
  filter_age_t                                      older;
  filter_mask_t                                     recovery;
  filter_mask_t                                     cleaning;
  filter_mask_t                                     cleaned;
  logic         [FILTER_COUNT-1:0][INSTR_COUNT-1:0] masks;
  level_t                                           scan_position;
  logic                                             level_done;
  level_t                                           level_done_index;
  filter_mask_t                                     level_done_mask;
  logic                                             done_valid;
  logic                                             done_ready;
  record_t                                          done_record;
  logic         [    FILTER_W-1:0]                  done_slot;
  logic                                             compact;
  logic                                             scan_run;
  logic                                             worker_quiet;
  logic                                             level_quiet;
  logic                                             level_closed;
  logic                                             scan_req_valid;
  level_req_t                                       scan_req;
  logic                                             scan_rsp_valid;
  logic                                             scan_outstanding;
  logic                                             head_valid;
  scan_entry_t                                      head;
  logic                                             head_pop;
  logic                                             worker_idle;
  logic                                             worker_lvl_valid;
  level_req_t                                       worker_lvl_req;
  logic                                             worker_rsp_valid;
  logic                                             worker_rec_valid;
  logic                                             worker_rec_ready;
  rec_beat_t                                        worker_rec_beat;
  logic                                             done_owns;
  logic                                             done_present;
  logic                                             worker_present;
  logic         [  HOLE_PORTS-1:0]                  hole_valid;
  instr_t       [  HOLE_PORTS-1:0]                  hole_instrument;
  logic                                             turn_done;
  logic         [ INSTR_COUNT-1:0]                  may_merge;
  logic                                             head_may_merge;

  ldw_purge_filters #(
      .INSTR_COUNT(INSTR_COUNT),
      .LEVEL_COUNT(LEVEL_COUNT),
      .SEEN_LANES (SEEN_LANES)
  ) u_filters (
      .clk              (clk),
      .rst_n            (rst_n),
      .open_valid       (hazard.open_valid),
      .open_ready       (hazard.open_ready),
      .open_filter      (hazard.open_filter),
      .oldest_valid     (hazard.oldest_valid),
      .oldest_generation(hazard.oldest_generation),
      .fault_halt_mask  (fault_halt_mask),
      .masks            (masks),
      .recovery         (recovery),
      .cleaning         (cleaning),
      .cleaned          (cleaned),
      .filters          (filters),
      .joined           (joined),
      .older            (older),
      .scan_position    (scan_position),
      .level_done       (level_done),
      .level_done_index (level_done_index),
      .level_done_mask  (level_done_mask),
      .retire           (retire),
      .busy             (busy),
      .seen_valid       (seen_valid),
      .seen_generation  (seen_generation),
      .done_valid       (done_valid),
      .done_ready       (done_ready),
      .done_record      (done_record),
      .done_slot        (done_slot),
      .finished         (finished)
  );

  assign recovery_open = recovery != '0;

  ldw_purge_cleanup #(
      .INSTR_COUNT(INSTR_COUNT)
  ) u_cleanup (
      .clk         (clk),
      .rst_n       (rst_n),
      .level_quiet (level_quiet),
      .level_closed(level_closed),
      .cleaning    (cleaning),
      .older       (older),
      .masks       (masks),
      .cleaned     (cleaned),
      .oid_sweep   (oid_sweep),
      .level_sweep (level_sweep)
  );

  // Compaction below the low-water mark
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compact <= 1'b0;
    end else begin
      compact <= free_count < (BUCKET_W + 1)'(LOW_WATER);
    end
  end

  // Holes left by every bucket client, the purge's own removals included
  always_comb begin
    hole_valid[0] = upd_bucket_valid && upd_bucket_req.op == BKT_WRITE &&
        clears_status(upd_bucket_req.enable, upd_bucket_req.word);
    hole_instrument[0] = upd_bucket_req.instrument;
    hole_valid[1] = bkt.req_valid && bkt.req_ready && bkt.req.op == BKT_WRITE &&
        clears_status(bkt.req.enable, bkt.req.word);
    hole_instrument[1] = bkt.req.instrument;

    // A sweep that frees buckets can bring two part-filled ones together
    // without clearing a slot of either, so every sweep write counts
    for (int w = 0; w < WALK_COUNT; w++) begin
      hole_valid[2+w] = walk_bucket_valid[w] && walk_bucket_req[w].op != BW_READ;
      hole_instrument[2+w] = walk_bucket_req[w].instrument;
    end
  end

  assign turn_done = head_pop && head_valid && head.index == level_t'(LEVEL_COUNT - 1);

  ldw_purge_holes #(
      .INSTR_COUNT(INSTR_COUNT),
      .PORTS      (HOLE_PORTS)
  ) u_holes (
      .clk            (clk),
      .rst_n          (rst_n),
      .hole_valid     (hole_valid),
      .hole_instrument(hole_instrument),
      .turn_done      (turn_done),
      .may_merge      (may_merge)
  );

  // Indexed through a copy padded to every instrument code, so synthesis
  // builds a mux tree. A chain of compares over all instruments took more
  // than the whole cycle.
  logic [(1 << INSTR_W)-1:0] may_merge_by_code;

  assign may_merge_by_code = (1 << INSTR_W)'(may_merge);
  assign head_may_merge = may_merge_by_code[head.record.instrument];

  // The scan stops while a recovery waits for or runs its cleanup
  assign scan_run = (joined != '0 || (compact && may_merge != '0)) && worker_idle && cleaning == '0;

  ldw_purge_scan #(
      .INSTR_COUNT(INSTR_COUNT),
      .LEVEL_COUNT(LEVEL_COUNT),
      .SCAN_DEPTH (SCAN_DEPTH)
  ) u_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (scan_run),
      .joined     (joined),
      .retire     (retire),
      .position   (scan_position),
      .filters    (filters),
      .masks      (masks),
      .req_valid  (scan_req_valid),
      .req_ready  (lvl.req_ready && !level_closed),
      .req        (scan_req),
      .rsp_valid  (scan_rsp_valid),
      .rsp        (lvl.rsp),
      .outstanding(scan_outstanding),
      .head_valid (head_valid),
      .head       (head),
      .head_pop   (head_pop)
  );

  // Level port. The worker issues only while no scan read is waiting, and
  // scan answers come back ahead of every worker answer.
  assign lvl.req_valid = (scan_req_valid || worker_lvl_valid) && !level_closed;
  assign level_quiet = !scan_req_valid && !scan_outstanding && worker_quiet;
  assign lvl.req = scan_req_valid ? scan_req : worker_lvl_req;
  assign lvl.rsp_ready = 1'b1;
  assign scan_rsp_valid = lvl.rsp_valid && scan_outstanding;
  assign worker_rsp_valid = lvl.rsp_valid && !scan_outstanding;

  ldw_purge_level u_level (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head            (head),
      .head_pop        (head_pop),
      .filters         (filters),
      .joined          (joined),
      .older           (older),
      .recovery        (recovery),
      .compact         (compact),
      .may_merge       (head_may_merge),
      .active_epoch    (active_epoch),
      .idle            (worker_idle),
      .level_quiet     (worker_quiet),
      .level_done      (level_done),
      .level_done_index(level_done_index),
      .level_done_mask (level_done_mask),
      .grant_req       (hazard.grant_req),
      .grant_instrument(hazard.grant_instrument),
      .grant           (hazard.grant),
      .release_valid   (hazard.release_valid),
      .lvl_req_valid   (worker_lvl_valid),
      .lvl_req_ready   (lvl.req_ready && !scan_req_valid && !level_closed),
      .lvl_req         (worker_lvl_req),
      .lvl_rsp_valid   (worker_rsp_valid),
      .lvl_rsp         (lvl.rsp),
      .bkt             (bkt),
      .oid             (oid),
      .del             (del),
      .dlt             (dlt),
      .rec_valid       (worker_rec_valid),
      .rec_ready       (worker_rec_ready),
      .rec_beat        (worker_rec_beat),
      .lost_valid      (lost_valid),
      .lost_buckets    (lost_buckets),
      .lost_orders     (lost_orders)
  );

  // Report port. A MASS_DONE once offered keeps the port until taken.
  assign done_present = done_valid && (done_owns || !worker_rec_valid);
  assign worker_present = worker_rec_valid && !done_owns;
  assign rec.valid = done_present || worker_present;
  assign worker_rec_ready = rec.ready && worker_present;
  assign done_ready = rec.ready && done_present;

  always_comb begin
    rec.beat = worker_rec_beat;
    if (done_present) begin
      rec.beat = '0;
      rec.beat.count = 2'd1;
      rec.beat.records[0] = done_record;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_owns <= 1'b0;
    end else begin
      done_owns <= done_present && !rec.ready;
    end
  end

  // Finished feeds the checker
  logic unused_purge;
  assign unused_purge = ^{finished, done_slot};

endmodule
