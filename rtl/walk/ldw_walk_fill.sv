// Two-stage fill of one walk context. Stage A takes the slots as they are
// classified from the token register, turns them into prefix sums of the
// quantity each slot would take from the aggressor and marks the first slot
// that stops the sweep whatever the quantity. Stage B compares
// the sums with the remaining quantity R, gives every slot its outcome and
// produces the next R, so only stage B carries state from one bucket to the
// next. Stage B has no register of its own: its result is taken by the back
// end's bucket register. Buckets that arrive after the sweep has stopped are
// dropped.
//
// A dry pass counts trades only. Decrement and cancel stops it like cancel
// newest, because R reduced without a trade can no longer be filled by trades
// alone, and a stopped dry pass is never fillable.
module ldw_walk_fill
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         start,
    input  logic         dry,
    input  qty_t         quantity,
    input  logic         in_valid,
    output logic         in_ready,
    input  walk_bucket_t in_bucket,
    output logic         out_valid,
    input  logic         out_ready,
    output walk_result_t out_result,
    output logic         busy,
    output logic         stopped,
    output qty_t         remaining,
    output logic         exhausted,
    output logic         aggressor_ended,
    output logic         traded,
    output logic         fault
);

  logic                          a_valid;
  walk_sums_t                    a_q;
  walk_sums_t                    a_d;
  walk_result_t                  b_d;
  logic                          b_fire;
  logic                          a_fire;
  qty_t                          remaining_next;
  logic                          stop_next;
  logic                          exhaust_next;
  logic         [SLOT_COUNT-1:0] is_trade;
  logic         [       SUM_W:0] difference     [SLOT_COUNT];

  // Sum of a slot pair as chosen by its consume bits
  function automatic sum_t pair_take(logic [1:0] consume, sum_t first, sum_t second);
    unique case (consume)
      2'b00:   return '0;
      2'b01:   return first;
      2'b10:   return second;
      default: return first + second;
    endcase
  endfunction

  // Stage A. The actions arrive late, behind the filter compares, so the
  // quantities of each slot pair are added before the consume bits pick a
  // sum. That leaves one adder after the pick on every prefix.
  always_comb begin
    sum_t [SLOT_COUNT-1:0] amount;
    sum_t low_take;
    sum_t high_take;
    logic seen;
    a_d = '0;
    a_d.bucket = in_bucket;
    seen = 1'b0;
    for (int p = 0; p < SLOT_COUNT; p++) begin
      slot_action_e action;
      action = in_bucket.slots[p].action;
      amount[p] = SUM_W'(in_bucket.slots[p].quantity);
      a_d.consume[p] = (action == ACT_TRADE) || (!dry && action == ACT_DECREMENT);
      a_d.blocked[p] = seen;
      a_d.stopper[p] = !seen && (action == ACT_CANCEL_NEWEST || action == ACT_CANCEL_BOTH
          || (dry && action == ACT_DECREMENT));
      seen = seen || a_d.stopper[p];
    end

    low_take = pair_take(a_d.consume[1:0], amount[0], amount[1]);
    high_take = pair_take(a_d.consume[3:2], amount[2], amount[3]);

    a_d.prefix[0] = a_d.consume[0] ? amount[0] : '0;
    a_d.prefix[1] = low_take;
    a_d.prefix[2] = low_take + (a_d.consume[2] ? amount[2] : '0);
    a_d.prefix[3] = low_take + high_take;
  end

  // R against the prefix sums
  always_comb begin
    for (int p = 0; p < SLOT_COUNT; p++) begin
      difference[p] = {1'b0, SUM_W'(remaining)} - {1'b0, a_q.prefix[p]};
    end
  end

  // Stage B
  always_comb begin
    logic [SLOT_COUNT-1:0] covers;
    logic [SLOT_COUNT-1:0] spent;
    logic [SLOT_COUNT-1:0] ahead;
    logic [SLOT_COUNT-1:0] reached;
    qty_t left_at[SLOT_COUNT];
    logic stop_reached;
    b_d = '0;
    b_d.bucket = a_q.bucket;
    for (int p = 0; p < SLOT_COUNT; p++) begin
      covers[p] = !difference[p][SUM_W];
      spent[p]  = difference[p][SUM_W] || (difference[p] == '0);
    end

    // R left when the sweep reaches each slot
    left_at[0] = remaining;
    ahead[0]   = remaining != '0;
    for (int p = 1; p < SLOT_COUNT; p++) begin
      left_at[p] = difference[p-1][QTY_W-1:0];
      ahead[p]   = !spent[p-1];
    end

    stop_reached = 1'b0;
    for (int p = 0; p < SLOT_COUNT; p++) begin
      slot_action_e action;
      qty_t quantity_here;
      action = a_q.bucket.slots[p].action;
      quantity_here = a_q.bucket.slots[p].quantity;
      reached[p] = ahead[p] && !a_q.blocked[p] && !a_q.bucket.fault;
      b_d.fills[p].met = reached[p] && action != ACT_HOLE;
      if (reached[p]) begin
        if (a_q.consume[p]) begin
          b_d.fills[p].resting_take = covers[p] ? quantity_here : left_at[p];
          b_d.fills[p].aggressor_take = b_d.fills[p].resting_take;
          b_d.fills[p].resting_end = covers[p];
          b_d.fills[p].aggressor_end = spent[p];
        end else if (!dry) begin
          unique case (action)
            ACT_COVERED, ACT_CANCEL_OLDEST: begin
              b_d.fills[p].resting_take = quantity_here;
              b_d.fills[p].resting_end  = 1'b1;
            end
            ACT_CANCEL_NEWEST: begin
              b_d.fills[p].aggressor_take = left_at[p];
              b_d.fills[p].aggressor_end  = 1'b1;
            end
            ACT_CANCEL_BOTH: begin
              b_d.fills[p].resting_take = quantity_here;
              b_d.fills[p].resting_end = 1'b1;
              b_d.fills[p].aggressor_take = left_at[p];
              b_d.fills[p].aggressor_end = 1'b1;
            end
            default: ;
          endcase
        end
      end
      stop_reached = stop_reached || (reached[p] && a_q.stopper[p]);
    end

    if (a_q.bucket.fault) begin
      remaining_next = remaining;
    end else if (stop_reached || !covers[SLOT_COUNT-1]) begin
      remaining_next = '0;
    end else begin
      remaining_next = difference[SLOT_COUNT-1][QTY_W-1:0];
    end
    exhaust_next = !a_q.bucket.fault && !stop_reached && spent[SLOT_COUNT-1];
    stop_next = a_q.bucket.fault || stop_reached || spent[SLOT_COUNT-1];
    b_d.level_done = stop_next || a_q.bucket.last;
  end

  always_comb begin
    for (int p = 0; p < SLOT_COUNT; p++) begin
      is_trade[p] = b_d.fills[p].met && a_q.bucket.slots[p].action == ACT_TRADE;
    end
  end

  // Pipeline control
  assign b_fire = a_valid && (stopped || out_ready);
  assign a_fire = in_valid && in_ready;
  assign in_ready = !a_valid || b_fire;
  assign out_valid = a_valid && !stopped;
  assign out_result = b_d;
  assign busy = a_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      stopped <= 1'b0;
      remaining <= '0;
      exhausted <= 1'b0;
      aggressor_ended <= 1'b0;
      traded <= 1'b0;
      fault <= 1'b0;
    end else begin
      if (a_fire) begin
        a_valid <= 1'b1;
      end else if (b_fire) begin
        a_valid <= 1'b0;
      end

      if (start) begin
        stopped <= 1'b0;
        remaining <= quantity;
        exhausted <= 1'b0;
        aggressor_ended <= 1'b0;
        traded <= 1'b0;
        fault <= 1'b0;
      end else if (b_fire && !stopped) begin
        stopped <= stop_next;
        remaining <= remaining_next;
        exhausted <= exhaust_next;
        aggressor_ended <= !dry && !a_q.bucket.fault && remaining_next == '0;
        traded <= traded || (!dry && is_trade != '0);
        fault <= a_q.bucket.fault;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_fire) begin
      a_q <= a_d;
    end
  end

endmodule
