// Instruments whose levels may hold a mergeable pair. A bucket write that
// clears a status word marks its instrument, and the mark stays until the
// scan has brought every level past the worker once after it, so a quiet
// book is compacted at most twice more and then left alone.
module ldw_purge_holes
  import ldw_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int PORTS       = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic   [      PORTS-1:0] hole_valid,
    input  instr_t [      PORTS-1:0] hole_instrument,
    input  logic                     turn_done,
    output logic   [INSTR_COUNT-1:0] may_merge
);

  logic [INSTR_COUNT-1:0] marked;
  logic [INSTR_COUNT-1:0] this_turn;
  logic [INSTR_COUNT-1:0] last_turn;

  always_comb begin
    marked = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < INSTR_COUNT; i++) begin
        if (hole_valid[p] && 32'(hole_instrument[p]) == i) marked[i] = 1'b1;
      end
    end
  end

  // A mark made during a turn may come after its level went by, so it is
  // kept for the whole of the next turn as well
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      this_turn <= '0;
      last_turn <= '0;
    end else if (turn_done) begin
      this_turn <= marked;
      last_turn <= this_turn | marked;
    end else begin
      this_turn <= this_turn | marked;
    end
  end

  assign may_merge = this_turn | last_turn;

endmodule
