// Pending rows of the bucket store. An insert or an allocation behind a
// previous bucket reads a link word and writes it back later, so the rows
// between that read and the write are held here and any request to them
// waits. An entry is allocated with the read, completed with the decoded
// link one cycle later and freed when its write is granted.
module ldw_bucket_pending
  import ldw_pkg::*;
#(
    parameter int DEPTH  = 4,
    parameter int CHECKS = 4
) (
    input logic clk,
    input logic rst_n,

    // Row checks
    input  bucket_t [CHECKS-1:0] check_bucket,
    output logic    [CHECKS-1:0] check_hit,
    output logic                 empty,
    output logic                 room_one,
    output logic                 room_two,

    // Allocation with the link read
    input logic         alloc_valid,
    input logic         alloc_chain,
    input logic         alloc_prg,
    input bucket_t      alloc_bucket,
    input slot_t        alloc_slot,
    input slot_attr_t   alloc_attr,
    input slot_status_t alloc_status,
    input bucket_t      alloc_new_bucket,
    input bucket_link_t alloc_new_link,

    // Decoded link of that read, one cycle later
    input logic         resolve_valid,
    input logic         resolve_fault,
    input bucket_link_t resolve_link,

    // Write-back
    input  logic           prg_window_open,
    output logic           write_valid,
    output logic           write_prg,
    output logic           write_new,
    output bucket_t        write_bucket,
    output bucket_enable_t write_enable,
    output bucket_word_t   write_word,
    input  logic           write_grant
);

  localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef enum logic [1:0] {
    KIND_INSERT,
    KIND_LINK,
    KIND_NEW
  } kind_e;

  typedef struct packed {
    logic         valid;
    logic         ready;
    logic         prg;
    kind_e        kind;
    bucket_t      bucket;
    slot_t        slot;
    bucket_link_t link;
    slot_attr_t   attr;
    slot_status_t status;
  } entry_t;

  // Kept packed on purpose. Unpacked, the partition flow writes the table out
  // as a memory with a write enable per bit, which synthesis is very slow to read.
  entry_t [  DEPTH-1:0] entries;
  logic                 first_found;
  logic                 second_found;
  logic   [INDEX_W-1:0] first_free;
  logic   [INDEX_W-1:0] second_free;
  logic   [INDEX_W-1:0] resolve_first;
  logic   [INDEX_W-1:0] resolve_second;
  logic                 resolve_has_second;
  logic                 write_found;
  logic   [INDEX_W-1:0] write_index;
  entry_t               write_entry;

  // Slot moved to the newest end of the time order
  function automatic logic [SLOT_COUNT-1:0][SLOT_W-1:0] move_last(
      input logic [SLOT_COUNT-1:0][SLOT_W-1:0] order, input slot_t slot);
    logic [SLOT_COUNT-1:0][SLOT_W-1:0] result;
    logic found;
    found  = 1'b0;
    result = order;
    for (int i = 0; i < SLOT_COUNT - 1; i++) begin
      found = found || order[i] == slot;
      result[i] = found ? order[i+1] : order[i];
    end
    result[SLOT_COUNT-1] = slot;
    return result;
  endfunction

  // Row checks
  always_comb begin
    check_hit = '0;
    empty = 1'b1;
    for (int e = 0; e < DEPTH; e++) begin
      if (entries[e].valid) begin
        empty = 1'b0;
      end
      for (int c = 0; c < CHECKS; c++) begin
        if (entries[e].valid && entries[e].bucket == check_bucket[c]) begin
          check_hit[c] = 1'b1;
        end
      end
    end
  end

  // Two lowest free entries
  always_comb begin
    first_found  = 1'b0;
    second_found = 1'b0;
    first_free   = '0;
    second_free  = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (!entries[e].valid) begin
        if (!first_found) begin
          first_found = 1'b1;
          first_free  = INDEX_W'(e);
        end else if (!second_found) begin
          second_found = 1'b1;
          second_free  = INDEX_W'(e);
        end
      end
    end
  end

  assign room_one = first_found;
  assign room_two = second_found;

  // Write-back choice, lowest ready entry. Purge entries keep to the purge share.
  always_comb begin
    write_found = 1'b0;
    write_index = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (entries[e].valid && entries[e].ready && (!entries[e].prg || prg_window_open)) begin
        write_found = 1'b1;
        write_index = INDEX_W'(e);
      end
    end
  end

  assign write_entry  = entries[write_index];
  assign write_valid  = write_found;
  assign write_prg    = write_entry.prg;
  assign write_new    = write_entry.kind == KIND_NEW;
  assign write_bucket = write_entry.bucket;

  always_comb begin
    write_enable = '0;
    write_enable.link = 1'b1;
    unique case (write_entry.kind)
      KIND_INSERT: begin
        write_enable.attr[write_entry.slot]   = 1'b1;
        write_enable.status[write_entry.slot] = 1'b1;
      end
      KIND_NEW: begin
        write_enable.attr[write_entry.slot] = 1'b1;
        write_enable.status = '1;
      end
      default: begin
      end
    endcase

    write_word = '0;
    write_word.link = write_entry.link;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      write_word.attr[s] = write_entry.attr;
      if (slot_t'(s) == write_entry.slot) begin
        write_word.status[s] = write_entry.status;
      end
    end
  end

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < DEPTH; e++) begin
        entries[e].valid <= 1'b0;
        entries[e].ready <= 1'b0;
      end
      resolve_first <= '0;
      resolve_second <= '0;
      resolve_has_second <= 1'b0;
    end else begin
      if (write_grant) begin
        entries[write_index].valid <= 1'b0;
        entries[write_index].ready <= 1'b0;
      end

      if (resolve_valid) begin
        if (resolve_fault) begin
          entries[resolve_first].valid <= 1'b0;
          if (resolve_has_second) begin
            entries[resolve_second].valid <= 1'b0;
          end
        end else begin
          entries[resolve_first].ready <= 1'b1;
          if (entries[resolve_first].kind == KIND_INSERT) begin
            entries[resolve_first].link <= '{
                has_next: resolve_link.has_next,
                next: resolve_link.next,
                level: resolve_link.level,
                order: move_last(resolve_link.order, entries[resolve_first].slot)
            };
          end else begin
            entries[resolve_first].link <= '{
                has_next: 1'b1,
                next: entries[resolve_first].link.next,
                level: resolve_link.level,
                order: resolve_link.order
            };
          end
          if (resolve_has_second) begin
            entries[resolve_second].ready <= 1'b1;
          end
        end
      end

      if (alloc_valid) begin
        entries[first_free].valid <= 1'b1;
        entries[first_free].ready <= 1'b0;
        entries[first_free].prg <= alloc_prg;
        entries[first_free].bucket <= alloc_bucket;
        resolve_first <= first_free;
        resolve_second <= second_free;
        resolve_has_second <= alloc_chain;
        if (alloc_chain) begin
          entries[first_free].kind <= KIND_LINK;
          entries[first_free].link <= '{
              has_next: 1'b1,
              next: alloc_new_bucket,
              level: '0,
              order: '0
          };
          entries[second_free].valid <= 1'b1;
          entries[second_free].ready <= 1'b0;
          entries[second_free].prg <= alloc_prg;
          entries[second_free].kind <= KIND_NEW;
          entries[second_free].bucket <= alloc_new_bucket;
          entries[second_free].slot <= '0;
          entries[second_free].link <= alloc_new_link;
          entries[second_free].attr <= alloc_attr;
          entries[second_free].status <= alloc_status;
        end else begin
          entries[first_free].kind   <= KIND_INSERT;
          entries[first_free].slot   <= alloc_slot;
          entries[first_free].attr   <= alloc_attr;
          entries[first_free].status <= alloc_status;
        end
      end
    end
  end

  logic unused_write_state;
  assign unused_write_state = write_entry.valid ^ write_entry.ready;

endmodule
