// Stage 3 and the stage 4 writes of the level server. The hash sets, the
// side row and the start bitmap word are back at stage 3, where we decide the
// status, the new side row and word, the set write and the search plan, and
// register every write that stage 4 makes.
module ldw_level_decide
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter  int INSTR_COUNT  = ldw_pkg::INSTR_COUNT,
    parameter  int LEVEL_COUNT  = ldw_pkg::LEVEL_COUNT,
    /* verilator lint_on VARHIDDEN */
    localparam int POOL_COUNT_W = $clog2(LEVEL_COUNT + 1),
    localparam int INSTR_SPACE  = 1 << INSTR_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Only some stages and fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_ops_t                     stages,
    input  track_t                         track5,
    input  track_t                         track8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  level_rec_t                     record3,
    input  logic                           hold3,
    input  hash_set_t    [LEVEL_BANKS-1:0] hash_rdata,
    input  logic         [LEVEL_BANKS-1:0] hash_uncorrectable,
    input  side_row_t                      side_rdata,
    input  logic                           side_uncorrectable,
    input  bitmap_word_t                   bitmap_rdata,
    input  logic                           bitmap_uncorrectable,
    // Only the served instruments' bits can be set
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [INSTR_SPACE-1:0] sweep_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           word_live3,
    output logic                           set_hit,
    output level_t                         set_hit_level,
    output track_t                         track3,
    output logic                           second_read3,
    output word_index_t                    second_word3,
    output logic                           pick_found5,
    output band_bit_t                      pick_bit5,
    output logic         [LEVEL_BANKS-1:0] hash_write4,
    output logic         [LEVEL_BANKS-1:0] hash_repair4,
    output hash_set_t    [LEVEL_BANKS-1:0] hash_row4,
    output logic                           bitmap_write4,
    output bitmap_word_t                   word4,
    output logic                           side_write4,
    output logic                           pool_en4,
    output logic                           pool_we4,
    output level_t                         pool_level4,
    output level_row_t                     pool_record4,
    output logic                           push4,
    output level_t                         push_level4
);

  stage_op_t s3;
  // Alias of the stage register, its port and tag are used at stage 6 and 9
  /* verilator lint_off UNUSEDSIGNAL */
  level_op_t op3;
  /* verilator lint_on UNUSEDSIGNAL */
  band_bit_t band_bit3;
  word_index_t word_index3;
  bitmap_word_t word3;
  logic reads_word3;
  logic word_fault3;
  logic fault3;
  level_t key_level3;
  logic set_hit_other3;
  logic set_full3;
  logic set_write3;
  logic set_write_bank3;
  logic [LEVEL_BANKS-1:0][LEVEL_WAYS-1:0] insert_ways3;
  logic [LEVEL_BANKS-1:0][LEVEL_WAYS-1:0] clear_ways3;
  hash_entry_t new_entry3;
  side_row_t side_row3;
  bitmap_word_t side_word3;
  logic side_search3;
  logic side_search_best3;
  logic side_search_up3;
  logic search3;
  logic search_up3;
  logic near_found3;
  bit_index_t near_index3;
  logic wrap_found3;
  bit_index_t wrap_index3;
  logic second_valid3;
  logic second_anchor3;
  level_status_e status3;
  logic create_ok3;
  logic delete_ok3;
  logic delete_index3;
  logic side_lost3;
  side_row_t repaired_row3;
  logic anchor_ok3;

  assign s3 = stages[3];
  assign op3 = s3.op;
  assign band_bit3 = op3.price[BAND_W-1:0];
  assign word_index3 = op3.price[BAND_W-1:BIT_INDEX_W];
  assign reads_word3 = op3.op inside {LVL_CREATE, LVL_DELETE, LVL_NEXT};
  assign word_live3 = side_rdata.summary[word_index3];

  // A bitmap word is only meaningful while its summary bit is set, so the
  // bitmap RAM needs no clearing after reset.
  assign word3 = side_rdata.summary[word_index3] ? bitmap_rdata : '0;

  assign word_fault3 = reads_word3 && side_rdata.summary[word_index3] && bitmap_uncorrectable;

  // A delete is carried out when its hash set is the only word that does not
  // decode. The bank goes back empty either way, and the level's way with it.
  assign fault3 = (uses_hash_key(
      op3.op
  ) && op3.op != LVL_DELETE && hash_uncorrectable != '0) || (uses_side(
      op3.op
  ) && side_uncorrectable) || word_fault3;

  assign key_level3 = (op3.op == LVL_CREATE) ? s3.alloc_level : op3.level;

  // Shared tag compare. The hash port serves either a stage 1 key read or a
  // stage 6 search lookup in any cycle, so the rows at stage 3 and stage 8
  // never meet and one compare takes the key of whichever op they belong to.
  hash_tag_t set_key;
  hash_tag_t key3;
  hash_tag_t key8;

  assign key3 = '{instrument: op3.instrument, side: op3.side, band_bit: band_bit3};
  assign key8 = '{
          instrument: stages[8].op.instrument,
          side: stages[8].op.side,
          band_bit: track8.found_bit
      };
  assign set_key = track8.lookup_read ? key8 : key3;

  // A bank that does not decode holds no entry
  hash_set_t [LEVEL_BANKS-1:0] hash_rows;

  always_comb begin
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      hash_rows[b] = hash_uncorrectable[b] ? '0 : hash_rdata[b];
    end
  end

  ldw_level_set u_set (
      .row0       (hash_rows[0]),
      .row1       (hash_rows[1]),
      .key        (set_key),
      .create     (op3.op == LVL_CREATE && s3.alloc_valid && !fault3),
      .delete     (op3.op == LVL_DELETE && !fault3),
      .level      (key_level3),
      .hit        (set_hit),
      .hit_level  (set_hit_level),
      .hit_other  (set_hit_other3),
      .full       (set_full3),
      .write_valid(set_write3),
      .write_bank (set_write_bank3),
      .insert_ways(insert_ways3),
      .clear_ways (clear_ways3),
      .new_entry  (new_entry3)
  );

  ldw_level_side u_side_update (
      .op         (op3.op),
      .side       (op3.side),
      .price      (op3.price),
      .level      (key_level3),
      .row        (side_rdata),
      .word       (word3),
      .new_row    (side_row3),
      .new_word   (side_word3),
      .search     (side_search3),
      .search_best(side_search_best3),
      .search_up  (side_search_up3)
  );

  always_comb begin
    status3 = LVL_OK;
    case (op3.op)
      LVL_LOOKUP: status3 = set_hit ? LVL_OK : LVL_NOT_FOUND;
      LVL_CREATE: status3 = (s3.pool_empty || set_full3) ? LVL_FULL : LVL_OK;
      LVL_BEST, LVL_RANGE: status3 = side_rdata.best_valid ? LVL_OK : LVL_NOT_FOUND;
      // The lost mark names no identity. A level is held by the write or
      // delete that carries hold, so a mark with an identity is refused.
      LVL_HOLD: status3 = record3.valid ? LVL_FAULT : LVL_OK;
      default: ;
    endcase
    if (fault3) begin
      status3 = LVL_FAULT;
    end
  end

  assign create_ok3 = op3.op == LVL_CREATE && status3 == LVL_OK;
  assign delete_ok3 = op3.op == LVL_DELETE && status3 == LVL_OK;
  assign anchor_ok3 = op3.op == LVL_SET_ANCHOR && status3 == LVL_OK;

  // A delete is carried out whenever its words decode, because the client
  // names a live level. When its key is held by another level (a way was
  // lost and the price was created again), only the record is freed. The
  // bitmap and summary stay with the other level, which also takes over the
  // best price if the freed level held it.
  assign delete_index3 = delete_ok3 && !set_hit_other3;

  // A faulted delete writes a damaged side row or start word back as an empty
  // side, so that every level of the side can still be deleted. The anchor
  // survives only when the side row itself decoded.
  assign side_lost3 = op3.op == LVL_DELETE && (side_uncorrectable || word_fault3);

  always_comb begin
    repaired_row3 = '0;
    repaired_row3.anchor = side_uncorrectable ? '0 : side_rdata.anchor;
  end

  // A set sweep keeps the entries of instruments outside the mask, and a bank
  // that did not decode goes back empty. Only the served instruments' mask
  // bits are read, so a code at or above INSTR_COUNT never matches. The bit
  // of a way is picked with a one-hot of each half of its code, which maps to
  // fewer cells than a plain index at the full sizes. A bank that did not
  // decode is empty either way, so the pick can use the read data as it came.
  localparam int SERVED_W = (INSTR_COUNT > 4) ? $clog2(INSTR_COUNT) : 2;
  localparam int LOW_W = SERVED_W / 2;
  localparam int HIGH_W = SERVED_W - LOW_W;
  localparam int LOW_SPACE = 1 << LOW_W;
  localparam int HIGH_SPACE = 1 << HIGH_W;

  logic [(1 << SERVED_W)-1:0] served_mask;
  logic [LEVEL_BANKS-1:0][LEVEL_WAYS-1:0] way_masked3;

  assign served_mask = (1 << SERVED_W)'(sweep_mask[INSTR_COUNT-1:0]);

  always_comb begin
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      for (int w = 0; w < LEVEL_WAYS; w++) begin
        instr_t code;
        logic [LOW_SPACE-1:0] low;
        logic [HIGH_SPACE-1:0] high;
        logic [HIGH_SPACE-1:0] group;
        code = hash_rdata[b][w].tag.instrument;
        low  = LOW_SPACE'(1) << code[LOW_W-1:0];
        high = HIGH_SPACE'(1) << code[SERVED_W-1:LOW_W];
        for (int h = 0; h < HIGH_SPACE; h++) begin
          group[h] = (low & served_mask[h*LOW_SPACE+:LOW_SPACE]) != '0;
        end
        way_masked3[b][w] = {1'b0, code} < (INSTR_W + 1)'(1 << SERVED_W) && (high & group) != '0;
      end
    end
  end

  // Write-back rows. Each bank starts from its own row, which is empty when
  // it did not decode, and a create, delete or sweep changes single ways. A
  // bank that is not written carries a row nobody reads.
  hash_set_t [LEVEL_BANKS-1:0] write_rows3;

  always_comb begin
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      for (int w = 0; w < LEVEL_WAYS; w++) begin
        write_rows3[b][w] = insert_ways3[b][w] ? new_entry3 : hash_rows[b][w];
        if (clear_ways3[b][w] || (op3.op == LVL_SWEEP_SET && way_masked3[b][w])) begin
          write_rows3[b][w] = '0;
        end
      end
    end
  end

  // Search plan. It never looks at the start word's own summary bit or at the
  // start bit, so it can take the words as read and skip the delete's update.
  assign search3 = (op3.op == LVL_NEXT && !fault3) || (delete_index3 && side_search3);
  assign search_up3 = (op3.op == LVL_NEXT) ? op3.side == SIDE_SELL : side_search_up3;

  ldw_level_search u_search (
      .plan_up           (search_up3),
      .plan_start_bit    (band_bit3),
      .plan_anchor_bit   (side_rdata.anchor[BAND_W-1:0]),
      .plan_summary      (side_rdata.summary),
      .plan_word         (word3),
      .plan_near_found   (near_found3),
      .plan_near_index   (near_index3),
      .plan_wrap_found   (wrap_found3),
      .plan_wrap_index   (wrap_index3),
      .plan_second_valid (second_valid3),
      .plan_second_word  (second_word3),
      .plan_second_anchor(second_anchor3),
      .pick_up           (track5.search_up),
      .pick_start_word   (stages[5].op.price[BAND_W-1:BIT_INDEX_W]),
      .pick_anchor_index (track5.row.anchor[BIT_INDEX_W-1:0]),
      .pick_near_found   (track5.near_found),
      .pick_near_index   (track5.near_index),
      .pick_wrap_found   (track5.wrap_found),
      .pick_wrap_index   (track5.wrap_index),
      .pick_second_valid (track5.second_read),
      .pick_second_word  (track5.second_word),
      .pick_second_anchor(track5.second_anchor),
      .pick_word         (bitmap_rdata),
      .pick_found        (pick_found5),
      .pick_bit          (pick_bit5)
  );

  assign second_read3 = s3.valid && search3 && !near_found3 && second_valid3;

  always_comb begin
    track3 = '0;
    track3.status = status3;
    track3.fault = fault3;
    track3.hit = set_hit;
    if (create_ok3 || delete_index3 || anchor_ok3) begin
      track3.row = side_row3;
    end else if (delete_ok3) begin
      track3.row = side_rdata;
      if (side_rdata.best_level == op3.level) track3.row.best_level = set_hit_level;
    end else if (side_lost3 || op3.op == LVL_SWEEP_SIDE) begin
      track3.row = repaired_row3;
    end else begin
      track3.row = side_rdata;
    end
    track3.search = search3;
    track3.search_best = op3.op == LVL_NEXT || side_search_best3;
    track3.search_up = search_up3;
    track3.near_found = near_found3;
    track3.near_index = near_index3;
    track3.wrap_found = wrap_found3;
    track3.wrap_index = wrap_index3;
    track3.second_valid = second_valid3;
    track3.second_word = second_word3;
    track3.second_anchor = second_anchor3;
    track3.second_read = second_read3;
    case (op3.op)
      LVL_LOOKUP: begin
        track3.level = set_hit_level;
        track3.pool_read = set_hit && !fault3;
      end
      LVL_CREATE: track3.level = s3.alloc_level;
      LVL_BEST: track3.level = side_rdata.best_level;
      LVL_READ: begin
        track3.level = op3.level;
        track3.pool_read = !s3.never_used;
      end
      LVL_HOLD: begin
        track3.level = op3.level;
        track3.mark  = !record3.valid && !s3.never_used;
      end
      default: track3.level = op3.level;
    endcase
  end

  // Stage 4 writes
  level_rec_t created_record3;

  level_rec_t faulted_record3;
  level_rec_t held_record3;
  logic pool_index_ok3;

  always_comb begin
    created_record3 = record3;
    created_record3.valid = 1'b1;
    faulted_record3 = record3;
    faulted_record3.valid = 1'b1;
    faulted_record3.order_count = '0;
    faulted_record3.total_quantity = '0;
    held_record3 = '0;
    held_record3.instrument = record3.instrument;
    held_record3.side = record3.side;
    held_record3.price = record3.price;
  end

  assign pool_index_ok3 = (POOL_COUNT_W + 1)'(op3.level) < (POOL_COUNT_W + 1)'(LEVEL_COUNT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_write4 <= '0;
      hash_repair4 <= '0;
      bitmap_write4 <= 1'b0;
      side_write4 <= 1'b0;
      pool_en4 <= 1'b0;
      push4 <= 1'b0;
    end else begin
      // A create or delete writes a bank that does not decode back empty
      hash_repair4 <= (s3.valid && op3.op inside {LVL_CREATE, LVL_DELETE}) ?
          hash_uncorrectable : '0;
      for (int b = 0; b < LEVEL_BANKS; b++) begin
        hash_write4[b] <= s3.valid && ((set_write3 && set_write_bank3 == b[0]) ||
            (op3.op inside {LVL_CREATE, LVL_DELETE} && hash_uncorrectable[b]) ||
            op3.op == LVL_SWEEP_SET);
      end
      bitmap_write4 <= s3.valid &&
          (create_ok3 || delete_index3 || (op3.op == LVL_DELETE && word_fault3));
      side_write4 <= s3.valid && (create_ok3 || anchor_ok3 || op3.op == LVL_SWEEP_SIDE);
      pool_en4 <= s3.valid && (track3.pool_read || track3.mark || s3.alloc_valid || delete_ok3 ||
          (op3.op inside {LVL_WRITE, LVL_DELETE, LVL_RELEASE} && pool_index_ok3));
      // A held delete keeps its record off the free stack until the release
      push4 <= s3.valid && ((delete_ok3 && !hold3) || (s3.alloc_valid && !create_ok3) ||
          (op3.op == LVL_RELEASE && pool_index_ok3));
    end
  end

  always_ff @(posedge clk) begin
    hash_row4 <= write_rows3;
    word4 <= word_fault3 ? '0 : side_word3;
    pool_we4 <= op3.op inside {LVL_CREATE, LVL_DELETE, LVL_WRITE, LVL_RELEASE};
    pool_level4 <= track3.level;
    pool_record4 <= '0;
    // A create that fails clears the record it was given, so that a read of
    // the returned index shows it free
    if (create_ok3) begin
      pool_record4 <= record_row(created_record3, 1'b0);
    end else if (op3.op == LVL_WRITE) begin
      pool_record4 <= record_row(record3, hold3);
    end else if (op3.op == LVL_DELETE && fault3) begin
      // A faulted delete keeps the level, now without orders, so that the
      // recovery pass counts none of the removed orders as lost
      pool_record4 <= record_row(faulted_record3, hold3);
    end else if (op3.op == LVL_DELETE && hold3) begin
      // The level has left the book, and its identity stays for the recovery
      pool_record4 <= record_row(held_record3, 1'b1);
    end
    push_level4 <= track3.level;
  end

endmodule
