// Round-robin share of one outgoing port among the walk contexts. Each
// context sends into a two-entry skid of its own, so its ready comes from the
// skid's registered room, and the arbiter and payload mux work from the skid
// heads. The server's ready goes only to the arbiter and the skid pops.
module ldw_walk_share #(
    parameter  int COUNT   = 2,
    parameter  int WIDTH   = 1,
    localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [COUNT-1:0]            in_valid,
    output logic [COUNT-1:0]            in_ready,
    input  logic [COUNT-1:0][WIDTH-1:0] in_data,
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [WIDTH-1:0]            out_data,
    output logic [COUNT-1:0]            empty
);

  localparam int SKID_DEPTH = 2;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  logic [  COUNT-1:0]                   head_valid;
  logic [  COUNT-1:0]                   head_ready;
  logic [  COUNT-1:0][       WIDTH-1:0] head_data;
  logic [  COUNT-1:0][SKID_COUNT_W-1:0] skid_count;
  logic                                 grant_valid;
  logic [INDEX_W-1:0]                   grant_index;
  logic [  COUNT-1:0]                   grant_onehot;

  // Two entries let a push and a pop pass in one cycle with a registered
  // ready. The arbiter reads the count in place of m_valid, which is gated by
  // reset, because rst_n arrives too late to steer the payload mux.
  for (genvar c = 0; c < COUNT; c++) begin : g_skid
    /* verilator lint_off PINCONNECTEMPTY */
    ldw_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(SKID_DEPTH)
    ) u_skid (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(in_valid[c]),
        .s_ready(in_ready[c]),
        .s_data (in_data[c]),
        .m_valid(),
        .m_ready(head_ready[c]),
        .m_data (head_data[c]),
        .count  (skid_count[c])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign head_valid[c] = skid_count[c] != '0;
    assign empty[c] = skid_count[c] == '0;
  end

  ldw_rr_arbiter #(
      .COUNT(COUNT)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (head_valid),
      .accept      (out_ready && grant_valid),
      .grant_valid (grant_valid),
      .grant_index (grant_index),
      .grant_onehot(grant_onehot)
  );

  // The counts and the held grant can still be set in the first cycle of a
  // reset, so the valid is gated to keep the server port quiet then
  assign out_valid  = grant_valid && rst_n;
  assign out_data   = head_data[grant_index];
  assign head_ready = out_ready ? grant_onehot : '0;

endmodule
