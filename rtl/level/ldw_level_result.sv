// Search result of the level server, stages 4 to 9. We carry the work of
// every operation from stage 3 to the end, finish the pick of the found bit
// at stage 5, turn it into a price and a hash read at stage 6, take the level
// from the shared tag compare at stage 8, and build the side row that a
// delete writes at stage 9.
module ldw_level_result
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    parameter int SET_W = 12
) (
    input  logic                         clk,
    // Only some fields of the stage registers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_ops_t                   stages,
    /* verilator lint_on UNUSEDSIGNAL */
    input  track_t                       track3,
    input  logic                         pick_found,
    input  band_bit_t                    pick_bit,
    input  logic                         bitmap_uncorrectable,
    input  logic                         row_fault,
    input  logic       [LEVEL_BANKS-1:0] hash_uncorrectable,
    input  logic                         set_hit,
    input  level_t                       set_hit_level,
    output track_t                       track               [LAST_STAGE:4],
    output track_t                       track6,
    output set_index_t                   lookup_set0,
    output set_index_t                   lookup_set1,
    output side_row_t                    row9,
    output logic                         side_write9
);

  // Stage 5: the second bitmap word is back
  track_t track5;

  always_comb begin
    track5 = track[5];
    if (track[5].second_read && bitmap_uncorrectable) begin
      track5.fault = 1'b1;
    end
    track5.found = track[5].search && pick_found;
    track5.found_bit = pick_bit;
    track5.offset = pick_bit - track[5].row.anchor[BAND_W-1:0];
  end

  // Stage 6: price of the search result and the hash read that finds its level
  ldw_level_hash #(
      .SET_W(SET_W)
  ) u_lookup_hash (
      .instrument(stages[6].op.instrument),
      .side      (stages[6].op.side),
      .band_bit  (track[6].found_bit),
      .set0      (lookup_set0),
      .set1      (lookup_set1)
  );

  always_comb begin
    track6 = track[6];
    track6.found_price = track[6].row.anchor + price_t'(track[6].offset);
    track6.lookup_read = stages[6].valid && track[6].found && !track[6].fault &&
        track[6].search_best;
    track6.lookup_set0 = lookup_set0;
    track6.lookup_set1 = lookup_set1;
    if (track[6].pool_read && row_fault) begin
      track6.fault = 1'b1;
    end
  end

  // Stage 8: level of the search result
  track_t track8;

  always_comb begin
    track8 = track[8];
    track8.lookup_hit = track[8].lookup_read && set_hit;
    track8.lookup_level = set_hit ? set_hit_level : '0;
    if (track[8].lookup_read && hash_uncorrectable != '0) begin
      track8.fault = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    track[4] <= track3;
    track[5] <= track[4];
    track[6] <= track5;
    track[7] <= track6;
    track[8] <= track[7];
    track[9] <= track8;
  end

  // Stage 9: a delete writes its side row with the search result. A search
  // that meets a damaged word, or a best price whose way was lost, leaves the
  // side empty, as a faulted delete does.
  always_comb begin
    row9 = track[9].row;
    if (track[9].search) begin
      if (track[9].fault || (track[9].found && track[9].search_best && !track[9].lookup_hit)) begin
        row9.summary = '0;
        row9.best_valid = 1'b0;
      end else if (!track[9].found) begin
        row9.best_valid = 1'b0;
      end else if (track[9].search_best) begin
        row9.best_price = track[9].found_price;
        row9.best_level = track[9].lookup_level;
      end else begin
        row9.worst_price = track[9].found_price;
      end
    end
  end

  // Every delete writes its row, a faulted one the row it read or the repair
  assign side_write9 = stages[9].valid && stages[9].op.op == LVL_DELETE;

endmodule
