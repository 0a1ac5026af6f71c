// Next occupied price after a start bit on the circular band window, in two
// steps around one bitmap read. The plan step looks at the start word and the
// summary and names the one other word worth reading. The pick step takes that
// word and chooses the answer. When the anchor is not a multiple of 64 the
// anchor word holds both ends of the window, so we treat its part from the
// anchor bit up as the first segment and its part below the anchor bit as the
// last one. "up" searches towards larger offsets from the anchor (asks), the
// other direction towards smaller offsets (bids).
module ldw_level_search
  import ldw_pkg::*;
  import ldw_level_pkg::*;
(
    // Plan
    input  logic         plan_up,
    input  band_bit_t    plan_start_bit,
    input  band_bit_t    plan_anchor_bit,
    input  summary_t     plan_summary,
    input  bitmap_word_t plan_word,
    output logic         plan_near_found,
    output bit_index_t   plan_near_index,
    output logic         plan_wrap_found,
    output bit_index_t   plan_wrap_index,
    output logic         plan_second_valid,
    output word_index_t  plan_second_word,
    output logic         plan_second_anchor,

    // Pick
    input  logic         pick_up,
    input  word_index_t  pick_start_word,
    input  bit_index_t   pick_anchor_index,
    input  logic         pick_near_found,
    input  bit_index_t   pick_near_index,
    input  logic         pick_wrap_found,
    input  bit_index_t   pick_wrap_index,
    input  logic         pick_second_valid,
    input  word_index_t  pick_second_word,
    input  logic         pick_second_anchor,
    input  bitmap_word_t pick_word,
    output logic         pick_found,
    output band_bit_t    pick_bit
);

  localparam bitmap_word_t ALL_BITS = '1;
  localparam summary_t ALL_WORDS = '1;

  function automatic bit_index_t lowest_bit(bitmap_word_t value);
    bit_index_t index;
    index = '0;
    for (int i = BITMAP_WORD_BITS - 1; i >= 0; i--) begin
      if (value[i]) index = bit_index_t'(i);
    end
    return index;
  endfunction

  function automatic bit_index_t highest_bit(bitmap_word_t value);
    bit_index_t index;
    index = '0;
    for (int i = 0; i < BITMAP_WORD_BITS; i++) begin
      if (value[i]) index = bit_index_t'(i);
    end
    return index;
  endfunction

  function automatic word_index_t lowest_word(summary_t value);
    word_index_t index;
    index = '0;
    for (int i = BITMAP_WORDS - 1; i >= 0; i--) begin
      if (value[i]) index = word_index_t'(i);
    end
    return index;
  endfunction

  function automatic word_index_t highest_word(summary_t value);
    word_index_t index;
    index = '0;
    for (int i = 0; i < BITMAP_WORDS; i++) begin
      if (value[i]) index = word_index_t'(i);
    end
    return index;
  endfunction

  // Plan fields
  word_index_t anchor_word;
  bit_index_t anchor_index;
  word_index_t start_word;
  bit_index_t start_index;
  word_index_t start_rank;
  logic in_anchor_word;
  logic in_first_segment;
  logic [2*BITMAP_WORDS-1:0] doubled;
  logic [WORD_INDEX_W:0] rotate;
  summary_t ranked;
  summary_t candidates;
  logic anchor_fallback;
  bitmap_word_t above_start;
  bitmap_word_t below_start;
  bitmap_word_t from_anchor;
  bitmap_word_t near_mask;
  bitmap_word_t wrap_mask;
  bitmap_word_t near_bits;
  bitmap_word_t wrap_bits;
  word_index_t second_rank;

  assign anchor_word = plan_anchor_bit[BAND_W-1:BIT_INDEX_W];
  assign anchor_index = plan_anchor_bit[BIT_INDEX_W-1:0];
  assign start_word = plan_start_bit[BAND_W-1:BIT_INDEX_W];
  assign start_index = plan_start_bit[BIT_INDEX_W-1:0];
  assign in_anchor_word = start_word == anchor_word;
  assign in_first_segment = start_index >= anchor_index;

  // Words ranked by window order: rank k is word anchor+1+k, rank 31 the anchor word
  assign start_rank = start_word - anchor_word - 1'b1;
  assign doubled = {plan_summary, plan_summary};
  assign rotate = {1'b0, anchor_word} + 1'b1;
  assign ranked = summary_t'(doubled >> rotate);

  assign above_start = (ALL_BITS << start_index) << 1;
  assign below_start = ~(ALL_BITS << start_index);
  assign from_anchor = ALL_BITS << anchor_index;

  always_comb begin
    near_mask = '0;
    wrap_mask = '0;
    candidates = '0;
    anchor_fallback = 1'b0;
    if (plan_up) begin
      if (in_anchor_word && in_first_segment) begin
        near_mask  = above_start;
        wrap_mask  = ~from_anchor;
        candidates = ranked & {1'b0, ALL_WORDS[BITMAP_WORDS-2:0]};
      end else if (in_anchor_word) begin
        near_mask = above_start & ~from_anchor;
      end else begin
        near_mask  = above_start;
        candidates = ranked & ((ALL_WORDS << start_rank) << 1);
        if (anchor_index == '0) begin
          candidates[BITMAP_WORDS-1] = 1'b0;
        end
      end
    end else begin
      if (in_anchor_word && !in_first_segment) begin
        near_mask  = below_start;
        wrap_mask  = from_anchor;
        candidates = ranked & {1'b0, ALL_WORDS[BITMAP_WORDS-2:0]};
      end else if (in_anchor_word) begin
        near_mask = below_start & from_anchor;
      end else begin
        near_mask = below_start;
        candidates = ranked & ~(ALL_WORDS << start_rank);
        anchor_fallback = ranked[BITMAP_WORDS-1];
      end
    end
  end

  assign near_bits = plan_word & near_mask;
  assign wrap_bits = plan_word & wrap_mask;
  assign plan_near_found = near_bits != '0;
  assign plan_wrap_found = wrap_bits != '0;
  assign plan_near_index = plan_up ? lowest_bit(near_bits) : highest_bit(near_bits);
  assign plan_wrap_index = plan_up ? lowest_bit(wrap_bits) : highest_bit(wrap_bits);

  // Second word
  always_comb begin
    second_rank = '0;
    plan_second_valid = 1'b0;
    plan_second_anchor = 1'b0;
    plan_second_word = anchor_word;
    if (candidates != '0) begin
      second_rank = plan_up ? lowest_word(candidates) : highest_word(candidates);
      plan_second_valid = 1'b1;
      plan_second_anchor = second_rank == word_index_t'(BITMAP_WORDS - 1);
      plan_second_word = anchor_word + second_rank + 1'b1;
    end else if (anchor_fallback) begin
      plan_second_valid  = 1'b1;
      plan_second_anchor = 1'b1;
    end
  end

  // Pick
  bitmap_word_t pick_from_anchor;
  bitmap_word_t pick_mask;
  bitmap_word_t pick_bits;
  bit_index_t   pick_index;

  assign pick_from_anchor = ALL_BITS << pick_anchor_index;

  always_comb begin
    pick_mask = ALL_BITS;
    if (pick_second_anchor) begin
      pick_mask = pick_up ? ~pick_from_anchor : pick_from_anchor;
    end
  end

  assign pick_bits  = pick_second_valid ? (pick_word & pick_mask) : '0;
  assign pick_index = pick_up ? lowest_bit(pick_bits) : highest_bit(pick_bits);

  always_comb begin
    pick_found = 1'b1;
    pick_bit   = {pick_start_word, pick_near_index};
    if (pick_near_found) begin
      pick_bit = {pick_start_word, pick_near_index};
    end else if (pick_bits != '0) begin
      pick_bit = {pick_second_word, pick_index};
    end else if (pick_wrap_found) begin
      pick_bit = {pick_start_word, pick_wrap_index};
    end else begin
      pick_found = 1'b0;
    end
  end

endmodule
