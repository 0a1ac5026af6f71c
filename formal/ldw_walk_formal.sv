// Walk: bounded response time for a level of a few buckets
module ldw_walk_formal
  import ldw_pkg::*;
#(
    parameter int CHAIN_LIMIT = 2,
    parameter int LEVEL_LATENCY = 3,
    parameter int RESPONSE_LIMIT = 26
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                cmd0_valid,
    input walk_cmd_t                           cmd0,
    input logic                                cmd1_valid,
    input walk_cmd_t                           cmd1,
    input bucket_walk_rsp_t                    bkt0_data,
    input bucket_walk_rsp_t                    bkt1_data,
    input logic                                lvl_early,
    input level_rsp_t                          lvl_data,
    input filter_t          [FILTER_COUNT-1:0] filter_values
);

  localparam int LEVEL_QUEUE = LEVEL_LATENCY + 1;
  localparam int AGE_W = $clog2(RESPONSE_LIMIT + 2);

  ldw_walk_if cmd0_if ();
  ldw_walk_if cmd1_if ();
  ldw_bucket_walk_if bkt0_if ();
  ldw_bucket_walk_if bkt1_if ();
  ldw_level_if lvl_if ();
  ldw_oid_del_if del_if ();
  ldw_rec_if rec_if ();
  ldw_dlt_if dlt_if ();
  filter_t filters[FILTER_COUNT];

  for (genvar f = 0; f < FILTER_COUNT; f++) begin : g_filter
    assign filters[f] = filter_values[f];
  end

  assign cmd0_if.cmd_valid = cmd0_valid;
  assign cmd0_if.cmd = cmd0;
  assign cmd0_if.rsp_ready = 1'b1;
  assign cmd1_if.cmd_valid = cmd1_valid;
  assign cmd1_if.cmd = cmd1;
  assign cmd1_if.rsp_ready = 1'b1;
  assign bkt0_if.req_ready = 1'b1;
  assign bkt1_if.req_ready = 1'b1;
  assign lvl_if.req_ready = 1'b1;
  assign del_if.ready = 1'b1;
  assign rec_if.ready = 1'b1;
  assign dlt_if.ready = 1'b1;

  ldw_walk u_walk (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd0   (cmd0_if),
      .cmd1   (cmd1_if),
      .bkt0   (bkt0_if),
      .bkt1   (bkt1_if),
      .lvl    (lvl_if),
      .del    (del_if),
      .rec    (rec_if),
      .dlt    (dlt_if),
      .filters(filters)
  );

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  // Bucket store: read data in the next cycle
  logic bkt0_read;
  logic bkt1_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bkt0_read <= 1'b0;
      bkt1_read <= 1'b0;
    end else begin
      bkt0_read <= bkt0_if.req_valid && bkt0_if.req.op == BW_READ;
      bkt1_read <= bkt1_if.req_valid && bkt1_if.req.op == BW_READ;
    end
  end

  assign bkt0_if.rsp_valid = bkt0_read;
  assign bkt0_if.rsp = bkt0_data;
  assign bkt1_if.rsp_valid = bkt1_read;
  assign bkt1_if.rsp = bkt1_data;

  // At most CHAIN_LIMIT buckets on a level
  logic [1:0][$clog2(CHAIN_LIMIT+1)-1:0] chain_reads;
  logic [1:0]                            chain_enter;
  logic [1:0]                            chain_answer;
  logic [1:0]                            chain_has_next;

  assign chain_enter = {u_walk.u_context1.u_front.enter, u_walk.u_context0.u_front.enter};
  assign chain_answer = {bkt1_read, bkt0_read};
  assign chain_has_next = {bkt1_data.word.link.has_next, bkt0_data.word.link.has_next};

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n || chain_enter[c]) begin
        chain_reads[c] <= '0;
      end else if (chain_answer[c]) begin
        chain_reads[c] <= chain_reads[c] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (rst_n && chain_answer[c] && int'(chain_reads[c]) >= CHAIN_LIMIT - 1) begin
        assume (!chain_has_next[c]);
      end
    end
  end

  // Level server: answers in order, each request within LEVEL_LATENCY
  // cycles, and a sweep finds no second crossing level
  tag_t      [          LEVEL_QUEUE-1:0]                              level_tag;
  level_op_e [          LEVEL_QUEUE-1:0]                              level_op;
  logic      [          LEVEL_QUEUE-1:0][$clog2(LEVEL_LATENCY+1)-1:0] level_age;
  logic      [$clog2(LEVEL_QUEUE+1)-1:0]                              level_count;
  logic                                                               level_answer;
  logic                                                               level_accept;

  assign level_accept = lvl_if.req_valid && lvl_if.req_ready;
  assign level_answer = level_count != '0 && (lvl_early || int'(level_age[0]) >= LEVEL_LATENCY);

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
          level_tag[i] <= level_tag[i+1];
          level_op[i]  <= level_op[i+1];
          level_age[i] <= level_age[i+1] + 1'b1;
        end
      end
      if (level_accept) begin
        level_tag[int'(level_count)-int'(level_answer)] <= lvl_if.req.tag;
        level_op[int'(level_count)-int'(level_answer)]  <= lvl_if.req.op;
        level_age[int'(level_count)-int'(level_answer)] <= 1;
      end
      level_count <= level_count + level_accept - level_answer;
    end
  end

  always_comb begin
    lvl_if.rsp_valid = level_answer;
    lvl_if.rsp = lvl_data;
    lvl_if.rsp.tag = level_tag[0];
  end

  always_comb begin
    if (rst_n) begin
      assert (level_count < LEVEL_QUEUE || !level_accept);
      if (level_answer && level_op[0] == LVL_NEXT) begin
        assume (lvl_data.status != LVL_OK);
      end
    end
  end

  // Every command answered within RESPONSE_LIMIT cycles
  logic [1:0]            busy;
  logic [1:0][AGE_W-1:0] age;
  logic [1:0]            accept;
  logic [1:0]            answer;

  assign accept = {cmd1_valid && cmd1_if.cmd_ready, cmd0_valid && cmd0_if.cmd_ready};
  assign answer = {cmd1_if.rsp_valid, cmd0_if.rsp_valid};

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n || answer[c]) begin
        busy[c] <= 1'b0;
        age[c]  <= '0;
      end else if (accept[c]) begin
        busy[c] <= 1'b1;
        age[c]  <= '0;
      end else if (busy[c]) begin
        age[c] <= age[c] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < 2; c++) begin
        assert (!busy[c] || int'(age[c]) < RESPONSE_LIMIT);
      end
    end
  end

endmodule
