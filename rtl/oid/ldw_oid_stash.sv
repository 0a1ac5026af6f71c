// Eight-entry stash in flops. Every entry keeps its two way rows, and a retry
// flag is raised when the entry is written or when an entry of one of its
// rows is freed, which makes it a candidate to move back into the ways.
module ldw_oid_stash
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int OID_ROWS = ldw_pkg::OID_ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Parallel search
    input  oid_key_t                       compare_key,
    output logic       [    OID_STASH-1:0] hit,
    output oid_entry_t [    OID_STASH-1:0] entries,
    output oid_rows_t  [    OID_STASH-1:0] entry_rows,
    // One write per cycle, valid = 0 frees the entry
    input  logic                           write_valid,
    input  logic       [STASH_INDEX_W-1:0] write_index,
    input  oid_entry_t                     write_entry,
    input  oid_rows_t                      write_rows,
    // Move attempts
    input  logic                           fail_valid,
    input  logic       [STASH_INDEX_W-1:0] fail_index,
    input  logic       [     OID_WAYS-1:0] freed_valid,
    input  oid_rows_t                      freed_rows,
    output logic                           move_valid,
    output logic       [STASH_INDEX_W-1:0] move_index,
    // Entries dropped by the recovery sweep, in a cycle with no write
    input  logic       [    OID_STASH-1:0] drop,
    // Free entries
    output logic       [  STASH_INDEX_W:0] free_count,
    output logic       [STASH_INDEX_W-1:0] first_free
);

  localparam oid_row_t ROW_MASK = oid_row_t'(OID_ROWS - 1);

  logic      [OID_STASH-1:0] retry;
  logic      [ OID_WAYS-1:0] freed_q;
  oid_rows_t                 freed_rows_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else begin
      freed_q <= freed_valid;
    end
  end

  always_ff @(posedge clk) begin
    freed_rows_q <= freed_rows;
  end

  for (genvar s = 0; s < OID_STASH; s++) begin : g_entry
    logic written;
    logic freed_match;

    assign written = write_valid && write_index == STASH_INDEX_W'(s);

    always_comb begin
      freed_match = 1'b0;
      for (int w = 0; w < OID_WAYS; w++) begin
        if (freed_q[w] && freed_rows_q[w] == entry_rows[s][w]) begin
          freed_match = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entries[s].valid <= 1'b0;
        retry[s] <= 1'b0;
      end else begin
        if (written) begin
          entries[s].valid <= write_entry.valid;
        end else if (drop[s]) begin
          entries[s].valid <= 1'b0;
        end
        if (written) begin
          retry[s] <= write_entry.valid;
        end else if (freed_match) begin
          retry[s] <= 1'b1;
        end else if (fail_valid && fail_index == STASH_INDEX_W'(s)) begin
          retry[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (written) begin
        entries[s].key <= write_entry.key;
        entries[s].handle <= write_entry.handle;
        // Row bits above the table size are always zero. We mask them so that
        // synthesis drops them, which it cannot prove through the write-back
        // of a stash entry's own rows.
        for (int w = 0; w < OID_WAYS; w++) begin
          entry_rows[s][w] <= write_rows[w] & ROW_MASK;
        end
      end
    end

    assign hit[s] = entries[s].valid && entries[s].key == compare_key;
  end

  // Move candidate and free entries, lowest index first
  always_comb begin
    move_valid = 1'b0;
    move_index = '0;
    first_free = '0;
    free_count = '0;
    for (int s = OID_STASH - 1; s >= 0; s--) begin
      if (entries[s].valid && retry[s]) begin
        move_valid = 1'b1;
        move_index = STASH_INDEX_W'(s);
      end
      if (!entries[s].valid) begin
        first_free = STASH_INDEX_W'(s);
        free_count = free_count + 1'b1;
      end
    end
  end

endmodule
