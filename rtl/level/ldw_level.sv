// Level storage server. It keeps the level hash table (two banks of 8-way
// sets), the pool of level records with its free list, and per (instrument,
// side) a bitmap of 32 words, a summary of non-empty words, the best and worst
// prices and the band anchor. Every operation goes down one fixed pipeline in
// issue order and uses each RAM in fixed stages, so the issue stage only has
// to keep RAM slots apart and hold back an operation whose rows an older one
// has yet to write. Short operations answer at stage 6, searches at stage 9.
module ldw_level
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    parameter int LEVEL_COUNT = ldw_pkg::LEVEL_COUNT,
    parameter int LEVEL_SETS  = ldw_pkg::LEVEL_SETS,
    /* verilator lint_on VARHIDDEN */
    parameter int RSP_DEPTH   = 8
) (
    input  logic               clk,
    input  logic               rst_n,
           ldw_level_if.server upd,
           ldw_level_if.server walk,
           ldw_level_if.server prg,
    output logic               clear_done,
           ldw_ecc_if.source   ecc
);

  localparam int SET_W = $clog2(LEVEL_SETS);
  localparam int INSTR_ADDR_W = $clog2(INSTR_COUNT);
  localparam int SIDE_ROWS = 2 * INSTR_COUNT;
  localparam int SIDE_ADDR_W = INSTR_ADDR_W + 1;
  localparam int BITMAP_ROWS = SIDE_ROWS * BITMAP_WORDS;
  localparam int BITMAP_ADDR_W = SIDE_ADDR_W + WORD_INDEX_W;
  localparam int POOL_ADDR_W = (LEVEL_COUNT > 1) ? $clog2(LEVEL_COUNT) : 1;
  localparam int POOL_COUNT_W = $clog2(LEVEL_COUNT + 1);
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int CLEAR_COUNT = (LEVEL_SETS > SIDE_ROWS) ? LEVEL_SETS : SIDE_ROWS;
  localparam int CLEAR_W = $clog2(CLEAR_COUNT + 1);
  localparam int ECC_SOURCES = 6;
  localparam int ECC_SIDE = 2;
  localparam int ECC_BITMAP = 3;
  localparam int ECC_POOL = 4;
  localparam int ECC_FREE = 5;
  localparam int ECC_QUEUE_DEPTH = 16;

  // Work carried from stage 4 to the end
  typedef struct packed {
    level_status_e status;
    logic          fault;
    logic          hit;
    level_t        level;
    side_row_t     row;
    logic          pool_read;
    logic          search;
    logic          search_best;
    logic          search_up;
    logic          near_found;
    bit_index_t    near_index;
    logic          wrap_found;
    bit_index_t    wrap_index;
    logic          second_valid;
    word_index_t   second_word;
    logic          second_anchor;
    logic          second_read;
    logic          found;
    band_bit_t     found_bit;
    band_bit_t     offset;
    price_t        found_price;
    logic          lookup_read;
    set_index_t    lookup_set0;
    set_index_t    lookup_set1;
    logic          lookup_hit;
    level_t        lookup_level;
  } track_t;

  // Ports as arrays
  logic       [PORT_COUNT-1:0] req_valid;
  level_req_t [PORT_COUNT-1:0] req;
  logic       [PORT_COUNT-1:0] req_ready;
  logic       [PORT_COUNT-1:0] rsp_valid;
  level_rsp_t [PORT_COUNT-1:0] rsp_data;
  logic       [PORT_COUNT-1:0] rsp_ready;

  assign req_valid = {prg.req_valid, walk.req_valid, upd.req_valid};
  assign req = {prg.req, walk.req, upd.req};
  assign rsp_ready = {prg.rsp_ready, walk.rsp_ready, upd.rsp_ready};
  assign upd.req_ready = req_ready[PORT_UPD];
  assign walk.req_ready = req_ready[PORT_WALK];
  assign prg.req_ready = req_ready[PORT_PRG];
  assign upd.rsp_valid = rsp_valid[PORT_UPD];
  assign walk.rsp_valid = rsp_valid[PORT_WALK];
  assign prg.rsp_valid = rsp_valid[PORT_PRG];
  assign upd.rsp = rsp_data[PORT_UPD];
  assign walk.rsp = rsp_data[PORT_WALK];
  assign prg.rsp = rsp_data[PORT_PRG];

  // Clear after reset
  logic [CLEAR_W-1:0] clear_index;
  logic clearing;

  assign clearing = !clear_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_index <= '0;
      clear_done  <= 1'b0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      clear_done  <= clear_index == CLEAR_W'(CLEAR_COUNT - 1);
    end
  end

  // Free list
  logic alloc_ready;
  level_t alloc_level;
  logic alloc_take;
  logic refill_pending;
  logic push_valid;
  level_t push_level;
  logic [POOL_COUNT_W-1:0] high_water;
  logic ecc_hold;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POOL_COUNT_W-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic free_event_valid;
  ecc_event_t free_event;

  ldw_level_pool #(
      .LEVEL_COUNT(LEVEL_COUNT)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_ready   (alloc_ready),
      .alloc_level   (alloc_level),
      .alloc_take    (alloc_take),
      .refill_pending(refill_pending),
      .push_valid    (push_valid),
      .push_level    (push_level),
      .high_water    (high_water),
      .free_count    (free_count),
      .event_valid   (free_event_valid),
      .event_data    (free_event)
  );

  // Issue
  stage_ops_t stages;
  flights_t flights;
  stage_op_t issue;
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] rsp_count;
  logic [PORT_COUNT-1:0] rsp_push;

  ldw_level_issue #(
      .LEVEL_COUNT(LEVEL_COUNT),
      .SET_W      (SET_W),
      .RSP_DEPTH  (RSP_DEPTH)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_done    (clear_done),
      .req_valid     (req_valid),
      .req           (req),
      .req_ready     (req_ready),
      .flights       (flights),
      .rsp_count     (rsp_count),
      .rsp_push      (rsp_push),
      .alloc_ready   (alloc_ready),
      .alloc_level   (alloc_level),
      .refill_pending(refill_pending),
      .high_water    (high_water),
      .ecc_hold      (ecc_hold),
      .alloc_take    (alloc_take),
      .issue         (issue)
  );

  always_comb begin
    for (int k = 1; k <= LAST_STAGE; k++) begin
      flights[k] = '{
          valid: stages[k].valid,
          op: stages[k].op.op,
          port: stages[k].op.port,
          instrument: stages[k].op.instrument,
          side: stages[k].op.side,
          set0: stages[k].op.set0,
          set1: stages[k].op.set1,
          alloc_valid: stages[k].alloc_valid
      };
    end
  end

  // Data moves on every cycle, only the valid bits are reset
  always_ff @(posedge clk) begin
    stages[1] <= issue;
    for (int k = 2; k <= LAST_STAGE; k++) begin
      stages[k] <= stages[k-1];
    end
    if (!rst_n) begin
      for (int k = 1; k <= LAST_STAGE; k++) begin
        stages[k].valid <= 1'b0;
      end
    end
  end

  // RAMs
  logic [1:0] hash_en;
  logic [1:0] hash_we;
  logic [1:0][SET_W-1:0] hash_addr;
  hash_set_t [1:0] hash_wdata;
  hash_set_t [1:0] hash_rdata;
  logic [1:0] hash_corrected;
  logic [1:0] hash_uncorrectable;

  for (genvar b = 0; b < LEVEL_BANKS; b++) begin : g_bank
    ldw_ram_secded #(
        .DEPTH(LEVEL_SETS),
        .DATA_WIDTH($bits(hash_set_t)),
        .REGISTER_OUTPUT(1'b1)
    ) u_hash (
        .clk          (clk),
        .rst_n        (rst_n),
        .en           (hash_en[b]),
        .we           (hash_we[b]),
        .addr         (hash_addr[b]),
        .wdata        (hash_wdata[b]),
        .rdata        (hash_rdata[b]),
        .corrected    (hash_corrected[b]),
        .uncorrectable(hash_uncorrectable[b])
    );
  end

  logic side_en;
  logic side_we;
  logic [SIDE_ADDR_W-1:0] side_addr;
  side_row_t side_wdata;
  side_row_t side_rdata;
  logic side_corrected;
  logic side_uncorrectable;

  ldw_ram_secded #(
      .DEPTH(SIDE_ROWS),
      .DATA_WIDTH($bits(side_row_t)),
      .REGISTER_OUTPUT(1'b1)
  ) u_side (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (side_en),
      .we           (side_we),
      .addr         (side_addr),
      .wdata        (side_wdata),
      .rdata        (side_rdata),
      .corrected    (side_corrected),
      .uncorrectable(side_uncorrectable)
  );

  logic bitmap_en;
  logic bitmap_we;
  logic [BITMAP_ADDR_W-1:0] bitmap_addr;
  bitmap_word_t bitmap_wdata;
  bitmap_word_t bitmap_rdata;
  logic bitmap_corrected;
  logic bitmap_uncorrectable;

  ldw_ram_secded #(
      .DEPTH(BITMAP_ROWS),
      .DATA_WIDTH(BITMAP_WORD_BITS),
      .REGISTER_OUTPUT(1'b1)
  ) u_bitmap (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (bitmap_en),
      .we           (bitmap_we),
      .addr         (bitmap_addr),
      .wdata        (bitmap_wdata),
      .rdata        (bitmap_rdata),
      .corrected    (bitmap_corrected),
      .uncorrectable(bitmap_uncorrectable)
  );

  logic pool_en;
  logic pool_we;
  logic [POOL_ADDR_W-1:0] pool_addr;
  level_rec_t pool_wdata;
  level_rec_t pool_rdata;
  logic pool_corrected;
  logic pool_uncorrectable;

  ldw_ram_secded #(
      .DEPTH(LEVEL_COUNT),
      .DATA_WIDTH($bits(level_rec_t)),
      .REGISTER_OUTPUT(1'b1)
  ) u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (pool_en),
      .we           (pool_we),
      .addr         (pool_addr),
      .wdata        (pool_wdata),
      .rdata        (pool_rdata),
      .corrected    (pool_corrected),
      .uncorrectable(pool_uncorrectable)
  );

  // RAM rows, only the low instrument bits address a reduced array
  logic [  SIDE_ADDR_W-1:0] row_addr1;
  logic [  SIDE_ADDR_W-1:0] row_addr3;
  logic [  SIDE_ADDR_W-1:0] row_addr4;
  logic [  SIDE_ADDR_W-1:0] row_addr5;
  logic [  SIDE_ADDR_W-1:0] row_addr9;
  logic [BITMAP_ADDR_W-1:0] word_addr1;
  logic [BITMAP_ADDR_W-1:0] word_addr3;
  logic [BITMAP_ADDR_W-1:0] word_addr4;

  assign row_addr1  = {stages[1].op.instrument[INSTR_ADDR_W-1:0], stages[1].op.side};
  assign row_addr3  = {stages[3].op.instrument[INSTR_ADDR_W-1:0], stages[3].op.side};
  assign row_addr4  = {stages[4].op.instrument[INSTR_ADDR_W-1:0], stages[4].op.side};
  assign row_addr5  = {stages[5].op.instrument[INSTR_ADDR_W-1:0], stages[5].op.side};
  assign row_addr9  = {stages[9].op.instrument[INSTR_ADDR_W-1:0], stages[9].op.side};
  assign word_addr1 = {row_addr1, stages[1].op.price[BAND_W-1:BIT_INDEX_W]};
  assign word_addr3 = {row_addr3, stages[3].op.price[BAND_W-1:BIT_INDEX_W]};
  assign word_addr4 = {row_addr4, stages[4].op.price[BAND_W-1:BIT_INDEX_W]};

  track_t track[LAST_STAGE:4];
  logic pick_found5;
  band_bit_t pick_bit5;

  // Stage 3: sets, side row and start word are back
  stage_op_t s3;
  // Alias of the stage register, its port and tag are used at stage 6 and 9
  /* verilator lint_off UNUSEDSIGNAL */
  level_op_t op3;
  /* verilator lint_on UNUSEDSIGNAL */
  band_bit_t band_bit3;
  word_index_t word_index3;
  bitmap_word_t word3;
  logic reads_word3;
  logic fault3;
  level_t key_level3;
  logic set_hit3;
  level_t set_hit_level3;
  logic set_full3;
  logic set_write3;
  logic set_write_bank3;
  hash_set_t set_row3;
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
  word_index_t second_word3;
  logic second_anchor3;
  logic second_read3;
  level_status_e status3;
  logic create_ok3;
  logic delete_ok3;
  logic anchor_ok3;
  track_t track3;

  assign s3 = stages[3];
  assign op3 = s3.op;
  assign band_bit3 = op3.price[BAND_W-1:0];
  assign word_index3 = op3.price[BAND_W-1:BIT_INDEX_W];
  assign reads_word3 = op3.op inside {LVL_CREATE, LVL_DELETE, LVL_NEXT};

  // A bitmap word is only meaningful while its summary bit is set, so the
  // bitmap RAM needs no clearing after reset.
  assign word3 = side_rdata.summary[word_index3] ? bitmap_rdata : '0;

  assign fault3 = (uses_hash_key(
      op3.op
  ) && hash_uncorrectable != '0) || (uses_side(
      op3.op
  ) && side_uncorrectable) ||
      (reads_word3 && side_rdata.summary[word_index3] && bitmap_uncorrectable);

  assign key_level3 = (op3.op == LVL_CREATE) ? s3.alloc_level : op3.level;

  ldw_level_set u_set (
      .row0       (hash_rdata[0]),
      .row1       (hash_rdata[1]),
      .key        ('{instrument: op3.instrument, side: op3.side, band_bit: band_bit3}),
      .create     (op3.op == LVL_CREATE && s3.alloc_valid && !fault3),
      .delete     (op3.op == LVL_DELETE && !fault3),
      .level      (key_level3),
      .hit        (set_hit3),
      .hit_level  (set_hit_level3),
      .full       (set_full3),
      .write_valid(set_write3),
      .write_bank (set_write_bank3),
      .write_row  (set_row3)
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
      LVL_LOOKUP: status3 = set_hit3 ? LVL_OK : LVL_NOT_FOUND;
      LVL_CREATE: status3 = (s3.pool_empty || set_full3) ? LVL_FULL : LVL_OK;
      LVL_DELETE: status3 = set_write3 ? LVL_OK : LVL_NOT_FOUND;
      LVL_BEST, LVL_RANGE: status3 = side_rdata.best_valid ? LVL_OK : LVL_NOT_FOUND;
      default: ;
    endcase
    if (fault3) begin
      status3 = LVL_FAULT;
    end
  end

  assign create_ok3 = op3.op == LVL_CREATE && status3 == LVL_OK;
  assign delete_ok3 = op3.op == LVL_DELETE && status3 == LVL_OK;
  assign anchor_ok3 = op3.op == LVL_SET_ANCHOR && status3 == LVL_OK;

  // Search plan. It never looks at the start word's own summary bit or at the
  // start bit, so it can take the words as read and skip the delete's update.
  assign search3 = (op3.op == LVL_NEXT && !fault3) || (delete_ok3 && side_search3);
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
      .pick_up           (track[5].search_up),
      .pick_start_word   (stages[5].op.price[BAND_W-1:BIT_INDEX_W]),
      .pick_anchor_index (track[5].row.anchor[BIT_INDEX_W-1:0]),
      .pick_near_found   (track[5].near_found),
      .pick_near_index   (track[5].near_index),
      .pick_wrap_found   (track[5].wrap_found),
      .pick_wrap_index   (track[5].wrap_index),
      .pick_second_valid (track[5].second_read),
      .pick_second_word  (track[5].second_word),
      .pick_second_anchor(track[5].second_anchor),
      .pick_word         (bitmap_rdata),
      .pick_found        (pick_found5),
      .pick_bit          (pick_bit5)
  );

  assign second_read3 = s3.valid && search3 && !near_found3 && second_valid3;

  always_comb begin
    track3 = '0;
    track3.status = status3;
    track3.fault = fault3;
    track3.hit = set_hit3;
    track3.row = (create_ok3 || delete_ok3 || anchor_ok3) ? side_row3 : side_rdata;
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
        track3.level = set_hit_level3;
        track3.pool_read = set_hit3 && !fault3;
      end
      LVL_CREATE: track3.level = s3.alloc_level;
      LVL_BEST: track3.level = side_rdata.best_level;
      LVL_READ: begin
        track3.level = op3.level;
        track3.pool_read = !s3.never_used;
      end
      default: track3.level = op3.level;
    endcase
  end

  // Stage 4 writes
  logic hash_write4;
  logic hash_bank4;
  hash_set_t hash_row4;
  logic bitmap_write4;
  bitmap_word_t word4;
  logic side_write4;
  logic pool_en4;
  logic pool_we4;
  // A reduced pool uses only the low bits of a level index
  /* verilator lint_off UNUSEDSIGNAL */
  level_t pool_level4;
  /* verilator lint_on UNUSEDSIGNAL */
  level_rec_t pool_record4;
  logic push4;
  level_t push_level4;
  level_rec_t created_record3;

  always_comb begin
    created_record3 = op3.record;
    created_record3.valid = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_write4 <= 1'b0;
      bitmap_write4 <= 1'b0;
      side_write4 <= 1'b0;
      pool_en4 <= 1'b0;
      push4 <= 1'b0;
    end else begin
      hash_write4 <= s3.valid && set_write3;
      bitmap_write4 <= s3.valid && (create_ok3 || delete_ok3);
      side_write4 <= s3.valid && (create_ok3 || anchor_ok3);
      pool_en4 <= s3.valid && (track3.pool_read || s3.alloc_valid || delete_ok3 ||
          (op3.op == LVL_WRITE && (POOL_COUNT_W + 1)'(op3.level) <
          (POOL_COUNT_W + 1)'(LEVEL_COUNT)));
      push4 <= s3.valid && (delete_ok3 || (s3.alloc_valid && !create_ok3));
    end
  end

  always_ff @(posedge clk) begin
    hash_bank4 <= set_write_bank3;
    hash_row4 <= set_row3;
    word4 <= side_word3;
    pool_we4 <= op3.op inside {LVL_CREATE, LVL_DELETE, LVL_WRITE};
    pool_level4 <= track3.level;
    pool_record4 <= '0;
    // A create that fails clears the record it was given, so that a read of
    // the returned index shows it free
    if (create_ok3) begin
      pool_record4 <= created_record3;
    end else if (op3.op == LVL_WRITE) begin
      pool_record4 <= op3.record;
    end
    push_level4 <= track3.level;
  end

  assign push_valid = push4;
  assign push_level = push_level4;

  // Stage 5: the second bitmap word is back
  track_t track5;

  always_comb begin
    track5 = track[5];
    if (track[5].second_read && bitmap_uncorrectable) begin
      track5.fault = 1'b1;
    end
    track5.found = track[5].search && pick_found5;
    track5.found_bit = pick_bit5;
    track5.offset = pick_bit5 - track[5].row.anchor[BAND_W-1:0];
  end

  // Stage 6: price of the search result and the hash read that finds its level
  track_t track6;
  set_index_t lookup_set0;
  set_index_t lookup_set1;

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
    if (track[6].pool_read && pool_uncorrectable) begin
      track6.fault = 1'b1;
    end
  end

  // Stage 8: level of the search result
  track_t track8;
  hash_tag_t key8;

  assign key8 = '{
          instrument: stages[8].op.instrument,
          side: stages[8].op.side,
          band_bit: track[8].found_bit
      };

  always_comb begin
    track8 = track[8];
    track8.lookup_hit = 1'b0;
    track8.lookup_level = '0;
    for (int b = LEVEL_BANKS - 1; b >= 0; b--) begin
      for (int w = LEVEL_WAYS - 1; w >= 0; w--) begin
        if (hash_rdata[b][w].valid && hash_rdata[b][w].tag == key8) begin
          track8.lookup_hit   = 1'b1;
          track8.lookup_level = hash_rdata[b][w].level;
        end
      end
    end
    if (track[8].lookup_read && hash_uncorrectable != '0) begin
      track8.fault = 1'b1;
    end
    track8.lookup_hit = track8.lookup_hit && track[8].lookup_read;
  end

  always_ff @(posedge clk) begin
    track[4] <= track3;
    track[5] <= track[4];
    track[6] <= track5;
    track[7] <= track6;
    track[8] <= track[7];
    track[9] <= track8;
  end

  // Stage 9: a delete writes its side row with the search result
  side_row_t row9;
  logic side_write9;

  always_comb begin
    row9 = track[9].row;
    if (track[9].search) begin
      if (track[9].fault || !track[9].found || (track[9].search_best && !track[9].lookup_hit)) begin
        row9.best_valid = 1'b0;
      end else if (track[9].search_best) begin
        row9.best_price = track[9].found_price;
        row9.best_level = track[9].lookup_level;
      end else begin
        row9.worst_price = track[9].found_price;
      end
    end
  end

  assign side_write9 = stages[9].valid && stages[9].op.op == LVL_DELETE &&
      track[9].status == LVL_OK;

  // RAM ports
  always_comb begin
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      hash_en[b] = 1'b0;
      hash_we[b] = 1'b0;
      hash_addr[b] = '0;
      hash_wdata[b] = hash_row4;
      if (clearing) begin
        hash_en[b] = (CLEAR_W + 1)'(clear_index) < (CLEAR_W + 1)'(LEVEL_SETS);
        hash_we[b] = 1'b1;
        hash_addr[b] = SET_W'(clear_index);
        hash_wdata[b] = '0;
      end else if (hash_write4 && hash_bank4 == b[0]) begin
        hash_en[b]   = 1'b1;
        hash_we[b]   = 1'b1;
        hash_addr[b] = SET_W'(b == 0 ? stages[4].op.set0 : stages[4].op.set1);
      end else if (stages[1].valid && uses_hash_key(stages[1].op.op)) begin
        hash_en[b]   = 1'b1;
        hash_addr[b] = SET_W'(b == 0 ? stages[1].op.set0 : stages[1].op.set1);
      end else if (track6.lookup_read) begin
        hash_en[b]   = 1'b1;
        hash_addr[b] = SET_W'(b == 0 ? lookup_set0 : lookup_set1);
      end
    end
  end

  always_comb begin
    side_en = 1'b0;
    side_we = 1'b0;
    side_addr = '0;
    side_wdata = '0;
    if (clearing) begin
      side_en   = (CLEAR_W + 1)'(clear_index) < (CLEAR_W + 1)'(SIDE_ROWS);
      side_we   = 1'b1;
      side_addr = SIDE_ADDR_W'(clear_index);
    end else if (side_write9) begin
      side_en = 1'b1;
      side_we = 1'b1;
      side_addr = row_addr9;
      side_wdata = row9;
    end else if (side_write4) begin
      side_en = 1'b1;
      side_we = 1'b1;
      side_addr = row_addr4;
      side_wdata = track[4].row;
    end else if (stages[1].valid && uses_side(stages[1].op.op)) begin
      side_en   = 1'b1;
      side_addr = row_addr1;
    end
  end

  always_comb begin
    bitmap_en = 1'b0;
    bitmap_we = 1'b0;
    bitmap_addr = '0;
    bitmap_wdata = word4;
    if (bitmap_write4) begin
      bitmap_en   = 1'b1;
      bitmap_we   = 1'b1;
      bitmap_addr = word_addr4;
    end else if (second_read3) begin
      bitmap_en   = 1'b1;
      bitmap_addr = {row_addr3, second_word3};
    end else if (stages[1].valid && stages[1].op.op inside {LVL_CREATE, LVL_DELETE, LVL_NEXT}) begin
      bitmap_en   = 1'b1;
      bitmap_addr = word_addr1;
    end
  end

  assign pool_en = pool_en4;
  assign pool_we = pool_we4;
  assign pool_addr = POOL_ADDR_W'(pool_level4);
  assign pool_wdata = pool_record4;

  // Responses
  level_rsp_t short_rsp;
  level_rsp_t long_rsp;
  logic short_done;
  logic long_done;
  level_rec_t pool_record6;
  logic lookup_match6;

  assign short_done = stages[SHORT_DONE_STAGE].valid && !is_long(stages[SHORT_DONE_STAGE].op.op);
  assign long_done = stages[LONG_DONE_STAGE].valid && is_long(stages[LONG_DONE_STAGE].op.op);
  assign pool_record6 = track6.pool_read ? pool_rdata : '0;
  assign lookup_match6 = pool_record6.valid && pool_record6.price == stages[6].op.price;

  always_comb begin
    short_rsp = '0;
    short_rsp.tag = stages[6].op.tag;
    short_rsp.status = track6.status;
    short_rsp.level = track6.level;
    short_rsp.anchor = track6.row.anchor;
    case (stages[6].op.op)
      LVL_LOOKUP: begin
        if (track6.status == LVL_OK && !lookup_match6) begin
          short_rsp.status = LVL_NOT_FOUND;
        end
        if (short_rsp.status == LVL_OK) begin
          short_rsp.record = pool_record6;
        end else begin
          short_rsp.level = '0;
        end
      end
      LVL_READ: short_rsp.record = pool_record6;
      LVL_BEST: short_rsp.price = track6.row.best_price;
      LVL_RANGE: begin
        if (stages[6].op.side == SIDE_SELL) begin
          short_rsp.low  = track6.row.best_price;
          short_rsp.high = track6.row.worst_price;
        end else begin
          short_rsp.low  = track6.row.worst_price;
          short_rsp.high = track6.row.best_price;
        end
      end
      default:  ;
    endcase
    if (track6.fault) begin
      short_rsp.status = LVL_FAULT;
    end
  end

  always_comb begin
    long_rsp = '0;
    long_rsp.tag = stages[9].op.tag;
    long_rsp.status = track[9].status;
    long_rsp.level = stages[9].op.level;
    long_rsp.anchor = track[9].row.anchor;
    if (stages[9].op.op == LVL_NEXT && track[9].status == LVL_OK) begin
      if (!track[9].found) begin
        long_rsp.status = LVL_NOT_FOUND;
        long_rsp.level  = '0;
      end else begin
        long_rsp.status = track[9].lookup_hit ? LVL_OK : LVL_FAULT;
        long_rsp.price  = track[9].found_price;
        long_rsp.level  = track[9].lookup_level;
      end
    end
    if (track[9].fault) begin
      long_rsp.status = LVL_FAULT;
    end
  end

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_rsp
    logic       push;
    level_rsp_t data;
    // Response credits keep the FIFO from filling, so ready is always high here
    /* verilator lint_off UNUSEDSIGNAL */
    logic       ready;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push = (long_done && stages[LONG_DONE_STAGE].op.port == PORT_W'(p)) ||
        (short_done && stages[SHORT_DONE_STAGE].op.port == PORT_W'(p));
    assign data = (long_done && stages[LONG_DONE_STAGE].op.port == PORT_W'(p)) ? long_rsp :
        short_rsp;
    assign rsp_push[p] = push;

    ldw_fifo #(
        .WIDTH($bits(level_rsp_t)),
        .DEPTH(RSP_DEPTH),
        .IMPL ("FLOP")
    ) u_rsp (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(push),
        .s_ready(ready),
        .s_data (data),
        .m_valid(rsp_valid[p]),
        .m_ready(rsp_ready[p]),
        .m_data (rsp_data[p]),
        .count  (rsp_count[p])
    );
  end

  // ECC events
  logic [ECC_SOURCES-1:0] event_valid;
  ecc_event_t [ECC_SOURCES-1:0] event_data;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] events_dropped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word1_read3;
  logic hash_read3;

  function automatic ecc_event_t make_event(logic uncorrectable, logic [RAM_ID_W-1:0] ram_id,
                                            logic [RAM_ADDR_W-1:0] address, instr_t instrument);
    return
    '{
        uncorrectable: uncorrectable,
        ram_id: ram_id,
        address: address,
        instrument_valid: 1'b1,
        instrument: instrument
    }
    ;
  endfunction

  assign hash_read3  = s3.valid && uses_hash_key(op3.op);
  assign word1_read3 = s3.valid && reads_word3;

  always_comb begin
    event_valid = '0;
    event_data  = '0;
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      if (hash_read3) begin
        event_valid[b] = hash_corrected[b] || hash_uncorrectable[b];
        event_data[b] = make_event(
          hash_uncorrectable[b],
          RAM_LEVEL_HASH,
          RAM_ADDR_W'({
            b[0], SET_W'(b == 0 ? op3.set0 : op3.set1)
          }),
          op3.instrument
        );
      end else if (track[8].lookup_read) begin
        event_valid[b] = hash_corrected[b] || hash_uncorrectable[b];
        event_data[b] = make_event(
          hash_uncorrectable[b],
          RAM_LEVEL_HASH,
          RAM_ADDR_W'({
            b[0], SET_W'(b == 0 ? track[8].lookup_set0 : track[8].lookup_set1)
          }),
          stages[8].op.instrument
        );
      end
    end
    if (s3.valid && uses_side(op3.op)) begin
      event_valid[ECC_SIDE] = side_corrected || side_uncorrectable;
      event_data[ECC_SIDE] =
          make_event(side_uncorrectable, RAM_LEVEL_SIDE, RAM_ADDR_W'(row_addr3), op3.instrument);
    end
    if (word1_read3) begin
      event_valid[ECC_BITMAP] = side_rdata.summary[word_index3] &&
          (bitmap_corrected || bitmap_uncorrectable);
      event_data[ECC_BITMAP] = make_event(bitmap_uncorrectable, RAM_LEVEL_BITMAP,
                                          RAM_ADDR_W'(word_addr3), op3.instrument);
    end else if (stages[5].valid && track[5].second_read) begin
      event_valid[ECC_BITMAP] = bitmap_corrected || bitmap_uncorrectable;
      event_data[ECC_BITMAP] = make_event(
        bitmap_uncorrectable,
        RAM_LEVEL_BITMAP,
        RAM_ADDR_W'({
          row_addr5, track[5].second_word
        }),
        stages[5].op.instrument
      );
    end
    if (stages[6].valid && track[6].pool_read) begin
      event_valid[ECC_POOL] = pool_corrected || pool_uncorrectable;
      event_data[ECC_POOL] = make_event(pool_uncorrectable, RAM_LEVEL_POOL,
                                        RAM_ADDR_W'(track[6].level), stages[6].op.instrument);
    end
    event_valid[ECC_FREE] = free_event_valid;
    event_data[ECC_FREE]  = free_event;
  end

  // The latest event of an operation comes from its stage 8 hash read, and
  // the free list adds at most a refill of its short queue after the last
  // allocation, so LAST_STAGE entries of slack keep every queue from filling.
  ldw_level_ecc #(
      .SOURCE_COUNT(ECC_SOURCES),
      .QUEUE_DEPTH (ECC_QUEUE_DEPTH),
      .HOLD_SLACK  (LAST_STAGE)
  ) u_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (event_valid),
      .source_event (event_data),
      .hold         (ecc_hold),
      .out_valid    (ecc.valid),
      .out_event    (ecc.ecc),
      .dropped_count(events_dropped)
  );

endmodule
