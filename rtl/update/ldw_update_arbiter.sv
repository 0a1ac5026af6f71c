// Round-robin pick among update contexts, held until the winner is taken
module ldw_update_arbiter #(
    parameter  int COUNT   = 8,
    localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  COUNT-1:0] request,
    input  logic               accept,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] pointer;
  logic               held;
  logic [INDEX_W-1:0] held_index;
  logic               found;
  logic [INDEX_W-1:0] pick;

  // First request at or after the pointer
  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int offset = 0; offset < COUNT; offset++) begin
      logic [INDEX_W:0] wrapped;
      wrapped = {1'b0, pointer} + (INDEX_W + 1)'(offset);
      if (wrapped >= (INDEX_W + 1)'(COUNT)) wrapped = wrapped - (INDEX_W + 1)'(COUNT);
      if (!found && request[wrapped[INDEX_W-1:0]]) begin
        found = 1'b1;
        pick  = wrapped[INDEX_W-1:0];
      end
    end
  end

  // A winner that was not taken keeps the grant, so its payload stays on the port
  assign grant_valid = held || found;
  assign grant_index = held ? held_index : pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
      held <= 1'b0;
      held_index <= '0;
    end else if (grant_valid) begin
      held <= !accept;
      held_index <= grant_index;
      if (accept) begin
        pointer <= (grant_index == INDEX_W'(COUNT - 1)) ? '0 : grant_index + 1'b1;
      end
    end
  end

endmodule
