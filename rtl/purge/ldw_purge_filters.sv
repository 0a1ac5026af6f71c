// Mass-cancel filter slots. A filter joins the scan once no older message is
// queued or in flight and retires when the scan is back at its join position.
// A recovery filter then waits for its cleanup before it finishes. MASS_DONE
// also waits for every message that was in flight at the retire to end, and
// then a few cycles more so that the last record counts have landed.
module ldw_purge_filters
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
#(
    // Reduced size shadows the package's full size on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT   = ldw_pkg::INSTR_COUNT,
    parameter int LEVEL_COUNT   = ldw_pkg::LEVEL_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int SETTLE_CYCLES = 4,
    parameter int SEEN_LANES    = ldw_pkg::RECORDS_PER_BEAT
) (
    input logic clk,
    input logic rst_n,

    input  logic    open_valid,
    output logic    open_ready,
    input  filter_t open_filter,
    input  logic    oldest_valid,
    input  gen_t    oldest_generation,

    input  logic         [ INSTR_COUNT-1:0]                  fault_halt_mask,
    output logic         [FILTER_COUNT-1:0][INSTR_COUNT-1:0] masks,
    output filter_mask_t                                     recovery,
    output filter_mask_t                                     cleaning,
    input  filter_mask_t                                     cleaned,

    output filter_t      filters      [FILTER_COUNT],
    output filter_mask_t joined,
    output filter_age_t  older,
    input  level_t       scan_position,

    input  logic                         level_done,
    input  level_t                       level_done_index,
    input  filter_mask_t                 level_done_mask,
    output filter_mask_t                 retire,
    input  logic         [TAG_COUNT-1:0] busy,

    input logic [SEEN_LANES-1:0] seen_valid,
    input gen_t [SEEN_LANES-1:0] seen_generation,

    output logic                        done_valid,
    input  logic                        done_ready,
    output record_t                     done_record,
    output logic         [FILTER_W-1:0] done_slot,
    output filter_mask_t                finished
);

  localparam int SEEN_W = $clog2(SEEN_LANES + 1);

  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  filter_t                                        slot              [FILTER_COUNT];
  filter_mask_t                                   joined_q;
  filter_mask_t                                   allowed_q;
  filter_mask_t                                   joining;
  level_t       [FILTER_COUNT-1:0]                last_position;
  logic         [FILTER_COUNT-1:0][    QTY_W-1:0] count;
  logic         [FILTER_COUNT-1:0][ SETTLE_W-1:0] settle;
  logic         [FILTER_COUNT-1:0][TAG_COUNT-1:0] waiting;
  logic                                           open_fire;
  logic         [    FILTER_W-1:0]                open_slot;
  logic         [  SEEN_LANES-1:0]                seen_valid_q;
  gen_t         [  SEEN_LANES-1:0]                seen_generation_q;
  filter_mask_t                                   done_candidate;
  logic                                           done_active;
  logic         [    FILTER_W-1:0]                done_pick;
  logic         [       QTY_W-1:0]                done_count;

  // Free slot for the next mass cancel
  always_comb begin
    open_ready = 1'b0;
    open_slot  = '0;
    for (int f = FILTER_COUNT - 1; f >= 0; f--) begin
      if (!slot[f].valid) begin
        open_ready = 1'b1;
        open_slot  = FILTER_W'(f);
      end
    end
  end

  assign open_fire = open_valid && open_ready;

  // Join gate, one cycle behind the watermark. The watermark never runs
  // ahead of the generation, so a stale value can only hold a join back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allowed_q <= '0;
    end else begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        allowed_q[f] <= slot[f].valid && !joined_q[f] && !finished[f] && !retire[f]
            && !cleaning[f] && (!oldest_valid || !gen_older(oldest_generation, slot[f].generation));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      joining[f] = allowed_q[f] && slot[f].valid && !joined_q[f] && !finished[f] && !cleaning[f];
    end
  end

  // A read fired in the joining cycle already carries the new filter
  assign joined = joined_q | joining;

  // Retire when the level just before the join position is done
  always_comb begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      retire[f] = level_done && level_done_mask[f] && joined_q[f]
          && level_done_index == last_position[f];
    end
  end

  // Pairwise age of the open filters, older[f][o] when o is older than f
  always_ff @(posedge clk) begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      for (int o = 0; o < FILTER_COUNT; o++) begin
        older[f][o] <= gen_older(slot[o].generation, slot[f].generation);
      end
    end
  end

  // A recovery is scope 4, or instrument scope on an instrument that is
  // fault-halted as the filter opens. We decide it here from the next value
  // of the fault-halt bits, so a clear in the opening cycle leaves the
  // instrument out, and no table lookup has to pass through dispatch.
  logic open_recovery;

  always_comb begin
    open_recovery = open_filter.scope == MC_FAULTED;
    if (open_filter.scope == MC_INSTRUMENT && int'(open_filter.instrument) < INSTR_COUNT) begin
      open_recovery = fault_halt_mask[open_filter.instrument];
    end
  end

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        slot[f] <= '0;
      end
      joined_q <= '0;
      finished <= '0;
      cleaning <= '0;
      settle   <= '0;
    end else begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        if (open_fire && open_slot == FILTER_W'(f)) begin
          slot[f] <= open_filter;
          slot[f].valid <= 1'b1;
          slot[f].recovery <= open_recovery;
        end else if (done_valid && done_ready && done_slot == FILTER_W'(f)) begin
          slot[f].valid <= 1'b0;
        end

        if (joining[f]) begin
          joined_q[f] <= 1'b1;
        end else if (retire[f]) begin
          joined_q[f] <= 1'b0;
        end

        // A recovery filter is held for its cleanup, the others finish
        if (retire[f] && slot[f].recovery) begin
          cleaning[f] <= 1'b1;
        end else if (cleaned[f]) begin
          cleaning[f] <= 1'b0;
        end

        if ((retire[f] && !slot[f].recovery) || cleaned[f]) begin
          finished[f] <= 1'b1;
          settle[f]   <= SETTLE_W'(SETTLE_CYCLES);
        end else if (done_valid && done_ready && done_slot == FILTER_W'(f)) begin
          finished[f] <= 1'b0;
        end else if (waiting[f] != '0) begin
          settle[f] <= SETTLE_W'(SETTLE_CYCLES);
        end else if (settle[f] != '0) begin
          settle[f] <= settle[f] - 1'b1;
        end
      end
    end
  end

  // Messages in flight at the retire. One of them can have removed a covered
  // order from a level the scan then found empty, and its MASS_CANCEL records
  // can still be on their way to the report. Each context is let go once it
  // has been idle for a cycle, and a tag used again after that is not waited
  // for.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        if (retire[f]) begin
          waiting[f] <= busy;
        end else begin
          waiting[f] <= waiting[f] & busy;
        end
      end
    end
  end

  // Instruments of a recovery, latched as the filter opens
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      masks <= '0;
    end else begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        if (open_fire && open_slot == FILTER_W'(f)) begin
          masks[f] <= '0;
          if (open_filter.scope == MC_FAULTED) begin
            masks[f] <= fault_halt_mask;
          end else if (open_recovery) begin
            for (int i = 0; i < INSTR_COUNT; i++) begin
              masks[f][i] <= fault_halt_mask[i] && open_filter.instrument == instr_t'(i);
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      recovery[f] = slot[f].valid && slot[f].recovery;
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      if (joining[f]) begin
        last_position[f] <= (scan_position == '0) ? level_t'(LEVEL_COUNT - 1)
            : scan_position - 1'b1;
      end
    end
  end

  // Records of each open generation, from every producer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid_q <= '0;
    end else begin
      seen_valid_q <= seen_valid;
    end
  end

  always_ff @(posedge clk) begin
    seen_generation_q <= seen_generation;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        logic [SEEN_W-1:0] hits;
        hits = '0;
        for (int r = 0; r < SEEN_LANES; r++) begin
          hits = hits + SEEN_W'(seen_valid_q[r] && seen_generation_q[r] == slot[f].generation);
        end
        if (open_fire && open_slot == FILTER_W'(f)) begin
          count[f] <= '0;
        end else if (slot[f].valid) begin
          count[f] <= count[f] + QTY_W'(hits);
        end
      end
    end
  end

  // MASS_DONE, one retired filter at a time, count frozen while offered
  always_comb begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      done_candidate[f] = finished[f] && settle[f] == '0 && waiting[f] == '0;
    end
    done_pick = '0;
    for (int f = FILTER_COUNT - 1; f >= 0; f--) begin
      if (done_candidate[f]) done_pick = FILTER_W'(f);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_active <= 1'b0;
      done_slot   <= '0;
      done_count  <= '0;
    end else if (done_active) begin
      if (done_ready) done_active <= 1'b0;
    end else if (done_candidate != '0) begin
      done_active <= 1'b1;
      done_slot   <= done_pick;
      done_count  <= count[done_pick];
    end
  end

  assign done_valid = done_active;

  always_comb begin
    done_record            = '0;
    done_record.rec_type   = REC_MASS_DONE;
    done_record.code       = code_t'(slot[done_slot].scope);
    done_record.epoch      = slot[done_slot].epoch;
    done_record.instrument = slot[done_slot].instrument;
    done_record.aux        = slot[done_slot].value;
    done_record.other      = 64'(slot[done_slot].generation);
    done_record.quantity   = done_count;
  end

  always_comb begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      filters[f] = slot[f];
    end
  end

endmodule
