// Recovery sweep of the order-ID table. Once the client raises active, every
// entry of a masked instrument counts as empty, and we wait for the masked
// deletes to drain and for the pipeline to empty. The stash is then cleared
// of masked entries in one cycle, and one read of each row index (both ways
// at once) goes down the pipeline, taking every fourth issue slot when other
// work waits. Done rises when the last row has been written back.
module ldw_oid_sweep
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int OID_ROWS = ldw_pkg::OID_ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           ldw_sweep_if.server                      sweep,
    input  logic               [(1 << INSTR_W)-1:0] mask,
    // Work of masked instruments still queued or in flight
    input  logic                                    masked_pending,
    input  logic                                    pipeline_empty,
    input  logic                                    row_in_flight,
    // Only the valid bits and instruments are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  oid_entry_t                              victim,
    input  oid_entry_t         [     OID_STASH-1:0] stash_entries,
    /* verilator lint_on UNUSEDSIGNAL */
    // Table pipeline
    output logic                                    masking,
    output logic                                    issue_hold,
    output logic                                    row_valid,
    output logic                                    row_urgent,
    output oid_row_t                                row_index,
    input  logic                                    row_issue,
    output logic               [     OID_STASH-1:0] stash_drop
);

  localparam int SHARE = 4;
  localparam int SHARE_W = $clog2(SHARE);
  localparam int ADDR_W = (OID_ROWS > 1) ? $clog2(OID_ROWS) : 1;
  localparam logic [ADDR_W-1:0] LAST_ROW = ADDR_W'(OID_ROWS - 1);

  oid_sweep_state_e               state;
  logic                           pending_q;
  logic                           victim_masked;
  logic             [SHARE_W-1:0] share_count;
  logic             [ ADDR_W-1:0] row_pointer;

  // Registered because the mask lookups span every instrument
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b1;
    end else begin
      pending_q <= masked_pending;
    end
  end

  assign victim_masked = victim.valid && mask[victim.key.instrument];

  always_comb begin
    for (int s = 0; s < OID_STASH; s++) begin
      stash_drop[s] = state == SWEEP_DRAIN && pipeline_empty && !pending_q &&
          stash_entries[s].valid && mask[stash_entries[s].key.instrument];
    end
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SWEEP_IDLE;
    end else begin
      case (state)
        SWEEP_IDLE: begin
          if (sweep.active) state <= SWEEP_WAIT;
        end
        SWEEP_WAIT: begin
          if (!pending_q) state <= SWEEP_DRAIN;
        end
        SWEEP_DRAIN: begin
          if (pending_q) begin
            state <= SWEEP_WAIT;
          end else if (pipeline_empty) begin
            state <= SWEEP_ROWS;
          end
        end
        SWEEP_ROWS: begin
          if (row_issue && row_pointer == LAST_ROW) state <= SWEEP_FLUSH;
        end
        SWEEP_FLUSH: begin
          if (!row_in_flight && !victim_masked) state <= SWEEP_DONE;
        end
        default: begin
          if (!sweep.active) state <= SWEEP_IDLE;
        end
      endcase
    end
  end

  // Row pointer and issue share
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_pointer <= '0;
      share_count <= '0;
    end else begin
      if (state == SWEEP_IDLE) begin
        row_pointer <= '0;
      end else if (row_issue) begin
        row_pointer <= row_pointer + 1'b1;
      end
      if (state != SWEEP_ROWS || row_issue) begin
        share_count <= '0;
      end else if (share_count != SHARE_W'(SHARE - 1)) begin
        share_count <= share_count + 1'b1;
      end
    end
  end

  assign masking = state != SWEEP_IDLE;
  assign issue_hold = state == SWEEP_DRAIN;
  assign row_valid = state == SWEEP_ROWS;
  assign row_urgent = share_count == SHARE_W'(SHARE - 1);
  // The pointer is only as wide as the row address, so every row the sweep
  // issues has the upper row bits at zero like a hashed row
  assign row_index = oid_row_t'(row_pointer);
  assign sweep.done = state == SWEEP_DONE;

endmodule
