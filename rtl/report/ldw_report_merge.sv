// Merge of several producer streams into one FIFO and an egress register.
// The round-robin arbiter offers one producer per cycle to the FIFO, so the
// FIFO order is the acceptance order. Port ready depends on the valids of
// every port in the same cycle.
module ldw_report_merge #(
    parameter int    WIDTH = 32,
    parameter int    PORTS = 2,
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

  localparam int PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  // Producer choice
  logic              grant_valid;
  logic [PORT_W-1:0] grant_index;
  logic [ PORTS-1:0] grant_onehot;
  logic              fifo_ready;

  ldw_rr_arbiter #(
      .COUNT(PORTS)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (in_valid),
      .accept      (push),
      .grant_valid (grant_valid),
      .grant_index (grant_index),
      .grant_onehot(grant_onehot)
  );

  assign push = grant_valid && fifo_ready;
  assign push_data = in_data[grant_index];
  assign in_ready = grant_onehot & {PORTS{fifo_ready}};

  // FIFO
  logic             fifo_valid;
  logic             fifo_pop;
  logic [WIDTH-1:0] fifo_data;

  // The occupancy is not needed, ready alone throttles the arbiter
  /* verilator lint_off PINCONNECTEMPTY */
  ldw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .IMPL (IMPL)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(grant_valid),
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
