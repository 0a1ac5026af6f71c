// Handshake, ordering and occupancy checks, bound to both FIFO implementations
module ldw_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter string IMPL = "FLOP",
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [COUNT_WIDTH-1:0] count
);

  // Cycles from a non-empty FIFO to m_valid. The banked FIFO may lose one
  // fetch to a bank conflict and then needs the read and the stage write.
  localparam int FILL_LATENCY = (IMPL == "BANKED") ? 3 : 0;
  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);

  logic                     push;
  logic                     pop;
  logic [        WIDTH-1:0] expected       [DEPTH];
  logic [POINTER_WIDTH-1:0] head;
  logic [POINTER_WIDTH-1:0] tail;
  logic [  COUNT_WIDTH-1:0] expected_count;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Scoreboard of accepted entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      expected_count <= '0;
    end else begin
      if (push) begin
        expected[tail] <= s_data;
        tail <= (tail == LAST_ENTRY) ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= (head == LAST_ENTRY) ? '0 : head + 1'b1;
      end
      if (push && !pop) begin
        expected_count <= expected_count + 1'b1;
      end else if (pop && !push) begin
        expected_count <= expected_count - 1'b1;
      end
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_ready && !m_valid);

  // Occupancy
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == expected_count);

  a_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (count != COUNT_WIDTH'(DEPTH)));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !m_valid);

  a_head_presented :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> ##[0:FILL_LATENCY] m_valid);

  // Order and stability
  a_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_data == expected[head]);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid);

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> $stable(m_data));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == COUNT_WIDTH'(DEPTH));

  c_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule

bind ldw_fifo_flop ldw_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .IMPL ("FLOP")
) u_fifo_checker (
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

bind ldw_fifo_banked ldw_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .IMPL ("BANKED")
) u_fifo_checker (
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
