// FIFO with valid/ready on both sides and a count of stored entries. IMPL
// selects flops ("FLOP") or two single-port RAM banks ("BANKED"). s_ready is
// high exactly when the FIFO is not full, and both ports are idle in reset.
// The banked FIFO can hold count above zero for up to three cycles before
// m_valid rises, while an entry is on its way out of a bank.
module ldw_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter string IMPL = "FLOP",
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

  if (IMPL == "FLOP") begin : g_flop
    ldw_fifo_flop #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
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
  end else if (IMPL == "BANKED") begin : g_banked
    /* verilator lint_off PINCONNECTEMPTY */
    ldw_fifo_banked #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .s_valid  (s_valid),
        .s_ready  (s_ready),
        .s_data   (s_data),
        .m_valid  (m_valid),
        .m_ready  (m_ready),
        .m_data   (m_data),
        .m_address(),
        .count    (count)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end else begin : g_bad_impl
    $error("ldw_fifo IMPL must be \"FLOP\" or \"BANKED\", got \"%s\"", IMPL);
  end

endmodule
