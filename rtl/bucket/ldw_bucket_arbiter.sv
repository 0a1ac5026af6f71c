// Bucket port arbiter. One access is granted per cycle in a fixed order:
// walk writes, internal write-backs, an urgent free-list refill, starved
// update and purge requests, walk reads (round robin), update, purge and an
// idle-cycle refill. A ready output says whether that requester would win if
// it asked, so no ready depends on its own valid.
module ldw_bucket_arbiter
  import ldw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walk ports
    input  logic [WALK_COUNT-1:0] walk_write_valid,
    input  logic [WALK_COUNT-1:0] walk_write_eligible,
    input  logic [WALK_COUNT-1:0] walk_read_valid,
    input  logic [WALK_COUNT-1:0] walk_read_eligible,
    output logic [WALK_COUNT-1:0] walk_write_ready,
    output logic [WALK_COUNT-1:0] walk_read_ready,
    output logic [WALK_COUNT-1:0] walk_write_grant,
    output logic [WALK_COUNT-1:0] walk_read_grant,

    // Update and purge ports
    input  logic upd_valid,
    input  logic upd_eligible,
    output logic upd_ready,
    output logic upd_grant,
    input  logic prg_valid,
    input  logic prg_eligible,
    output logic prg_ready,
    output logic prg_grant,

    // Internal write-backs
    input  logic writeback_request,
    input  logic writeback_prg,
    output logic writeback_grant,

    // Free-list refill
    input  logic prefetch_request,
    input  logic prefetch_urgent,
    output logic prefetch_grant,

    // Purge share
    output logic prg_window_open,
    output logic prg_access
);

  localparam int WAIT_W = $clog2(STARVE_LIMIT + 1);
  localparam int HISTORY = PURGE_PORT_WINDOW - 1;

  logic [WALK_COUNT-1:0] walk_write_request;
  logic [WALK_COUNT-1:0] walk_read_request;
  logic                  write_turn;
  logic                  read_turn;
  logic [    WAIT_W-1:0] upd_wait;
  logic [    WAIT_W-1:0] prg_wait;
  logic                  upd_starved;
  logic                  prg_starved;
  logic [   HISTORY-1:0] prg_history;

  logic                  any_walk_write;
  logic                  any_walk_read;
  logic                  above_urgent;
  logic                  above_starved_upd;
  logic                  above_starved_prg;
  logic                  above_walk_read;
  logic                  above_upd;
  logic                  above_prg;
  logic                  above_idle;
  logic                  upd_request;
  logic                  prg_request;

  assign walk_write_request = walk_write_valid & walk_write_eligible;
  assign walk_read_request = walk_read_valid & walk_read_eligible;
  assign upd_request = upd_valid && upd_eligible;
  assign prg_request = prg_valid && prg_eligible;
  assign upd_starved = upd_wait == WAIT_W'(STARVE_LIMIT);
  assign prg_starved = prg_wait == WAIT_W'(STARVE_LIMIT);
  assign prg_window_open = prg_history == '0;

  // Priority chain
  assign any_walk_write = |walk_write_request;
  assign any_walk_read = |walk_read_request;
  assign above_urgent = any_walk_write || writeback_request;
  assign above_starved_upd = above_urgent || (prefetch_request && prefetch_urgent);
  assign above_starved_prg = above_starved_upd || (upd_request && upd_starved);
  assign above_walk_read = above_starved_prg || (prg_request && prg_starved);
  assign above_upd = above_walk_read || any_walk_read;
  assign above_prg = above_upd || upd_request;
  assign above_idle = above_prg || prg_request;

  // Walk writes and reads, round robin between the two contexts
  for (genvar p = 0; p < WALK_COUNT; p++) begin : g_walk
    localparam int OTHER = WALK_COUNT - 1 - p;
    assign walk_write_ready[p] = walk_write_eligible[p] &&
        !(walk_write_request[OTHER] && write_turn == 1'(OTHER));
    assign walk_read_ready[p] = walk_read_eligible[p] && !above_walk_read &&
        !(walk_read_request[OTHER] && read_turn == 1'(OTHER));
  end

  assign walk_write_grant = walk_write_ready & walk_write_valid;
  assign walk_read_grant = walk_read_ready & walk_read_valid;

  assign writeback_grant = writeback_request && !any_walk_write;
  assign prefetch_grant = prefetch_request && (prefetch_urgent ? !above_urgent : !above_idle);

  assign upd_ready = upd_eligible && !(upd_starved ? above_starved_upd : above_upd);
  assign prg_ready = prg_eligible && !(prg_starved ? above_starved_prg : above_prg);
  assign upd_grant = upd_ready && upd_valid;
  assign prg_grant = prg_ready && prg_valid;

  assign prg_access = prg_grant || (writeback_grant && writeback_prg);

  // Turn and share state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_turn  <= 1'b0;
      read_turn   <= 1'b0;
      upd_wait    <= '0;
      prg_wait    <= '0;
      prg_history <= '0;
    end else begin
      if (|walk_write_grant) begin
        write_turn <= walk_write_grant[0];
      end
      if (|walk_read_grant) begin
        read_turn <= walk_read_grant[0];
      end

      if (!upd_valid || upd_grant) begin
        upd_wait <= '0;
      end else if (!upd_starved) begin
        upd_wait <= upd_wait + 1'b1;
      end

      if (!prg_valid || prg_grant) begin
        prg_wait <= '0;
      end else if (!prg_starved) begin
        prg_wait <= prg_wait + 1'b1;
      end

      prg_history <= HISTORY'({prg_history, prg_access});
    end
  end

endmodule
