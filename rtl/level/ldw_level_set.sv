// Decision on the two candidate hash sets of one key: the lookup hit, the way
// a create fills (first free way of the emptier set, bank 0 on a tie) and the
// row a create or delete writes back. A delete also learns whether its key is
// held by another level, which happens only after a way was lost.
module ldw_level_set
  import ldw_pkg::*;
  import ldw_level_pkg::*;
(
    input  hash_set_t row0,
    input  hash_set_t row1,
    input  hash_tag_t key,
    input  logic      create,
    input  logic      delete,
    input  level_t    level,
    output logic      hit,
    output level_t    hit_level,
    output logic      hit_other,
    output logic      full,
    output logic      write_valid,
    output logic      write_bank,
    output hash_set_t write_row
);

  logic [LEVEL_WAYS-1:0] match0;
  logic [LEVEL_WAYS-1:0] match1;
  logic [LEVEL_WAYS-1:0] free0;
  logic [LEVEL_WAYS-1:0] free1;
  logic [WAY_COUNT_W-1:0] used0;
  logic [WAY_COUNT_W-1:0] used1;
  logic hit_bank;
  logic [WAY_W-1:0] hit_way;
  logic insert_bank;
  logic [WAY_W-1:0] insert_way;
  logic [LEVEL_WAYS-1:0] insert_free;
  hash_entry_t new_entry;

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

  always_comb begin
    hit_bank = match0 == '0;
    hit_way  = '0;
    for (int w = LEVEL_WAYS - 1; w >= 0; w--) begin
      if (hit_bank ? match1[w] : match0[w]) hit_way = WAY_W'(w);
    end
  end

  assign hit = (match0 | match1) != '0;
  assign hit_level = hit_bank ? row1[hit_way].level : row0[hit_way].level;
  assign hit_other = hit && hit_level != level;

  // Emptier set
  assign insert_bank = used1 < used0;
  assign insert_free = insert_bank ? free1 : free0;
  assign full = insert_free == '0;

  always_comb begin
    insert_way = '0;
    for (int w = LEVEL_WAYS - 1; w >= 0; w--) begin
      if (insert_free[w]) insert_way = WAY_W'(w);
    end
  end

  assign new_entry = '{valid: 1'b1, tag: key, level: level};

  // Write-back row
  always_comb begin
    write_valid = 1'b0;
    write_bank  = insert_bank;
    write_row   = insert_bank ? row1 : row0;
    if (create && !full) begin
      write_valid = 1'b1;
      write_row[insert_way] = new_entry;
    end else if (delete && hit && hit_level == level) begin
      write_valid = 1'b1;
      write_bank = hit_bank;
      write_row = hit_bank ? row1 : row0;
      write_row[hit_way] = '0;
    end
  end

endmodule
