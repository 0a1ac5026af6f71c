// Merges the ECC events of the level RAMs onto one event port. Each RAM has a
// one-entry holding register and the lowest-numbered full register goes out
// first. Every RAM reads at most once per cycle, so a register only overflows
// when the same RAM reports again before its last event left. That event is
// then dropped and counted in dropped_count.
module ldw_level_ecc
  import ldw_pkg::*;
#(
    parameter int SOURCE_COUNT = 6
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic       [SOURCE_COUNT-1:0] source_valid,
    input  ecc_event_t [SOURCE_COUNT-1:0] source_event,
    output logic                          out_valid,
    output ecc_event_t                    out_event,
    output logic       [             7:0] dropped_count
);

  logic [SOURCE_COUNT-1:0] held;
  ecc_event_t [SOURCE_COUNT-1:0] held_event;
  logic [SOURCE_COUNT-1:0] send;
  logic [SOURCE_COUNT-1:0] dropped;

  always_comb begin
    send = '0;
    for (int s = SOURCE_COUNT - 1; s >= 0; s--) begin
      if (held[s]) send = SOURCE_COUNT'(1) << s;
    end
  end

  always_comb begin
    out_event = '0;
    for (int s = 0; s < SOURCE_COUNT; s++) begin
      if (send[s]) out_event = held_event[s];
    end
  end

  assign out_valid = held != '0;
  assign dropped   = source_valid & held & ~send;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      dropped_count <= '0;
    end else begin
      held <= (held & ~send) | source_valid;
      if (dropped != '0 && dropped_count != '1) begin
        dropped_count <= dropped_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCE_COUNT; s++) begin
      if (source_valid[s] && !(held[s] && !send[s])) begin
        held_event[s] <= source_event[s];
      end
    end
  end

endmodule
