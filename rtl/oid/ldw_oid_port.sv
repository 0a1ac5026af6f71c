// Client operation port: a two-entry request FIFO that keeps the way rows of
// each request, and a response FIFO with a credit count so that no operation
// is issued without room for its response.
module ldw_oid_port
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int OID_ROWS  = ldw_pkg::OID_ROWS,
    /* verilator lint_on VARHIDDEN */
    parameter int RSP_DEPTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear_done,
           ldw_oid_if.server port,
    // Head of the request FIFO
    output logic             head_valid,
    output oid_req_t         head_req,
    output oid_rows_t        head_rows,
    output logic             head_credit,
    input  logic             head_issue,
    // Response from the table pipeline
    input  logic             rsp_push,
    input  oid_rsp_t         rsp_data
);

  localparam int REQ_DEPTH = 2;
  localparam int REQ_ENTRY_W = $bits(oid_req_t) + $bits(oid_rows_t);
  localparam int RSP_COUNT_W = $clog2(RSP_DEPTH + 1);

  typedef struct packed {
    oid_req_t  req;
    oid_rows_t rows;
  } port_entry_t;

  port_entry_t                   incoming;
  port_entry_t                   head;
  logic        [REQ_ENTRY_W-1:0] head_bits;
  logic                          req_ready_fifo;
  logic        [RSP_COUNT_W-1:0] rsp_count;
  logic        [RSP_COUNT_W-1:0] in_flight;
  // Read only by the checker, the credits already guarantee room
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [            1:0] req_count;
  logic                          rsp_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request side
  ldw_oid_hash #(
      .OID_ROWS(OID_ROWS)
  ) u_hash (
      .key ({port.req.instrument, port.req.order_id}),
      .rows(incoming.rows)
  );

  assign incoming.req   = port.req;
  assign port.req_ready = req_ready_fifo && clear_done;

  ldw_fifo #(
      .WIDTH(REQ_ENTRY_W),
      .DEPTH(REQ_DEPTH),
      .IMPL ("FLOP")
  ) u_req_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(port.req_valid && clear_done),
      .s_ready(req_ready_fifo),
      .s_data (incoming),
      .m_valid(head_valid),
      .m_ready(head_issue),
      .m_data (head_bits),
      .count  (req_count)
  );

  assign head = head_bits;
  assign head_req = head.req;
  assign head_rows = head.rows;

  // Response credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (head_issue && !rsp_push) begin
      in_flight <= in_flight + 1'b1;
    end else if (rsp_push && !head_issue) begin
      in_flight <= in_flight - 1'b1;
    end
  end

  assign head_credit = (32'(rsp_count) + 32'(in_flight)) < RSP_DEPTH;

  ldw_fifo #(
      .WIDTH($bits(oid_rsp_t)),
      .DEPTH(RSP_DEPTH),
      .IMPL ("FLOP")
  ) u_rsp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rsp_push),
      .s_ready(rsp_fifo_ready),
      .s_data (rsp_data),
      .m_valid(port.rsp_valid),
      .m_ready(port.rsp_ready),
      .m_data (port.rsp),
      .count  (rsp_count)
  );

endmodule
