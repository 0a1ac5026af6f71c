// Storage audit of the harness, read through the RAM backdoors

localparam int AuditPrintLimit = 40;
localparam int AuditSlots = ldw_pkg::SLOT_COUNT;

typedef enum int {
  AUDIT_CLEAN,
  AUDIT_CORRECTED,
  AUDIT_UNCORRECTABLE
} audit_ecc_e;

int audit_violations;
int audit_planted;
logic [511:0] audit_data;

// Per bucket the level whose chain holds it, per slot 0 empty, 1 an order,
// 2 unknown, with the entries that point to it
localparam int AuditUnseen = -1;
localparam int AuditFree = -2;
int                          audit_owner       [];
bit                          audit_level_free  [];
bit                          audit_level_live  [];
ldw_pkg::level_rec_t         audit_records     [];
int                          audit_hash_entries[];
byte                         audit_slot_state  [];
logic                [ 63:0] audit_slot_order  [];
int                          audit_slot_entries[];
bit                          audit_oid_keys    [bit   [71:0]];
logic                [511:0] audit_cover       [int];
int                          audit_data_index  [int];

function automatic void audit_violation(string text);
  audit_violations++;
  if (audit_violations <= AuditPrintLimit) $display("[%0t] ERROR: storage audit: %s", $time, text);
  else if (audit_violations == AuditPrintLimit + 1)
    $display("[%0t] ERROR: storage audit: further violations are counted, not printed", $time);
endfunction

// Code tables
function automatic void audit_code_tables(int width);
  for (int b = 0; b < ldw_secded_pkg::ldw_secded_check_bits(width) - 1; b++)
  audit_cover[width*16+b] = ldw_secded_pkg::ldw_secded_cover_mask(width, b);
  for (int i = 0; i < width; i++)
  audit_data_index[width*1024+ldw_secded_pkg::ldw_secded_data_position(i)] = i;
endfunction

// Same decision as the RAM wrapper's decoder
function automatic audit_ecc_e audit_decode(logic [511:0] codeword, int width);
  int           hamming_bits;
  logic [511:0] stored;
  int           syndrome;
  hamming_bits = ldw_secded_pkg::ldw_secded_check_bits(width) - 1;
  if (!audit_cover.exists(width * 16)) audit_code_tables(width);
  stored   = codeword & ~({512{1'b1}} << width);
  syndrome = 0;
  for (int b = 0; b < hamming_bits; b++)
  if (codeword[width+b] ^ (^(stored & audit_cover[width*16+b]))) syndrome |= 1 << b;
  audit_data = stored;
  if (!(^codeword)) return syndrome == 0 ? AUDIT_CLEAN : AUDIT_UNCORRECTABLE;
  if (syndrome > width + hamming_bits) return AUDIT_UNCORRECTABLE;
  if (audit_data_index.exists(width * 1024 + syndrome))
    audit_data[audit_data_index[width*1024+syndrome]] ^= 1'b1;
  return AUDIT_CORRECTED;
endfunction

// A word that does not decode is allowed only while it is still the one the
// test planted, because the block writes back every bad word that it reads.
function automatic bit audit_read(int ram, int copy, int address, int width);
  logic [511:0] codeword;
  logic [ 47:0] key;
  codeword = ram_read(ram, copy, address);
  if (audit_decode(codeword, width) != AUDIT_UNCORRECTABLE) return 1'b1;
  key = {8'(ram), 8'(copy), 32'(address)};
  if (flipped_words.exists(key) && flipped_words[key] === codeword) begin
    audit_planted++;
    $display("storage audit: RAM %0d copy %0d address %0d does not decode, planted by the test",
             ram, copy, address);
  end else begin
    audit_violation(
        $sformatf(
        "RAM %0d copy %0d address %0d does not decode and is not a planted word", ram, copy, address
        ));
  end
  return 1'b0;
endfunction

// Writes to the storage RAMs and stream beats, one bit each
function automatic logic [25:0] audit_activity();
  return {
    dut.u_oid.u_ways.g_way[0].g_entry[0].u_ram.en && dut.u_oid.u_ways.g_way[0].g_entry[0].u_ram.we,
    dut.u_oid.u_ways.g_way[0].g_entry[1].u_ram.en && dut.u_oid.u_ways.g_way[0].g_entry[1].u_ram.we,
    dut.u_oid.u_ways.g_way[0].g_entry[2].u_ram.en && dut.u_oid.u_ways.g_way[0].g_entry[2].u_ram.we,
    dut.u_oid.u_ways.g_way[0].g_entry[3].u_ram.en && dut.u_oid.u_ways.g_way[0].g_entry[3].u_ram.we,
    dut.u_oid.u_ways.g_way[1].g_entry[0].u_ram.en && dut.u_oid.u_ways.g_way[1].g_entry[0].u_ram.we,
    dut.u_oid.u_ways.g_way[1].g_entry[1].u_ram.en && dut.u_oid.u_ways.g_way[1].g_entry[1].u_ram.we,
    dut.u_oid.u_ways.g_way[1].g_entry[2].u_ram.en && dut.u_oid.u_ways.g_way[1].g_entry[2].u_ram.we,
    dut.u_oid.u_ways.g_way[1].g_entry[3].u_ram.en && dut.u_oid.u_ways.g_way[1].g_entry[3].u_ram.we,
    dut.u_level.g_bank[0].u_hash.en && dut.u_level.g_bank[0].u_hash.we,
    dut.u_level.g_bank[1].u_hash.en && dut.u_level.g_bank[1].u_hash.we,
    dut.u_level.u_side.en && dut.u_level.u_side.we,
    dut.u_level.u_bitmap.en && dut.u_level.u_bitmap.we,
    dut.u_level.u_records.en && dut.u_level.u_records.we,
    dut.u_level.u_pool.u_stack.en && dut.u_level.u_pool.u_stack.we,
    dut.u_bucket.u_link_ram.en && dut.u_bucket.u_link_ram.we,
    dut.u_bucket.g_slot_ram[0].u_attr_ram.en && dut.u_bucket.g_slot_ram[0].u_attr_ram.we,
    dut.u_bucket.g_slot_ram[1].u_attr_ram.en && dut.u_bucket.g_slot_ram[1].u_attr_ram.we,
    dut.u_bucket.g_slot_ram[2].u_attr_ram.en && dut.u_bucket.g_slot_ram[2].u_attr_ram.we,
    dut.u_bucket.g_slot_ram[3].u_attr_ram.en && dut.u_bucket.g_slot_ram[3].u_attr_ram.we,
    dut.u_bucket.g_slot_ram[0].u_status_ram.en && dut.u_bucket.g_slot_ram[0].u_status_ram.we,
    dut.u_bucket.g_slot_ram[1].u_status_ram.en && dut.u_bucket.g_slot_ram[1].u_status_ram.we,
    dut.u_bucket.g_slot_ram[2].u_status_ram.en && dut.u_bucket.g_slot_ram[2].u_status_ram.we,
    dut.u_bucket.g_slot_ram[3].u_status_ram.en && dut.u_bucket.g_slot_ram[3].u_status_ram.we,
    msg_if.tvalid,
    rpt_if.tvalid,
    dlt_if.tvalid
  };
endfunction

// Free-list state, compared cycle to cycle
function automatic logic [127:0] audit_free_state();
  return 128'({
    dut.u_bucket.u_freelist.high_water,
    dut.u_bucket.u_freelist.list_head,
    dut.u_bucket.u_freelist.list_count,
    dut.u_bucket.u_freelist.u_prefetch_queue.g_flop.u_fifo.count_q,
    dut.u_level.u_pool.high_water,
    dut.u_level.u_pool.stack_count,
    dut.u_level.u_pool.u_queue.g_flop.u_fifo.count_q,
    dut.u_oid.u_stash.free_count
  });
endfunction

logic [127:0] audit_free_before;
logic [ 26:0] audit_last_activity;

always @(posedge clk) begin
  logic [26:0] activity;
  activity = {audit_free_state() != audit_free_before, audit_activity()};
  if (!ctrl.rst_n || activity != 0) ctrl.audit_quiet_cycles <= 0;
  else ctrl.audit_quiet_cycles <= ctrl.audit_quiet_cycles + 1;
  if (activity != 0) audit_last_activity <= activity;
  audit_free_before <= audit_free_state();
end

always @(negedge clk) begin
  if (!ctrl.audit_request) begin
    ctrl.audit_done <= 1'b0;
  end else if (!ctrl.audit_done) begin
    audit_storage(ctrl.audit_lost_buckets, ctrl.audit_oid_lost, ctrl.audit_relaxed_instrument);
    ctrl.audit_violations <= audit_violations;
    ctrl.audit_done <= 1'b1;
  end
end

// Names for the activity bits, most significant first
function automatic void audit_name_activity();
  string names[27] = '{
      "free lists",
      "order-ID way 0 entry 0",
      "order-ID way 0 entry 1",
      "order-ID way 0 entry 2",
      "order-ID way 0 entry 3",
      "order-ID way 1 entry 0",
      "order-ID way 1 entry 1",
      "order-ID way 1 entry 2",
      "order-ID way 1 entry 3",
      "hash bank 0",
      "hash bank 1",
      "side rows",
      "bitmap",
      "level records",
      "level free stack",
      "bucket links",
      "slot 0 attributes",
      "slot 1 attributes",
      "slot 2 attributes",
      "slot 3 attributes",
      "slot 0 status",
      "slot 1 status",
      "slot 2 status",
      "slot 3 status",
      "message stream",
      "report stream",
      "delta stream"
  };
  string text = "";
  for (int b = 0; b < 27; b++) if (audit_last_activity[26-b]) text = {text, " (", names[b], ")"};
  $display("storage audit: not quiet, last written or moved:%s", text);
endfunction

// A relaxed instrument has just had a storage fault, so its totals, hash
// entries and bitmaps are not checked, while its chains and buckets are
function automatic void audit_storage(int lost_buckets_allowed, bit oid_lost, int relaxed);
  int                               level_at_key  [bit [40:0]];
  int                               level_at_band [bit [19:0]];
  bit                               hash_keys     [bit [19:0]];
  logic                     [511:0] codeword;
  ldw_pkg::bucket_link_t            link;
  ldw_pkg::slot_status_t            status;
  ldw_pkg::slot_attr_t              attr;
  ldw_level_pkg::hash_set_t         hash_set;
  ldw_level_pkg::side_row_t         side_row;
  ldw_oid_pkg::oid_entry_t          entry;
  logic                     [ 63:0] bitmap_word;
  int                               free_buckets;
  int                               chain_buckets;
  int                               live_levels;
  int                               resting;
  int                               entries;
  int                               leaked;
  int                               unlisted;
  int                               high_water;
  int                               count;
  int                               pointer;
  int                               bucket;
  int                               listed;
  int                               depth;
  bit                               cut;
  bit                               unknown;
  int                               orders;
  logic                     [ 47:0] total;
  string                            leaked_text;

  audit_violations = 0;
  audit_planted    = 0;
  if (ctrl.audit_quiet_cycles < 2)
    $display("storage audit: last activity 0x%07h", audit_last_activity);
  audit_owner        = new[BUCKET_COUNT];
  audit_level_free   = new[LEVEL_COUNT];
  audit_level_live   = new[LEVEL_COUNT];
  audit_records      = new[LEVEL_COUNT];
  audit_hash_entries = new[LEVEL_COUNT];
  audit_slot_state   = new[BUCKET_COUNT * AuditSlots];
  audit_slot_order   = new[BUCKET_COUNT * AuditSlots];
  audit_slot_entries = new[BUCKET_COUNT * AuditSlots];
  audit_oid_keys.delete();
  chain_buckets = 0;
  live_levels   = 0;
  resting       = 0;
  entries       = 0;
  foreach (audit_owner[b]) audit_owner[b] = AuditUnseen;

  // Free buckets: never handed out, in the prefetch queue, on the list
  high_water = int'(dut.u_bucket.u_freelist.high_water);
  for (int b = high_water; b < BUCKET_COUNT; b++) audit_owner[b] = AuditFree;
  free_buckets = BUCKET_COUNT - high_water;
  count = int'(dut.u_bucket.u_freelist.u_prefetch_queue.g_flop.u_fifo.count_q);
  pointer = int'(dut.u_bucket.u_freelist.u_prefetch_queue.g_flop.u_fifo.read_pointer);
  depth = $size(dut.u_bucket.u_freelist.u_prefetch_queue.g_flop.u_fifo.entries);
  for (int i = 0; i < count; i++) begin
    bucket = int'(dut.u_bucket.u_freelist.u_prefetch_queue.g_flop.u_fifo.entries[(pointer+i)%depth]);
    if (bucket >= BUCKET_COUNT) begin
      audit_violation($sformatf("prefetch queue holds bucket %0d beyond the store", bucket));
      continue;
    end
    if (audit_owner[bucket] == AuditFree)
      audit_violation($sformatf("bucket %0d is in the prefetch queue and free elsewhere", bucket));
    audit_owner[bucket] = AuditFree;
    free_buckets++;
  end
  listed = 0;
  if (dut.u_bucket.u_freelist.list_valid) begin
    bucket = int'(dut.u_bucket.u_freelist.list_head);
    forever begin
      if (bucket >= BUCKET_COUNT) begin
        audit_violation($sformatf("free list reaches bucket %0d beyond the store", bucket));
        break;
      end
      if (audit_owner[bucket] == AuditFree) begin
        audit_violation($sformatf("bucket %0d is on the free list and free elsewhere", bucket));
        break;
      end
      audit_owner[bucket] = AuditFree;
      free_buckets++;
      listed++;
      if (!audit_read(RAM_BUCKET_LINK, 0, bucket, $bits(ldw_pkg::bucket_link_t))) break;
      link = ldw_pkg::bucket_link_t'(audit_data[$bits(ldw_pkg::bucket_link_t)-1:0]);
      if (!link.has_next) break;
      bucket = int'(link.next);
    end
  end
  if (listed != int'(dut.u_bucket.u_freelist.list_count))
    audit_violation($sformatf(
                    "free list holds %0d buckets by its links, its count says %0d",
                    listed,
                    dut.u_bucket.u_freelist.list_count
                    ));

  // Free level records
  high_water = int'(dut.u_level.u_pool.high_water);
  for (int l = high_water; l < LEVEL_COUNT; l++) audit_level_free[l] = 1'b1;
  for (int i = 0; i < int'(dut.u_level.u_pool.stack_count); i++) begin
    codeword = 512'(dut.u_level.u_pool.u_stack.backdoor_read_codeword(i));
    if (audit_decode(codeword, $clog2(LEVEL_COUNT)) == AUDIT_UNCORRECTABLE) begin
      audit_violation($sformatf("level free stack entry %0d does not decode", i));
      continue;
    end
    pointer = int'(audit_data[15:0]);
    if (audit_level_free[pointer])
      audit_violation($sformatf("level %0d is free twice (stack entry %0d)", pointer, i));
    audit_level_free[pointer] = 1'b1;
  end
  count   = int'(dut.u_level.u_pool.u_queue.g_flop.u_fifo.count_q);
  pointer = int'(dut.u_level.u_pool.u_queue.g_flop.u_fifo.read_pointer);
  depth   = $size(dut.u_level.u_pool.u_queue.g_flop.u_fifo.entries);
  for (int i = 0; i < count; i++) begin
    int l = int'(dut.u_level.u_pool.u_queue.g_flop.u_fifo.entries[(pointer+i)%depth]);
    if (l >= LEVEL_COUNT) begin
      audit_violation($sformatf("level free queue holds level %0d beyond the pool", l));
      continue;
    end
    if (audit_level_free[l]) audit_violation($sformatf("level %0d is free twice (queue)", l));
    audit_level_free[l] = 1'b1;
  end
  if (dut.u_level.u_pool.refill_valid != 0)
    audit_violation("level free stack refill still in flight");

  // Level records in use
  for (int l = 0; l < LEVEL_COUNT; l++) begin
    bit [40:0] key;
    if (audit_level_free[l]) continue;
    if (!audit_read(RAM_LEVEL_POOL, 0, l, $bits(ldw_pkg::level_rec_t))) continue;
    audit_records[l] = ldw_pkg::level_rec_t'(audit_data[$bits(ldw_pkg::level_rec_t)-1:0]);
    if (!audit_records[l].valid) begin
      audit_violation($sformatf("level %0d is neither live nor free", l));
      continue;
    end
    audit_level_live[l] = 1'b1;
    live_levels++;
    key = {audit_records[l].instrument, audit_records[l].side, audit_records[l].price};
    if (level_at_key.exists(key))
      audit_violation($sformatf(
                      "levels %0d and %0d are both instrument %0d side %0d price %0d",
                      level_at_key[key],
                      l,
                      audit_records[l].instrument,
                      audit_records[l].side,
                      audit_records[l].price
                      ));
    level_at_key[key] = l;
  end

  // Chains of the live levels
  for (int l = 0; l < LEVEL_COUNT; l++) begin
    ldw_pkg::level_rec_t r;
    int                  last;
    if (!audit_level_live[l]) continue;
    r       = audit_records[l];
    bucket  = int'(r.head);
    last    = bucket;
    count   = 0;
    orders  = 0;
    total   = '0;
    cut     = 1'b0;
    unknown = 1'b0;
    forever begin
      if (bucket >= BUCKET_COUNT) begin
        audit_violation($sformatf("level %0d: chain reaches bucket %0d beyond the store", l, bucket
                        ));
        cut = 1'b1;
        unknown = 1'b1;
        break;
      end
      if (audit_owner[bucket] == AuditFree) begin
        audit_violation($sformatf("level %0d: bucket %0d of its chain is also free", l, bucket));
        cut = 1'b1;
        unknown = 1'b1;
        break;
      end
      if (audit_owner[bucket] == l) begin
        audit_violation($sformatf("level %0d: chain loops back to bucket %0d", l, bucket));
        cut = 1'b1;
        unknown = 1'b1;
        break;
      end
      if (audit_owner[bucket] != AuditUnseen) begin
        audit_violation(
            $sformatf(
            "bucket %0d is on the chains of levels %0d and %0d", bucket, audit_owner[bucket], l));
        cut = 1'b1;
        unknown = 1'b1;
        break;
      end
      audit_owner[bucket] = l;
      chain_buckets++;
      count++;
      last = bucket;

      // Slots
      for (int s = 0; s < AuditSlots; s++) begin
        int slot = bucket * AuditSlots + s;
        if (!audit_read(RAM_BUCKET_STATUS, s, bucket, $bits(ldw_pkg::slot_status_t))) begin
          audit_slot_state[slot] = 2;
          unknown = 1'b1;
          continue;
        end
        status = ldw_pkg::slot_status_t'(audit_data[$bits(ldw_pkg::slot_status_t)-1:0]);
        if (!status.valid) continue;
        if (!audit_read(RAM_BUCKET_ATTR, s, bucket, $bits(ldw_pkg::slot_attr_t))) begin
          audit_slot_state[slot] = 2;
          unknown = 1'b1;
          continue;
        end
        attr                   = ldw_pkg::slot_attr_t'(audit_data[$bits(ldw_pkg::slot_attr_t)-1:0]);
        audit_slot_state[slot] = 1;
        audit_slot_order[slot] = attr.order_id;
        orders++;
        total += 48'(status.quantity);
        resting++;
      end

      // Link
      if (!audit_read(RAM_BUCKET_LINK, 0, bucket, $bits(ldw_pkg::bucket_link_t))) begin
        cut = 1'b1;
        unknown = 1'b1;
        break;
      end
      link = ldw_pkg::bucket_link_t'(audit_data[$bits(ldw_pkg::bucket_link_t)-1:0]);
      if (int'(link.level) != l)
        audit_violation(
            $sformatf("level %0d: bucket %0d of its chain names level %0d", l, bucket, link.level));
      if (!link.has_next) break;
      bucket = int'(link.next);
    end
    if (!cut && (count != int'(r.bucket_count) || last != int'(r.tail)))
      audit_violation($sformatf(
                      "level %0d: chain holds %0d buckets ending at %0d, record says %0d ending at %0d",
                      l,
                      count,
                      last,
                      r.bucket_count,
                      r.tail
                      ));
    if (!unknown && int'(r.instrument) != relaxed &&
        (orders != int'(r.order_count) || total != r.total_quantity))
      audit_violation($sformatf(
                      "level %0d: slots hold %0d orders of %0d in all, record says %0d of %0d",
                      l,
                      orders,
                      total,
                      r.order_count,
                      r.total_quantity
                      ));
  end

  // Buckets neither free nor on a chain
  leaked = 0;
  leaked_text = "";
  foreach (audit_owner[b]) begin
    if (audit_owner[b] != AuditUnseen) continue;
    leaked++;
    if (leaked <= 8) leaked_text = {leaked_text, $sformatf(" %0d", b)};
  end
  if (leaked > lost_buckets_allowed)
    audit_violation($sformatf(
                    "%0d buckets are neither free nor on a chain, %0d allowed (buckets%s%s)",
                    leaked,
                    lost_buckets_allowed,
                    leaked_text,
                    leaked > 8 ? " ..." : ""
                    ));

  // Hash entries
  for (int bank = 0; bank < ldw_pkg::LEVEL_BANKS; bank++) begin
    for (int set = 0; set < LEVEL_SETS; set++) begin
      if (!audit_read(RAM_LEVEL_HASH, bank, set, $bits(ldw_level_pkg::hash_set_t))) continue;
      hash_set = ldw_level_pkg::hash_set_t'(audit_data[$bits(ldw_level_pkg::hash_set_t)-1:0]);
      for (int way = 0; way < ldw_pkg::LEVEL_WAYS; way++) begin
        ldw_level_pkg::hash_entry_t e = hash_set[way];
        int                         l = int'(e.level);
        if (!e.valid) continue;
        if (hash_keys.exists(e.tag))
          audit_violation($sformatf(
                          "hash key instrument %0d side %0d band bit %0d is held twice",
                          e.tag.instrument,
                          e.tag.side,
                          e.tag.band_bit
                          ));
        hash_keys[e.tag] = 1'b1;
        if (l >= LEVEL_COUNT || !audit_level_live[l]) begin
          audit_violation(
              $sformatf(
              "hash bank %0d set %0d way %0d names level %0d, which is not live", bank, set, way, l
              ));
          continue;
        end
        audit_hash_entries[l]++;
        if (e.tag.instrument != audit_records[l].instrument || e.tag.side != audit_records[l].side ||
            e.tag.band_bit != audit_records[l].price[ldw_pkg::BAND_W-1:0])
          audit_violation($sformatf(
                          "hash bank %0d set %0d way %0d: key %0d/%0d/%0d, level %0d is %0d/%0d/%0d",
                          bank,
                          set,
                          way,
                          e.tag.instrument,
                          e.tag.side,
                          e.tag.band_bit,
                          l,
                          audit_records[l].instrument,
                          audit_records[l].side,
                          audit_records[l].price
                          ));
      end
    end
  end
  for (int l = 0; l < LEVEL_COUNT; l++)
  if (audit_level_live[l] && int'(audit_records[l].instrument) != relaxed &&
      audit_hash_entries[l] != 1)
    audit_violation($sformatf("level %0d has %0d hash entries", l, audit_hash_entries[l]));

  // Bitmaps and summaries, by band bit
  for (int l = 0; l < LEVEL_COUNT; l++) begin
    bit [19:0] band_key;
    if (!audit_level_live[l]) continue;
    band_key = {
      audit_records[l].instrument,
      audit_records[l].side,
      audit_records[l].price[ldw_pkg::BAND_W-1:0]
    };
    if (level_at_band.exists(band_key))
      audit_violation($sformatf(
                      "levels %0d and %0d share one bitmap bit", level_at_band[band_key], l));
    level_at_band[band_key] = l;
  end
  for (int instrument = 0; instrument < INSTR_COUNT; instrument++) begin
    for (int side = 0; side < 2; side++) begin
      int row = instrument * 2 + side;
      bit row_known;
      row_known = audit_read(RAM_LEVEL_SIDE, 0, row, $bits(ldw_level_pkg::side_row_t));
      side_row  = ldw_level_pkg::side_row_t'(audit_data[$bits(ldw_level_pkg::side_row_t)-1:0]);
      if (!row_known || instrument == relaxed) continue;

      // Only words under a set summary bit are read, because the words
      // themselves are not cleared after reset
      for (int word = 0; word < ldw_pkg::BITMAP_WORDS; word++) begin
        if (!side_row.summary[word]) begin
          for (int position = 0; position < 64; position++) begin
            bit [19:0] band_key = {8'(instrument), 1'(side), 11'(word * 64 + position)};
            if (level_at_band.exists(band_key))
              audit_violation($sformatf(
                              "level %0d: summary bit %0d of instrument %0d side %0d clear",
                              level_at_band[band_key],
                              word,
                              instrument,
                              side
                              ));
          end
          continue;
        end
        if (!audit_read(RAM_LEVEL_BITMAP, 0, row * ldw_pkg::BITMAP_WORDS + word, 64)) continue;
        bitmap_word = audit_data[63:0];
        if (bitmap_word == 0)
          audit_violation($sformatf(
                          "summary bit %0d of instrument %0d side %0d is set over an empty word",
                          word,
                          instrument,
                          side
                          ));
        for (int position = 0; position < 64; position++) begin
          bit [19:0] band_key = {8'(instrument), 1'(side), 11'(word * 64 + position)};
          if (bitmap_word[position] && !level_at_band.exists(band_key))
            audit_violation($sformatf(
                            "bitmap bit of instrument %0d side %0d band bit %0d has no live level",
                            instrument,
                            side,
                            word * 64 + position
                            ));
          if (!bitmap_word[position] && level_at_band.exists(band_key))
            audit_violation($sformatf(
                            "level %0d: bitmap bit clear (instrument %0d side %0d price %0d)",
                            level_at_band[band_key],
                            instrument,
                            side,
                            audit_records[level_at_band[band_key]].price
                            ));
        end
      end
    end
  end

  // Order-ID entries, ways then stash
  for (int way = 0; way < ldw_pkg::OID_WAYS; way++) begin
    for (int position = 0; position < ldw_pkg::OID_ENTRIES; position++) begin
      for (int row = 0; row < OID_ROWS; row++) begin
        if (!audit_read(
                RAM_OID_ENTRY, way * ldw_pkg::OID_ENTRIES + position, row, ldw_oid_pkg::OID_ENTRY_W
            ))
          continue;
        entry = ldw_oid_pkg::oid_entry_t'(audit_data[ldw_oid_pkg::OID_ENTRY_W-1:0]);
        if (!entry.valid) continue;
        entries++;
        audit_entry($sformatf("way %0d row %0d entry %0d", way, row, position), entry);
      end
    end
  end
  for (int s = 0; s < ldw_pkg::OID_STASH; s++) begin
    entry = dut.u_oid.u_stash.entries[s];
    if (!entry.valid) continue;
    entries++;
    audit_entry($sformatf("stash entry %0d", s), entry);
  end

  // Resting orders without an entry
  unlisted = 0;
  foreach (audit_slot_state[slot])
  if (audit_slot_state[slot] == 1 && audit_slot_entries[slot] == 0) unlisted++;
  if (unlisted != 0 && !oid_lost)
    audit_violation(
        $sformatf("%0d resting orders have no order-ID entry and STATUS.OID_LOST is clear", unlisted
        ));

  // Totals for the balance checked by the testbench
  ctrl.audit_free_levels   = 0;
  ctrl.audit_live_levels   = live_levels;
  ctrl.audit_free_buckets  = free_buckets;
  ctrl.audit_chain_buckets = chain_buckets;
  foreach (audit_level_free[l]) if (audit_level_free[l]) ctrl.audit_free_levels++;
  for (int i = 0; i < 256; i++) begin
    ctrl.audit_levels_of[i]  = 0;
    ctrl.audit_orders_of[i]  = 0;
    ctrl.audit_entries_of[i] = 0;
  end
  for (int l = 0; l < LEVEL_COUNT; l++)
  if (audit_level_live[l]) ctrl.audit_levels_of[audit_records[l].instrument]++;
  foreach (audit_slot_state[slot]) begin
    if (audit_slot_state[slot] != 1 || audit_owner[slot/AuditSlots] < 0) continue;
    ctrl.audit_orders_of[audit_records[audit_owner[slot/AuditSlots]].instrument]++;
  end
  foreach (audit_oid_keys[k]) ctrl.audit_entries_of[k[71:64]]++;

  $display(
      "storage audit: %0d live levels, %0d chain buckets, %0d free buckets, %0d leaked, %0d resting orders, %0d order-ID entries, %0d orders without one, %0d planted words, %0d violations",
      live_levels, chain_buckets, free_buckets, leaked, resting, entries, unlisted, audit_planted,
      audit_violations);
endfunction

// One valid order-ID entry must lead to the slot that holds its order
function automatic void audit_entry(string where, ldw_oid_pkg::oid_entry_t entry);
  int bucket = int'(entry.handle.bucket);
  int slot = bucket * AuditSlots + int'(entry.handle.slot);
  string name = $sformatf(
      "order-ID %s (instrument %0d order %0d)", where, entry.key.instrument, entry.key.order_id
  );
  if (audit_oid_keys.exists(entry.key)) audit_violation($sformatf("%s: key held twice", name));
  audit_oid_keys[entry.key] = 1'b1;
  if (!entry.handle.valid) begin
    audit_violation($sformatf("%s: no handle", name));
    return;
  end
  if (bucket >= BUCKET_COUNT || audit_owner[bucket] < 0) begin
    audit_violation($sformatf("%s: bucket %0d is on no live level's chain", name, bucket));
    return;
  end
  audit_slot_entries[slot]++;
  if (audit_slot_entries[slot] > 1)
    audit_violation($sformatf(
                    "%s: bucket %0d slot %0d has another entry", name, bucket, entry.handle.slot));
  if (audit_records[audit_owner[bucket]].instrument != entry.key.instrument)
    audit_violation($sformatf(
                    "%s: level %0d is instrument %0d",
                    name,
                    audit_owner[bucket],
                    audit_records[audit_owner[bucket]].instrument
                    ));
  if (audit_slot_state[slot] == 0)
    audit_violation($sformatf("%s: bucket %0d slot %0d is empty", name, bucket, entry.handle.slot));
  else if (audit_slot_state[slot] == 1 && audit_slot_order[slot] != entry.key.order_id)
    audit_violation($sformatf(
                    "%s: bucket %0d slot %0d holds order %0d",
                    name,
                    bucket,
                    entry.handle.slot,
                    audit_slot_order[slot]
                    ));
endfunction
