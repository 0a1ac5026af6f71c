// Decision on the two candidate hash sets of one key: the lookup hit, the way
// a create fills (first free way of the emptier set, bank 0 on a tie) and the
// way a delete clears. A delete also learns whether its key is held by another
// level, which happens only after a way was lost. The ways are given one-hot
// per bank, so the caller can build each bank's write-back row from its own
// read row.
module ldw_level_set
  import ldw_pkg::*;
  import ldw_level_pkg::*;
(
    input  hash_set_t                                     row0,
    input  hash_set_t                                     row1,
    input  hash_tag_t                                     key,
    input  logic                                          create,
    input  logic                                          delete,
    input  level_t                                        level,
    output logic                                          hit,
    output level_t                                        hit_level,
    output logic                                          hit_other,
    output logic                                          full,
    output logic                                          write_valid,
    output logic                                          write_bank,
    output logic        [LEVEL_BANKS-1:0][LEVEL_WAYS-1:0] insert_ways,
    output logic        [LEVEL_BANKS-1:0][LEVEL_WAYS-1:0] clear_ways,
    output hash_entry_t                                   new_entry
);

  logic [LEVEL_WAYS-1:0] match0;
  logic [LEVEL_WAYS-1:0] match1;
  logic [LEVEL_WAYS-1:0] free0;
  logic [LEVEL_WAYS-1:0] free1;
  logic [WAY_COUNT_W-1:0] used0;
  logic [WAY_COUNT_W-1:0] used1;
  logic hit_bank;
  logic [LEVEL_WAYS-1:0] hit_match;
  logic [LEVEL_WAYS-1:0] hit_pick;
  logic insert_bank;
  logic [LEVEL_WAYS-1:0] insert_free;
  logic [LEVEL_WAYS-1:0] insert_pick;
  logic do_insert;
  logic do_clear;

  // Tag compare
  always_comb begin
    used0 = '0;
    used1 = '0;
    for (int w = 0; w < LEVEL_WAYS; w++) begin
      match0[w] = row0[w].valid && row0[w].tag == key;
      match1[w] = row1[w].valid && row1[w].tag == key;
      free0[w]  = !row0[w].valid;
      free1[w]  = !row1[w].valid;
      used0     = used0 + WAY_COUNT_W'(row0[w].valid);
      used1     = used1 + WAY_COUNT_W'(row1[w].valid);
    end
  end

  // First matching way, bank 0 first. Without a match the level comes from
  // way 0 of bank 1, as an index of zero would give.
  assign hit_bank  = match0 == '0;
  assign hit_match = hit_bank ? match1 : match0;
  assign hit_pick  = (hit_match == '0) ? LEVEL_WAYS'(1) : hit_match & (~hit_match + 1'b1);

  always_comb begin
    hit_level = '0;
    for (int w = 0; w < LEVEL_WAYS; w++) begin
      hit_level |= hit_pick[w] ? (hit_bank ? row1[w].level : row0[w].level) : '0;
    end
  end

  assign hit = (match0 | match1) != '0;
  assign hit_other = hit && hit_level != level;

  // Emptier set
  assign insert_bank = used1 < used0;
  assign insert_free = insert_bank ? free1 : free0;
  assign insert_pick = insert_free & (~insert_free + 1'b1);
  assign full = insert_free == '0;

  assign new_entry = '{valid: 1'b1, tag: key, level: level};

  // Write-back
  assign do_insert = create && !full;
  assign do_clear = !do_insert && delete && hit && hit_level == level;
  assign write_valid = do_insert || do_clear;
  assign write_bank = do_clear ? hit_bank : insert_bank;

  always_comb begin
    insert_ways = '0;
    clear_ways = '0;
    insert_ways[insert_bank] = do_insert ? insert_pick : '0;
    clear_ways[hit_bank] = do_clear ? hit_pick : '0;
  end

endmodule
