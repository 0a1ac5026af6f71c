// Answer and event queues of the level server as built on ldw_fifo, kept as the
// reference that tb_level_queues compares the one-hot slot queues against

// Merges the ECC events of the level RAMs onto one event port. Each RAM has
// its own event queue, and the queues are drained round robin through an
// output register at one event per cycle. The port has no ready, so we keep
// the queues from filling by holding the issue stage instead: hold rises
// while any queue holds two or more events. Each queue is sized for one event
// plus every event that operations already issued can still push into it.
module ref_level_ecc
  import ldw_pkg::*;
#(
    parameter  int SOURCE_COUNT               = 7,
    parameter  int MAX_DEPTH                  = 16,
    parameter  int QUEUE_DEPTHS[SOURCE_COUNT] = '{default: MAX_DEPTH},
    localparam int COUNT_W                    = $clog2(MAX_DEPTH + 1),
    localparam int SOURCE_W                   = (SOURCE_COUNT > 1) ? $clog2(SOURCE_COUNT) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic       [SOURCE_COUNT-1:0] source_valid,
    input  ecc_event_t [SOURCE_COUNT-1:0] source_event,
    output logic                          hold,
    output logic                          out_valid,
    output ecc_event_t                    out_event,
    output logic       [             7:0] dropped_count
);

  // Queues
  logic       [SOURCE_COUNT-1:0]              queue_ready;
  logic       [SOURCE_COUNT-1:0]              queue_valid;
  ecc_event_t [SOURCE_COUNT-1:0]              queue_event;
  logic       [SOURCE_COUNT-1:0]              queue_pop;
  logic       [SOURCE_COUNT-1:0][COUNT_W-1:0] queue_count;
  logic       [SOURCE_COUNT-1:0]              dropped;

  for (genvar s = 0; s < SOURCE_COUNT; s++) begin : g_source
    localparam int DEPTH = QUEUE_DEPTHS[s];

    logic [$clog2(DEPTH + 1)-1:0] count;

    ldw_fifo #(
        .WIDTH($bits(ecc_event_t)),
        .DEPTH(DEPTH),
        .IMPL ("FLOP")
    ) u_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(source_valid[s]),
        .s_ready(queue_ready[s]),
        .s_data (source_event[s]),
        .m_valid(queue_valid[s]),
        .m_ready(queue_pop[s]),
        .m_data (queue_event[s]),
        .count  (count)
    );

    assign queue_count[s] = COUNT_W'(count);
  end

  assign dropped = source_valid & ~queue_ready;

  // Issue hold
  always_comb begin
    hold = 1'b0;
    for (int s = 0; s < SOURCE_COUNT; s++) begin
      if (queue_count[s] > COUNT_W'(1)) begin
        hold = 1'b1;
      end
    end
  end

  // Round robin
  logic [SOURCE_W-1:0] last_source;
  logic [SOURCE_W-1:0] pick;

  always_comb begin
    queue_pop = '0;
    pick = '0;
    for (int offset = SOURCE_COUNT; offset >= 1; offset--) begin
      int s;
      s = (int'(last_source) + offset) % SOURCE_COUNT;
      if (queue_valid[s]) begin
        queue_pop = SOURCE_COUNT'(1) << s;
        pick = SOURCE_W'(s);
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      last_source <= '0;
      dropped_count <= '0;
    end else begin
      out_valid <= queue_pop != '0;
      if (queue_pop != '0) begin
        last_source <= pick;
      end
      if (dropped != '0 && dropped_count != '1) begin
        dropped_count <= dropped_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_event <= queue_event[pick];
  end

endmodule

// Level server answers. Short operations answer from stage 6 and searches
// from stage 9, and each port queues its answers in a FIFO of packed entries.
// The issue stage keeps every FIFO from filling by counting operations in
// flight against the free entries we report. An entry leaving in the same
// cycle counts as free, so the update port keeps one short operation a cycle
// going with seven entries. Only the update port carries the anchor, and only
// it answers a record together with its level.
module ref_level_respond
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

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_port
    localparam int DEPTH = (p == PORT_UPD) ? UPD_DEPTH : (p == PORT_WALK) ? WALK_DEPTH : PRG_DEPTH;
    localparam int PORT_COUNT_W = $clog2(DEPTH + 1);

    logic long_push;
    logic short_push;
    rsp_entry_t entry;
    rsp_entry_t head_entry;
    logic [PORT_COUNT_W-1:0] count;
    // Credits keep the FIFO from filling, so ready is always high here
    /* verilator lint_off UNUSEDSIGNAL */
    logic ready;
    /* verilator lint_on UNUSEDSIGNAL */

    assign long_push   = long_done && long_op.port == PORT_W'(p);
    assign short_push  = short_done && short_op.port == PORT_W'(p);
    assign entry       = long_push ? long_entry : short_entry;
    assign rsp_push[p] = long_push || short_push;

    if (p == PORT_UPD) begin : g_full
      ldw_fifo #(
          .WIDTH($bits(rsp_entry_t)),
          .DEPTH(DEPTH),
          .IMPL ("FLOP")
      ) u_rsp (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(rsp_push[p]),
          .s_ready(ready),
          .s_data (entry),
          .m_valid(rsp_valid[p]),
          .m_ready(rsp_ready[p]),
          .m_data (head_entry),
          .count  (count)
      );
    end else begin : g_compact
      rsp_compact_t head_compact;

      ldw_fifo #(
          .WIDTH($bits(rsp_compact_t)),
          .DEPTH(DEPTH),
          .IMPL ("FLOP")
      ) u_rsp (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(rsp_push[p]),
          .s_ready(ready),
          .s_data (compact_response(entry)),
          .m_valid(rsp_valid[p]),
          .m_ready(rsp_ready[p]),
          .m_data (head_compact),
          .count  (count)
      );

      assign head_entry = expand_response(head_compact);
    end

    assign rsp_data[p] = unpack_response(head_entry);
    assign rsp_room[p] = COUNT_W'(DEPTH) - COUNT_W'(count);
    assign rsp_free[p] = rsp_room[p] + COUNT_W'(rsp_valid[p] && rsp_ready[p]);
  end

endmodule
