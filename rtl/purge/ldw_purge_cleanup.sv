// Recovery cleanup. Once a recovery filter's pass is over we raise both
// sweeps with its mask, wait until both servers are done, drop the requests
// and wait for both dones to fall before the filter may finish. Recoveries
// take their turn oldest first. The level server runs its cleanup through
// the purge's request path, so the purge's level port must be idle when a
// cleanup starts and stays closed until it ends.
module ldw_purge_cleanup
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
#(
    // Reduced size shadows the package's full size on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    input  logic                                             level_quiet,
    output logic                                             level_closed,
    input  filter_mask_t                                     cleaning,
    input  filter_age_t                                      older,
    input  logic         [FILTER_COUNT-1:0][INSTR_COUNT-1:0] masks,
    output filter_mask_t                                     cleaned,

    ldw_sweep_if.client oid_sweep,
    ldw_sweep_if.client level_sweep
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_SWEEP,
    C_RELEASE
  } cleanup_state_e;

  cleanup_state_e                   state;
  logic           [   FILTER_W-1:0] slot;
  logic           [INSTR_COUNT-1:0] mask;
  logic                             oid_active;
  logic                             level_active;
  logic                             oid_seen;
  logic                             level_seen;
  logic                             pick_valid;
  logic           [   FILTER_W-1:0] pick;

  // Oldest recovery waiting for its cleanup
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int f = FILTER_COUNT - 1; f >= 0; f--) begin
      if (cleaning[f] && (cleaning & older[f]) == '0) begin
        pick_valid = 1'b1;
        pick = FILTER_W'(f);
      end
    end
  end

  // Four-phase with both servers. Each request drops as soon as its own
  // server is done, so the faster server returns to idle early.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= C_IDLE;
      slot         <= '0;
      oid_active   <= 1'b0;
      level_active <= 1'b0;
      oid_seen     <= 1'b0;
      level_seen   <= 1'b0;
    end else begin
      unique case (state)
        C_IDLE: begin
          if (pick_valid && level_quiet) begin
            state        <= C_SWEEP;
            slot         <= pick;
            oid_active   <= 1'b1;
            level_active <= 1'b1;
            oid_seen     <= 1'b0;
            level_seen   <= 1'b0;
          end
        end
        C_SWEEP: begin
          if (oid_active && oid_sweep.done) begin
            oid_active <= 1'b0;
            oid_seen   <= 1'b1;
          end
          if (level_active && level_sweep.done) begin
            level_active <= 1'b0;
            level_seen   <= 1'b1;
          end
          if ((oid_seen || oid_sweep.done) && (level_seen || level_sweep.done)) begin
            state <= C_RELEASE;
          end
        end
        C_RELEASE: begin
          if (!oid_sweep.done && !level_sweep.done) state <= C_IDLE;
        end
        default: state <= C_IDLE;
      endcase
    end
  end

  // The mask is held from the request until the next cleanup starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '0;
    end else if (state == C_IDLE && pick_valid && level_quiet) begin
      mask <= masks[pick];
    end
  end

  assign level_closed = state != C_IDLE;

  assign oid_sweep.active = oid_active;
  assign oid_sweep.mask = (1 << INSTR_W)'(mask);
  assign level_sweep.active = level_active;
  assign level_sweep.mask = (1 << INSTR_W)'(mask);

  always_comb begin
    cleaned = '0;
    if (state == C_RELEASE && !oid_sweep.done && !level_sweep.done) cleaned[slot] = 1'b1;
  end

endmodule
