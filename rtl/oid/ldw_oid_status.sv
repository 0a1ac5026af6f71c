// Fault and status collection of the order-ID server. It keeps the sticky
// loss flags of the table and the delete queue and turns the damaged words
// seen by the decide stage and the queue into ECC events. The event counts go
// back to issue and to the queue pop so that no event is dropped.
module ldw_oid_status
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    parameter  int EVENT_DEPTH   = 4,
    localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Decide stage
    input  logic                                                   d_valid,
    // The stage reads the source, the instrument and the rows
    /* verilator lint_off UNUSEDSIGNAL */
    input  oid_work_t                                              d_work,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   d_lost,
    input  logic              [     OID_WAYS-1:0][OID_ENTRIES-1:0] d_corrected,
    input  logic              [     OID_WAYS-1:0][OID_ENTRIES-1:0] d_uncorrectable,
    // Delete queue
    input  logic                                                   delq_event_valid,
    input  oid_queue_damage_t                                      delq_event,
    output logic                                                   delq_event_room,
    input  logic                                                   delq_lost,
    // Table events
    output logic                                                   table_event_valid,
    output logic              [EVENT_COUNT_W-1:0]                  table_event_count,
    // Loss flags
    output logic                                                   oid_lost,
    output logic                                                   oid_lost_background,
           ldw_ecc_if.source                                       ecc
);

  logic                                  table_lost;
  logic                                  table_lost_background;
  oid_table_damage_t                     table_event;
  logic              [EVENT_COUNT_W-1:0] queue_event_count;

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

  // ECC events
  assign table_event_valid = d_valid && (d_corrected != '0 || d_uncorrectable != '0);
  assign table_event = '{
          instrument_valid: d_work.source != WORK_SWEEP,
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
