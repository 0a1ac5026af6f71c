// Level server: every request is answered within a bounded time
module ldw_level_formal
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    parameter int SHORT_LIMIT = 56,
    parameter int LONG_LIMIT  = 59
) (
    input logic                        clk,
    input logic       [PORT_COUNT-1:0] req_valid,
    input level_req_t [PORT_COUNT-1:0] req,
    input logic       [PORT_COUNT-1:0] rsp_ready,
    input logic       [PORT_COUNT-1:0] pick
);

  localparam int COUNT_W = 4;
  localparam int AGE_W = 7;

  ldw_level_if upd_if ();
  ldw_level_if walk_if ();
  ldw_level_if prg_if ();
  ldw_ecc_if ecc_if ();
  ldw_sweep_if sweep_if ();
  logic clear_done;
  // The cleanup is not part of this proof
  assign sweep_if.active = 1'b0;
  assign sweep_if.mask   = '0;

  // Losses are reported, not proved here
  /* verilator lint_off UNUSEDSIGNAL */
  logic  level_loss_valid;
  loss_t level_loss;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset in the first cycle. The clear ends four cycles later, so depth 66
  // decides every next or delete taken in the first two cycles after it and
  // every other request taken in the first five.
  logic  initial_cycle = 1'b1;
  logic  rst_n;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  assign rst_n = !initial_cycle;

  assign upd_if.req_valid = req_valid[PORT_UPD];
  assign upd_if.req = req[PORT_UPD];
  assign upd_if.rsp_ready = rsp_ready[PORT_UPD];
  assign walk_if.req_valid = req_valid[PORT_WALK];
  assign walk_if.req = req[PORT_WALK];
  assign walk_if.rsp_ready = rsp_ready[PORT_WALK];
  assign prg_if.req_valid = req_valid[PORT_PRG];
  assign prg_if.req = req[PORT_PRG];
  assign prg_if.rsp_ready = rsp_ready[PORT_PRG];

  ldw_level #(
      .INSTR_COUNT(2),
      .LEVEL_COUNT(4),
      .LEVEL_SETS (2)
  ) u_level (
      .clk             (clk),
      .rst_n           (rst_n),
      .upd             (upd_if),
      .walk            (walk_if),
      .prg             (prg_if),
      .clear_done      (clear_done),
      .ecc             (ecc_if),
      .sweep           (sweep_if),
      .level_loss_valid(level_loss_valid),
      .level_loss      (level_loss)
  );

  // Operations each client sends
  always_comb begin
    assume (req[PORT_UPD].op inside {LVL_LOOKUP, LVL_CREATE, LVL_DELETE, LVL_READ, LVL_WRITE, LVL_BEST,
                                     LVL_NEXT, LVL_RANGE, LVL_SET_ANCHOR});
    assume (req[PORT_WALK].op inside {LVL_READ, LVL_NEXT, LVL_WRITE, LVL_DELETE});
    assume (req[PORT_PRG].op inside {LVL_READ, LVL_HOLD});
  end

  // Answer time of one request per port, picked freely. Every cycle counts
  // but those of ECC hold or set repair hold and those in which the port
  // refuses an answer. The RAM stand-ins are cut free in the script, so every
  // status, search result, ECC hold and set repair can occur.
  logic [PORT_COUNT-1:0] take;
  logic [PORT_COUNT-1:0] pop;
  logic [PORT_COUNT-1:0] refused;
  logic [PORT_COUNT-1:0] rsp_valid;
  logic hold;

  assign take = {
    prg_if.req_valid && prg_if.req_ready,
    walk_if.req_valid && walk_if.req_ready,
    upd_if.req_valid && upd_if.req_ready
  };
  assign rsp_valid = {prg_if.rsp_valid, walk_if.rsp_valid, upd_if.rsp_valid};
  assign pop = rsp_valid & rsp_ready;
  assign refused = rsp_valid & ~rsp_ready;
  assign hold = u_level.ecc_hold || u_level.repair_hold;

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_port
    logic [COUNT_W-1:0] outstanding;
    logic               tracked;
    logic               long_op;
    logic [COUNT_W-1:0] ahead;
    logic [  AGE_W-1:0] age;
    logic               answer;

    assign answer = tracked && ahead == '0 && rsp_valid[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding <= '0;
        tracked <= 1'b0;
        long_op <= 1'b0;
        ahead <= '0;
        age <= '0;
      end else begin
        outstanding <= outstanding + COUNT_W'(take[p]) - COUNT_W'(pop[p]);

        if (tracked) begin
          if (answer) begin
            tracked <= 1'b0;
          end
          if (pop[p] && ahead != '0) begin
            ahead <= ahead - 1'b1;
          end
          if (!hold && !refused[p] && age != '1) begin
            age <= age + 1'b1;
          end
        end else if (take[p] && pick[p]) begin
          tracked <= 1'b1;
          long_op <= is_long(req[p].op);
          ahead <= outstanding - COUNT_W'(pop[p]);
          age <= AGE_W'(1);
        end
      end
    end

    always_comb begin
      if (rst_n && tracked && !answer) begin
        assert (int'(age) < (long_op ? LONG_LIMIT : SHORT_LIMIT));
      end
    end
  end

  // Free RAM outputs reach the server
  always_comb begin
    if (rst_n) begin
      cover (u_level.ecc_hold);
      cover (u_level.repair_hold);
      cover (upd_if.rsp_valid && upd_if.rsp.status == LVL_FAULT);
      cover (walk_if.rsp_valid && walk_if.rsp.status == LVL_OK && walk_if.rsp.record != '0);
    end
  end

endmodule
