// Round-robin share of one outgoing port among the walk contexts
module ldw_walk_share #(
    parameter  int COUNT   = 2,
    parameter  int WIDTH   = 1,
    localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [COUNT-1:0]            in_valid,
    output logic [COUNT-1:0]            in_ready,
    input  logic [COUNT-1:0][WIDTH-1:0] in_data,
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [WIDTH-1:0]            out_data
);

  logic               grant_valid;
  logic [INDEX_W-1:0] grant_index;
  logic [  COUNT-1:0] grant_onehot;

  ldw_rr_arbiter #(
      .COUNT(COUNT)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (in_valid),
      .accept      (out_ready && grant_valid),
      .grant_valid (grant_valid),
      .grant_index (grant_index),
      .grant_onehot(grant_onehot)
  );

  assign out_valid = grant_valid;
  assign out_data  = in_data[grant_index];
  assign in_ready  = out_ready ? grant_onehot : '0;

endmodule
