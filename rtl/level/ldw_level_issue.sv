// Issue stage of the level server. Each client port has a two-entry input
// FIFO. Every cycle we check the three heads against the operations in flight
// and issue at most one, round robin among those that can go. An operation
// waits while an older one will still write state it reads (same instrument
// and side, or same hash set), while a RAM port it needs is taken in one of
// its slots, while its port has no response credit, or while a create would
// find the pool empty but a freed record is on its way. Nothing issues while
// the ECC event queues are close to full or a damaged hash set waits to be
// written back.
module ldw_level_issue
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter int LEVEL_COUNT = ldw_pkg::LEVEL_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int SET_W = 12,
    parameter int RSP_COUNT_W = 4,
    parameter int AGE_LIMIT = 8,
    localparam int POOL_COUNT_W = $clog2(LEVEL_COUNT + 1)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           clear_done,
    input  logic       [  PORT_COUNT-1:0]                  req_valid,
    input  level_req_t [  PORT_COUNT-1:0]                  req,
    output logic       [  PORT_COUNT-1:0]                  req_ready,
    input  flights_t                                       flights,
    input  logic       [  PORT_COUNT-1:0][RSP_COUNT_W-1:0] rsp_room,
    input  logic       [  PORT_COUNT-1:0]                  rsp_taken,
    input  logic       [  PORT_COUNT-1:0]                  rsp_push,
    input  logic                                           alloc_ready,
    input  level_t                                         alloc_level,
    input  logic                                           refill_pending,
    input  logic       [POOL_COUNT_W-1:0]                  high_water,
    input  logic                                           ecc_hold,
    input  logic                                           repair_hold,
    output logic                                           alloc_take,
    output stage_op_t                                      issue,
    output level_rec_t                                     issue_record,
    output logic                                           issue_hold
);

  localparam int RESERVE_W = LAST_STAGE;

  typedef logic [RESERVE_W:1] reserve_t;

  // RAM slots, bit k is stage k
  function automatic reserve_t hash_slots(level_op_e op);
    reserve_t slots;
    slots = '0;
    case (op)
      LVL_LOOKUP: slots[1] = 1'b1;
      LVL_CREATE, LVL_SWEEP_SET: begin
        slots[1] = 1'b1;
        slots[4] = 1'b1;
      end
      LVL_DELETE: begin
        slots[1] = 1'b1;
        slots[4] = 1'b1;
        slots[6] = 1'b1;
      end
      LVL_NEXT: slots[6] = 1'b1;
      default: ;
    endcase
    return slots;
  endfunction

  function automatic reserve_t side_slots(level_op_e op);
    reserve_t slots;
    slots = '0;
    slots[1] = uses_side(op);
    case (op)
      LVL_CREATE, LVL_SET_ANCHOR, LVL_SWEEP_SIDE: slots[4] = 1'b1;
      LVL_DELETE: slots[9] = 1'b1;
      default: ;
    endcase
    return slots;
  endfunction

  function automatic reserve_t bitmap_slots(level_op_e op);
    reserve_t slots;
    slots = '0;
    case (op)
      LVL_CREATE: begin
        slots[1] = 1'b1;
        slots[4] = 1'b1;
      end
      LVL_DELETE: begin
        slots[1] = 1'b1;
        slots[3] = 1'b1;
        slots[4] = 1'b1;
      end
      LVL_NEXT: begin
        slots[1] = 1'b1;
        slots[3] = 1'b1;
      end
      default: ;
    endcase
    return slots;
  endfunction

  // The record row is read or written at stage 4, and a mark writes at 6
  function automatic reserve_t pool_slots(level_op_e op);
    reserve_t slots;
    slots = '0;
    slots[4] = uses_pool(op);
    slots[6] = op == LVL_HOLD;
    return slots;
  endfunction

  // Input FIFOs
  logic [PORT_COUNT-1:0] head_valid;
  level_in_t [PORT_COUNT-1:0] head_req;
  logic [PORT_COUNT-1:0] head_pop;
  level_op_t [PORT_COUNT-1:0] head_op;
  logic [PORT_COUNT-1:0] fifo_ready;

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_port
    logic [1:0] unused_count;
    set_index_t key_set0;
    set_index_t key_set1;
    set_index_t set0;
    set_index_t set1;
    instr_t instrument;
    side_e side;
    price_t price;

    ldw_fifo #(
        .WIDTH($bits(level_in_t)),
        .DEPTH(2),
        .IMPL ("FLOP")
    ) u_input (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(req_valid[p] && clear_done),
        .s_ready(fifo_ready[p]),
        .s_data (queue_request(req[p])),
        .m_valid(head_valid[p]),
        .m_ready(head_pop[p]),
        .m_data (head_req[p]),
        .count  (unused_count)
    );

    assign req_ready[p] = fifo_ready[p] && clear_done;

    // A delete names its level by the record it passes
    assign instrument = (head_req[p].op == LVL_DELETE) ? head_req[p].record.instrument :
        head_req[p].instrument;
    assign side = (head_req[p].op == LVL_DELETE) ? head_req[p].record.side : head_req[p].side;
    assign price = (head_req[p].op == LVL_DELETE) ? head_req[p].record.price : head_req[p].value;

    ldw_level_hash #(
        .SET_W(SET_W)
    ) u_hash (
        .instrument(instrument),
        .side      (side),
        .band_bit  (price[BAND_W-1:0]),
        .set0      (key_set0),
        .set1      (key_set1)
    );

    // A set sweep names its set index in both banks
    assign set0 = (head_req[p].op == LVL_SWEEP_SET) ? set_index_t'(head_req[p].value) : key_set0;
    assign set1 = (head_req[p].op == LVL_SWEEP_SET) ? set_index_t'(head_req[p].value) : key_set1;

    assign head_op[p] = '{
            op: head_req[p].op,
            port: PORT_W'(p),
            tag: head_req[p].tag,
            instrument: instrument,
            side: side,
            price: price,
            level: names_level(head_req[p].op) ? level_t'(head_req[p].value) : '0,
            set0: set0,
            set1: set1
        };
  end

  // RAM slot reservations, bit k set when the port is taken k cycles ahead
  reserve_t hash_reserved;
  reserve_t side_reserved;
  reserve_t bitmap_reserved;
  reserve_t pool_reserved;

  // Response credits. An answer taken this cycle frees its entry, but the
  // client's ready comes late, so we compare both ways from state and let the
  // taken bit pick one.
  logic [PORT_COUNT-1:0][RSP_COUNT_W-1:0] in_flight;
  logic [PORT_COUNT-1:0] credit;

  always_comb begin
    for (int p = 0; p < PORT_COUNT; p++) begin
      credit[p] = rsp_taken[p] ? in_flight[p] <= rsp_room[p] : in_flight[p] < rsp_room[p];
    end
  end

  // Pool state seen by a create
  logic returns_pending;

  always_comb begin
    returns_pending = refill_pending;
    for (int k = 1; k <= 4; k++) begin
      if (flights[k].valid && (flights[k].op inside {LVL_DELETE, LVL_RELEASE} ||
          flights[k].alloc_valid)) begin
        returns_pending = 1'b1;
      end
    end
  end

  // Checks per head
  logic [PORT_COUNT-1:0] eligible;

  always_comb begin
    for (int p = 0; p < PORT_COUNT; p++) begin
      logic blocked;
      blocked = !head_valid[p] || ecc_hold || repair_hold;

      // Older operations
      for (int k = 1; k < LAST_STAGE; k++) begin
        logic same_side;
        same_side = uses_side(flights[k].op) && uses_side(head_op[p].op) &&
            flights[k].instrument == head_op[p].instrument && flights[k].side == head_op[p].side;
        if (flights[k].valid) begin
          if (same_side && k < side_write_stage(flights[k].op)) begin
            blocked = 1'b1;
          end
          // A next reads a hash set at stage 6 that a younger delete would
          // otherwise write first
          if (same_side && writes_side(head_op[p].op) && flights[k].op == LVL_NEXT && k <= 2) begin
            blocked = 1'b1;
          end
          if (uses_hash_key(
                  head_op[p].op
              ) && writes_set(
                  flights[k].op
              ) && k <= 3 &&
                  (flights[k].set0 == head_op[p].set0 || flights[k].set1 == head_op[p].set1)) begin
            blocked = 1'b1;
          end
          // Keep responses of one port in issue order
          if (!is_long(
                  head_op[p].op
              ) && is_long(
                  flights[k].op
              ) && flights[k].port == PORT_W'(p) && k <= LONG_DONE_STAGE - SHORT_DONE_STAGE) begin
            blocked = 1'b1;
          end
        end
      end

      // RAM slots
      if ((hash_slots(
              head_op[p].op
          ) & hash_reserved) != '0 || (side_slots(
              head_op[p].op
          ) & side_reserved) != '0 || (bitmap_slots(
              head_op[p].op
          ) & bitmap_reserved) != '0 || (pool_slots(
              head_op[p].op
          ) & pool_reserved) != '0) begin
        blocked = 1'b1;
      end

      // Pool
      if (head_op[p].op == LVL_CREATE && !alloc_ready && returns_pending) begin
        blocked = 1'b1;
      end

      eligible[p] = !blocked && credit[p];
    end
  end

  // Head age. A head with no answer credit waits on its own client, so it
  // may age but takes the hold only once it has a credit. While it waits no
  // credit is lost, so a hold is never taken by a head that cannot go.
  localparam int AGE_W = $clog2(AGE_LIMIT + 1);

  logic [PORT_COUNT-1:0][AGE_W-1:0] head_age;
  logic [PORT_COUNT-1:0] aged;
  logic [PORT_W-1:0] last_grant;
  logic hold_valid;
  logic [PORT_W-1:0] hold_port;
  logic hold_next_valid;
  logic [PORT_W-1:0] hold_next_port;
  logic [PORT_COUNT-1:0] allowed;

  always_comb begin
    for (int p = 0; p < PORT_COUNT; p++) begin
      aged[p] = head_valid[p] && head_age[p] == AGE_W'(AGE_LIMIT) && credit[p];
    end
  end

  // Age hold, taken in round-robin order
  logic aged_any;
  logic [PORT_W-1:0] aged_port;

  always_comb begin
    aged_any  = 1'b0;
    aged_port = '0;
    for (int offset = PORT_COUNT; offset >= 1; offset--) begin
      logic [PORT_W-1:0] p;
      p = PORT_W'((int'(last_grant) + offset) % PORT_COUNT);
      if (aged[p]) begin
        aged_any  = 1'b1;
        aged_port = p;
      end
    end
  end

  assign hold_next_valid = hold_valid || aged_any;
  assign hold_next_port  = hold_valid ? hold_port : aged_port;

  always_comb begin
    allowed = '1;
    if (hold_next_valid) begin
      allowed = PORT_COUNT'(1) << hold_next_port;
    end
  end

  // Round robin
  logic [PORT_COUNT-1:0] grant;
  logic [PORT_W-1:0] grant_port;

  always_comb begin
    grant = '0;
    grant_port = '0;
    for (int offset = PORT_COUNT; offset >= 1; offset--) begin
      int p;
      p = (int'(last_grant) + offset) % PORT_COUNT;
      if (eligible[p] && allowed[p]) begin
        grant = PORT_COUNT'(1) << p;
        grant_port = PORT_W'(p);
      end
    end
  end

  assign head_pop = grant;

  // Issued operation. The grant comes late, so the flags it selects are
  // worked out for every head first.
  level_op_t                  chosen;
  logic                       chosen_create;
  logic                       chosen_never_used;
  logic      [PORT_COUNT-1:0] head_create;
  logic      [PORT_COUNT-1:0] head_never_used;

  // A row above the high-water mark was never written
  always_comb begin
    for (int p = 0; p < PORT_COUNT; p++) begin
      head_create[p] = head_op[p].op == LVL_CREATE;
      head_never_used[p] = head_op[p].op inside {LVL_READ, LVL_HOLD} &&
          (LEVEL_W + 1)'(head_op[p].level) >= (LEVEL_W + 1)'(high_water);
    end
  end

  // The heads are picked by the one-hot grant, port 0 when none is granted
  logic [PORT_COUNT-1:0] pick;

  assign pick = (grant == '0) ? PORT_COUNT'(1) : grant;

  always_comb begin
    chosen = '0;
    issue_record = '0;
    chosen_never_used = 1'b0;
    for (int p = 0; p < PORT_COUNT; p++) begin
      chosen |= pick[p] ? head_op[p] : '0;
      issue_record |= pick[p] ? head_req[p].record : '0;
      chosen_never_used |= pick[p] && head_never_used[p];
    end
  end

  // Only the purge holds a level, so the bit from any other port is dropped
  assign issue_hold = grant[PORT_PRG] && head_req[PORT_PRG].hold;
  assign chosen_create = (grant & head_create) != '0;
  assign alloc_take = chosen_create && alloc_ready;

  assign issue = '{
          valid: grant != '0,
          op: chosen,
          alloc_valid: alloc_take,
          alloc_level: alloc_level,
          pool_empty: chosen_create && !alloc_ready,
          never_used: chosen_never_used
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_reserved <= '0;
      side_reserved <= '0;
      bitmap_reserved <= '0;
      pool_reserved <= '0;
      last_grant <= '0;
      hold_valid <= 1'b0;
      hold_port <= '0;
      head_age <= '0;
    end else begin
      hold_valid <= hold_next_valid && !grant[hold_next_port];
      hold_port  <= hold_next_port;
      for (int p = 0; p < PORT_COUNT; p++) begin
        if (!head_valid[p] || grant[p]) begin
          head_age[p] <= '0;
        end else if (head_age[p] != AGE_W'(AGE_LIMIT)) begin
          head_age[p] <= head_age[p] + 1'b1;
        end
      end
      hash_reserved   <= (hash_reserved | (issue.valid ? hash_slots(chosen.op) : '0)) >> 1;
      side_reserved   <= (side_reserved | (issue.valid ? side_slots(chosen.op) : '0)) >> 1;
      bitmap_reserved <= (bitmap_reserved | (issue.valid ? bitmap_slots(chosen.op) : '0)) >> 1;
      pool_reserved   <= (pool_reserved | (issue.valid ? pool_slots(chosen.op) : '0)) >> 1;
      if (issue.valid) begin
        last_grant <= grant_port;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int p = 0; p < PORT_COUNT; p++) begin
        if (grant[p] && !rsp_push[p]) begin
          in_flight[p] <= in_flight[p] + 1'b1;
        end else if (!grant[p] && rsp_push[p]) begin
          in_flight[p] <= in_flight[p] - 1'b1;
        end
      end
    end
  end

endmodule
