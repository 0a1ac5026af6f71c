// Free list of level records. Records that were never used come from a
// high-water counter, so nothing needs clearing after reset. Freed records go
// onto a stack in RAM, and a short queue in flops is kept filled from the top
// of the stack so that an allocation never waits on a RAM read.
module ldw_level_pool
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter  int LEVEL_COUNT  = ldw_pkg::LEVEL_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter  int QUEUE_DEPTH  = 4,
    localparam int POOL_COUNT_W = $clog2(LEVEL_COUNT + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          alloc_ready,
    output level_t                        alloc_level,
    input  logic                          alloc_take,
    output logic                          refill_pending,
    input  logic                          push_valid,
    input  level_t                        push_level,
    output logic       [POOL_COUNT_W-1:0] high_water,
    output logic       [POOL_COUNT_W-1:0] free_count,
    input  logic                          refill_block,
    output logic                          stack_loss,
    output logic                          event_valid,
    output ecc_event_t                    event_data
);

  localparam int STACK_ADDR_W = (LEVEL_COUNT > 1) ? $clog2(LEVEL_COUNT) : 1;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int REFILL_LATENCY = 2;
  localparam logic [POOL_COUNT_W-1:0] POOL_SIZE = POOL_COUNT_W'(LEVEL_COUNT);

  logic [POOL_COUNT_W-1:0] stack_count;
  logic fresh_available;
  logic refill;
  logic [REFILL_LATENCY:1] refill_valid;
  logic [STACK_ADDR_W-1:0] refill_address[REFILL_LATENCY:1];
  logic [QUEUE_COUNT_W:0] queue_reserved;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic queue_push;
  // The refill only starts with room in the queue, the bound checker watches ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_valid;
  level_t queue_level;
  logic stack_en;
  logic stack_we;
  logic [STACK_ADDR_W-1:0] stack_addr;
  logic [STACK_ADDR_W-1:0] stack_index;
  logic stack_corrected;
  logic stack_uncorrectable;

  assign fresh_available = high_water != POOL_SIZE;
  assign alloc_ready = fresh_available || queue_valid;
  assign alloc_level = fresh_available ? level_t'(high_water) : queue_level;
  assign refill_pending = stack_count != '0 || refill_valid != '0;

  // Refill while the queue has room for everything in flight
  assign queue_reserved = (QUEUE_COUNT_W + 1)'(queue_count) +
      (QUEUE_COUNT_W + 1)'(refill_valid[1]) + (QUEUE_COUNT_W + 1)'(refill_valid[2]);
  assign refill = !push_valid && !refill_block && stack_count != '0 &&
      queue_reserved < (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_water   <= '0;
      stack_count  <= '0;
      refill_valid <= '0;
    end else begin
      if (alloc_take && fresh_available) begin
        high_water <= high_water + 1'b1;
      end
      if (push_valid) begin
        stack_count <= stack_count + 1'b1;
      end else if (refill) begin
        stack_count <= stack_count - 1'b1;
      end
      refill_valid <= {refill_valid[REFILL_LATENCY-1:1], refill};
    end
  end

  always_ff @(posedge clk) begin
    refill_address[1] <= stack_addr;
    refill_address[2] <= refill_address[1];
  end

  // Stack
  assign stack_en   = push_valid || refill;
  assign stack_we   = push_valid;
  assign stack_addr = push_valid ? STACK_ADDR_W'(stack_count) : STACK_ADDR_W'(stack_count - 1'b1);

  // Freed indices are always below LEVEL_COUNT, so a reduced pool keeps only
  // the index bits in its stack
  ldw_ram_secded #(
      .DEPTH(LEVEL_COUNT),
      .DATA_WIDTH(STACK_ADDR_W),
      .REGISTER_OUTPUT(1'b1)
  ) u_stack (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (stack_en),
      .we           (stack_we),
      .addr         (stack_addr),
      .wdata        (STACK_ADDR_W'(push_level)),
      .rdata        (stack_index),
      .corrected    (stack_corrected),
      .uncorrectable(stack_uncorrectable)
  );

  // A record whose stack entry cannot be decoded is dropped and reported lost,
  // so the pool shrinks by one rather than handing out a wrong index.
  assign queue_push = refill_valid[REFILL_LATENCY] && !stack_uncorrectable;
  assign stack_loss = refill_valid[REFILL_LATENCY] && stack_uncorrectable;

  ldw_fifo #(
      .WIDTH(LEVEL_W),
      .DEPTH(QUEUE_DEPTH),
      .IMPL ("FLOP")
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(queue_ready),
      .s_data (level_t'(stack_index)),
      .m_valid(queue_valid),
      .m_ready(alloc_take && !fresh_available),
      .m_data (queue_level),
      .count  (queue_count)
  );

  assign free_count = (POOL_SIZE - high_water) + stack_count + POOL_COUNT_W'(queue_count) +
      POOL_COUNT_W'(refill_valid[1]) + POOL_COUNT_W'(refill_valid[2]);

  // ECC event
  assign event_valid = refill_valid[REFILL_LATENCY] && (stack_corrected || stack_uncorrectable);
  assign event_data = '{
          uncorrectable: stack_uncorrectable,
          ram_id: RAM_LEVEL_FREE,
          address: RAM_ADDR_W'(refill_address[REFILL_LATENCY]),
          instrument_valid: 1'b0,
          instrument: '0
      };

endmodule
