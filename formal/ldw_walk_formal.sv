// Walk context: bounded response time for one level of at most two buckets
module ldw_walk_formal
  import ldw_pkg::*;
#(
    parameter int CHAIN_LIMIT = 2,
    parameter int SHORT_MIN = 8,
    parameter int SHORT_MAX = 56,
    parameter int LONG_MIN = 11,
    parameter int LONG_MAX = 59,
    parameter int PORT_STALL = 5,
    parameter int RECORD_STALL = 7,
    parameter int WRITE_STALL = 1,
    parameter int READ_STALL = 7,
    parameter int RESPONSE_LIMIT = 206
) (
    input logic                                clk,
    input walk_cmd_t                           cmd,
    input bucket_walk_rsp_t                    bkt_data,
    input logic                                bkt_ready,
    input logic                                lvl_ready,
    input logic                                del_ready,
    input logic                                rec_ready,
    input logic                                dlt_ready,
    input logic                                lvl_early,
    input level_rsp_t                          lvl_data,
    input filter_t          [FILTER_COUNT-1:0] filter_values
);

  localparam int LEVEL_QUEUE = 4;
  localparam int LEVEL_AGE_W = $clog2(LONG_MAX + 1);
  localparam int STALL_W = 3;

  ldw_walk_if cmd_if ();
  ldw_bucket_walk_if bkt_if ();
  ldw_level_if lvl_if ();
  ldw_oid_del_if del_if ();
  ldw_rec_if rec_if ();
  ldw_dlt_if dlt_if ();
  filter_t filters[FILTER_COUNT];

  // Reset in the first cycle only, and one command right after it. A context
  // takes a command only once it has drained, and a drained context differs
  // from one out of reset in data registers only, so the first command
  // stands for every later one. Reset and the command come from initialized
  // flops rather than assumptions, so every cycle's position is a constant in
  // the unrolled model.
  logic initial_cycle = 1'b1;
  logic first_cycle = 1'b0;
  logic rst_n;
  logic cmd_valid;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    first_cycle   <= initial_cycle;
  end

  assign rst_n = !initial_cycle;
  assign cmd_valid = first_cycle;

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

  ldw_walk_context #(
      .CONTEXT(0)
  ) u_context (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (cmd_if),
      .bkt    (bkt_if),
      .lvl    (lvl_if),
      .del    (del_if),
      .rec    (rec_if),
      .dlt    (dlt_if),
      .filters(filters)
  );

  // Port stalls. A request shown and not taken waits at most the stated
  // number of cycles, counted per port.
  logic [4:0] wait_now;
  logic [4:0][STALL_W-1:0] wait_cycles;
  logic [4:0][STALL_W-1:0] wait_limit;

  assign wait_now = {
    bkt_if.req_valid && !bkt_ready,
    lvl_if.req_valid && !lvl_ready,
    del_if.valid && !del_ready,
    rec_if.valid && !rec_ready,
    dlt_if.valid && !dlt_ready
  };
  assign wait_limit = {
    STALL_W'((bkt_if.req.op == BW_READ) ? READ_STALL : WRITE_STALL),
    STALL_W'(PORT_STALL),
    STALL_W'(PORT_STALL),
    STALL_W'(RECORD_STALL),
    STALL_W'(PORT_STALL)
  };

  always_ff @(posedge clk) begin
    for (int p = 0; p < 5; p++) begin
      if (!rst_n || !wait_now[p]) begin
        wait_cycles[p] <= '0;
      end else begin
        wait_cycles[p] <= wait_cycles[p] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < 5; p++) begin
        assume (!wait_now[p] || wait_cycles[p] < wait_limit[p]);
      end
    end
  end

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

  // At most CHAIN_LIMIT buckets on a level
  logic [$clog2(CHAIN_LIMIT+1)-1:0] chain_reads;

  always_ff @(posedge clk) begin
    if (!rst_n || u_context.u_front.enter) begin
      chain_reads <= '0;
    end else if (bkt_read) begin
      chain_reads <= chain_reads + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && bkt_read && int'(chain_reads) >= CHAIN_LIMIT - 1) begin
      assume (!bkt_data.word.link.has_next);
    end
  end

  // Level server: answers in order, a read or write 8 to SHORT_MAX cycles
  // after it was taken and a next or delete 11 to LONG_MAX, and a sweep finds
  // no second crossing level
  level_op_e [          LEVEL_QUEUE-1:0]                  level_op;
  logic      [          LEVEL_QUEUE-1:0][LEVEL_AGE_W-1:0] level_age;
  logic      [$clog2(LEVEL_QUEUE+1)-1:0]                  level_count;
  logic                                                   level_answer;
  logic                                                   level_accept;

  assign level_accept = lvl_if.req_valid && lvl_ready;
  logic level_long;

  assign level_long = level_op[0] inside {LVL_NEXT, LVL_DELETE};
  assign level_answer = level_count != '0
      && int'(level_age[0]) >= (level_long ? LONG_MIN : SHORT_MIN)
      && (lvl_early || int'(level_age[0]) >= (level_long ? LONG_MAX : SHORT_MAX));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_count <= '0;
    end else begin
      for (int i = 0; i < LEVEL_QUEUE; i++) begin
        if (level_age[i] != '1) begin
          level_age[i] <= level_age[i] + 1'b1;
        end
      end
      if (level_answer) begin
        for (int i = 0; i < LEVEL_QUEUE - 1; i++) begin
          level_op[i]  <= level_op[i+1];
          level_age[i] <= level_age[i+1] + 1'b1;
        end
      end
      if (level_accept) begin
        level_op[int'(level_count)-int'(level_answer)]  <= lvl_if.req.op;
        level_age[int'(level_count)-int'(level_answer)] <= 1;
      end
      level_count <= level_count + level_accept - level_answer;
    end
  end

  always_comb begin
    lvl_if.rsp_valid = level_answer;
    lvl_if.rsp = lvl_data;
    lvl_if.rsp.tag = '0;
  end

  // The context's expect FIFO holds four requests, so the queue never
  // overflows
  always_comb begin
    if (rst_n && level_answer && level_op[0] == LVL_NEXT) begin
      assume (lvl_data.status != LVL_OK);
    end
  end

  // The command, taken in the first cycle after reset, is answered within
  // RESPONSE_LIMIT cycles. deadline[k] is set k + 1 cycles after it was taken.
  logic [RESPONSE_LIMIT:0] deadline = '0;
  logic                    answered = 1'b0;

  always_ff @(posedge clk) begin
    deadline <= {deadline[RESPONSE_LIMIT-1:0], cmd_valid && cmd_if.cmd_ready};
    if (cmd_if.rsp_valid) begin
      answered <= 1'b1;
    end
  end

  always_comb begin
    assert (!deadline[RESPONSE_LIMIT] || answered);
  end

endmodule
