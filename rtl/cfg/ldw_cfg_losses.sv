// Storage loss counters. Purge, the level server and the bucket store can
// each report a loss in the same cycle, so we add their counts into one step
// per counter and add the step a cycle later. The counters saturate rather
// than wrap, and only reset clears them.
module ldw_cfg_losses
  import ldw_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      lost_valid,
    input  logic  [CHAIN_COUNT_W-1:0] lost_buckets,
    input  logic  [LEVEL_COUNT_W-1:0] lost_orders,
    input  logic                      oid_entry_lost,
    input  logic                      level_loss_valid,
    input  loss_t                     level_loss,
    input  logic                      bucket_loss_valid,
    input  loss_t                     bucket_loss,
    output logic  [  AXIL_DATA_W-1:0] bucket_losses,
    output logic  [  AXIL_DATA_W-1:0] order_losses,
    output logic  [  AXIL_DATA_W-1:0] entry_losses,
    output logic  [  AXIL_DATA_W-1:0] level_losses
);

  localparam int LOSS_BUCKET_W = BUCKET_W + 1;
  localparam int BUCKET_STEP_W = ((CHAIN_COUNT_W > LOSS_BUCKET_W) ? CHAIN_COUNT_W : LOSS_BUCKET_W) + 2;
  localparam int ORDER_STEP_W = LEVEL_COUNT_W + 1;

  function automatic logic [AXIL_DATA_W-1:0] saturating_add(logic [AXIL_DATA_W-1:0] count,
                                                            logic [AXIL_DATA_W-1:0] step);
    logic [AXIL_DATA_W:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[AXIL_DATA_W] ? '1 : sum[AXIL_DATA_W-1:0];
  endfunction

  // Steps of one cycle from every source
  logic [BUCKET_STEP_W-1:0] bucket_step_next;
  logic [ ORDER_STEP_W-1:0] order_step_next;
  logic                     level_step_next;

  always_comb begin
    bucket_step_next = '0;
    order_step_next  = '0;
    if (lost_valid) begin
      bucket_step_next = BUCKET_STEP_W'(lost_buckets);
      order_step_next  = ORDER_STEP_W'(lost_orders);
    end
    if (level_loss_valid) begin
      bucket_step_next = bucket_step_next + BUCKET_STEP_W'(level_loss.buckets);
      order_step_next  = order_step_next + ORDER_STEP_W'(level_loss.orders);
    end
    if (bucket_loss_valid) begin
      bucket_step_next = bucket_step_next + BUCKET_STEP_W'(bucket_loss.buckets);
    end
    level_step_next = level_loss_valid && level_loss.level;
  end

  logic [BUCKET_STEP_W-1:0] bucket_step;
  logic [ ORDER_STEP_W-1:0] order_step;
  logic                     entry_step;
  logic                     level_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket_step <= '0;
      order_step <= '0;
      entry_step <= 1'b0;
      level_step <= 1'b0;
      bucket_losses <= '0;
      order_losses <= '0;
      entry_losses <= '0;
      level_losses <= '0;
    end else begin
      bucket_step <= bucket_step_next;
      order_step <= order_step_next;
      entry_step <= oid_entry_lost;
      level_step <= level_step_next;
      bucket_losses <= saturating_add(bucket_losses, AXIL_DATA_W'(bucket_step));
      order_losses <= saturating_add(order_losses, AXIL_DATA_W'(order_step));
      entry_losses <= saturating_add(entry_losses, AXIL_DATA_W'(entry_step));
      level_losses <= saturating_add(level_losses, AXIL_DATA_W'(level_step));
    end
  end

  // The bucket store reports bucket counts only
  logic unused_loss_fields;
  assign unused_loss_fields = ^{bucket_loss.level, bucket_loss.orders};

endmodule
