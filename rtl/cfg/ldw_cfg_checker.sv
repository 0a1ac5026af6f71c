// Configuration assertions
module ldw_cfg_checker
  import ldw_pkg::*;
#(
    // Reduced size shadows the package's full size on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT
    /* verilator lint_on VARHIDDEN */
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            awready,
    input logic                            wready,
    input logic                            arready,
    input logic                            bvalid,
    input logic                            bready,
    input logic          [            1:0] bresp,
    input logic                            rvalid,
    input logic                            rready,
    input logic          [AXIL_DATA_W-1:0] rdata,
    input logic          [            1:0] rresp,
    input logic                            irq_error,
    input logic                            clear_done,
    input logic                            commit_pending,
    input logic                            commit_apply,
    input logic                            cmd_valid,
    input logic                            cmd_ready,
    input instr_t                          cmd_instrument,
    input reanchor_cmd_t                   cmd,
    input logic                            sequenced,
    input logic                            result_valid,
    input logic                            reanchor_passed,
    input logic                            reanchor_busy,
    input logic                            reanchor_sent,
    input logic                            commit_request,
    input logic                            commit_behind,
    input logic                            commit_blocked,
    input logic                            held_pop,
    input logic                            held_left,
    input int                              ahead,
    input int                              held_count,
    input logic          [            4:0] errlog_count,
    input logic          [INSTR_COUNT-1:0] fault_halt,
    input logic          [INSTR_COUNT-1:0] fault_halt_mask,
    input logic                            recovery_open,
    input logic                            shared_fault
);

  // Ports quiet in reset
  assert property (@(posedge clk)
      !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid && !irq_error);

  // Responses hold under backpressure
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  // Commit only after the clear and only when asked
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |-> clear_done);
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> commit_pending);

  // Re-anchor command
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ) && $stable(
      cmd_instrument
  ));
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> clear_done);
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> reanchor_busy);

  // Messages counted ahead are still in the ingress
  assert property (@(posedge clk) disable iff (!rst_n) ahead <= held_count);
  assert property (@(posedge clk) disable iff (!rst_n) ahead != 0 |-> reanchor_busy);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> ahead == 0);
  assert property (@(posedge clk) disable iff (!rst_n) ##1 held_left == $past(held_pop));

  // Commit order against the re-anchor. A commit written before GO has
  // applied by the time the command is offered, and none applies from the
  // take until dispatch shows the re-anchor past its snapshot.
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !commit_request);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_apply |-> !(commit_blocked && reanchor_sent));
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      commit_request
  ) |-> !$past(
      commit_blocked
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_behind && !commit_blocked |=> commit_request && !commit_behind);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_request && commit_blocked |-> !reanchor_sent);

  // No commit applies from the take until dispatch has sequenced the
  // re-anchor, and the pulse comes once, ahead of the result
  logic awaiting_sequence;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaiting_sequence <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      awaiting_sequence <= 1'b1;
    end else if (sequenced) begin
      awaiting_sequence <= 1'b0;
    end
  end

  a_no_commit_before_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> !awaiting_sequence);

  a_sequenced_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) sequenced |-> awaiting_sequence);

  a_result_after_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> reanchor_passed);

  // Dispatch holds the next command back for at least the cycle after a take
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |=> !cmd_ready);

  // Fault halts. The mask is the next value, no halt drops while a recovery
  // is open, and a shared fault halts every instrument.
  a_halt_mask_next :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 fault_halt == $past(fault_halt_mask));

  a_halt_kept_in_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
      recovery_open |-> (fault_halt & ~fault_halt_mask) == '0);

  a_shared_halts_all :
  assert property (@(posedge clk) disable iff (!rst_n) shared_fault |-> &fault_halt_mask);

  // Error log bound
  assert property (@(posedge clk) disable iff (!rst_n) errlog_count <= 5'd16);

endmodule

bind ldw_cfg ldw_cfg_checker #(
    .INSTR_COUNT(INSTR_COUNT)
) u_cfg_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .awready        (s_axil_awready),
    .wready         (s_axil_wready),
    .arready        (s_axil_arready),
    .bvalid         (s_axil_bvalid),
    .bready         (s_axil_bready),
    .bresp          (s_axil_bresp),
    .rvalid         (s_axil_rvalid),
    .rready         (s_axil_rready),
    .rdata          (s_axil_rdata),
    .rresp          (s_axil_rresp),
    .irq_error      (irq_error),
    .clear_done     (clear_done),
    .commit_pending (tables.commit_pending),
    .commit_apply   (tables.commit_apply),
    .cmd_valid      (reanchor.cmd_valid),
    .cmd_ready      (reanchor.cmd_ready),
    .cmd_instrument (reanchor.cmd_instrument),
    .cmd            (reanchor.cmd),
    .sequenced      (reanchor.sequenced),
    .result_valid   (reanchor.result_valid),
    .reanchor_passed(reanchor_passed),
    .reanchor_busy  (reanchor_busy),
    .reanchor_sent  (reanchor_sent),
    .commit_request (commit_request),
    .commit_behind  (commit_behind),
    .commit_blocked (commit_blocked),
    .held_pop       (held_pop),
    .held_left      (held_left),
    .ahead          (int'(ahead)),
    .held_count     (int'(held_count)),
    .errlog_count   (u_errlog.count),
    .fault_halt     (u_tables.fault_halt),
    .fault_halt_mask(fault_halt_mask),
    .recovery_open  (recovery_open),
    .shared_fault   (shared_fault)
);
