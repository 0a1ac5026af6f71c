// FIFO in flops, with the head entry driven straight from the storage array.
// A push and a pop can both happen in every cycle. s_ready depends only on
// state, so a push is refused while the FIFO is full even if a pop happens.
module ldw_fifo_flop #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_valid,
    output logic                   s_ready,
    input  logic [      WIDTH-1:0] s_data,
    output logic                   m_valid,
    input  logic                   m_ready,
    output logic [      WIDTH-1:0] m_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);

  logic [        WIDTH-1:0] entries       [DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [POINTER_WIDTH-1:0] read_pointer;
  logic [  COUNT_WIDTH-1:0] count_q;
  logic [  COUNT_WIDTH-1:0] next_count;
  logic                     not_full;
  logic                     not_empty;
  logic                     push;
  logic                     pop;

  assign s_ready = not_full && rst_n;
  assign m_valid = not_empty && rst_n;
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;

  always_comb begin
    next_count = count_q;
    if (push && !pop) begin
      next_count = count_q + 1'b1;
    end else if (pop && !push) begin
      next_count = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count_q <= '0;
      not_full <= 1'b1;
      not_empty <= 1'b0;
    end else begin
      if (push) begin
        write_pointer <= (write_pointer == LAST_ENTRY) ? '0 : write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= (read_pointer == LAST_ENTRY) ? '0 : read_pointer + 1'b1;
      end
      count_q   <= next_count;
      not_full  <= next_count != COUNT_WIDTH'(DEPTH);
      not_empty <= next_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_pointer] <= s_data;
    end
  end

  assign m_data = entries[read_pointer];
  assign count  = count_q;

endmodule
