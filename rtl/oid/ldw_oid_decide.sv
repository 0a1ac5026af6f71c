// Decide stage of the order-ID pipeline. From the compare results of one
// operation and the current stash and victim it picks the result, the entry
// RAM writes and the stash and kick updates, all applied in the same cycle.
// During a recovery sweep a kick step or stash move of a masked key drops the
// key, a masked entry chosen for eviction is overwritten rather than carried,
// and a sweep row is written back without its masked entries.
module ldw_oid_decide
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
(
    input  logic                                             valid,
    // The tag and the kick direction are used by other stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  oid_work_t                                        work,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [     OID_WAYS-1:0][OID_ENTRIES-1:0] hit_row,
    input  logic        [     OID_WAYS-1:0][OID_ENTRIES-1:0] uncorrectable,
    input  logic        [     OID_WAYS-1:0][OID_ENTRIES-1:0] masked,
    input  logic                                             key_masked,
    input  logic                                             evict_masked,
    input  logic        [    OID_STASH-1:0]                  hit_stash,
    input  logic                                             hit_victim,
    input  logic                                             found,
    input  handle_t                                          found_handle,
    input  logic                                             handle_match,
    input  logic                                             place_ok,
    input  logic                                             place_way,
    input  logic        [ENTRY_INDEX_W-1:0]                  place_entry,
    input  logic                                             evict_way,
    input  logic        [ENTRY_INDEX_W-1:0]                  evict_entry,
    input  oid_entry_t                                       evict_data,
    input  logic                                             victim_active,
    input  oid_rows_t   [    OID_STASH-1:0]                  stash_rows,
    input  logic        [  STASH_INDEX_W:0]                  stash_free_count,
    input  logic        [STASH_INDEX_W-1:0]                  stash_first_free,
    // Entry RAM writes, at the rows of the operation
    output logic        [     OID_WAYS-1:0][OID_ENTRIES-1:0] ram_write_en,
    output oid_entry_t  [     OID_WAYS-1:0][OID_ENTRIES-1:0] ram_write_data,
    output logic        [     OID_WAYS-1:0]                  freed_valid,
    // Stash and kick engine
    output logic                                             stash_write_valid,
    output logic        [STASH_INDEX_W-1:0]                  stash_write_index,
    output oid_entry_t                                       stash_write_entry,
    output oid_rows_t                                        stash_write_rows,
    output logic                                             stash_fail_valid,
    output logic                                             kick_step_done,
    output logic                                             kick_capture_valid,
    output oid_entry_t                                       kick_capture_entry,
    output logic                                             kick_capture_way,
    output logic        [ KICK_COUNT_W-1:0]                  kick_capture_kicks,
    output logic                                             kick_end_valid,
    output logic                                             kick_handle_valid,
    // Result
    output oid_status_e                                      status,
    output handle_t                                          rsp_handle,
    output logic                                             lost
);

  logic                           foreground;
  logic                           any_unc;
  logic                           direct_stash_ok;
  logic                           row_found;
  logic                           found_way;
  logic       [ENTRY_INDEX_W-1:0] found_entry;
  logic                           stash_found;
  logic       [STASH_INDEX_W-1:0] found_stash;
  oid_entry_t                     own_entry;
  oid_entry_t                     pending_entry;

  assign foreground = work.source == WORK_UPD || work.source == WORK_PRG;
  assign any_unc = uncorrectable != '0;

  // A chain in progress keeps one stash entry for its last victim
  assign direct_stash_ok = 32'(stash_free_count) > (victim_active ? 1 : 0);

  assign own_entry = '{valid: 1'b1, key: work.key, handle: work.handle};

  always_comb begin
    pending_entry = own_entry;
    pending_entry.handle.valid = 1'b0;
  end

  // Where the key was found
  always_comb begin
    row_found   = 1'b0;
    found_way   = 1'b0;
    found_entry = '0;
    stash_found = 1'b0;
    found_stash = '0;
    for (int w = 0; w < OID_WAYS; w++) begin
      for (int e = 0; e < OID_ENTRIES; e++) begin
        if (hit_row[w][e]) begin
          row_found   = 1'b1;
          found_way   = 1'(w);
          found_entry = ENTRY_INDEX_W'(e);
        end
      end
    end
    for (int s = 0; s < OID_STASH; s++) begin
      if (hit_stash[s]) begin
        stash_found = 1'b1;
        found_stash = STASH_INDEX_W'(s);
      end
    end
  end

  always_comb begin
    ram_write_en = '0;
    ram_write_data = '0;
    freed_valid = '0;
    stash_write_valid = 1'b0;
    stash_write_index = '0;
    stash_write_entry = '0;
    stash_write_rows = work.rows;
    stash_fail_valid = 1'b0;
    kick_step_done = 1'b0;
    kick_capture_valid = 1'b0;
    kick_capture_entry = evict_data;
    kick_capture_way = evict_way;
    kick_capture_kicks = KICK_COUNT_W'(1);
    kick_end_valid = 1'b0;
    kick_handle_valid = 1'b0;
    status = OID_OK;
    rsp_handle = '0;
    lost = 1'b0;

    if (valid) begin
      if (foreground && any_unc) begin
        status = OID_FAULT;
      end else begin
        case (work.source)
          WORK_UPD, WORK_PRG: begin
            case (work.op)
              OID_INSERT: begin
                if (found) begin
                  status = OID_DUPLICATE;
                  rsp_handle = found_handle;
                end else if (place_ok) begin
                  ram_write_en[place_way][place_entry] = 1'b1;
                  ram_write_data[place_way][place_entry] = pending_entry;
                  rsp_handle = pending_entry.handle;
                end else if (evict_masked) begin
                  ram_write_en[evict_way][evict_entry] = 1'b1;
                  ram_write_data[evict_way][evict_entry] = pending_entry;
                  rsp_handle = pending_entry.handle;
                end else if (!victim_active && stash_free_count != '0) begin
                  ram_write_en[evict_way][evict_entry] = 1'b1;
                  ram_write_data[evict_way][evict_entry] = pending_entry;
                  kick_capture_valid = 1'b1;
                  rsp_handle = pending_entry.handle;
                end else if (direct_stash_ok) begin
                  stash_write_valid = 1'b1;
                  stash_write_index = stash_first_free;
                  stash_write_entry = pending_entry;
                  rsp_handle = pending_entry.handle;
                end else begin
                  status = OID_FULL;
                end
              end
              OID_LOOKUP: begin
                if (found) begin
                  rsp_handle = found_handle;
                end else begin
                  status = OID_NOT_FOUND;
                end
              end
              OID_SET_HANDLE: begin
                if (!found) begin
                  status = OID_NOT_FOUND;
                end else begin
                  rsp_handle = work.handle;
                  if (row_found) begin
                    ram_write_en[found_way][found_entry]   = 1'b1;
                    ram_write_data[found_way][found_entry] = own_entry;
                  end else if (stash_found) begin
                    stash_write_valid = 1'b1;
                    stash_write_index = found_stash;
                    stash_write_entry = own_entry;
                    stash_write_rows  = stash_rows[found_stash];
                  end else begin
                    kick_handle_valid = 1'b1;
                  end
                end
              end
              default: begin
                if (!(found && handle_match)) begin
                  status = OID_NOT_FOUND;
                end else begin
                  rsp_handle = found_handle;
                  if (row_found) begin
                    ram_write_en[found_way][found_entry] = 1'b1;
                    freed_valid[found_way] = 1'b1;
                  end else if (stash_found) begin
                    stash_write_valid = 1'b1;
                    stash_write_index = found_stash;
                    stash_write_rows  = stash_rows[found_stash];
                  end else if (hit_victim) begin
                    kick_end_valid = 1'b1;
                  end
                end
              end
            endcase
          end

          WORK_DELQ: begin
            if (found && handle_match) begin
              if (row_found) begin
                ram_write_en[found_way][found_entry] = 1'b1;
                freed_valid[found_way] = 1'b1;
              end else if (stash_found) begin
                stash_write_valid = 1'b1;
                stash_write_index = found_stash;
                stash_write_rows  = stash_rows[found_stash];
              end else if (hit_victim) begin
                kick_end_valid = 1'b1;
              end
            end
          end

          WORK_KICK: begin
            kick_step_done = 1'b1;
            if (key_masked) begin
              kick_end_valid = 1'b1;
            end else if (place_ok) begin
              ram_write_en[place_way][place_entry] = 1'b1;
              ram_write_data[place_way][place_entry] = own_entry;
              kick_end_valid = 1'b1;
            end else if (evict_masked) begin
              ram_write_en[evict_way][evict_entry] = 1'b1;
              ram_write_data[evict_way][evict_entry] = own_entry;
              kick_end_valid = 1'b1;
            end else if (32'(work.kicks) < OID_KICK_LIMIT) begin
              ram_write_en[evict_way][evict_entry] = 1'b1;
              ram_write_data[evict_way][evict_entry] = own_entry;
              kick_capture_valid = 1'b1;
              kick_capture_kicks = work.kicks + 1'b1;
            end else begin
              stash_write_valid = 1'b1;
              stash_write_index = stash_first_free;
              stash_write_entry = own_entry;
              kick_end_valid = 1'b1;
            end
          end

          WORK_SWEEP: begin
            for (int w = 0; w < OID_WAYS; w++) begin
              for (int e = 0; e < OID_ENTRIES; e++) begin
                if (masked[w][e]) begin
                  ram_write_en[w][e] = 1'b1;
                  freed_valid[w] = 1'b1;
                end
              end
            end
          end

          default: begin
            if (key_masked) begin
              stash_write_valid = 1'b1;
              stash_write_index = work.stash_index;
              stash_write_rows  = stash_rows[work.stash_index];
            end else if (place_ok) begin
              ram_write_en[place_way][place_entry] = 1'b1;
              ram_write_data[place_way][place_entry] = own_entry;
              stash_write_valid = 1'b1;
              stash_write_index = work.stash_index;
              stash_write_rows = stash_rows[work.stash_index];
            end else begin
              stash_fail_valid = 1'b1;
            end
          end
        endcase

      end

      // Damaged entries are rewritten invalid with fresh check bits at once,
      // by every source, so a later operation on the rows never meets them
      if (any_unc) begin
        lost = 1'b1;
        for (int w = 0; w < OID_WAYS; w++) begin
          for (int e = 0; e < OID_ENTRIES; e++) begin
            if (uncorrectable[w][e] && !ram_write_en[w][e]) begin
              ram_write_en[w][e] = 1'b1;
              ram_write_data[w][e] = '0;
              freed_valid[w] = 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
