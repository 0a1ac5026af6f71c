// Merge of several producer streams into one FIFO and an egress register.
// One producer has the turn in each cycle and its ready is the turn register
// and the FIFO's room, so no ready depends on a valid in the same cycle. The
// round-robin arbiter picks the next turn among the producers still waiting,
// and the turn stays put or returns to the park port when nobody waits.
module ldw_report_merge #(
    parameter int    WIDTH = 32,
    parameter int    PORTS = 2,
    parameter int    PARK  = 0,
    parameter int    DEPTH = 2,
    parameter string IMPL  = "FLOP"
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [PORTS-1:0]            in_valid,
    output logic [PORTS-1:0]            in_ready,
    input  logic [PORTS-1:0][WIDTH-1:0] in_data,
    output logic                        push,
    output logic [WIDTH-1:0]            push_data,
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [WIDTH-1:0]            out_data
);

  // Producer turn
  logic [PORTS-1:0] turn;
  logic [PORTS-1:0] waiting;
  logic             fifo_ready;
  logic             grant_valid;
  logic [PORTS-1:0] grant_onehot;

  assign in_ready = turn & {PORTS{fifo_ready}};
  assign push = (in_valid & in_ready) != '0;
  assign waiting = in_valid & ~in_ready;

  always_comb begin
    push_data = '0;
    for (int p = 0; p < PORTS; p++) begin
      push_data = push_data | (in_data[p] & {WIDTH{turn[p]}});
    end
  end

  // Every grant is taken as the next turn, so none is held
  /* verilator lint_off PINCONNECTEMPTY */
  ldw_rr_arbiter #(
      .COUNT(PORTS)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (waiting),
      .accept      (grant_valid),
      .grant_valid (grant_valid),
      .grant_index (),
      .grant_onehot(grant_onehot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= PORTS'(1) << PARK;
    end else if (grant_valid) begin
      turn <= grant_onehot;
    end else if (!push) begin
      turn <= PORTS'(1) << PARK;
    end
  end

  // FIFO
  logic             fifo_valid;
  logic             fifo_pop;
  logic [WIDTH-1:0] fifo_data;

  // The occupancy is not needed, ready alone throttles the turn
  /* verilator lint_off PINCONNECTEMPTY */
  ldw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .IMPL (IMPL)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data (push_data),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Egress register
  logic out_full;

  assign fifo_pop  = !out_full || out_ready;
  assign out_valid = out_full && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_full <= 1'b0;
    end else if (fifo_pop) begin
      out_full <= fifo_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop && fifo_valid) begin
      out_data <= fifo_data;
    end
  end

endmodule
