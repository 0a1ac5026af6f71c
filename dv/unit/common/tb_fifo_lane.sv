// Random traffic and a queue scoreboard around one ldw_fifo
module tb_fifo_lane #(
    parameter string IMPL = "FLOP",
    parameter int DEPTH = 8,
    parameter int WIDTH = 24
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned push_percent,
    input  int unsigned pop_percent,
    input  logic        force_push,
    input  logic        prefill,
    input  logic        measure,
    output int          errors,
    output logic        full_seen,
    output logic        empty_after_full,
    output int          missed_cycles,
    output int          pushes_after_reset
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int REPORT_LIMIT = 10;

  // Longest wait for the head of a non-empty FIFO to appear on m_data
  localparam int FILL_LATENCY = (IMPL == "BANKED") ? 3 : 0;

  logic                   s_valid;
  logic                   s_ready;
  logic [      WIDTH-1:0] s_data;
  logic                   m_valid;
  logic                   m_ready;
  logic [      WIDTH-1:0] m_data;
  logic [COUNT_WIDTH-1:0] count;
  logic [      WIDTH-1:0] queue    [$];
  logic                   in_reset;
  int                     waiting;

  ldw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .IMPL (IMPL)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  task automatic fail(input string message);
    if (errors < REPORT_LIMIT) $display("ERROR %m at %0t: %s", $time, message);
    errors <= errors + 1;
  endtask

  initial begin
    errors = 0;
    full_seen = 1'b0;
    empty_after_full = 1'b0;
    missed_cycles = 0;
    pushes_after_reset = 0;
    waiting = 0;
    in_reset = 1'b0;
    s_valid = 1'b0;
    m_ready = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // Reset empties the FIFO and blocks both ports
      queue.delete();
      waiting  <= 0;
      in_reset <= 1'b1;
      if (s_ready || m_valid) fail("transfer offered during reset");
    end else begin
      if (in_reset) begin
        if (!s_ready) fail("push refused in the first cycle after reset");
        if (m_valid) fail("m_valid in the first cycle after reset");
        if (s_valid && s_ready) pushes_after_reset <= pushes_after_reset + 1;
        in_reset <= 1'b0;
      end

      if (32'(count) != queue.size()) begin
        fail($sformatf("count %0d, expected %0d", count, queue.size()));
      end
      if (s_ready != (queue.size() < DEPTH)) fail($sformatf("s_ready %b", s_ready));
      if (queue.size() == 0 && m_valid) fail("m_valid while empty");

      if (queue.size() != 0 && !m_valid) begin
        if (waiting >= FILL_LATENCY) fail("head not presented in time");
        waiting <= waiting + 1;
      end else begin
        waiting <= 0;
      end

      if (measure && DEPTH > 1 && (!(m_valid && m_ready) || !(s_valid && s_ready))) begin
        missed_cycles <= missed_cycles + 1;
      end

      // Pop before push, so an entry pushed now can't be popped now
      if (m_valid && m_ready && queue.size() != 0) begin
        if (m_data !== queue[0]) begin
          fail($sformatf("popped %h, expected %h", m_data, queue[0]));
        end
        void'(queue.pop_front());
      end
      if (s_valid && s_ready) queue.push_back(s_data);

      if (queue.size() == DEPTH) full_seen <= 1'b1;
      if (full_seen && queue.size() == 0) empty_after_full <= 1'b1;
    end

    // Stimulus for the next cycle
    if (prefill) begin
      s_valid <= queue.size() < DEPTH / 2;
      m_ready <= 1'b0;
    end else begin
      s_valid <= force_push || ($urandom_range(99) < push_percent);
      m_ready <= $urandom_range(99) < pop_percent;
    end
    s_data <= WIDTH'($urandom());
  end

endmodule
