// Internal invariants of the banked FIFO
module ldw_fifo_banked_checker #(
    parameter int DEPTH = 64,
    parameter int STAGE_COUNT_WIDTH = 3,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         bank_push,
    input logic                         fetch,
    input logic                         write_bank,
    input logic                         read_bank,
    input logic [      COUNT_WIDTH-1:0] stored_count,
    input logic                         read_pending,
    input logic                         stage_push,
    input logic                         stage_ready,
    input logic [STAGE_COUNT_WIDTH-1:0] stage_count,
    input logic [      COUNT_WIDTH-1:0] count
);

  a_stage_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) stage_push |-> stage_ready);

  a_one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_push && fetch |-> write_bank != read_bank);

  a_no_fetch_from_empty_banks :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> stored_count != '0);

  // Every entry is in the banks, in flight from a bank, or in the stage
  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(stored_count) + 32'(read_pending) + 32'(stage_count));

endmodule

bind ldw_fifo_banked ldw_fifo_banked_checker #(
    .DEPTH            (DEPTH),
    .STAGE_COUNT_WIDTH(STAGE_COUNT_WIDTH)
) u_banked_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .bank_push   (bank_push),
    .fetch       (fetch),
    .write_bank  (write_pointer[0]),
    .read_bank   (read_pointer[0]),
    .stored_count(stored_count),
    .read_pending(read_pending),
    .stage_push  (stage_push),
    .stage_ready (stage_ready),
    .stage_count (stage_count),
    .count       (count)
);
