// Round-robin merge of the two walk contexts onto one valid/ready port. The
// grant stays on a requester that was shown and not yet taken.
module ldw_walk_arbiter #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [      1:0] in_valid,
    output logic [      1:0] in_ready,
    input  logic [WIDTH-1:0] in_data  [2],
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic hold;
  logic held_grant;
  logic last_grant;
  logic grant;

  always_comb begin
    if (hold) begin
      grant = held_grant;
    end else if (in_valid == 2'b11) begin
      grant = !last_grant;
    end else begin
      grant = in_valid[1];
    end
  end

  assign out_valid = in_valid[grant];
  assign out_data = in_data[grant];
  assign in_ready[0] = out_ready && !grant;
  assign in_ready[1] = out_ready && grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
      held_grant <= 1'b0;
      last_grant <= 1'b1;
    end else begin
      hold <= out_valid && !out_ready;
      held_grant <= grant;
      if (out_valid && out_ready) begin
        last_grant <= grant;
      end
    end
  end

endmodule
