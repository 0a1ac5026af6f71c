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
    parameter int LEVEL_SETS = ldw_pkg::LEVEL_SETS,
    /* verilator lint_on VARHIDDEN */
    parameter int UPD_RSP_DEPTH = 7,
    parameter int WALK_RSP_DEPTH = 4,
    parameter int PRG_RSP_DEPTH = 3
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
  localparam int RSP_DEPTH_MAX = (UPD_RSP_DEPTH > WALK_RSP_DEPTH) ?
      ((UPD_RSP_DEPTH > PRG_RSP_DEPTH) ? UPD_RSP_DEPTH : PRG_RSP_DEPTH) :
      ((WALK_RSP_DEPTH > PRG_RSP_DEPTH) ? WALK_RSP_DEPTH : PRG_RSP_DEPTH);
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH_MAX + 1);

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
  level_rec_t issue_record;
  level_rec_t record_stages[3:1];
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] rsp_free;
  logic [PORT_COUNT-1:0] rsp_push;

  ldw_level_issue #(
      .LEVEL_COUNT(LEVEL_COUNT),
      .SET_W      (SET_W),
      .RSP_COUNT_W(RSP_COUNT_W)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_done    (clear_done),
      .req_valid     (req_valid),
      .req           (req),
      .req_ready     (req_ready),
      .flights       (flights),
      .rsp_free      (rsp_free),
      .rsp_push      (rsp_push),
      .alloc_ready   (alloc_ready),
      .alloc_level   (alloc_level),
      .refill_pending(refill_pending),
      .high_water    (high_water),
      .ecc_hold      (ecc_hold),
      .alloc_take    (alloc_take),
      .issue         (issue),
      .issue_record  (issue_record)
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
    record_stages[1] <= issue_record;
    record_stages[2] <= record_stages[1];
    record_stages[3] <= record_stages[2];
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
  logic word_fault3;
  logic fault3;
  level_t key_level3;
  logic set_hit;
  level_t set_hit_level;
  logic set_hit_other3;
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
  logic delete_index3;
  logic side_lost3;
  side_row_t repaired_row3;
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

  assign word_fault3 = reads_word3 && side_rdata.summary[word_index3] && bitmap_uncorrectable;
  assign fault3 = (uses_hash_key(
      op3.op
  ) && hash_uncorrectable != '0) || (uses_side(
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
          band_bit: track[8].found_bit
      };
  assign set_key = track[8].lookup_read ? key8 : key3;

  ldw_level_set u_set (
      .row0       (hash_rdata[0]),
      .row1       (hash_rdata[1]),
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
      LVL_LOOKUP: status3 = set_hit ? LVL_OK : LVL_NOT_FOUND;
      LVL_CREATE: status3 = (s3.pool_empty || set_full3) ? LVL_FULL : LVL_OK;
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
    track3.hit = set_hit;
    if (create_ok3 || delete_index3 || anchor_ok3) begin
      track3.row = side_row3;
    end else if (delete_ok3) begin
      track3.row = side_rdata;
      if (side_rdata.best_level == op3.level) track3.row.best_level = set_hit_level;
    end else if (side_lost3) begin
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
      default: track3.level = op3.level;
    endcase
  end

  // Stage 4 writes
  logic hash_write4;
  logic [LEVEL_BANKS-1:0] hash_repair4;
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

  level_rec_t faulted_record3;

  always_comb begin
    created_record3 = record_stages[3];
    created_record3.valid = 1'b1;
    faulted_record3 = record_stages[3];
    faulted_record3.valid = 1'b1;
    faulted_record3.order_count = '0;
    faulted_record3.total_quantity = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_write4 <= 1'b0;
      hash_repair4 <= '0;
      bitmap_write4 <= 1'b0;
      side_write4 <= 1'b0;
      pool_en4 <= 1'b0;
      push4 <= 1'b0;
    end else begin
      hash_write4 <= s3.valid && set_write3;
      // A create or delete writes a bank that does not decode back empty
      hash_repair4 <= (s3.valid && op3.op inside {LVL_CREATE, LVL_DELETE}) ?
          hash_uncorrectable : '0;
      bitmap_write4 <= s3.valid &&
          (create_ok3 || delete_index3 || (op3.op == LVL_DELETE && word_fault3));
      side_write4 <= s3.valid && (create_ok3 || anchor_ok3);
      pool_en4 <= s3.valid && (track3.pool_read || s3.alloc_valid || delete_ok3 ||
          (op3.op inside {LVL_WRITE, LVL_DELETE} && (POOL_COUNT_W + 1)'(op3.level) <
          (POOL_COUNT_W + 1)'(LEVEL_COUNT)));
      push4 <= s3.valid && (delete_ok3 || (s3.alloc_valid && !create_ok3));
    end
  end

  always_ff @(posedge clk) begin
    hash_bank4 <= set_write_bank3;
    hash_row4 <= set_row3;
    word4 <= word_fault3 ? '0 : side_word3;
    pool_we4 <= op3.op inside {LVL_CREATE, LVL_DELETE, LVL_WRITE};
    pool_level4 <= track3.level;
    pool_record4 <= '0;
    // A create that fails clears the record it was given, so that a read of
    // the returned index shows it free
    if (create_ok3) begin
      pool_record4 <= created_record3;
    end else if (op3.op == LVL_WRITE) begin
      pool_record4 <= record_stages[3];
    end else if (op3.op == LVL_DELETE && fault3) begin
      // A faulted delete keeps the level, now without orders, so that the
      // recovery pass counts none of the removed orders as lost
      pool_record4 <= faulted_record3;
    end
    push_level4 <= track3.level;
  end

  assign push_valid = push4;
  assign push_level = push_level4;

  // Stages 4 to 9
  track_t track6;
  set_index_t lookup_set0;
  set_index_t lookup_set1;
  side_row_t row9;
  logic side_write9;

  ldw_level_result #(
      .SET_W(SET_W)
  ) u_result (
      .clk                 (clk),
      .stages              (stages),
      .track3              (track3),
      .pick_found          (pick_found5),
      .pick_bit            (pick_bit5),
      .bitmap_uncorrectable(bitmap_uncorrectable),
      .pool_uncorrectable  (pool_uncorrectable),
      .hash_uncorrectable  (hash_uncorrectable),
      .set_hit             (set_hit),
      .set_hit_level       (set_hit_level),
      .track               (track),
      .track6              (track6),
      .lookup_set0         (lookup_set0),
      .lookup_set1         (lookup_set1),
      .row9                (row9),
      .side_write9         (side_write9)
  );

  // RAM ports
  ldw_level_ports #(
      .INSTR_COUNT(INSTR_COUNT),
      .LEVEL_SETS (LEVEL_SETS)
  ) u_ports (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_done  (clear_done),
      .read_stage  (stages[1]),
      .second_stage(stages[3]),
      .write_stage (stages[4]),
      .delete_stage(stages[9]),
      .hash_write  (hash_write4),
      .hash_repair (hash_repair4),
      .hash_bank   (hash_bank4),
      .hash_row    (hash_row4),
      .lookup_read (track6.lookup_read),
      .lookup_set0 (lookup_set0),
      .lookup_set1 (lookup_set1),
      .side_write  (side_write4),
      .side_row    (track[4].row),
      .delete_write(side_write9),
      .delete_row  (row9),
      .bitmap_write(bitmap_write4),
      .bitmap_word (word4),
      .second_read (second_read3),
      .second_word (second_word3),
      .hash_en     (hash_en),
      .hash_we     (hash_we),
      .hash_addr   (hash_addr),
      .hash_wdata  (hash_wdata),
      .side_en     (side_en),
      .side_we     (side_we),
      .side_addr   (side_addr),
      .side_wdata  (side_wdata),
      .bitmap_en   (bitmap_en),
      .bitmap_we   (bitmap_we),
      .bitmap_addr (bitmap_addr),
      .bitmap_wdata(bitmap_wdata)
  );

  assign pool_en = pool_en4;
  assign pool_we = pool_we4;
  assign pool_addr = POOL_ADDR_W'(pool_level4);
  assign pool_wdata = pool_record4;

  // Responses
  ldw_level_respond #(
      .UPD_DEPTH (UPD_RSP_DEPTH),
      .WALK_DEPTH(WALK_RSP_DEPTH),
      .PRG_DEPTH (PRG_RSP_DEPTH)
  ) u_respond (
      .clk        (clk),
      .rst_n      (rst_n),
      .short_stage(stages[SHORT_DONE_STAGE]),
      .short_track(track6),
      .pool_rdata (pool_rdata),
      .long_stage (stages[LONG_DONE_STAGE]),
      .long_track (track[LONG_DONE_STAGE]),
      .rsp_valid  (rsp_valid),
      .rsp_data   (rsp_data),
      .rsp_ready  (rsp_ready),
      .rsp_push   (rsp_push),
      .rsp_free   (rsp_free)
  );

  // ECC events
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] events_dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  ldw_level_events #(
      .INSTR_COUNT(INSTR_COUNT),
      .SET_W      (SET_W)
  ) u_events (
      .clk                 (clk),
      .rst_n               (rst_n),
      .read_stage          (s3),
      .word_live           (side_rdata.summary[word_index3]),
      .second_stage        (stages[5]),
      .second_track        (track[5]),
      .pool_stage          (stages[6]),
      .pool_track          (track[6]),
      .lookup_stage        (stages[8]),
      .lookup_track        (track[8]),
      .hash_corrected      (hash_corrected),
      .hash_uncorrectable  (hash_uncorrectable),
      .side_corrected      (side_corrected),
      .side_uncorrectable  (side_uncorrectable),
      .bitmap_corrected    (bitmap_corrected),
      .bitmap_uncorrectable(bitmap_uncorrectable),
      .pool_corrected      (pool_corrected),
      .pool_uncorrectable  (pool_uncorrectable),
      .free_event_valid    (free_event_valid),
      .free_event          (free_event),
      .hold                (ecc_hold),
      .ecc                 (ecc),
      .events_dropped      (events_dropped)
  );

endmodule
