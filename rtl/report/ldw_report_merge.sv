// Merge of several producer streams into one FIFO and an egress register.
// A round-robin arbiter takes at most one producer beat per cycle straight
// into the FIFO, so the FIFO order is the acceptance order. Port ready
// depends on the valids of every port in the same cycle.
module ldw_report_merge #(
    parameter int    WIDTH = 32,
    parameter int    PORTS = 2,
    parameter int    DEPTH = 8,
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

  // Round-robin choice, starting after the last winner
  logic [PORT_W-1:0] last_grant;
  logic [PORT_W-1:0] grant;
  logic              grant_found;
  logic [PORT_W-1:0] after_grant;
  logic              after_found;
  logic              fifo_ready;

  always_comb begin
    grant_found = 1'b0;
    grant = '0;
    after_found = 1'b0;
    after_grant = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (in_valid[p]) begin
        grant_found = 1'b1;
        grant = PORT_W'(p);
        if (p > int'(last_grant)) begin
          after_found = 1'b1;
          after_grant = PORT_W'(p);
        end
      end
    end
    if (after_found) begin
      grant = after_grant;
    end
    in_ready = '0;
    in_ready[grant] = grant_found && fifo_ready;
  end

  assign push = grant_found && fifo_ready;
  assign push_data = in_data[grant];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= PORT_W'(PORTS - 1);
    end else if (push) begin
      last_grant <= grant;
    end
  end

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
      .s_valid(grant_found),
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
