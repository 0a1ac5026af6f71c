// STP classifier assertions
module ldw_stp_checker
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          valid,
    input scope_e                        scope,
    input policy_e                       policy,
    input part_t                         participant,
    input firm_t                         firm,
    input stp_key_t                      stp_key,
    input slot_attr_t   [SLOT_COUNT-1:0] attr,
    input slot_status_t [SLOT_COUNT-1:0] status,
    input slot_action_e [SLOT_COUNT-1:0] action
);

  logic [SLOT_COUNT-1:0] own;

  // Ownership, from the scope table
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (scope == SCOPE_PARTICIPANT) begin
        own[s] = attr[s].participant == participant;
      end else if (scope == SCOPE_FIRM) begin
        own[s] = attr[s].firm == firm;
      end else begin
        own[s] = stp_key != '0 && attr[s].stp_key == stp_key;
      end
    end
  end

  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_slot
    // Holes and live slots
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !status[s].valid |-> action[s] == ACT_HOLE);
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && status[s].valid |-> action[s] != ACT_HOLE);

    // Own slot under skip
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && status[s].valid && own[s] && policy == POL_SKIP
        |-> action[s] inside {ACT_SKIP, ACT_COVERED});

    // Key 0 in group scope
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && scope == SCOPE_STP_GROUP && stp_key == '0
        |-> action[s] inside {ACT_HOLE, ACT_COVERED, ACT_TRADE});
  end

endmodule

// ldw_stp has no clock, so the checker sits in the walk context and watches
// the classifier ports there, sampled while a bucket waits at the FIFO head.
bind ldw_walk_context ldw_stp_checker u_stp_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (head_valid),
    .scope      (command.scope),
    .policy     (command.policy),
    .participant(command.participant),
    .firm       (command.firm),
    .stp_key    (command.stp_key),
    .attr       (head.word.attr),
    .status     (head.word.status),
    .action     (actions)
);
