// Compare stage of the order-ID pipeline. It matches the key of one operation
// against the eight entries read from its two rows, the stash and the kick
// victim, picks the free entry for a placement and the entry a full row would
// evict, and registers all of it for the decide stage. While a recovery sweep
// is masking, entries of masked instruments count as free. The mask lookups
// of the key and the evicted entry are registered without the masking flag,
// which the decide stage applies itself.
module ldw_oid_compare
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // The stage reads the key, the source and the kick direction
    /* verilator lint_off UNUSEDSIGNAL */
    input  oid_work_t                                        c_work,
    /* verilator lint_on UNUSEDSIGNAL */
    // Entry RAM reads
    input  oid_entry_t [      OID_WAYS-1:0][OID_ENTRIES-1:0] ram_read_data,
    input  logic       [      OID_WAYS-1:0][OID_ENTRIES-1:0] ram_corrected,
    input  logic       [      OID_WAYS-1:0][OID_ENTRIES-1:0] ram_uncorrectable,
    // Stash and victim, of which only the handles are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [     OID_STASH-1:0]                  stash_hit,
    input  oid_entry_t [     OID_STASH-1:0]                  stash_entries,
    input  logic                                             victim_hit,
    input  oid_entry_t                                       victim,
    /* verilator lint_on UNUSEDSIGNAL */
    // Recovery sweep
    input  logic                                             masking,
    input  logic       [(1 << INSTR_W)-1:0]                  mask,
    // Registered results for the decide stage
    output logic       [      OID_WAYS-1:0][OID_ENTRIES-1:0] d_hit_row,
    output logic       [      OID_WAYS-1:0][OID_ENTRIES-1:0] d_corrected,
    output logic       [      OID_WAYS-1:0][OID_ENTRIES-1:0] d_uncorrectable,
    output logic       [      OID_WAYS-1:0][OID_ENTRIES-1:0] d_masked,
    output logic                                             d_key_in_mask,
    output logic                                             d_evict_in_mask,
    output logic       [     OID_STASH-1:0]                  d_hit_stash,
    output logic                                             d_hit_victim,
    output logic                                             d_found,
    output handle_t                                          d_found_handle,
    output logic                                             d_handle_match,
    output logic                                             d_place_ok,
    output logic                                             d_place_way,
    output logic       [ ENTRY_INDEX_W-1:0]                  d_place_entry,
    output logic                                             d_evict_way,
    output logic       [ ENTRY_INDEX_W-1:0]                  d_evict_entry,
    output oid_entry_t                                       d_evict_data,
    output logic                                             d_writes
);

  logic       [     OID_WAYS-1:0][OID_ENTRIES-1:0] c_hit_row;
  logic       [     OID_WAYS-1:0][OID_ENTRIES-1:0] c_free;
  logic       [     OID_WAYS-1:0][OID_ENTRIES-1:0] c_in_mask;
  logic       [     OID_WAYS-1:0][OID_ENTRIES-1:0] c_masked;
  logic                                            c_key_in_mask;
  logic                                            c_evict_in_mask;
  logic                                            c_sweep;
  logic       [    OID_STASH-1:0]                  c_hit_stash;
  logic                                            c_hit_victim;
  logic                                            c_found;
  handle_t                                         c_found_handle;
  logic                                            c_handle_match;
  logic                                            c_place_ok;
  logic                                            c_place_way;
  logic       [ENTRY_INDEX_W-1:0]                  c_place_entry;
  logic                                            c_evict_way;
  oid_entry_t                                      c_evict_data;
  logic                                            c_writes;
  logic       [              2:0]                  evict_counter;

  assign c_sweep = c_work.source == WORK_SWEEP;
  assign c_key_in_mask = mask[c_work.key.instrument];

  // Key match. A sweep row has no key.
  always_comb begin
    for (int w = 0; w < OID_WAYS; w++) begin
      for (int e = 0; e < OID_ENTRIES; e++) begin
        c_in_mask[w][e] = mask[ram_read_data[w][e].key.instrument];
        c_masked[w][e] = masking && ram_read_data[w][e].valid && !ram_uncorrectable[w][e] &&
            c_in_mask[w][e];
        c_hit_row[w][e] = !c_sweep && ram_read_data[w][e].valid && !ram_uncorrectable[w][e] &&
            ram_read_data[w][e].key == c_work.key;
        c_free[w][e] = !ram_read_data[w][e].valid || ram_uncorrectable[w][e] || c_masked[w][e];
      end
    end
  end

  // The moving entry and the victim are the key itself, not a second copy
  assign c_hit_stash = (c_work.source == WORK_MOVE || c_work.source == WORK_KICK || c_sweep) ?
      '0 : stash_hit;
  assign c_hit_victim = c_work.source != WORK_KICK && !c_sweep && victim_hit;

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

  // Eviction
  assign c_evict_way = (c_work.source == WORK_KICK) ? !c_work.from_way : evict_counter[2];
  assign c_evict_data = ram_read_data[c_evict_way][evict_counter[ENTRY_INDEX_W-1:0]];
  assign c_evict_in_mask = c_evict_data.valid &&
      c_in_mask[c_evict_way][evict_counter[ENTRY_INDEX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_counter <= '0;
    end else begin
      evict_counter <= evict_counter + 1'b1;
    end
  end

  assign c_handle_match = c_found_handle == c_work.handle;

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
            OID_DELETE: c_writes = row_hit && c_handle_match;
            default: c_writes = 1'b0;
          endcase
        end
      end
      WORK_DELQ: c_writes = any_unc || (row_hit && c_handle_match);
      WORK_KICK: c_writes = 1'b1;
      WORK_SWEEP: c_writes = any_unc || c_masked != '0;
      default: c_writes = c_place_ok || any_unc;
    endcase
  end

  // Decide stage register
  always_ff @(posedge clk) begin
    d_hit_row <= c_hit_row;
    d_corrected <= ram_corrected;
    d_uncorrectable <= ram_uncorrectable;
    d_masked <= c_masked;
    d_key_in_mask <= c_key_in_mask;
    d_evict_in_mask <= c_evict_in_mask;
    d_hit_stash <= c_hit_stash;
    d_hit_victim <= c_hit_victim;
    d_found <= c_found;
    d_found_handle <= c_found_handle;
    d_handle_match <= c_handle_match;
    d_place_ok <= c_place_ok;
    d_place_way <= c_place_way;
    d_place_entry <= c_place_entry;
    d_evict_way <= c_evict_way;
    d_evict_entry <= evict_counter[ENTRY_INDEX_W-1:0];
    d_evict_data <= c_evict_data;
    d_writes <= c_writes;
  end

endmodule
