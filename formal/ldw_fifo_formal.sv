// FIFO: every accepted entry leaves once, in order
module ldw_fifo_formal #(
    parameter int WIDTH  = 3,
    parameter int DEPTH  = 4,
    parameter bit BANKED = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  localparam string IMPL = BANKED ? "BANKED" : "FLOP";
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int INDEX_W = $clog2(DEPTH);

  logic               s_ready;
  logic               m_valid;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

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

  // Reference queue of accepted entries
  logic [  WIDTH-1:0] expected       [DEPTH];
  logic [INDEX_W-1:0] head;
  logic [INDEX_W-1:0] tail;
  logic [COUNT_W-1:0] expected_count;
  logic               push;
  logic               pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      expected_count <= '0;
    end else begin
      if (push) begin
        expected[tail] <= s_data;
        tail <= (int'(tail) == DEPTH - 1) ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= (int'(head) == DEPTH - 1) ? '0 : head + 1'b1;
      end
      expected_count <= expected_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Nothing lost, nothing duplicated, order kept
  always_comb begin
    if (rst_n) begin
      assert (count == expected_count);
      assert (s_ready == (expected_count != COUNT_W'(DEPTH)));
      if (m_valid) begin
        assert (expected_count != '0);
        assert (m_data == expected[head]);
      end
      if (!BANKED) begin
        assert (m_valid == (expected_count != '0));
      end
    end
  end

  // The banked FIFO shows its head within three cycles
  logic [1:0] hidden_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || m_valid || expected_count == '0) begin
      hidden_cycles <= '0;
    end else begin
      hidden_cycles <= hidden_cycles + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (hidden_cycles != 2'd3);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (expected_count == COUNT_W'(DEPTH) && pop);
    end
  end

endmodule
