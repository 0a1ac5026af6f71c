// Level storage server. It keeps the level hash table (two banks of 8-way
// sets), the pool of level records with its free list, and per (instrument,
// side) a bitmap of 32 words, a summary of non-empty words, the best and worst
// prices and the band anchor. Every operation goes down one fixed pipeline in
// issue order and uses each RAM in fixed stages, so the issue stage only has
// to keep RAM slots apart and hold back an operation whose rows an older one
// has yet to write. Short operations answer at stage 6, searches at stage 9.
// The recovery cleanup borrows the purge port while the purge waits for it.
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
           ldw_ecc_if.source   ecc,
           ldw_sweep_if.server sweep,
    output logic               level_loss_valid,
    output loss_t              level_loss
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

  // Recovery cleanup, on the purge port while it runs
  logic                        sweep_active;
  logic                        sweep_req_valid;
  level_req_t                  sweep_req;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [           4:0] sweep_outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  ldw_level_sweep #(
      .INSTR_COUNT(INSTR_COUNT),
      .LEVEL_SETS (LEVEL_SETS)
  ) u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep      (sweep),
      .active     (sweep_active),
      .req_valid  (sweep_req_valid),
      .req        (sweep_req),
      .req_ready  (req_ready[PORT_PRG]),
      .rsp_taken  (sweep_active && rsp_valid[PORT_PRG]),
      .outstanding(sweep_outstanding)
  );

  assign req_valid = {
    sweep_active ? sweep_req_valid : prg.req_valid, walk.req_valid, upd.req_valid
  };
  assign req = {sweep_active ? sweep_req : prg.req, walk.req, upd.req};
  assign rsp_ready = {prg.rsp_ready || sweep_active, walk.rsp_ready, upd.rsp_ready};
  assign upd.req_ready = req_ready[PORT_UPD];
  assign walk.req_ready = req_ready[PORT_WALK];
  assign prg.req_ready = req_ready[PORT_PRG] && !sweep_active;
  assign upd.rsp_valid = rsp_valid[PORT_UPD];
  assign walk.rsp_valid = rsp_valid[PORT_WALK];
  assign prg.rsp_valid = rsp_valid[PORT_PRG] && !sweep_active;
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
  logic repair_hold;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POOL_COUNT_W-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic free_event_valid;
  ecc_event_t free_event;
  logic refill_block;
  logic stack_loss;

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
      .refill_block  (refill_block),
      .stack_loss    (stack_loss),
      .event_valid   (free_event_valid),
      .event_data    (free_event)
  );

  // Issue
  stage_ops_t stages;
  flights_t flights;
  stage_op_t issue;
  level_rec_t issue_record;
  level_rec_t record_stages[3:1];
  logic issue_hold;
  logic hold_stages[3:1];
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] rsp_room;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] rsp_free;
  /* verilator lint_on UNUSEDSIGNAL */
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
      .rsp_room      (rsp_room),
      .rsp_taken     (rsp_valid & rsp_ready),
      .rsp_push      (rsp_push),
      .alloc_ready   (alloc_ready),
      .alloc_level   (alloc_level),
      .refill_pending(refill_pending),
      .high_water    (high_water),
      .ecc_hold      (ecc_hold),
      .repair_hold   (repair_hold),
      .alloc_take    (alloc_take),
      .issue         (issue),
      .issue_record  (issue_record),
      .issue_hold    (issue_hold)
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
    hold_stages[1] <= issue_hold;
    hold_stages[2] <= hold_stages[1];
    hold_stages[3] <= hold_stages[2];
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
  logic side_en;
  logic side_we;
  logic [SIDE_ADDR_W-1:0] side_addr;
  side_row_t side_wdata;
  side_row_t side_rdata;
  logic side_corrected;
  logic side_uncorrectable;
  logic bitmap_en;
  logic bitmap_we;
  logic [BITMAP_ADDR_W-1:0] bitmap_addr;
  bitmap_word_t bitmap_wdata;
  bitmap_word_t bitmap_rdata;
  logic bitmap_corrected;
  logic bitmap_uncorrectable;
  logic pool_en;
  logic pool_we;
  logic [POOL_ADDR_W-1:0] pool_addr;
  level_row_t pool_wdata;
  level_row_t pool_rdata;
  logic [1:0] pool_corrected;
  logic [1:0] pool_uncorrectable;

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

  ldw_level_records #(
      .DEPTH(LEVEL_COUNT)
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

  // Stage 3 and the stage 4 writes
  logic word_live3;
  logic set_hit;
  level_t set_hit_level;
  track_t track3;
  logic second_read3;
  word_index_t second_word3;
  logic [LEVEL_BANKS-1:0] hash_write4;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVEL_BANKS-1:0] hash_repair4;
  /* verilator lint_on UNUSEDSIGNAL */
  hash_set_t [LEVEL_BANKS-1:0] hash_row4;
  logic bitmap_write4;
  bitmap_word_t word4;
  logic side_write4;
  logic pool_en4;
  logic pool_we4;
  // A reduced pool uses only the low bits of a level index
  /* verilator lint_off UNUSEDSIGNAL */
  level_t pool_level4;
  /* verilator lint_on UNUSEDSIGNAL */
  level_row_t pool_record4;
  logic push4;
  level_t push_level4;

  ldw_level_decide #(
      .INSTR_COUNT(INSTR_COUNT),
      .LEVEL_COUNT(LEVEL_COUNT)
  ) u_decide (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stages              (stages),
      .track5              (track[5]),
      .track8              (track[8]),
      .record3             (record_stages[3]),
      .hold3               (hold_stages[3]),
      .hash_rdata          (hash_rdata),
      .hash_uncorrectable  (hash_uncorrectable),
      .side_rdata          (side_rdata),
      .side_uncorrectable  (side_uncorrectable),
      .bitmap_rdata        (bitmap_rdata),
      .bitmap_uncorrectable(bitmap_uncorrectable),
      .sweep_mask          (sweep.mask),
      .word_live3          (word_live3),
      .set_hit             (set_hit),
      .set_hit_level       (set_hit_level),
      .track3              (track3),
      .second_read3        (second_read3),
      .second_word3        (second_word3),
      .pick_found5         (pick_found5),
      .pick_bit5           (pick_bit5),
      .hash_write4         (hash_write4),
      .hash_repair4        (hash_repair4),
      .hash_row4           (hash_row4),
      .bitmap_write4       (bitmap_write4),
      .word4               (word4),
      .side_write4         (side_write4),
      .pool_en4            (pool_en4),
      .pool_we4            (pool_we4),
      .pool_level4         (pool_level4),
      .pool_record4        (pool_record4),
      .push4               (push4),
      .push_level4         (push_level4)
  );

  assign push_valid = push4;
  assign push_level = push_level4;

  // Stages 4 to 9
  track_t track6;
  level_rec_t row_record6;
  logic row_fault6;
  logic row_lost6;
  logic row_free6;
  logic row_held6;
  logic row_refused6;
  level_row_t marked_row6;
  loss_t mark_loss6;
  logic mark_write6;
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
      .row_fault           (row_fault6 || row_refused6),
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

  // Damaged sets met by a lookup or a search lookup, which have no write slot.
  // The two reads come back in different cycles.
  logic repair_valid;
  logic [LEVEL_BANKS-1:0] repair_banks;
  set_index_t repair_set0;
  set_index_t repair_set1;

  always_comb begin
    repair_valid = 1'b0;
    repair_banks = hash_uncorrectable;
    repair_set0  = stages[3].op.set0;
    repair_set1  = stages[3].op.set1;
    if (stages[3].valid && stages[3].op.op == LVL_LOOKUP) begin
      repair_valid = hash_uncorrectable != '0;
    end else if (track[8].lookup_read) begin
      repair_valid = hash_uncorrectable != '0;
      repair_set0  = track[8].lookup_set0;
      repair_set1  = track[8].lookup_set1;
    end
  end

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
      .repair_valid(repair_valid),
      .repair_banks(repair_banks),
      .repair_set0 (repair_set0),
      .repair_set1 (repair_set1),
      .repair_hold (repair_hold),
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

  // Stage 6: the record row is back. A mark writes the lost row in the same
  // stage, in a pool slot the issue stage keeps for it. A free row is only
  // written back clean and counts nothing.
  ldw_level_row u_row (
      .row          (pool_rdata),
      .uncorrectable(pool_uncorrectable),
      .record       (row_record6),
      .fault        (row_fault6),
      .lost         (row_lost6),
      .free         (row_free6),
      .held         (row_held6),
      .marked       (marked_row6),
      .loss         (mark_loss6)
  );

  assign mark_write6 = stages[6].valid && track[6].mark && !row_lost6;

  // A held level still in the book is read only by the purge. Update and walk
  // get a fault, because a cut-off order can reach it through its old entry.
  assign row_refused6 = row_held6 && row_record6.valid && stages[6].op.port != PORT_W'(PORT_PRG);

  assign pool_en = pool_en4 || mark_write6;
  assign pool_we = mark_write6 || pool_we4;
  assign pool_addr = POOL_ADDR_W'(mark_write6 ? track[6].level : pool_level4);
  assign pool_wdata = !mark_write6 ? pool_record4 : (row_free6 ? '0 : marked_row6);

  // A stack entry is never read back while a mark is two stages from its
  // report, so the two losses never meet in one cycle
  assign refill_block = stages[4].valid && stages[4].op.op == LVL_HOLD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_loss_valid <= 1'b0;
    end else begin
      level_loss_valid <= (mark_write6 && !row_free6) || stack_loss;
    end
  end

  always_ff @(posedge clk) begin
    level_loss <= stack_loss ? '{level: 1'b1, buckets: '0, orders: '0} : mark_loss6;
  end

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
      .pool_record(row_record6),
      .pool_held  (row_held6),
      .long_stage (stages[LONG_DONE_STAGE]),
      .long_track (track[LONG_DONE_STAGE]),
      .rsp_valid  (rsp_valid),
      .rsp_data   (rsp_data),
      .rsp_ready  (rsp_ready),
      .rsp_push   (rsp_push),
      .rsp_room   (rsp_room),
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
      .read_stage          (stages[3]),
      .word_live           (word_live3),
      .second_stage        (stages[5]),
      .second_track        (track[5]),
      .pool_stage          (stages[6]),
      .pool_track          (track[6]),
      .pool_identity       (pool_rdata.identity),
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
