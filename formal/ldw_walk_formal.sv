// Walk context: own cycles per step and per command, with servers that take any time
module ldw_walk_formal
  import ldw_pkg::*;
#(
    parameter bit CHECK_STEP = 1'b1,
    parameter bit CHECK_OWN  = 1'b1,
    parameter int STEP_LIMIT = 14,
    parameter int OWN_START  = 4,
    parameter int OWN_BUCKET = 8,
    parameter int OWN_LEVEL  = 4
) (
    input logic                                clk,
    input logic                                cmd_valid,
    input walk_cmd_t                           cmd,
    input bucket_walk_rsp_t                    bkt_data,
    input logic                                bkt_ready,
    input logic                                lvl_ready,
    input logic                                del_ready,
    input logic                                rec_ready,
    input logic                                dlt_ready,
    input logic                                lvl_answer,
    input level_rsp_t                          lvl_data,
    input filter_t          [FILTER_COUNT-1:0] filter_values
);

  localparam int STEP_W = $clog2(STEP_LIMIT + 1);
  localparam int CREDIT_W = 8;
  localparam int CREDIT_CAP = 48;

  ldw_walk_if cmd_if ();
  ldw_bucket_walk_if bkt_if ();
  ldw_level_if lvl_if ();
  ldw_oid_del_if del_if ();
  ldw_rec_if rec_if ();
  ldw_dlt_if dlt_if ();
  filter_t filters[FILTER_COUNT];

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
  assign lvl_if.req_ready = lvl_ready;
  assign del_if.ready = del_ready;
  assign rec_if.ready = rec_ready;
  assign dlt_if.ready = dlt_ready;

  // The share skids count as server time here, so the context sees them empty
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

  // Level server: answers in order, at any time after a request was taken.
  // The ports take requests whenever they like. Neither is bounded here,
  // because only the context's own cycles are counted below. The context's
  // expect FIFO holds the requests still unanswered.
  logic level_wait;

  assign level_wait = u_context.u_ports.expect_valid;

  always_comb begin
    lvl_if.rsp_valid = lvl_answer && level_wait;
    lvl_if.rsp = lvl_data;
    lvl_if.rsp.tag = '0;
  end

  // Own cycles. A cycle belongs to a server while a level request of the
  // context is unanswered or a port refuses the context, and to the context
  // otherwise. Every handshake, answer or response starts a new step.
  logic              pending;
  logic              refused;
  logic              event_now;
  logic              own;
  logic [STEP_W-1:0] step_cycles;

  assign pending = rst_n && !cmd_if.cmd_ready && !cmd_if.rsp_valid;
  assign refused = bkt_if.req_valid && !bkt_ready || lvl_if.req_valid && !lvl_ready
      || del_if.valid && !del_ready || rec_if.valid && !rec_ready || dlt_if.valid && !dlt_ready;
  assign event_now = bkt_if.req_valid && bkt_ready || bkt_if.rsp_valid
      || lvl_if.req_valid && lvl_ready || lvl_if.rsp_valid || del_if.valid && del_ready
      || rec_if.valid && rec_ready || dlt_if.valid && dlt_ready;
  assign own = pending && !level_wait && !refused;

  always_ff @(posedge clk) begin
    if (!rst_n || !pending || event_now) begin
      step_cycles <= '0;
    end else if (own && step_cycles != '1) begin
      step_cycles <= step_cycles + 1'b1;
    end
  end

  always_comb begin
    if (CHECK_STEP && rst_n) begin
      assert (!own || event_now || int'(step_cycles) < STEP_LIMIT);
    end
  end

  // Own cycles of a command. The command brings OWN_START cycles, every
  // bucket read answer OWN_BUCKET and every level answer OWN_LEVEL, and every
  // own cycle spends one. The credit saturates, which only makes the check
  // harder.
  logic signed [CREDIT_W-1:0] credit;
  logic signed [CREDIT_W-1:0] credit_after;

  always_comb begin
    credit_after = credit - CREDIT_W'(own);
    if (bkt_if.rsp_valid) begin
      credit_after = credit_after + CREDIT_W'(OWN_BUCKET);
    end
    if (lvl_if.rsp_valid) begin
      credit_after = credit_after + CREDIT_W'(OWN_LEVEL);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) begin
      credit <= CREDIT_W'(OWN_START);
    end else if (credit_after > CREDIT_W'(CREDIT_CAP)) begin
      credit <= CREDIT_W'(CREDIT_CAP);
    end else begin
      credit <= credit_after;
    end
  end

  always_comb begin
    if (CHECK_OWN && rst_n && pending) begin
      assert (credit_after >= 0);
    end
  end

endmodule
