// Recovery cleanup of the level server. While the client holds active, we
// send our own operations through the purge port, which the purge leaves idle
// during its cleanup: one set sweep per set index, which clears the hash
// entries of masked instruments from both banks, and then one side sweep per
// side row of a masked instrument. They take their turn with the other ports,
// so other instruments keep trading. Done rises once every answer is back.
module ldw_level_sweep
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    parameter int LEVEL_SETS = ldw_pkg::LEVEL_SETS,
    /* verilator lint_on VARHIDDEN */
    localparam int INSTR_ADDR_W = (INSTR_COUNT > 1) ? $clog2(INSTR_COUNT) : 1,
    localparam int SIDE_ROWS = 2 * INSTR_COUNT,
    localparam int SET_COUNT_W = $clog2(LEVEL_SETS + 1),
    localparam int ROW_COUNT_W = $clog2(SIDE_ROWS + 1),
    localparam int OUTSTANDING_W = 5
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
           ldw_sweep_if.server                     sweep,
    output logic                                   active,
    output logic                                   req_valid,
    output level_req_t                             req,
    input  logic                                   req_ready,
    input  logic                                   rsp_taken,
    // Read by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    output logic               [OUTSTANDING_W-1:0] outstanding
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    SWEEP_IDLE,
    SWEEP_SETS,
    SWEEP_SIDES,
    SWEEP_DRAIN,
    SWEEP_DONE
  } sweep_state_e;

  sweep_state_e state;
  logic [SET_COUNT_W-1:0] set_index;
  logic [ROW_COUNT_W-1:0] row_index;
  instr_t row_instrument;
  logic row_masked;
  logic sent;

  assign active = state != SWEEP_IDLE;
  assign sweep.done = state == SWEEP_DONE;

  // Side row of the row counter. Only served instruments have side rows.
  assign row_instrument = instr_t'(row_index >> 1);
  assign row_masked = sweep.mask[row_instrument[INSTR_ADDR_W-1:0]];

  always_comb begin
    req = '0;
    req_valid = 1'b0;
    if (state == SWEEP_SETS) begin
      req_valid = 1'b1;
      req.op = LVL_SWEEP_SET;
      req.price = price_t'(set_index);
    end else if (state == SWEEP_SIDES) begin
      req_valid = row_masked;
      req.op = LVL_SWEEP_SIDE;
      req.instrument = row_instrument;
      req.side = side_e'(row_index[0]);
    end
  end

  assign sent = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SWEEP_IDLE;
      set_index <= '0;
      row_index <= '0;
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(sent) - OUTSTANDING_W'(rsp_taken);
      case (state)
        SWEEP_IDLE: begin
          set_index <= '0;
          row_index <= '0;
          if (sweep.active) state <= SWEEP_SETS;
        end
        SWEEP_SETS: begin
          if (sent) begin
            set_index <= set_index + 1'b1;
            if (set_index == SET_COUNT_W'(LEVEL_SETS - 1)) state <= SWEEP_SIDES;
          end
        end
        SWEEP_SIDES: begin
          if (sent || !row_masked) begin
            row_index <= row_index + 1'b1;
            if (row_index == ROW_COUNT_W'(SIDE_ROWS - 1)) state <= SWEEP_DRAIN;
          end
        end
        SWEEP_DRAIN: begin
          if (outstanding == '0) state <= SWEEP_DONE;
        end
        SWEEP_DONE: begin
          if (!sweep.active) state <= SWEEP_IDLE;
        end
        default: state <= SWEEP_IDLE;
      endcase
    end
  end

endmodule
