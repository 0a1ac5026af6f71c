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

  // Each queue keeps its events in slots written once and read by a one-hot
  // pointer, so the head is an AND-OR of the slots rather than a binary mux.
  for (genvar s = 0; s < SOURCE_COUNT; s++) begin : g_source
    localparam int DEPTH = QUEUE_DEPTHS[s];
    localparam int DEPTH_W = $clog2(DEPTH + 1);

    ecc_event_t slots[DEPTH];
    logic [DEPTH-1:0] write_slot;
    logic [DEPTH-1:0] read_slot;
    logic [DEPTH_W-1:0] count;
    logic [DEPTH_W-1:0] next_count;
    logic not_full;
    logic not_empty;
    logic push;

    assign queue_ready[s] = not_full && rst_n;
    assign queue_valid[s] = not_empty && rst_n;
    assign push = source_valid[s] && queue_ready[s];

    always_comb begin
      next_count = count;
      if (push && !queue_pop[s]) begin
        next_count = count + 1'b1;
      end else if (queue_pop[s] && !push) begin
        next_count = count - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_slot <= DEPTH'(1);
        read_slot <= DEPTH'(1);
        count <= '0;
        not_full <= 1'b1;
        not_empty <= 1'b0;
      end else begin
        if (push) begin
          write_slot <= {write_slot[DEPTH-2:0], write_slot[DEPTH-1]};
        end
        if (queue_pop[s]) begin
          read_slot <= {read_slot[DEPTH-2:0], read_slot[DEPTH-1]};
        end
        count <= next_count;
        not_full <= next_count != DEPTH_W'(DEPTH);
        not_empty <= next_count != '0;
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && write_slot[i]) begin
          slots[i] <= source_event[s];
        end
      end
    end

    always_comb begin
      queue_event[s] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        queue_event[s] |= read_slot[i] ? slots[i] : '0;
      end
    end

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

  // With no pop the register loads the head of source 0, as a binary pick of
  // zero would
  logic [SOURCE_COUNT-1:0] pick_slot;
  ecc_event_t picked_event;

  assign pick_slot = (queue_pop != '0) ? queue_pop : SOURCE_COUNT'(1);

  always_comb begin
    picked_event = '0;
    for (int s = 0; s < SOURCE_COUNT; s++) begin
      picked_event |= pick_slot[s] ? queue_event[s] : '0;
    end
  end

  always_ff @(posedge clk) begin
    out_event <= picked_event;
  end

endmodule
