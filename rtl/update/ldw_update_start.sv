// Load step of the message executor. The state and requests of a message's
// first phase are written into its context as the token is loaded, while a
// record of that phase (a reject or a mass-cancel ack) is built here and held
// for one cycle before it goes to the record queue. The engine and the next
// load wait for that cycle, so the queue always has room for it.
module ldw_update_start
  import ldw_pkg::*;
  import ldw_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   load,
    input token_t token,

    output logic      rec_valid,
    output tag_t      rec_tag,
    output rec_beat_t rec
);

  // Only the record of the phase is built here
  /* verilator lint_off UNUSEDSIGNAL */
  state_e first_state;
  order_t first_order;
  phase_t first_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  ldw_update_first u_first (
      .token     (token),
      .state_next(first_state),
      .next      (first_order),
      .phase     (first_phase)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= load && first_phase.rec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      rec_tag <= token.tag;
      rec <= first_phase.rec;
    end
  end

endmodule
