// Round-robin grant among requesters. The search starts just after the last
// requester that was taken. A grant that was shown and not taken is held, so
// the winner's payload stays on the port until it goes.
module ldw_rr_arbiter #(
    parameter  int COUNT   = 2,
    localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  COUNT-1:0] request,
    input  logic               accept,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index,
    output logic [  COUNT-1:0] grant_onehot
);

  // Requesters above the last one taken win first
  logic [  COUNT-1:0] after_mask;
  logic [  COUNT-1:0] after_request;
  logic               after_found;
  logic [INDEX_W-1:0] after_pick;
  logic               any_found;
  logic [INDEX_W-1:0] any_pick;
  logic [INDEX_W-1:0] last_index;
  logic               held;
  logic [INDEX_W-1:0] held_index;

  always_comb begin
    for (int index = 0; index < COUNT; index++) begin
      after_mask[index] = INDEX_W'(index) > last_index;
    end
  end

  assign after_request = request & after_mask;

  // Lowest set bit of each request vector
  always_comb begin
    after_found = 1'b0;
    after_pick  = '0;
    any_found   = 1'b0;
    any_pick    = '0;
    for (int index = COUNT - 1; index >= 0; index--) begin
      if (after_request[index]) begin
        after_found = 1'b1;
        after_pick  = INDEX_W'(index);
      end
      if (request[index]) begin
        any_found = 1'b1;
        any_pick  = INDEX_W'(index);
      end
    end
  end

  assign grant_valid = held || any_found;
  assign grant_index = held ? held_index : (after_found ? after_pick : any_pick);

  always_comb begin
    grant_onehot = '0;
    grant_onehot[grant_index] = grant_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_index <= INDEX_W'(COUNT - 1);
      held <= 1'b0;
      held_index <= '0;
    end else if (grant_valid) begin
      held <= !accept;
      held_index <= grant_index;
      if (accept) begin
        last_index <= grant_index;
      end
    end
  end

endmodule
