// FIFO checks on every event queue of ldw_level_ecc
module ldw_level_ecc_checker
  import ldw_pkg::*;
#(
    parameter  int SOURCE_COUNT               = 7,
    parameter  int MAX_DEPTH                  = 16,
    parameter  int QUEUE_DEPTHS[SOURCE_COUNT] = '{default: MAX_DEPTH},
    localparam int COUNT_W                    = $clog2(MAX_DEPTH + 1)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic       [SOURCE_COUNT-1:0]              source_valid,
    input ecc_event_t [SOURCE_COUNT-1:0]              source_event,
    input logic       [SOURCE_COUNT-1:0]              queue_ready,
    input logic       [SOURCE_COUNT-1:0]              queue_valid,
    input logic       [SOURCE_COUNT-1:0]              queue_pop,
    input ecc_event_t [SOURCE_COUNT-1:0]              queue_event,
    // A queue's count is zero-extended to the widest queue
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [SOURCE_COUNT-1:0][COUNT_W-1:0] queue_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  for (genvar s = 0; s < SOURCE_COUNT; s++) begin : g_source
    localparam int DEPTH = QUEUE_DEPTHS[s];
    localparam int DEPTH_W = $clog2(DEPTH + 1);

    ldw_fifo_checker #(
        .WIDTH($bits(ecc_event_t)),
        .DEPTH(DEPTH),
        .IMPL ("SLOT")
    ) u_queue_checker (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(source_valid[s]),
        .s_ready(queue_ready[s]),
        .s_data (source_event[s]),
        .m_valid(queue_valid[s]),
        .m_ready(queue_pop[s]),
        .m_data (queue_event[s]),
        .count  (queue_count[s][DEPTH_W-1:0])
    );
  end

endmodule

bind ldw_level_ecc ldw_level_ecc_checker #(
    .SOURCE_COUNT(SOURCE_COUNT),
    .MAX_DEPTH   (MAX_DEPTH),
    .QUEUE_DEPTHS(QUEUE_DEPTHS)
) u_ecc_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .source_valid(source_valid),
    .source_event(source_event),
    .queue_ready (queue_ready),
    .queue_valid (queue_valid),
    .queue_pop   (queue_pop),
    .queue_event (queue_event),
    .queue_count (queue_count)
);
