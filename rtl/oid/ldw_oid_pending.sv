// Per-instrument count of order-ID operations in progress. An instrument is
// busy while its count is non-zero or a queued delete row holds it, and
// inserts and lookups of a busy instrument are held back.
module ldw_oid_pending
  import ldw_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int SOURCES = 7,
    parameter int COUNT_W = 6
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic   [    SOURCES-1:0]              add_valid,
    input  instr_t [    SOURCES-1:0]              add_instrument,
    input  logic                                  done_valid,
    input  instr_t                                done_instrument,
    input  logic   [INSTR_COUNT-1:0]              queued,
    output logic   [INSTR_COUNT-1:0]              busy,
    output logic   [INSTR_COUNT-1:0][COUNT_W-1:0] count
);

  for (genvar i = 0; i < INSTR_COUNT; i++) begin : g_instrument
    logic [COUNT_W-1:0] adds;

    always_comb begin
      adds = '0;
      for (int s = 0; s < SOURCES; s++) begin
        if (add_valid[s] && 32'(add_instrument[s]) == i) begin
          adds = adds + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[i] <= '0;
      end else if (done_valid && 32'(done_instrument) == i) begin
        count[i] <= count[i] + adds - 1'b1;
      end else begin
        count[i] <= count[i] + adds;
      end
    end

    assign busy[i] = count[i] != '0 || queued[i];
  end

endmodule
