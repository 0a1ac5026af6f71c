// Walk ports of the message executor. A context that asks for a sweep is
// granted round robin and bound to whichever walk port is free until that
// port's response returns. The command is built from the context's token and
// order as the port is bound, so it leaves from a register.
module ldw_update_walk_port
  import ldw_pkg::*;
  import ldw_update_pkg::*;
  import ldw_update_step_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ldw_walk_if.update walk0,
    ldw_walk_if.update walk1,

    input  logic      [TAG_COUNT-1:0] ctx_walk_request,
    input  token_t    [TAG_COUNT-1:0] ctx_tok,
    input  order_t    [TAG_COUNT-1:0] ctx_order,
    output logic      [TAG_COUNT-1:0] ctx_walk_grant,
    output logic      [TAG_COUNT-1:0] ctx_walk_rsp_valid,
    output walk_rsp_t [TAG_COUNT-1:0] ctx_walk_rsp
);

  logic                       walk_grant_valid;
  tag_t                       walk_grant;
  logic      [ TAG_COUNT-1:0] walk_onehot;
  logic                       walk_assign;
  logic                       walk_to_second;
  logic      [WALK_COUNT-1:0] walk_busy;
  logic      [WALK_COUNT-1:0] walk_pending;
  tag_t      [WALK_COUNT-1:0] walk_owner;
  walk_cmd_t [WALK_COUNT-1:0] walk_cmd;
  logic      [WALK_COUNT-1:0] walk_cmd_taken;
  logic      [WALK_COUNT-1:0] walk_rsp_taken;

  ldw_rr_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_walk_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ctx_walk_request),
      .accept      (walk_assign),
      .grant_valid (walk_grant_valid),
      .grant_index (walk_grant),
      .grant_onehot(walk_onehot)
  );

  assign walk_assign = walk_grant_valid && (walk_busy != '1);
  assign walk_to_second = walk_busy[0];
  assign ctx_walk_grant = walk_assign ? walk_onehot : '0;

  assign walk0.cmd_valid = walk_pending[0];
  assign walk0.cmd = walk_cmd[0];
  assign walk0.rsp_ready = 1'b1;
  assign walk1.cmd_valid = walk_pending[1];
  assign walk1.cmd = walk_cmd[1];
  assign walk1.rsp_ready = 1'b1;

  assign walk_cmd_taken = {walk1.cmd_valid && walk1.cmd_ready, walk0.cmd_valid && walk0.cmd_ready};
  assign walk_rsp_taken = {walk1.rsp_valid && walk_busy[1], walk0.rsp_valid && walk_busy[0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy <= '0;
      walk_pending <= '0;
      walk_owner <= '0;
    end else begin
      for (int w = 0; w < WALK_COUNT; w++) begin
        if (walk_cmd_taken[w]) walk_pending[w] <= 1'b0;
        if (walk_rsp_taken[w]) walk_busy[w] <= 1'b0;
      end
      if (walk_assign) begin
        walk_busy[walk_to_second] <= 1'b1;
        walk_pending[walk_to_second] <= 1'b1;
        walk_owner[walk_to_second] <= walk_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_assign) begin
      walk_cmd[walk_to_second] <=
          walk_command(walk_grant, ctx_tok[walk_grant], ctx_order[walk_grant]);
    end
  end

  for (genvar t = 0; t < TAG_COUNT; t++) begin : g_walk_return
    assign ctx_walk_rsp_valid[t] = (walk_rsp_taken[0] && walk_owner[0] == TAG_W'(t))
        || (walk_rsp_taken[1] && walk_owner[1] == TAG_W'(t));
    assign ctx_walk_rsp[t] = (walk_rsp_taken[1] && walk_owner[1] == TAG_W'(t))
        ? walk1.rsp : walk0.rsp;
  end


endmodule
