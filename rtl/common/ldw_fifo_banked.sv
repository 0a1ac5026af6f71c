// FIFO in two single-port RAM banks, for depths too large for flops. Entries
// alternate between the banks, so a push writes one bank while a read fetches
// the next entry from the other. Fetched entries land in a four-entry flop
// stage that drives the pop side, and a push into an empty FIFO skips the
// banks and goes straight to the stage. When a push and a fetch want the same
// bank the push wins and the fetch goes a cycle later, which the stage hides.
// Each entry leaves with the pointer it was stored at (bit 0 bank, the bits
// above it the row), so a reader can name the RAM word it came from.
module ldw_fifo_banked #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam int POINTER_WIDTH = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     s_valid,
    output logic                     s_ready,
    input  logic [        WIDTH-1:0] s_data,
    output logic                     m_valid,
    input  logic                     m_ready,
    output logic [        WIDTH-1:0] m_data,
    output logic [POINTER_WIDTH-1:0] m_address,
    output logic [  COUNT_WIDTH-1:0] count
);

  localparam int BANKS = 2;
  localparam int BANK_DEPTH = DEPTH / BANKS;
  localparam int ROW_WIDTH = POINTER_WIDTH - 1;
  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);
  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_COUNT_WIDTH = $clog2(STAGE_DEPTH + 1);

  if (DEPTH < 4 || DEPTH % BANKS != 0) begin : g_bad_depth
    $error("ldw_fifo_banked needs an even DEPTH of at least 4, got %0d", DEPTH);
  end

  logic [    POINTER_WIDTH-1:0] write_pointer;
  logic [    POINTER_WIDTH-1:0] read_pointer;
  logic [      COUNT_WIDTH-1:0] stored_count;
  logic [      COUNT_WIDTH-1:0] count_q;
  logic [      COUNT_WIDTH-1:0] next_count;
  logic                         not_full;
  logic                         read_pending;
  logic [    POINTER_WIDTH-1:0] fetch_pointer;
  logic                         push;
  logic                         pop;
  logic                         bypass;
  logic                         bank_push;
  logic                         fetch;
  logic                         stage_room;
  logic                         stage_push;
  logic                         stage_ready;
  logic [            WIDTH-1:0] stage_data;
  logic [    POINTER_WIDTH-1:0] stage_address;
  logic [STAGE_COUNT_WIDTH-1:0] stage_count;
  logic [            WIDTH-1:0] bank_rdata    [BANKS];

  assign s_ready = not_full && rst_n;
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;

  // Route the push
  assign bypass = push && stored_count == '0 && !read_pending && stage_ready;
  assign bank_push = push && !bypass;

  // Fetch when the stage can take the entry even if nothing pops meanwhile
  assign stage_room = ({1'b0, stage_count} + STAGE_COUNT_WIDTH'(read_pending)) <
      (STAGE_COUNT_WIDTH + 1)'(STAGE_DEPTH);
  assign fetch = stored_count != '0 && stage_room &&
      !(bank_push && write_pointer[0] == read_pointer[0]);

  // Banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_write;
    logic bank_read;
    logic [ROW_WIDTH-1:0] row;

    assign bank_write = bank_push && write_pointer[0] == 1'(b);
    assign bank_read = fetch && read_pointer[0] == 1'(b);
    assign row = bank_write ? write_pointer[POINTER_WIDTH-1:1] : read_pointer[POINTER_WIDTH-1:1];

    ldw_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (row),
        .wdata(s_data),
        .rdata(bank_rdata[b])
    );
  end

  // Pointers and counts
  always_comb begin
    next_count = count_q;
    if (push && !pop) begin
      next_count = count_q + 1'b1;
    end else if (pop && !push) begin
      next_count = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      stored_count <= '0;
      read_pending <= 1'b0;
      fetch_pointer <= '0;
      count_q <= '0;
      not_full <= 1'b1;
    end else begin
      if (bank_push) begin
        write_pointer <= (write_pointer == LAST_ENTRY) ? '0 : write_pointer + 1'b1;
      end
      if (fetch) begin
        read_pointer <= (read_pointer == LAST_ENTRY) ? '0 : read_pointer + 1'b1;
      end
      if (bank_push && !fetch) begin
        stored_count <= stored_count + 1'b1;
      end else if (fetch && !bank_push) begin
        stored_count <= stored_count - 1'b1;
      end
      read_pending <= fetch;
      fetch_pointer <= read_pointer;
      count_q <= next_count;
      not_full <= next_count != COUNT_WIDTH'(DEPTH);
    end
  end

  // Output stage
  assign stage_push = read_pending || bypass;
  assign stage_data = read_pending ? bank_rdata[fetch_pointer[0]] : s_data;

  // A bypassed entry was never in a bank, so no RAM error can be logged
  // against it. It carries the pointer it would have been written at.
  assign stage_address = read_pending ? fetch_pointer : write_pointer;

  ldw_fifo_flop #(
      .WIDTH(POINTER_WIDTH + WIDTH),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage_push),
      .s_ready(stage_ready),
      .s_data ({stage_address, stage_data}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data ({m_address, m_data}),
      .count  (stage_count)
  );

  assign count = count_q;

endmodule
