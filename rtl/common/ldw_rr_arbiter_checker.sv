// Round-robin arbiter checks
module ldw_rr_arbiter_checker #(
    parameter  int COUNT   = 2,
    localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  COUNT-1:0] request,
    input logic               accept,
    input logic               grant_valid,
    input logic [INDEX_W-1:0] grant_index,
    input logic [  COUNT-1:0] grant_onehot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Only a requester is granted
  a_grant_requested :
  assert property (grant_valid |-> request[grant_index]);

  a_onehot_matches :
  assert property (grant_valid |-> grant_onehot == (COUNT'(1) << grant_index));

  a_no_grant_idle :
  assert property (!grant_valid |-> grant_onehot == '0);

  // A shown grant stays until taken
  a_grant_held :
  assert property (grant_valid && !accept |=> grant_valid && $stable(grant_index));

  a_accept_needs_grant :
  assert property (accept |-> grant_valid);

endmodule

bind ldw_rr_arbiter ldw_rr_arbiter_checker #(
    .COUNT(COUNT)
) u_rr_arbiter_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (request),
    .accept      (accept),
    .grant_valid (grant_valid),
    .grant_index (grant_index),
    .grant_onehot(grant_onehot)
);
