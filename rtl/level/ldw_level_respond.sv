// Level server answers. Short operations answer from stage 6 and searches
// from stage 9, and each port queues its answers in a FIFO of packed entries.
// The issue stage keeps every FIFO from filling by counting operations in
// flight against the free entries we report. An entry leaving in the same
// cycle counts as free, so the update port keeps one short operation a cycle
// going with seven entries. Only the update port carries the anchor, and only
// it answers a record together with its level.
module ldw_level_respond
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    parameter int UPD_DEPTH = 8,
    parameter int WALK_DEPTH = 4,
    parameter int PRG_DEPTH = 4,
    localparam int MAX_DEPTH  = (UPD_DEPTH > WALK_DEPTH) ?
        ((UPD_DEPTH > PRG_DEPTH) ? UPD_DEPTH : PRG_DEPTH) :
        ((WALK_DEPTH > PRG_DEPTH) ? WALK_DEPTH : PRG_DEPTH),
    localparam int COUNT_W = $clog2(MAX_DEPTH + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Only some fields of the stage and track registers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_op_t                                short_stage,
    input  track_t                                   short_track,
    input  level_rec_t                               pool_record,
    input  logic                                     pool_held,
    input  stage_op_t                                long_stage,
    input  track_t                                   long_track,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [PORT_COUNT-1:0]              rsp_valid,
    output level_rsp_t [PORT_COUNT-1:0]              rsp_data,
    input  logic       [PORT_COUNT-1:0]              rsp_ready,
    output logic       [PORT_COUNT-1:0]              rsp_push,
    output logic       [PORT_COUNT-1:0][COUNT_W-1:0] rsp_room,
    output logic       [PORT_COUNT-1:0][COUNT_W-1:0] rsp_free
);

  /* verilator lint_off UNUSEDSIGNAL */
  level_op_t short_op;
  level_op_t long_op;
  /* verilator lint_on UNUSEDSIGNAL */
  level_rsp_t short_rsp;
  level_rsp_t long_rsp;
  logic short_done;
  logic long_done;
  level_rec_t record;
  logic lookup_match;

  assign short_op = short_stage.op;
  assign long_op = long_stage.op;
  assign short_done = short_stage.valid && !is_long(short_op.op);
  assign long_done = long_stage.valid && is_long(long_op.op);
  assign record = short_track.pool_read ? pool_record : '0;
  assign lookup_match = record.valid && record.price == short_op.price;

  // Stage 6 answers
  always_comb begin
    short_rsp = '0;
    short_rsp.tag = short_op.tag;
    short_rsp.status = short_track.status;
    short_rsp.level = short_track.level;
    short_rsp.anchor = short_track.row.anchor;
    short_rsp.held = short_track.pool_read && pool_held;
    case (short_op.op)
      LVL_LOOKUP: begin
        if (short_track.status == LVL_OK && !lookup_match) begin
          short_rsp.status = LVL_NOT_FOUND;
        end
        if (short_rsp.status == LVL_OK) begin
          short_rsp.record = record;
        end else begin
          short_rsp.level = '0;
        end
      end
      LVL_READ: short_rsp.record = record;
      LVL_BEST: short_rsp.price = short_track.row.best_price;
      LVL_RANGE: begin
        if (short_op.side == SIDE_SELL) begin
          short_rsp.low  = short_track.row.best_price;
          short_rsp.high = short_track.row.worst_price;
        end else begin
          short_rsp.low  = short_track.row.worst_price;
          short_rsp.high = short_track.row.best_price;
        end
      end
      default:  ;
    endcase
    if (short_track.fault) begin
      short_rsp.status = LVL_FAULT;
    end
  end

  // Stage 9 answers
  always_comb begin
    long_rsp = '0;
    long_rsp.tag = long_op.tag;
    long_rsp.status = long_track.status;
    long_rsp.level = long_op.level;
    long_rsp.anchor = long_track.row.anchor;
    if (long_op.op == LVL_NEXT && long_track.status == LVL_OK) begin
      if (!long_track.found) begin
        long_rsp.status = LVL_NOT_FOUND;
        long_rsp.level  = '0;
      end else begin
        long_rsp.status = long_track.lookup_hit ? LVL_OK : LVL_FAULT;
        long_rsp.price  = long_track.found_price;
        long_rsp.level  = long_track.lookup_level;
      end
    end
    // A delete that passed stage 3 has freed its level, so a fault of its
    // search is left to the event and the answer stays LVL_OK
    if (long_track.fault && long_op.op != LVL_DELETE) begin
      long_rsp.status = LVL_FAULT;
    end
  end

  // Per-port queues. The issue stage keeps a short answer from meeting a
  // long one of the same port in one cycle.
  rsp_entry_t short_entry;
  rsp_entry_t long_entry;

  assign short_entry = pack_response(short_rsp, short_op.op);
  assign long_entry  = pack_response(long_rsp, long_op.op);

  // Each port keeps its answers in slots written once and read by a one-hot
  // pointer, so the answer on the port is an AND-OR of the slots. The update
  // port keeps whole entries, the others compact ones.
  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_port
    localparam int DEPTH = (p == PORT_UPD) ? UPD_DEPTH : (p == PORT_WALK) ? WALK_DEPTH : PRG_DEPTH;
    localparam int PORT_COUNT_W = $clog2(DEPTH + 1);
    localparam int ENTRY_W = (p == PORT_UPD) ? $bits(rsp_entry_t) : $bits(rsp_compact_t);

    logic long_push;
    logic short_push;
    rsp_entry_t entry;
    logic [ENTRY_W-1:0] slot_data;
    logic [ENTRY_W-1:0] slots[DEPTH];
    logic [ENTRY_W-1:0] head_slot;
    rsp_entry_t head_entry;
    logic [DEPTH-1:0] write_slot;
    logic [DEPTH-1:0] read_slot;
    logic [PORT_COUNT_W-1:0] count;
    logic [PORT_COUNT_W-1:0] next_count;
    logic not_full;
    logic not_empty;
    logic push;
    logic pop;

    assign long_push    = long_done && long_op.port == PORT_W'(p);
    assign short_push   = short_done && short_op.port == PORT_W'(p);
    assign entry        = long_push ? long_entry : short_entry;
    assign rsp_push[p]  = long_push || short_push;

    // Credits keep the queue from filling, so the full check never refuses
    // an answer
    assign push         = rsp_push[p] && not_full && rst_n;
    assign rsp_valid[p] = not_empty && rst_n;
    assign pop          = rsp_valid[p] && rsp_ready[p];

    always_comb begin
      next_count = count;
      if (push && !pop) begin
        next_count = count + 1'b1;
      end else if (pop && !push) begin
        next_count = count - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_slot <= DEPTH'(1);
        read_slot <= DEPTH'(1);
        count <= '0;
        not_full <= 1'b1;
        not_empty <= 1'b0;
      end else begin
        if (push) begin
          write_slot <= {write_slot[DEPTH-2:0], write_slot[DEPTH-1]};
        end
        if (pop) begin
          read_slot <= {read_slot[DEPTH-2:0], read_slot[DEPTH-1]};
        end
        count <= next_count;
        not_full <= next_count != PORT_COUNT_W'(DEPTH);
        not_empty <= next_count != '0;
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && write_slot[i]) begin
          slots[i] <= slot_data;
        end
      end
    end

    always_comb begin
      head_slot = '0;
      for (int i = 0; i < DEPTH; i++) begin
        head_slot |= read_slot[i] ? slots[i] : '0;
      end
    end

    if (p == PORT_UPD) begin : g_full
      assign slot_data  = entry;
      assign head_entry = head_slot;
    end else begin : g_compact
      assign slot_data  = compact_response(entry);
      assign head_entry = expand_response(head_slot);
    end

    assign rsp_data[p] = unpack_response(head_entry);
    assign rsp_room[p] = COUNT_W'(DEPTH) - COUNT_W'(count);
    assign rsp_free[p] = rsp_room[p] + COUNT_W'(rsp_valid[p] && rsp_ready[p]);
  end

endmodule
