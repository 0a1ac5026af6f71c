// Hash set write-back of ldw_level_decide: set sweeps for every instrument
// code, creates and deletes
`timescale 1ns / 1ps

module tb_level_sweep_pick;
  import ldw_pkg::*;
  import ldw_level_pkg::*;

  /* verilator lint_off VARHIDDEN */
  parameter int INSTR_COUNT = 8;
  /* verilator lint_on VARHIDDEN */

  localparam int INSTR_SPACE = 1 << INSTR_W;
  localparam int SET_W = $bits(hash_set_t);
  localparam int STAGES_W = $bits(stage_ops_t);
  localparam int TRACK_W = $bits(track_t);

  typedef logic [1023:0] wide_t;

  logic clk;
  logic rst_n;
  longint cycle;
  string test_name;
  string test;
  int errors;
  longint checks;

  stage_ops_t stages;
  track_t track5;
  track_t track8;
  hash_set_t [LEVEL_BANKS-1:0] hash_rdata;
  logic [LEVEL_BANKS-1:0] hash_uncorrectable;
  logic [INSTR_SPACE-1:0] sweep_mask;
  logic [LEVEL_BANKS-1:0] hash_write4;
  hash_set_t [LEVEL_BANKS-1:0] hash_row4;
  logic set_hit;
  level_t set_hit_level;

  /* verilator lint_off PINCONNECTEMPTY */
  ldw_level_decide #(
      .INSTR_COUNT(INSTR_COUNT),
      .LEVEL_COUNT(128)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stages              (stages),
      .track5              (track5),
      .track8              (track8),
      .record3             ('0),
      .hold3               (1'b0),
      .hash_rdata          (hash_rdata),
      .hash_uncorrectable  (hash_uncorrectable),
      .side_rdata          ('0),
      .side_uncorrectable  (1'b0),
      .bitmap_rdata        ('0),
      .bitmap_uncorrectable(1'b0),
      .sweep_mask          (sweep_mask),
      .word_live3          (),
      .set_hit             (set_hit),
      .set_hit_level       (set_hit_level),
      .track3              (),
      .second_read3        (),
      .second_word3        (),
      .pick_found5         (),
      .pick_bit5           (),
      .hash_write4         (hash_write4),
      .hash_repair4        (),
      .hash_row4           (hash_row4),
      .bitmap_write4       (),
      .word4               (),
      .side_write4         (),
      .pool_en4            (),
      .pool_we4            (),
      .pool_level4         (),
      .pool_record4        (),
      .push4               (),
      .push_level4         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Model: a bank that did not decode goes back empty, and every way whose
  // instrument has its mask bit set is cleared
  function automatic hash_set_t expected_row(hash_set_t row, logic uncorrectable,
                                             logic [INSTR_SPACE-1:0] mask);
    hash_set_t swept;
    if (uncorrectable) return '0;
    swept = row;
    for (int w = 0; w < LEVEL_WAYS; w++) begin
      if (mask[int'(row[w].tag.instrument)]) swept[w] = '0;
    end
    return swept;
  endfunction

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle, what);
  endfunction

  function automatic wide_t random_wide();
    wide_t bits;
    for (int i = 0; i < 32; i++) bits[i*32+:32] = $urandom;
    return bits;
  endfunction

  // Masks only ever name served instruments
  function automatic logic [INSTR_SPACE-1:0] served(logic [INSTR_SPACE-1:0] mask);
    for (int i = INSTR_COUNT; i < INSTR_SPACE; i++) mask[i] = 1'b0;
    return mask;
  endfunction

  function automatic logic [INSTR_SPACE-1:0] random_mask(int percent);
    logic [INSTR_SPACE-1:0] mask;
    for (int i = 0; i < INSTR_SPACE; i++) mask[i] = $urandom_range(99) < percent;
    return served(mask);
  endfunction

  // Sets the instrument of every way from codes, with all else random
  task automatic apply(int codes[LEVEL_BANKS][LEVEL_WAYS], logic [LEVEL_BANKS-1:0] uncorrectable,
                       logic [INSTR_SPACE-1:0] mask);
    hash_set_t [LEVEL_BANKS-1:0] rows;
    hash_set_t [LEVEL_BANKS-1:0] want;
    stages = STAGES_W'(random_wide());
    track5 = TRACK_W'(random_wide());
    track8 = TRACK_W'(random_wide());
    stages[3].valid = 1'b1;
    stages[3].op.op = LVL_SWEEP_SET;
    track8.lookup_read = 1'b0;
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      rows[b] = SET_W'(random_wide());
      for (int w = 0; w < LEVEL_WAYS; w++) rows[b][w].tag.instrument = instr_t'(codes[b][w]);
      want[b] = expected_row(rows[b], uncorrectable[b], mask);
    end
    hash_rdata = rows;
    hash_uncorrectable = uncorrectable;
    sweep_mask = mask;
    @(negedge clk);
    checks++;
    if (hash_write4 != '1) error($sformatf("set sweep wrote banks %b", hash_write4));
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      if (hash_row4[b] !== want[b]) begin
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          if (hash_row4[b][w] !== want[b][w]) begin
            error($sformatf(
                  "bank %0d way %0d instrument %0d mask bit %b uncorrectable %b: wrote %h, expected %h",
                  b,
                  w,
                  codes[b][w],
                  mask[codes[b][w]],
                  uncorrectable[b],
                  hash_row4[b][w],
                  want[b][w]
                  ));
          end
        end
      end
    end
  endtask

  // Every code in every way under masks that hold its own bit, its
  // neighbours in either half of the code, or everything served
  task automatic test_codes();
    int codes[LEVEL_BANKS][LEVEL_WAYS];
    for (int code = 0; code < INSTR_SPACE; code++) begin
      logic [INSTR_SPACE-1:0] masks[7];
      masks[0] = served(INSTR_SPACE'(1) << code);
      masks[1] = served(INSTR_SPACE'(1) << (code ^ 1));
      masks[2] = served(INSTR_SPACE'(1) << (code ^ 16));
      masks[3] = served(~(INSTR_SPACE'(1) << code));
      masks[4] = served('1);
      masks[5] = '0;
      masks[6] = random_mask(50);
      foreach (masks[m]) begin
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          for (int b = 0; b < LEVEL_BANKS; b++) codes[b][w] = $urandom_range(INSTR_SPACE - 1);
        end
        codes[0][code%LEVEL_WAYS] = code;
        codes[1][(code/LEVEL_WAYS)%LEVEL_WAYS] = code;
        apply(codes, '0, masks[m]);
        for (int b = 0; b < LEVEL_BANKS; b++) begin
          for (int w = 0; w < LEVEL_WAYS; w++) codes[b][w] = code;
        end
        apply(codes, '0, masks[m]);
      end
    end
  endtask

  // Random codes, some at or above INSTR_COUNT, random masks and banks that
  // did not decode
  task automatic test_random(int rounds);
    int codes[LEVEL_BANKS][LEVEL_WAYS];
    int percents[4] = '{10, 50, 90, 100};
    for (int n = 0; n < rounds; n++) begin
      for (int b = 0; b < LEVEL_BANKS; b++) begin
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          codes[b][w] = ($urandom_range(3) == 0) ? $urandom_range(INSTR_SPACE - 1) :
              $urandom_range(INSTR_COUNT - 1);
        end
      end
      apply(codes, ($urandom_range(7) == 0) ? LEVEL_BANKS'($urandom) : '0, random_mask(percents[n%4]
            ));
    end
  endtask

  // Creates and deletes against a model of the two candidate sets: a create
  // fills the first free way of the emptier set (bank 0 on a tie), a delete
  // clears the first way holding its key (bank 0 first) when that way names
  // its level, and a bank that did not decode is written back empty. Tags
  // come from a few keys so that sets hold matches, repeats and free ways.
  function automatic hash_tag_t small_tag(int pick);
    hash_tag_t tag;
    tag.instrument = instr_t'(pick % 3);
    tag.side = side_e'((pick / 3) % 2);
    tag.band_bit = BAND_W'(pick / 6);
    return tag;
  endfunction

  task automatic test_writes(int rounds);
    for (int n = 0; n < rounds; n++) begin
      hash_set_t [LEVEL_BANKS-1:0] rows;
      hash_set_t [LEVEL_BANKS-1:0] decoded;
      hash_set_t [LEVEL_BANKS-1:0] want_rows;
      logic [LEVEL_BANKS-1:0] want_write;
      logic [LEVEL_BANKS-1:0] uncorrectable;
      hash_tag_t key;
      level_t level;
      bit is_create;
      bit alloc_valid;
      int valid_percent;
      int used[LEVEL_BANKS];
      int hit_bank;
      int hit_way;

      valid_percent = (n % 4 == 0) ? 100 : 25 * (n % 4);
      for (int b = 0; b < LEVEL_BANKS; b++) begin
        rows[b] = SET_W'(random_wide());
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          rows[b][w].valid = $urandom_range(99) < valid_percent;
          rows[b][w].tag   = small_tag($urandom_range(11));
          rows[b][w].level = level_t'($urandom_range(3));
        end
      end
      uncorrectable = ($urandom_range(9) == 0) ? LEVEL_BANKS'($urandom) : '0;
      key = small_tag($urandom_range(11));
      level = level_t'($urandom_range(3));
      is_create = $urandom_range(1);
      alloc_valid = $urandom_range(9) != 0;

      // Model
      for (int b = 0; b < LEVEL_BANKS; b++) begin
        decoded[b] = uncorrectable[b] ? '0 : rows[b];
        used[b] = 0;
        for (int w = 0; w < LEVEL_WAYS; w++) used[b] += int'(decoded[b][w].valid);
      end
      hit_bank = -1;
      hit_way  = -1;
      for (int b = 0; b < LEVEL_BANKS && hit_bank < 0; b++) begin
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          if (decoded[b][w].valid && decoded[b][w].tag == key) begin
            hit_bank = b;
            hit_way  = w;
            break;
          end
        end
      end
      want_rows  = decoded;
      want_write = (uncorrectable != '0) ? uncorrectable : '0;
      if (is_create && alloc_valid && uncorrectable == '0) begin
        int bank;
        bank = (used[1] < used[0]) ? 1 : 0;
        for (int w = 0; w < LEVEL_WAYS; w++) begin
          if (!decoded[bank][w].valid) begin
            want_rows[bank][w] = '{valid: 1'b1, tag: key, level: level};
            want_write[bank]   = 1'b1;
            break;
          end
        end
      end else if (!is_create && hit_bank >= 0 && decoded[hit_bank][hit_way].level == level) begin
        want_rows[hit_bank][hit_way] = '0;
        want_write[hit_bank] = 1'b1;
      end

      stages = STAGES_W'(random_wide());
      track5 = TRACK_W'(random_wide());
      track8 = TRACK_W'(random_wide());
      track8.lookup_read = 1'b0;
      stages[3].valid = 1'b1;
      stages[3].op.op = is_create ? LVL_CREATE : LVL_DELETE;
      stages[3].op.instrument = key.instrument;
      stages[3].op.side = key.side;
      stages[3].op.price = price_t'(key.band_bit);
      stages[3].op.level = level;
      stages[3].alloc_valid = alloc_valid;
      stages[3].alloc_level = level;
      stages[3].pool_empty = 1'b0;
      hash_rdata = rows;
      hash_uncorrectable = uncorrectable;
      sweep_mask = random_mask(50);
      #1;
      checks++;
      if (set_hit !== (hit_bank >= 0))
        error($sformatf("hit %b, expected %0d", set_hit, hit_bank >= 0));
      if (hit_bank >= 0 && set_hit_level !== decoded[hit_bank][hit_way].level) begin
        error($sformatf(
              "hit level %0d, expected %0d", set_hit_level, decoded[hit_bank][hit_way].level));
      end
      @(negedge clk);
      if (hash_write4 !== want_write) begin
        error($sformatf(
              "%s wrote banks %b, expected %b",
              is_create ? "create" : "delete",
              hash_write4,
              want_write
              ));
      end
      for (int b = 0; b < LEVEL_BANKS; b++) begin
        if (want_write[b] && hash_row4[b] !== want_rows[b]) begin
          error($sformatf(
                "%s bank %0d wrote %h, expected %h",
                is_create ? "create" : "delete",
                b,
                hash_row4[b],
                want_rows[b]
                ));
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "codes";
    if (!$value$plusargs("test_name=%s", test_name)) test_name = test;
    cycle = 0;
    errors = 0;
    checks = 0;
    stages = '0;
    track5 = '0;
    track8 = '0;
    hash_rdata = '0;
    hash_uncorrectable = '0;
    sweep_mask = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test)
      "codes":  test_codes();
      "random": test_random(20000);
      "writes": test_writes(40000);
      default:  $fatal(1, "FAIL unknown test %s", test);
    endcase
    $display("%s: %0d set writes checked at %0d instruments", test_name, checks, INSTR_COUNT);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
