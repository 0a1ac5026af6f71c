// Kick engine. The victim register holds the entry that was pushed out of a
// full row and is searched like the stash. One kick step at a time is sent
// down the table pipeline with the victim, which then lands in a free entry,
// pushes out the next victim, or at the kick limit goes to the stash entry
// that was kept free when the chain started.
module ldw_oid_kick
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int OID_ROWS = ldw_pkg::OID_ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Parallel search
    input  oid_key_t                      compare_key,
    output logic                          hit,
    output oid_entry_t                    victim,
    // Next step for the table pipeline
    output logic                          request_valid,
    output oid_rows_t                     request_rows,
    output logic                          request_from_way,
    output logic       [KICK_COUNT_W-1:0] request_kicks,
    input  logic                          issue,
    // Decisions of the table pipeline
    input  logic                          step_done,
    input  logic                          capture_valid,
    // The entry valid bit is implied by capture_valid
    /* verilator lint_off UNUSEDSIGNAL */
    input  oid_entry_t                    capture_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          capture_from_way,
    input  logic       [KICK_COUNT_W-1:0] capture_kicks,
    input  logic                          end_valid,
    input  logic                          handle_valid,
    input  handle_t                       handle_value
);

  logic      rows_ready;
  logic      in_flight;
  oid_rows_t hashed_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim.valid <= 1'b0;
      rows_ready <= 1'b0;
      in_flight <= 1'b0;
    end else begin
      if (capture_valid) begin
        victim.valid <= 1'b1;
      end else if (end_valid) begin
        victim.valid <= 1'b0;
      end
      rows_ready <= victim.valid && !capture_valid && !end_valid;
      if (issue) begin
        in_flight <= 1'b1;
      end else if (step_done) begin
        in_flight <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      victim.key <= capture_entry.key;
      victim.handle <= capture_entry.handle;
      request_from_way <= capture_from_way;
      request_kicks <= capture_kicks;
    end else if (handle_valid) begin
      victim.handle <= handle_value;
    end
    request_rows <= hashed_rows;
  end

  // Rows are hashed from the register, so a new victim waits one cycle
  ldw_oid_hash #(
      .OID_ROWS(OID_ROWS)
  ) u_hash (
      .key (victim.key),
      .rows(hashed_rows)
  );

  assign hit = victim.valid && victim.key == compare_key;
  assign request_valid = victim.valid && rows_ready && !in_flight;

endmodule
