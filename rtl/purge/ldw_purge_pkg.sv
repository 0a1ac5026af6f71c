// Mass-cancel purge types and slot helpers
package ldw_purge_pkg;
  import ldw_pkg::*;

  typedef logic [FILTER_COUNT-1:0] filter_mask_t;
  typedef logic [SLOT_COUNT-1:0] slot_mask_t;
  typedef logic [SLOT_COUNT-1:0][SLOT_W-1:0] slot_list_t;
  typedef logic [$clog2(SLOT_COUNT+1)-1:0] slot_count_t;
  typedef logic [FILTER_COUNT-1:0][FILTER_COUNT-1:0] filter_age_t;

  // Level record read by the scan, with the filters joined when it was read
  // and those that can cover its instrument. A faulted read keeps whatever
  // identity the answer carried.
  typedef struct packed {
    level_t       index;
    filter_mask_t mask;
    filter_mask_t hit;
    logic         fault;
    logic         held;
    level_rec_t   record;
  } scan_entry_t;

  typedef enum logic [1:0] {
    ACT_KEEP,
    ACT_WRITE,
    ACT_UNLINK,
    ACT_MERGE
  } bucket_action_e;

  // One bucket of the chain after classification and planning
  typedef struct packed {
    bucket_action_e      action;
    bucket_t             bucket;
    logic                is_tail;
    logic                relink;
    logic                prev_valid;
    bucket_t             prev;
    bucket_link_t        prev_link;
    slot_mask_t          cleared;
    slot_mask_t          deleted;
    slot_mask_t          live;
    slot_count_t         live_count;
    logic [QTY_W+1:0]    live_quantity;
    slot_list_t          record_slot;
    slot_count_t         record_count;
    slot_list_t          move_from;
    slot_list_t          move_to;
    slot_count_t         move_count;
    slot_mask_t          move_mask;
    logic [QTY_W+1:0]    removed_quantity;
    logic [FILTER_W-1:0] last_filter;
  } bucket_plan_t;

  // Callers pass whole words and the scope picks one field of each. The
  // instrument scopes come in already decided for the level's instrument.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic filter_in_scope(filter_t filter, slot_attr_t attr, logic instrument_hit);
    unique case (filter.scope)
      MC_PARTICIPANT: return attr.participant == filter.value;
      MC_FIRM: return attr.firm == filter.value;
      MC_STP_KEY: return attr.stp_key == filter.value;
      default: return instrument_hit;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Whether a filter can cover orders of an instrument at all. A scope-4
  // filter selects by its mask, and every other scope by its instrument
  // field or not at all.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic filter_takes(filter_t filter, logic masked, instr_t instrument);
    unique case (filter.scope)
      MC_INSTRUMENT: return filter.instrument == instrument;
      MC_FAULTED: return masked;
      default: return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Whether a bucket write leaves a hole. Whole words come in and only the
  // status enables and valid bits are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic clears_status(bucket_enable_t enable, bucket_word_t word);
    logic clears;
    clears = 1'b0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (enable.status[s] && !word.status[s].valid) clears = 1'b1;
    end
    return clears;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic slot_count_t slot_popcount(slot_mask_t mask);
    slot_count_t count;
    count = '0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      count = count + slot_count_t'(mask[s]);
    end
    return count;
  endfunction

  // Slots of a mask in the bucket's time order, oldest first
  function automatic slot_list_t time_ordered(slot_list_t order, slot_mask_t mask);
    slot_list_t  list;
    slot_count_t count;
    list  = '0;
    count = '0;
    for (int p = 0; p < SLOT_COUNT; p++) begin
      if (mask[order[p]]) begin
        list[count[SLOT_W-1:0]] = order[p];
        count = count + 1'b1;
      end
    end
    return list;
  endfunction

endpackage
