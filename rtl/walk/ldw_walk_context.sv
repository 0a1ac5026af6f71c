// One walk context: front end, token register, classification into stage A
// of the fill, stage B into the back end, and the port FIFOs of
// ldw_walk_ports. The context takes one command at a time and answers it once
// the sweep is over, every FIFO has drained and the shared ports hold none of
// its entries.
module ldw_walk_context
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
#(
    parameter int CONTEXT = 0
) (
    input logic                     clk,
    input logic                     rst_n,
          ldw_walk_if.walk          cmd,
          ldw_bucket_walk_if.client bkt,
          ldw_level_if.client       lvl,
          ldw_oid_del_if.client     del,
          ldw_rec_if.producer       rec,
          ldw_dlt_if.producer       dlt,
    input logic                     shares_idle,
    input filter_t                  filters    [FILTER_COUNT]
);

  localparam int TOKEN_DEPTH = 1;
  localparam int TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam int LEVEL_DEPTH = 2;
  localparam int TOKEN_W = $bits(walk_token_t);
  localparam int LEVEL_ENTRY_W = $bits(walk_level_t);

  // Command
  walk_cmd_t                                     command;
  logic                                          busy;
  logic                                          start;
  logic                                          finish;
  logic                                          sweep_over;
  logic                                          drained;
  logic                                          local_drained;
  logic                                          rsp_valid;
  walk_rsp_t                                     rsp;

  // Front end
  logic                                          read_valid;
  logic                                          read_ready;
  bucket_t                                       read_bucket;
  logic                                          token_valid;
  walk_token_t                                   token;
  logic              [        TOKEN_COUNT_W-1:0] token_count;
  logic                                          token_room;
  logic                                          front_level_valid;
  logic                                          front_level_ready;
  walk_level_t                                   front_level;
  logic                                          front_lvl_valid;
  logic                                          front_lvl_ready;
  level_req_t                                    front_lvl_req;
  logic                                          front_rsp_valid;
  logic                                          front_idle;
  logic                                          front_done;
  logic                                          front_fault;

  // Token FIFO and classification
  logic                                          head_valid;
  logic                                          head_ready;
  walk_token_t                                   head;
  slot_action_e      [           SLOT_COUNT-1:0] actions;
  gen_t              [           SLOT_COUNT-1:0] cover_generation;
  walk_bucket_t                                  classified;

  // Fill
  logic                                          fill_in_ready;
  logic                                          fill_out_valid;
  logic                                          fill_out_ready;
  walk_result_t                                  fill_result;
  logic                                          fill_busy;
  logic                                          stopped;
  qty_t                                          remaining;
  logic                                          exhausted;
  logic                                          aggressor_ended;
  logic                                          traded;
  logic                                          fill_fault;

  // Level queue
  logic                                          queue_valid;
  logic                                          queue_ready;
  logic                                          queue_drop;
  walk_level_t                                   queue_head;
  logic              [$clog2(LEVEL_DEPTH+1)-1:0] queue_count;
  logic                                          emit_level_ready;

  // Back end
  logic                                          emit_busy;
  logic                                          emit_rec_valid;
  logic                                          emit_rec_ready;
  walk_beat_t                                    emit_rec_beat;
  logic                                          emit_del_valid;
  logic                                          emit_del_ready;
  walk_delete_t                                  emit_del_row;
  logic                                          emit_op_valid;
  logic                                          emit_op_ready;
  walk_bucket_op_t                               emit_op;
  logic                                          emit_free_valid;
  logic                                          emit_free_ready;
  chain_t                                        emit_free_chain;
  logic                                          emit_lvl_valid;
  logic                                          emit_lvl_ready;
  walk_level_write_t                             emit_lvl_req;
  logic                                          emit_dlt_valid;
  logic                                          emit_dlt_ready;
  walk_delta_t                                   emit_dlt_delta;

  // Ports
  logic                                          ports_idle;
  logic                                          delete_fault;

  // Command and response
  assign cmd.cmd_ready = !busy && rst_n;
  assign start = cmd.cmd_valid && cmd.cmd_ready;
  assign cmd.rsp_valid = rsp_valid && rst_n;
  assign cmd.rsp = rsp;

  assign sweep_over = stopped || front_done;
  assign local_drained = front_idle && token_count == '0 && !fill_busy && !emit_busy
      && queue_count == '0 && ports_idle;
  assign drained = local_drained && shares_idle;
  assign finish = busy && !rsp_valid && !start && sweep_over && drained;

  // Entries for levels the sweep never reached are dropped once it is over
  assign queue_drop = sweep_over && front_idle && token_count == '0 && !fill_busy && !emit_busy;
  assign queue_ready = emit_level_ready || queue_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      rsp_valid <= 1'b0;
    end else begin
      if (start) begin
        busy <= 1'b1;
      end else if (rsp_valid && cmd.rsp_ready) begin
        busy <= 1'b0;
      end
      if (finish) begin
        rsp_valid <= 1'b1;
      end else if (cmd.rsp_ready) begin
        rsp_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      command <= cmd.cmd;
    end
    if (finish) begin
      rsp.tag <= command.tag;
      rsp.remaining <= remaining;
      rsp.traded <= traded;
      rsp.aggressor_ended <= aggressor_ended && !command.dry;
      rsp.fillable <= command.dry && exhausted;
      rsp.fault <= fill_fault || (!stopped && front_fault) || delete_fault;
    end
  end

  // The front end reads the live command only under start. A level request
  // built from it would put cmd_valid on a path through to the level port.
  ldw_walk_front u_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .start_cmd     (cmd.cmd),
      .cmd           (command),
      .stop          (stopped),
      .read_valid    (read_valid),
      .read_ready    (read_ready),
      .read_bucket   (read_bucket),
      .read_rsp_valid(bkt.rsp_valid),
      .read_rsp      (bkt.rsp),
      .token_room    (token_room),
      .token_valid   (token_valid),
      .token         (token),
      .level_valid   (front_level_valid),
      .level_ready   (front_level_ready),
      .level         (front_level),
      .lvl_valid     (front_lvl_valid),
      .lvl_ready     (front_lvl_ready),
      .lvl_req       (front_lvl_req),
      .lvl_rsp_valid (front_rsp_valid),
      .lvl_rsp       (lvl.rsp),
      .idle          (front_idle),
      .done          (front_done),
      .fault         (front_fault)
  );

  // A read goes only when its answer will find the token register empty: it
  // is empty now, or stage A of the fill is empty, so the head moves on in
  // this cycle. A push then always finds the FIFO ready and s_ready is left
  // open. The check uses registers only, to keep the fill's ready off the
  // bucket request path.
  assign token_room = token_count == '0 || !fill_busy;

  /* verilator lint_off PINCONNECTEMPTY */
  ldw_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(token_valid),
      .s_ready(),
      .s_data (token),
      .m_valid(head_valid),
      .m_ready(head_ready),
      .m_data (head),
      .count  (token_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ldw_fifo #(
      .WIDTH(LEVEL_ENTRY_W),
      .DEPTH(LEVEL_DEPTH)
  ) u_levels (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(front_level_valid),
      .s_ready(front_level_ready),
      .s_data (front_level),
      .m_valid(queue_valid),
      .m_ready(queue_ready),
      .m_data (queue_head),
      .count  (queue_count)
  );

  // Classification
  ldw_stp u_stp (
      .scope           (command.scope),
      .policy          (command.policy),
      .participant     (command.participant),
      .firm            (command.firm),
      .stp_key         (command.stp_key),
      .generation      (command.generation),
      .instrument      (command.instrument),
      .filters         (filters),
      .attr            (head.word.attr),
      .status          (head.word.status),
      .action          (actions),
      .cover_generation(cover_generation)
  );

  // Slots in time order. A slot named twice by a damaged order field is
  // taken once, at its first position.
  always_comb begin
    classified = '0;
    classified.bucket = head.bucket;
    classified.link = head.word.link;
    classified.first = head.first;
    classified.last = head.last;
    classified.tail = head.tail;
    classified.fault = head.fault;
    for (int p = 0; p < SLOT_COUNT; p++) begin
      slot_t slot;
      logic  repeated;
      slot = head.word.link.order[p];
      repeated = 1'b0;
      for (int q = 0; q < p; q++) begin
        repeated = repeated || head.word.link.order[q] == slot;
      end
      classified.slots[p].slot = slot;
      classified.slots[p].action = repeated ? ACT_HOLE : actions[slot];
      classified.slots[p].quantity = head.word.status[slot].quantity;
      classified.slots[p].order_id = head.word.attr[slot].order_id;
      classified.slots[p].generation = cover_generation[slot];
    end
  end

  assign head_ready = fill_in_ready;

  ldw_walk_fill u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .dry            (command.dry),
      .quantity       (cmd.cmd.quantity),
      .in_valid       (head_valid),
      .in_ready       (fill_in_ready),
      .in_bucket      (classified),
      .out_valid      (fill_out_valid),
      .out_ready      (fill_out_ready),
      .out_result     (fill_result),
      .busy           (fill_busy),
      .stopped        (stopped),
      .remaining      (remaining),
      .exhausted      (exhausted),
      .aggressor_ended(aggressor_ended),
      .traded         (traded),
      .fault          (fill_fault)
  );

  ldw_walk_emit u_emit (
      .clk        (clk),
      .rst_n      (rst_n),
      .dry        (command.dry),
      .in_valid   (fill_out_valid),
      .in_ready   (fill_out_ready),
      .in_result  (fill_result),
      .level_valid(queue_valid),
      .level_ready(emit_level_ready),
      .level      (queue_head),
      .rec_valid  (emit_rec_valid),
      .rec_ready  (emit_rec_ready),
      .rec_beat   (emit_rec_beat),
      .del_valid  (emit_del_valid),
      .del_ready  (emit_del_ready),
      .del_row    (emit_del_row),
      .op_valid   (emit_op_valid),
      .op_ready   (emit_op_ready),
      .op         (emit_op),
      .free_valid (emit_free_valid),
      .free_ready (emit_free_ready),
      .free_chain (emit_free_chain),
      .lvl_valid  (emit_lvl_valid),
      .lvl_ready  (emit_lvl_ready),
      .lvl_req    (emit_lvl_req),
      .dlt_valid  (emit_dlt_valid),
      .dlt_ready  (emit_dlt_ready),
      .dlt_delta  (emit_dlt_delta),
      .busy       (emit_busy)
  );

  // Ports
  ldw_walk_ports #(
      .CONTEXT(CONTEXT)
  ) u_ports (
      .clk            (clk),
      .rst_n          (rst_n),
      .bkt            (bkt),
      .lvl            (lvl),
      .del            (del),
      .rec            (rec),
      .dlt            (dlt),
      .command        (command),
      .start          (start),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_bucket    (read_bucket),
      .front_lvl_valid(front_lvl_valid),
      .front_lvl_ready(front_lvl_ready),
      .front_lvl_req  (front_lvl_req),
      .front_rsp_valid(front_rsp_valid),
      .emit_rec_valid (emit_rec_valid),
      .emit_rec_ready (emit_rec_ready),
      .emit_rec_beat  (emit_rec_beat),
      .emit_del_valid (emit_del_valid),
      .emit_del_ready (emit_del_ready),
      .emit_del_row   (emit_del_row),
      .emit_op_valid  (emit_op_valid),
      .emit_op_ready  (emit_op_ready),
      .emit_op        (emit_op),
      .emit_free_valid(emit_free_valid),
      .emit_free_ready(emit_free_ready),
      .emit_free_chain(emit_free_chain),
      .emit_lvl_valid (emit_lvl_valid),
      .emit_lvl_ready (emit_lvl_ready),
      .emit_lvl_req   (emit_lvl_req),
      .emit_dlt_valid (emit_dlt_valid),
      .emit_dlt_ready (emit_dlt_ready),
      .emit_dlt_delta (emit_dlt_delta),
      .idle           (ports_idle),
      .delete_fault   (delete_fault)
  );

endmodule
