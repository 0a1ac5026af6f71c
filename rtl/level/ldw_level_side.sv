// New bitmap word and side row for a create, delete or re-anchor. A create
// updates the best and worst prices by comparing window offsets. A delete of
// the best or worst level asks for a search, whose result goes into the row
// before it is written back.
module ldw_level_side
  import ldw_pkg::*;
  import ldw_level_pkg::*;
(
    input  level_op_e    op,
    input  side_e        side,
    input  price_t       price,
    input  level_t       level,
    input  side_row_t    row,
    input  bitmap_word_t word,
    output side_row_t    new_row,
    output bitmap_word_t new_word,
    output logic         search,
    output logic         search_best,
    output logic         search_up
);

  band_bit_t    band_bit;
  band_bit_t    anchor_bit;
  word_index_t  word_index;
  bitmap_word_t price_mask;
  band_bit_t    new_offset;
  band_bit_t    best_offset;
  band_bit_t    worst_offset;
  logic         asks;
  logic         better;
  logic         worse;
  logic         was_best;
  logic         was_worst;

  assign band_bit = price[BAND_W-1:0];
  assign anchor_bit = row.anchor[BAND_W-1:0];
  assign word_index = band_bit[BAND_W-1:BIT_INDEX_W];
  assign price_mask = bitmap_word_t'(1) << band_bit[BIT_INDEX_W-1:0];
  assign asks = side == SIDE_SELL;

  // Window offsets
  assign new_offset = band_bit - anchor_bit;
  assign best_offset = row.best_price[BAND_W-1:0] - anchor_bit;
  assign worst_offset = row.worst_price[BAND_W-1:0] - anchor_bit;
  assign better = asks ? new_offset < best_offset : new_offset > best_offset;
  assign worse = asks ? new_offset > worst_offset : new_offset < worst_offset;

  assign was_best = row.best_valid && row.best_level == level;
  assign was_worst = row.best_valid && row.worst_price[BAND_W-1:0] == band_bit;

  always_comb begin
    new_row = row;
    new_word = word;
    search = 1'b0;
    search_best = 1'b0;
    search_up = asks;
    case (op)
      LVL_CREATE: begin
        new_word = word | price_mask;
        new_row.summary[word_index] = 1'b1;
        new_row.best_valid = 1'b1;
        if (!row.best_valid || better) begin
          new_row.best_price = price;
          new_row.best_level = level;
        end
        if (!row.best_valid || worse) begin
          new_row.worst_price = price;
        end
      end
      LVL_DELETE: begin
        new_word = word & ~price_mask;
        new_row.summary[word_index] = new_word != '0;
        if (new_row.summary == '0) begin
          new_row.best_valid = 1'b0;
        end else if (was_best) begin
          search = 1'b1;
          search_best = 1'b1;
        end else if (was_worst) begin
          search = 1'b1;
          search_up = !asks;
        end
      end
      LVL_SET_ANCHOR: new_row.anchor = price;
      default: ;
    endcase
  end

endmodule
