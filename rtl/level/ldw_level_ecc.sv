// Merges the ECC events of the level RAMs onto one event port. Each RAM has
// its own event queue, and the queues are drained round robin through an
// output register at one event per cycle. The port has no ready, so we keep
// the queues from filling by holding the issue stage instead: hold rises
// while any queue holds two or more events. Each queue is sized for one event
// plus every event that operations already issued can still push into it.
module ldw_level_ecc
  import ldw_pkg::*;
#(
    parameter  int SOURCE_COUNT               = 7,
    parameter  int MAX_DEPTH                  = 16,
    parameter  int QUEUE_DEPTHS[SOURCE_COUNT] = '{default: MAX_DEPTH},
    localparam int COUNT_W                    = $clog2(MAX_DEPTH + 1),
    localparam int SOURCE_W                   = (SOURCE_COUNT > 1) ? $clog2(SOURCE_COUNT) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic       [SOURCE_COUNT-1:0] source_valid,
    input  ecc_event_t [SOURCE_COUNT-1:0] source_event,
    output logic                          hold,
    output logic                          out_valid,
    output ecc_event_t                    out_event,
    output logic       [             7:0] dropped_count
);

  // Queues
  logic       [SOURCE_COUNT-1:0]              queue_ready;
  logic       [SOURCE_COUNT-1:0]              queue_valid;
  ecc_event_t [SOURCE_COUNT-1:0]              queue_event;
  logic       [SOURCE_COUNT-1:0]              queue_pop;
  logic       [SOURCE_COUNT-1:0][COUNT_W-1:0] queue_count;
  logic       [SOURCE_COUNT-1:0]              dropped;

  for (genvar s = 0; s < SOURCE_COUNT; s++) begin : g_source
    localparam int DEPTH = QUEUE_DEPTHS[s];

    logic [$clog2(DEPTH + 1)-1:0] count;

    ldw_fifo #(
        .WIDTH($bits(ecc_event_t)),
        .DEPTH(DEPTH),
        .IMPL ("FLOP")
    ) u_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(source_valid[s]),
        .s_ready(queue_ready[s]),
        .s_data (source_event[s]),
        .m_valid(queue_valid[s]),
        .m_ready(queue_pop[s]),
        .m_data (queue_event[s]),
        .count  (count)
    );

    assign queue_count[s] = COUNT_W'(count);
  end

  assign dropped = source_valid & ~queue_ready;

  // Issue hold
  always_comb begin
    hold = 1'b0;
    for (int s = 0; s < SOURCE_COUNT; s++) begin
      if (queue_count[s] > COUNT_W'(1)) begin
        hold = 1'b1;
      end
    end
  end

  // Round robin
  logic [SOURCE_W-1:0] last_source;
  logic [SOURCE_W-1:0] pick;

  always_comb begin
    queue_pop = '0;
    pick = '0;
    for (int offset = SOURCE_COUNT; offset >= 1; offset--) begin
      int s;
      s = (int'(last_source) + offset) % SOURCE_COUNT;
      if (queue_valid[s]) begin
        queue_pop = SOURCE_COUNT'(1) << s;
        pick = SOURCE_W'(s);
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      last_source <= '0;
      dropped_count <= '0;
    end else begin
      out_valid <= queue_pop != '0;
      if (queue_pop != '0) begin
        last_source <= pick;
      end
      if (dropped != '0 && dropped_count != '1) begin
        dropped_count <= dropped_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_event <= queue_event[pick];
  end

endmodule
