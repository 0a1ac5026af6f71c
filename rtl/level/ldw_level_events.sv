// Level server ECC events. Every RAM read that the pipeline uses is checked
// in the stage its data comes back, and each RAM feeds its own source of
// ldw_level_ecc. A bitmap word read at stage 3 only counts while its summary
// bit is set, because the bitmap RAM is never cleared.
module ldw_level_events
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int SET_W       = 12
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Only some fields of the stage and track registers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_op_t                          read_stage,
    input  logic                               word_live,
    input  stage_op_t                          second_stage,
    input  track_t                             second_track,
    input  stage_op_t                          pool_stage,
    input  track_t                             pool_track,
    input  level_identity_t                    pool_identity,
    input  stage_op_t                          lookup_stage,
    input  track_t                             lookup_track,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [LEVEL_BANKS-1:0] hash_corrected,
    input  logic             [LEVEL_BANKS-1:0] hash_uncorrectable,
    input  logic                               side_corrected,
    input  logic                               side_uncorrectable,
    input  logic                               bitmap_corrected,
    input  logic                               bitmap_uncorrectable,
    input  logic             [            1:0] pool_corrected,
    input  logic             [            1:0] pool_uncorrectable,
    input  logic                               free_event_valid,
    input  ecc_event_t                         free_event,
    output logic                               hold,
           ldw_ecc_if.source                   ecc,
    output logic             [            7:0] events_dropped
);

  localparam int INSTR_ADDR_W = $clog2(INSTR_COUNT);
  localparam int SIDE_ADDR_W = INSTR_ADDR_W + 1;
  localparam int SOURCES = 7;
  localparam int SOURCE_SIDE = 2;
  localparam int SOURCE_BITMAP = 3;
  localparam int SOURCE_POOL = 4;
  localparam int SOURCE_FREE = 5;
  localparam int SOURCE_IDENTITY = 6;
  localparam int QUEUE_DEPTH = LAST_STAGE + 1;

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

  /* verilator lint_off UNUSEDSIGNAL */
  level_op_t op3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SIDE_ADDR_W-1:0] row_addr3;
  logic [SIDE_ADDR_W-1:0] row_addr5;
  logic hash_read3;
  logic word_read3;
  logic [SOURCES-1:0] event_valid;
  ecc_event_t [SOURCES-1:0] event_data;

  assign op3 = read_stage.op;
  assign row_addr3 = {op3.instrument[INSTR_ADDR_W-1:0], op3.side};
  assign row_addr5 = {second_stage.op.instrument[INSTR_ADDR_W-1:0], second_stage.op.side};
  assign hash_read3 = read_stage.valid && uses_hash_key(op3.op);
  assign word_read3 = read_stage.valid && op3.op inside {LVL_CREATE, LVL_DELETE, LVL_NEXT};

  always_comb begin
    event_valid = '0;
    event_data  = '0;

    // Hash banks, key read at stage 3 or search lookup at stage 8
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
        // A set sweep reads entries of every instrument
        event_data[b].instrument_valid = op3.op != LVL_SWEEP_SET;
      end else if (lookup_track.lookup_read) begin
        event_valid[b] = hash_corrected[b] || hash_uncorrectable[b];
        event_data[b] = make_event(
          hash_uncorrectable[b],
          RAM_LEVEL_HASH,
          RAM_ADDR_W'({
            b[0], SET_W'(b == 0 ? lookup_track.lookup_set0 : lookup_track.lookup_set1)
          }),
          lookup_stage.op.instrument
        );
      end
    end

    // Side row
    if (read_stage.valid && uses_side(op3.op)) begin
      event_valid[SOURCE_SIDE] = side_corrected || side_uncorrectable;
      event_data[SOURCE_SIDE] =
          make_event(side_uncorrectable, RAM_LEVEL_SIDE, RAM_ADDR_W'(row_addr3), op3.instrument);
    end

    // Bitmap, start word at stage 3 or second word at stage 5
    if (word_read3) begin
      event_valid[SOURCE_BITMAP] = word_live && (bitmap_corrected || bitmap_uncorrectable);
      event_data[SOURCE_BITMAP] = make_event(
        bitmap_uncorrectable,
        RAM_LEVEL_BITMAP,
        RAM_ADDR_W'({
          row_addr3, op3.price[BAND_W-1:BIT_INDEX_W]
        }),
        op3.instrument
      );
    end else if (second_stage.valid && second_track.second_read) begin
      event_valid[SOURCE_BITMAP] = bitmap_corrected || bitmap_uncorrectable;
      event_data[SOURCE_BITMAP] = make_event(
        bitmap_uncorrectable,
        RAM_LEVEL_BITMAP,
        RAM_ADDR_W'({
          row_addr5, second_track.second_word
        }),
        second_stage.op.instrument
      );
    end

    // Level records. The identity names the owner of the body, a held record
    // included, and a record that is free or lost has none. A damaged
    // identity names nobody.
    if (pool_stage.valid && pool_track.pool_read) begin
      event_valid[SOURCE_IDENTITY] = pool_corrected[CODE_IDENTITY] ||
          pool_uncorrectable[CODE_IDENTITY];
      event_data[SOURCE_IDENTITY] = make_event(
        pool_uncorrectable[CODE_IDENTITY],
        RAM_LEVEL_IDENTITY,
        RAM_ADDR_W'(pool_track.level),
        pool_identity.instrument
      );
      event_data[SOURCE_IDENTITY].instrument_valid = !pool_uncorrectable[CODE_IDENTITY];
      event_valid[SOURCE_POOL] = pool_corrected[CODE_BODY] || pool_uncorrectable[CODE_BODY];
      event_data[SOURCE_POOL] = make_event(
        pool_uncorrectable[CODE_BODY],
        RAM_LEVEL_POOL,
        RAM_ADDR_W'(pool_track.level),
        pool_identity.instrument
      );
      event_data[SOURCE_POOL].instrument_valid = !pool_uncorrectable[CODE_IDENTITY] &&
          (pool_identity.valid || pool_identity.held) && !pool_identity.lost;
    end

    event_valid[SOURCE_FREE] = free_event_valid;
    event_data[SOURCE_FREE]  = free_event;
  end

  // A queue holds at most one event when the last operation before the hold
  // issues. That operation and the older ones push at most one event a cycle
  // until it passes the last stage that reads the RAM, while the round robin
  // pops a waiting queue within seven cycles. So the hash banks need 10
  // entries (stage 8), the side row 6 (stage 3), the bitmap 7 (stage 5) and
  // both record codewords 8 (stage 6). The free list keeps refilling while
  // issue is held and drops the entries it cannot decode, so its queue keeps
  // ten entries.
  ldw_level_ecc #(
      .SOURCE_COUNT(SOURCES),
      .MAX_DEPTH   (QUEUE_DEPTH),
      .QUEUE_DEPTHS('{10, 10, 6, 7, 8, QUEUE_DEPTH, 8})
  ) u_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (event_valid),
      .source_event (event_data),
      .hold         (hold),
      .out_valid    (ecc.valid),
      .out_event    (ecc.ecc),
      .dropped_count(events_dropped)
  );

endmodule
