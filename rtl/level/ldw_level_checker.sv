// Handshake, hazard, free-list and answer queue checks of the level server
module ldw_level_checker
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter  int INSTR_COUNT  = ldw_pkg::INSTR_COUNT,
    parameter  int LEVEL_COUNT  = ldw_pkg::LEVEL_COUNT,
    parameter  int LEVEL_SETS   = ldw_pkg::LEVEL_SETS,
    /* verilator lint_on VARHIDDEN */
    parameter  int RSP_COUNT_W  = 4,
    parameter  int SHORT_LIMIT  = 56,
    parameter  int LONG_LIMIT   = 59,
    localparam int POOL_COUNT_W = $clog2(LEVEL_COUNT + 1),
    localparam int INSTR_CODES  = 1 << INSTR_W,
    localparam int SET_W        = $clog2(LEVEL_SETS)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           clear_done,
    input logic       [  PORT_COUNT-1:0]                  req_valid,
    input level_req_t [  PORT_COUNT-1:0]                  req,
    input logic       [  PORT_COUNT-1:0]                  req_ready,
    input logic       [  PORT_COUNT-1:0]                  rsp_valid,
    input level_rsp_t [  PORT_COUNT-1:0]                  rsp_data,
    input logic       [  PORT_COUNT-1:0]                  rsp_ready,
    input logic       [  PORT_COUNT-1:0]                  rsp_push,
    input logic       [  PORT_COUNT-1:0][RSP_COUNT_W-1:0] rsp_free,
    input logic       [  PORT_COUNT-1:0][RSP_COUNT_W-1:0] in_flight,
    input stage_ops_t                                     stages,
    input logic                                           hash_write4,
    input logic                                           hash_read1,
    input logic                                           hash_read6,
    input logic                                           side_write4,
    input logic                                           side_write9,
    input logic                                           side_read1,
    input logic                                           bitmap_write4,
    input logic                                           bitmap_read1,
    input logic                                           bitmap_read3,
    input logic                                           alloc_take,
    input logic                                           alloc_ready,
    input logic       [POOL_COUNT_W-1:0]                  free_count,
    input logic       [POOL_COUNT_W-1:0]                  high_water,
    input logic       [POOL_COUNT_W-1:0]                  stack_count,
    input logic                                           queue_push,
    input logic                                           queue_ready,
    input logic                                           next_done,
    input logic                                           next_found,
    input logic                                           next_level_hit,
    input instr_t                                         next_instrument,
    input logic       [ LEVEL_BANKS-1:0][      SET_W-1:0] next_sets,
    input logic       [ LEVEL_BANKS-1:0]                  hash_damage,
    input logic       [ LEVEL_BANKS-1:0][      SET_W-1:0] damage_sets,
    input logic                                           sweep_set,
    input logic       [       SET_W-1:0]                  sweep_set_index,
    input logic       [ INSTR_CODES-1:0]                  sweep_mask,
    input logic                                           ecc_hold,
    input logic                                           repair_hold,
    input logic                                           repair_write,
    input logic                                           repair_push,
    input logic                                           repair_ready,
    input logic                                           issue_valid,
    input logic       [  PORT_COUNT-1:0]                  head_valid,
    input logic       [  PORT_COUNT-1:0]                  grant,
    input logic                                           hold_valid,
    input logic       [      PORT_W-1:0]                  hold_port,
    input logic       [             7:0]                  events_dropped,
    input logic                                           sweep_active,
    input logic                                           sweep_client_active,
    input logic                                           sweep_done,
    input logic                                           purge_req_valid,
    input logic                                           sweep_rsp_taken,
    input logic       [             4:0]                  sweep_outstanding,
    input logic                                           pool_en4,
    input logic                                           mark_write6,
    input logic                                           mark_loss,
    input logic                                           stack_loss
);

  // Client handshakes
  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_port
    a_no_ready_before_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_done |-> !req_ready[p]);

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] && !req_ready[p] |=> req_valid[p] && $stable(
        req[p]
    ));

    a_response_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[p] && !rsp_ready[p] |=> rsp_valid[p] && $stable(
        rsp_data[p]
    ));

    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight[p] <= rsp_free[p]);

    a_push_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_push[p] |-> rsp_free[p] != '0);
  end

  // Pending rows: no younger operation may be inside the window in which an
  // older one still has to write what the younger reads
  logic side_overlap;
  logic set_overlap;

  always_comb begin
    side_overlap = 1'b0;
    set_overlap  = 1'b0;
    for (int older = 2; older <= LAST_STAGE; older++) begin
      for (int younger = 1; younger < older; younger++) begin
        if (stages[older].valid && stages[younger].valid) begin
          if (uses_side(
                  stages[older].op.op
              ) && uses_side(
                  stages[younger].op.op
              ) && stages[older].op.instrument == stages[younger].op.instrument && stages[
                  older].op.side == stages[younger].op.side && older - younger < side_write_stage(
                  stages[older].op.op
              )) begin
            side_overlap = 1'b1;
          end
          if (writes_set(
                  stages[older].op.op
              ) && uses_hash_key(
                  stages[younger].op.op
              ) && older - younger < 4 && (stages[older].op.set0 == stages[younger].op.set0 ||
                                           stages[older].op.set1 == stages[younger].op.set1)) begin
            set_overlap = 1'b1;
          end
        end
      end
    end
  end

  a_side_rows_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !side_overlap);

  a_hash_sets_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !set_overlap);

  // One access per RAM port and cycle
  a_one_hash_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hash_write4, hash_read1, hash_read6, repair_write}
  ));

  // Damaged sets waiting for the hash port
  a_repair_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) repair_push |-> repair_ready);

  a_no_issue_on_repair :
  assert property (@(posedge clk) disable iff (!rst_n) repair_hold |-> !issue_valid);

  a_one_side_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {side_write4, side_write9, side_read1}
  ));

  a_one_bitmap_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {bitmap_write4, bitmap_read1, bitmap_read3}
  ));

  // A mark writes its row two stages after the read, in a slot of its own,
  // and its loss never meets a lost stack entry
  a_one_pool_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(pool_en4 && mark_write6));

  a_one_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !(mark_loss && stack_loss));

  // Free list
  a_alloc_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_ready);

  a_free_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count <= POOL_COUNT_W'(LEVEL_COUNT) && stack_count <= POOL_COUNT_W'(LEVEL_COUNT) &&
      high_water <= POOL_COUNT_W'(LEVEL_COUNT));

  a_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready);

  // Every bitmap bit has a hash entry, except where an entry can have been
  // lost. A hash set that does not decode is written back empty, so it can
  // have held entries of any instrument, and the set sweep of a recovery
  // removes the entries of its masked instruments before their side rows are
  // emptied. We keep one exemption bit per instrument and hash set. The end of
  // a sweep clears its masked instruments' bits, because by then they have no
  // hash entry and their side rows are empty.
  typedef logic [LEVEL_BANKS-1:0][LEVEL_SETS-1:0] set_bits_t;

  set_bits_t entries_lost[INSTR_CODES];
  logic      next_exempt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < INSTR_CODES; i++) entries_lost[i] <= '0;
    end else begin
      for (int i = 0; i < INSTR_CODES; i++) begin
        for (int b = 0; b < LEVEL_BANKS; b++) begin
          if (hash_damage[b]) entries_lost[i][b][damage_sets[b]] <= 1'b1;
          if (sweep_set && sweep_mask[i]) entries_lost[i][b][sweep_set_index] <= 1'b1;
        end
        if (sweep_done && sweep_client_active && sweep_mask[i]) entries_lost[i] <= '0;
      end
    end
  end

  always_comb begin
    next_exempt = 1'b0;
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      if (entries_lost[next_instrument][b][next_sets[b]]) next_exempt = 1'b1;
    end
  end

  a_next_finds_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_done && next_found && !next_exempt |-> next_level_hit)
  else
    $error(
        "next of instrument %0d found a price with no hash entry, sets %0d and %0d",
        next_instrument,
        next_sets[0],
        next_sets[1]
    );

  // ECC events
  a_no_issue_on_ecc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_hold |-> !issue_valid);

  a_no_event_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) events_dropped == '0);

  // Age hold: only the held port issues, and its head was the one that aged
  a_hold_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid |-> (grant & ~(PORT_COUNT'(1) << hold_port)) == '0);

  a_hold_head_stays :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> head_valid[hold_port]);

  // Recovery cleanup. The purge sends nothing while its port is borrowed, and
  // every answer taken belongs to a cleanup operation.
  a_sweep_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> !purge_req_valid);

  a_sweep_answer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_rsp_taken |-> sweep_outstanding != '0);

  // The set sweep reads only the served instruments' mask bits
  logic [INSTR_CODES-1:0] served_mask;

  assign served_mask = INSTR_CODES'({INSTR_COUNT{1'b1}});

  a_sweep_mask_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active || sweep_client_active |-> (sweep_mask & ~served_mask) == '0);

  a_sweep_done_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done && !sweep_client_active |=> !sweep_done);

  a_sweep_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done && sweep_client_active |=> sweep_done);

  // Answer time. A request is answered SHORT_LIMIT cycles after it was
  // taken, LONG_LIMIT for a next or delete. Every cycle counts except those
  // of ECC hold or set repair hold and those in which the port refuses an
  // answer. The worst case
  // is a request behind one of its own port, where each of the two ages for
  // 8 cycles and then waits for the two other ports to issue in turn under
  // the age hold, each holding it for up to 9 cycles: 43 cycles to issue,
  // then 7 or 10 through the pipeline, with a few cycles of margin.
  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_answer
    typedef struct {
      int unsigned stamp;
      int unsigned limit;
    } request_t;

    request_t    requests    [$];
    int unsigned counted;
    logic        counts;
    logic        front_valid;
    int unsigned front_age;
    int unsigned front_limit;

    assign counts = !ecc_hold && !repair_hold && !(rsp_valid[p] && !rsp_ready[p]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counted <= 0;
        requests.delete();
      end else begin
        counted <= counted + (counts ? 1 : 0);
        if (rsp_valid[p] && rsp_ready[p] && requests.size() != 0) begin
          void'(requests.pop_front());
        end
        // A request is one cycle old in the cycle after it was taken
        if (req_valid[p] && req_ready[p]) begin
          requests.push_back('{stamp: counted + (counts ? 1 : 0) - 1,
                             limit: is_long(req[p].op) ? LONG_LIMIT : SHORT_LIMIT});
        end
      end
    end

    always_comb begin
      front_valid = requests.size() != 0;
      front_age   = 0;
      front_limit = 0;
      if (front_valid) begin
        front_age   = counted - requests[0].stamp;
        front_limit = requests[0].limit;
      end
    end

    a_answer_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        front_valid |-> front_age < front_limit || rsp_valid[p] && front_age == front_limit)
    else $error("port %0d answer after %0d cycles, limit %0d", p, front_age, front_limit);
  end

endmodule

bind ldw_level ldw_level_checker #(
    .INSTR_COUNT(INSTR_COUNT),
    .LEVEL_COUNT(LEVEL_COUNT),
    .LEVEL_SETS (LEVEL_SETS),
    .RSP_COUNT_W(RSP_COUNT_W)
) u_level_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear_done(clear_done),
    .req_valid(req_valid),
    .req(req),
    .req_ready(req_ready),
    .rsp_valid(rsp_valid),
    .rsp_data(rsp_data),
    .rsp_ready(rsp_ready),
    .rsp_push(rsp_push),
    .rsp_free(rsp_free),
    .in_flight(u_issue.in_flight),
    .stages(stages),
    .hash_write4(hash_write4 != '0),
    .hash_read1(stages[1].valid && ldw_level_pkg::uses_hash_key(stages[1].op.op)),
    .hash_read6(track6.lookup_read),
    .side_write4(side_write4),
    .side_write9(side_write9),
    .side_read1(stages[1].valid && ldw_level_pkg::uses_side(stages[1].op.op)),
    .bitmap_write4(bitmap_write4),
    .bitmap_read1(stages[1].valid && stages[1].op.op inside {LVL_CREATE, LVL_DELETE, LVL_NEXT}),
    .bitmap_read3(second_read3),
    .alloc_take(alloc_take),
    .alloc_ready(alloc_ready),
    .free_count(free_count),
    .high_water(high_water),
    .stack_count(u_pool.stack_count),
    .queue_push(u_pool.queue_push),
    .queue_ready(u_pool.queue_ready),
    .next_done(stages[9].valid && stages[9].op.op == LVL_NEXT && !track[9].fault),
    .next_found(track[9].found),
    .next_level_hit(track[9].lookup_hit),
    .next_instrument(stages[9].op.instrument),
    .next_sets({track[9].lookup_set1[SET_W-1:0], track[9].lookup_set0[SET_W-1:0]}),
    .hash_damage((stages[3].valid && ldw_level_pkg::uses_hash_key(
        stages[3].op.op
    ) || track[8].lookup_read) ? hash_uncorrectable : '0),
    .damage_sets(track[8].lookup_read ?
        {track[8].lookup_set1[SET_W-1:0], track[8].lookup_set0[SET_W-1:0]} :
        {stages[3].op.set1[SET_W-1:0], stages[3].op.set0[SET_W-1:0]}),
    .sweep_set(stages[4].valid && stages[4].op.op == ldw_level_pkg::LVL_SWEEP_SET),
    .sweep_set_index(stages[4].op.set0[SET_W-1:0]),
    .sweep_mask(sweep.mask),
    .ecc_hold(ecc_hold),
    .repair_hold(repair_hold),
    .repair_write(u_ports.repair_write),
    .repair_push(repair_valid),
    .repair_ready(u_ports.repair_ready),
    .issue_valid(u_issue.issue.valid),
    .head_valid(u_issue.head_valid),
    .grant(u_issue.grant),
    .hold_valid(u_issue.hold_valid),
    .hold_port(u_issue.hold_port),
    .events_dropped(events_dropped),
    .sweep_active(sweep_active),
    .sweep_client_active(sweep.active),
    .sweep_done(sweep.done),
    .purge_req_valid(prg.req_valid),
    .sweep_rsp_taken(sweep_active && rsp_valid[ldw_level_pkg::PORT_PRG]),
    .sweep_outstanding(sweep_outstanding),
    .pool_en4(u_decide.pool_en4),
    .mark_write6(mark_write6),
    .mark_loss(mark_write6 && !row_free6),
    .stack_loss(stack_loss)
);

// Answer queues of ldw_level_respond. The walk and purge ports store compact
// entries, so every port is checked on the slot word it stores and reads.
bind ldw_level_respond ldw_fifo_checker #(
    .WIDTH($bits(ldw_level_pkg::rsp_entry_t)),
    .DEPTH(UPD_DEPTH),
    .IMPL ("SLOT")
) u_upd_queue_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(rsp_push[ldw_level_pkg::PORT_UPD]),
    .s_ready(g_port[ldw_level_pkg::PORT_UPD].not_full && rst_n),
    .s_data (g_port[ldw_level_pkg::PORT_UPD].slot_data),
    .m_valid(rsp_valid[ldw_level_pkg::PORT_UPD]),
    .m_ready(rsp_ready[ldw_level_pkg::PORT_UPD]),
    .m_data (g_port[ldw_level_pkg::PORT_UPD].head_slot),
    .count  (g_port[ldw_level_pkg::PORT_UPD].count)
);

bind ldw_level_respond ldw_fifo_checker #(
    .WIDTH($bits(ldw_level_pkg::rsp_compact_t)),
    .DEPTH(WALK_DEPTH),
    .IMPL ("SLOT")
) u_walk_queue_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(rsp_push[ldw_level_pkg::PORT_WALK]),
    .s_ready(g_port[ldw_level_pkg::PORT_WALK].not_full && rst_n),
    .s_data (g_port[ldw_level_pkg::PORT_WALK].slot_data),
    .m_valid(rsp_valid[ldw_level_pkg::PORT_WALK]),
    .m_ready(rsp_ready[ldw_level_pkg::PORT_WALK]),
    .m_data (g_port[ldw_level_pkg::PORT_WALK].head_slot),
    .count  (g_port[ldw_level_pkg::PORT_WALK].count)
);

bind ldw_level_respond ldw_fifo_checker #(
    .WIDTH($bits(ldw_level_pkg::rsp_compact_t)),
    .DEPTH(PRG_DEPTH),
    .IMPL ("SLOT")
) u_prg_queue_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(rsp_push[ldw_level_pkg::PORT_PRG]),
    .s_ready(g_port[ldw_level_pkg::PORT_PRG].not_full && rst_n),
    .s_data (g_port[ldw_level_pkg::PORT_PRG].slot_data),
    .m_valid(rsp_valid[ldw_level_pkg::PORT_PRG]),
    .m_ready(rsp_ready[ldw_level_pkg::PORT_PRG]),
    .m_data (g_port[ldw_level_pkg::PORT_PRG].head_slot),
    .count  (g_port[ldw_level_pkg::PORT_PRG].count)
);
