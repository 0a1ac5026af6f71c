// Walk context on the level server: response time of a sweep of one level
module ldw_walk_level_formal
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
#(
    parameter int RESPONSE_LIMIT = 50,
    parameter int CHAIN_LIMIT = 2
) (
    input logic                                clk,
    input logic                                cmd_valid,
    input walk_cmd_t                           cmd,
    input bucket_walk_rsp_t                    bkt_data,
    input logic                                bkt_ready,
    input logic                                del_ready,
    input logic                                rec_ready,
    input logic                                dlt_ready,
    input logic                                upd_valid,
    input level_req_t                          upd_req,
    input filter_t          [FILTER_COUNT-1:0] filter_values
);

  localparam int COUNT_W = 8;
  localparam int READS_W = 2;
  localparam logic [2:0] FRONT_NEXT_WAIT = 3'd2;

  ldw_walk_if cmd_if ();
  ldw_bucket_walk_if bkt_if ();
  ldw_level_if lvl_if ();
  ldw_level_if upd_if ();
  ldw_level_if prg_if ();
  ldw_oid_del_if del_if ();
  ldw_rec_if rec_if ();
  ldw_dlt_if dlt_if ();
  ldw_ecc_if ecc_if ();
  ldw_sweep_if sweep_if ();
  filter_t filters[FILTER_COUNT];
  logic clear_done;

  // Losses are reported, not proved here
  /* verilator lint_off UNUSEDSIGNAL */
  logic level_loss_valid;
  loss_t level_loss;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset in the first cycle only
  logic initial_cycle = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  assign rst_n = !initial_cycle;

  for (genvar f = 0; f < FILTER_COUNT; f++) begin : g_filter
    assign filters[f] = filter_values[f];
  end

  assign cmd_if.cmd_valid = cmd_valid;
  assign cmd_if.cmd = cmd;
  assign cmd_if.rsp_ready = 1'b1;
  assign bkt_if.req_ready = bkt_ready;
  assign del_if.ready = del_ready;
  assign rec_if.ready = rec_ready;
  assign dlt_if.ready = dlt_ready;

  // No skid between context and server here, so the shares are always idle
  ldw_walk_context #(
      .CONTEXT(0)
  ) u_context (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd        (cmd_if),
      .bkt        (bkt_if),
      .lvl        (lvl_if),
      .del        (del_if),
      .rec        (rec_if),
      .dlt        (dlt_if),
      .shares_idle(1'b1),
      .filters    (filters)
  );

  // The update port creates levels while the context is idle. The purge
  // port is quiet and the cleanup off.
  assign upd_if.req_valid = upd_valid && cmd_if.cmd_ready;
  assign upd_if.req = upd_req;
  assign upd_if.rsp_ready = 1'b1;
  assign prg_if.req_valid = 1'b0;
  assign prg_if.req = '0;
  assign prg_if.rsp_ready = 1'b1;
  assign sweep_if.active = 1'b0;
  assign sweep_if.mask = '0;

  ldw_level #(
      .INSTR_COUNT(2),
      .LEVEL_COUNT(4),
      .LEVEL_SETS (2)
  ) u_level (
      .clk             (clk),
      .rst_n           (rst_n),
      .upd             (upd_if),
      .walk            (lvl_if),
      .prg             (prg_if),
      .clear_done      (clear_done),
      .ecc             (ecc_if),
      .sweep           (sweep_if),
      .level_loss_valid(level_loss_valid),
      .level_loss      (level_loss)
  );

  // Bucket store: read data in the next cycle
  logic bkt_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bkt_read <= 1'b0;
    end else begin
      bkt_read <= bkt_if.req_valid && bkt_ready && bkt_if.req.op == BW_READ;
    end
  end

  assign bkt_if.rsp_valid = bkt_read;
  assign bkt_if.rsp = bkt_data;

  // One level of at most CHAIN_LIMIT buckets. The chain ends at the last
  // read allowed, and the next level never crosses.
  logic               pending;
  logic [READS_W-1:0] reads;
  logic               next_answer;

  assign pending = rst_n && !cmd_if.cmd_ready && !cmd_if.rsp_valid;
  assign next_answer = u_context.u_front.next_state == FRONT_NEXT_WAIT && u_context.front_rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) begin
      reads <= '0;
    end else if (bkt_if.rsp_valid && reads != '1) begin
      reads <= reads + 1'b1;
    end
  end

  always_comb begin
    assume (upd_req.op == LVL_CREATE);
    if (rst_n && bkt_if.rsp_valid && int'(reads) >= CHAIN_LIMIT - 1) begin
      assume (!bkt_data.word.link.has_next);
    end
    if (rst_n && next_answer) begin
      assume (!(lvl_if.rsp.status == LVL_OK && crosses(
          u_context.command.order_type,
          u_context.command.side,
          u_context.command.limit_price,
          lvl_if.rsp.price
      )));
    end
  end

  // Response time. Every cycle of a pending command counts but those in
  // which the bucket, order-ID delete, record or delta port refuses the
  // context while no level request is unanswered, and those of ECC or set
  // repair hold at the level server.
  logic               refused;
  logic               level_wait;
  logic               hold;
  logic               counted;
  logic [COUNT_W-1:0] response_cycles;

  assign refused = bkt_if.req_valid && !bkt_ready || del_if.valid && !del_ready
      || rec_if.valid && !rec_ready || dlt_if.valid && !dlt_ready;
  assign level_wait = u_context.u_ports.expect_valid;
  assign hold = u_level.ecc_hold || u_level.repair_hold;
  assign counted = pending && !hold && (level_wait || !refused);

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) begin
      response_cycles <= '0;
    end else if (counted && response_cycles != '1) begin
      response_cycles <= response_cycles + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && pending) begin
      assert (int'(response_cycles) < RESPONSE_LIMIT);
    end
  end

  a_walk_level_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pending || int'(response_cycles) < RESPONSE_LIMIT);

  // An emptied level of two buckets is answered
  logic deleted;

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) begin
      deleted <= 1'b0;
    end else if (lvl_if.req_valid && lvl_if.req_ready && lvl_if.req.op == LVL_DELETE) begin
      deleted <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (cmd_if.rsp_valid && int'(reads) == CHAIN_LIMIT && deleted);
    end
  end

endmodule
