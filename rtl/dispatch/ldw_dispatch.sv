// Message dispatch. A message is registered, snapshotted against the active
// tables and written once into a free slot of a payload RAM. Each cycle the
// oldest queued slot whose instrument is free takes a free tag, chosen on small
// slot headers (queued, instrument, entry order), and its payload is read by
// slot index into the token. Unordered rejects leave as REJECT records without
// a tag. The input, the slot queue and the payload store are modules of their
// own.
module ldw_dispatch
  import ldw_pkg::*;
#(
    parameter int QUEUE_DEPTH = DISPATCH_DEPTH
) (
    input  logic                    clk,
    input  logic                    rst_n,
           ldw_msg_if.sink          msg_in,
           ldw_table_if.reader      tables,
           ldw_reanchor_if.dispatch reanchor,
           ldw_hazard_if.dispatch   hazard,
    input  filter_t                 filters   [FILTER_COUNT],
           ldw_token_if.source      token,
           ldw_rec_if.producer      reject_rec,
           ldw_ecc_if.source        ecc,
    output gen_t                    generation
);

  localparam int INDEX_W = $clog2(QUEUE_DEPTH);

  logic                      in_to_queue;
  token_kind_e               in_kind;
  parsed_msg_t               in_msg;
  reject_e                   snap_reject;
  snapshot_t                 snap;
  logic                      snap_fault_halt;
  logic                      in_opens_filter;
  logic                      queue_full;
  logic                      reanchor_queued;
  logic                      issue;
  logic                      issue_reanchor;
  logic        [INDEX_W-1:0] issue_index;
  tag_t                      free_tag;
  instr_t                    issue_instrument;
  gen_t                      issue_generation;
  logic        [INDEX_W-1:0] insert_index;
  logic                      token_free;
  logic                      token_valid_q;

  // Input register, snapshot and unordered rejects
  ldw_dispatch_input u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .msg_in         (msg_in),
      .tables         (tables),
      .reanchor       (reanchor),
      .reject_rec     (reject_rec),
      .open_valid     (hazard.open_valid),
      .open_ready     (hazard.open_ready),
      .open_filter    (hazard.open_filter),
      .queue_full     (queue_full),
      .reanchor_queued(reanchor_queued),
      .in_to_queue    (in_to_queue),
      .in_kind        (in_kind),
      .in_msg         (in_msg),
      .snap_reject    (snap_reject),
      .snap           (snap),
      .snap_fault_halt(snap_fault_halt),
      .in_opens_filter(in_opens_filter),
      .generation     (generation)
  );

  // Slot headers, tags and issue choice
  ldw_dispatch_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .write            (in_to_queue),
      .write_reanchor   (in_kind == TOKEN_REANCHOR),
      .write_instrument (in_msg.instrument),
      .write_generation (snap.generation),
      .write_halted     (snap_fault_halt),
      .write_opener     (in_opens_filter),
      .generation       (generation),
      .filters          (filters),
      .grant_req        (hazard.grant_req),
      .grant_instrument (hazard.grant_instrument),
      .purge_release    (hazard.release_valid),
      .grant            (hazard.grant),
      .oldest_valid     (hazard.oldest_valid),
      .oldest_generation(hazard.oldest_generation),
      .token_free       (token_free),
      .release_valid    (token.release_valid),
      .release_tag      (token.release_tag),
      .issue            (issue),
      .issue_index      (issue_index),
      .issue_reanchor   (issue_reanchor),
      .free_tag         (free_tag),
      .issue_instrument (issue_instrument),
      .issue_generation (issue_generation),
      .insert_index     (insert_index),
      .queue_full       (queue_full),
      .reanchor_queued  (reanchor_queued)
  );

  // Payload store and token
  ldw_dispatch_payload #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_payload (
      .clk             (clk),
      .rst_n           (rst_n),
      .write           (in_to_queue),
      .write_index     (insert_index),
      .write_msg       (in_msg),
      .write_reject    (snap_reject),
      .write_snapshot  (snap),
      .issue           (issue),
      .issue_index     (issue_index),
      .issue_reanchor  (issue_reanchor),
      .issue_tag       (free_tag),
      .issue_instrument(issue_instrument),
      .issue_generation(issue_generation),
      .token_free      (token_free),
      .token_ready     (token.ready),
      .token_valid     (token_valid_q),
      .token           (token.token),
      .ecc_valid       (ecc.valid),
      .ecc             (ecc.ecc)
  );

  assign token.valid = token_valid_q;

endmodule
