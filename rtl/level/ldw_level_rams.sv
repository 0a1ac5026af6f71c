// Level server RAMs: the two hash banks, the side rows, the bitmap words and
// the level records, each behind its SECDED wrapper with a registered read.
module ldw_level_rams
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter  int INSTR_COUNT   = ldw_pkg::INSTR_COUNT,
    parameter  int LEVEL_COUNT   = ldw_pkg::LEVEL_COUNT,
    parameter  int LEVEL_SETS    = ldw_pkg::LEVEL_SETS,
    /* verilator lint_on VARHIDDEN */
    localparam int SET_W         = $clog2(LEVEL_SETS),
    localparam int SIDE_ROWS     = 2 * INSTR_COUNT,
    localparam int SIDE_ADDR_W   = $clog2(INSTR_COUNT) + 1,
    localparam int BITMAP_ROWS   = SIDE_ROWS * BITMAP_WORDS,
    localparam int BITMAP_ADDR_W = SIDE_ADDR_W + WORD_INDEX_W,
    localparam int POOL_ADDR_W   = (LEVEL_COUNT > 1) ? $clog2(LEVEL_COUNT) : 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic         [  LEVEL_BANKS-1:0]            hash_en,
    input  logic         [  LEVEL_BANKS-1:0]            hash_we,
    input  logic         [  LEVEL_BANKS-1:0][SET_W-1:0] hash_addr,
    input  hash_set_t    [  LEVEL_BANKS-1:0]            hash_wdata,
    output hash_set_t    [  LEVEL_BANKS-1:0]            hash_rdata,
    output logic         [  LEVEL_BANKS-1:0]            hash_corrected,
    output logic         [  LEVEL_BANKS-1:0]            hash_uncorrectable,
    input  logic                                        side_en,
    input  logic                                        side_we,
    input  logic         [  SIDE_ADDR_W-1:0]            side_addr,
    input  side_row_t                                   side_wdata,
    output side_row_t                                   side_rdata,
    output logic                                        side_corrected,
    output logic                                        side_uncorrectable,
    input  logic                                        bitmap_en,
    input  logic                                        bitmap_we,
    input  logic         [BITMAP_ADDR_W-1:0]            bitmap_addr,
    input  bitmap_word_t                                bitmap_wdata,
    output bitmap_word_t                                bitmap_rdata,
    output logic                                        bitmap_corrected,
    output logic                                        bitmap_uncorrectable,
    input  logic                                        pool_en,
    input  logic                                        pool_we,
    input  logic         [  POOL_ADDR_W-1:0]            pool_addr,
    input  level_rec_t                                  pool_wdata,
    output level_rec_t                                  pool_rdata,
    output logic                                        pool_corrected,
    output logic                                        pool_uncorrectable
);

  for (genvar b = 0; b < LEVEL_BANKS; b++) begin : g_bank
    ldw_ram_secded #(
        .DEPTH(LEVEL_SETS),
        .DATA_WIDTH($bits(hash_set_t)),
        .REGISTER_OUTPUT(1'b1)
    ) u_hash (
        .clk          (clk),
        .rst_n        (rst_n),
        .en           (hash_en[b]),
        .we           (hash_we[b]),
        .addr         (hash_addr[b]),
        .wdata        (hash_wdata[b]),
        .rdata        (hash_rdata[b]),
        .corrected    (hash_corrected[b]),
        .uncorrectable(hash_uncorrectable[b])
    );
  end

  ldw_ram_secded #(
      .DEPTH(SIDE_ROWS),
      .DATA_WIDTH($bits(side_row_t)),
      .REGISTER_OUTPUT(1'b1)
  ) u_side (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (side_en),
      .we           (side_we),
      .addr         (side_addr),
      .wdata        (side_wdata),
      .rdata        (side_rdata),
      .corrected    (side_corrected),
      .uncorrectable(side_uncorrectable)
  );

  ldw_ram_secded #(
      .DEPTH(BITMAP_ROWS),
      .DATA_WIDTH(BITMAP_WORD_BITS),
      .REGISTER_OUTPUT(1'b1)
  ) u_bitmap (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (bitmap_en),
      .we           (bitmap_we),
      .addr         (bitmap_addr),
      .wdata        (bitmap_wdata),
      .rdata        (bitmap_rdata),
      .corrected    (bitmap_corrected),
      .uncorrectable(bitmap_uncorrectable)
  );

  ldw_ram_secded #(
      .DEPTH(LEVEL_COUNT),
      .DATA_WIDTH($bits(level_rec_t)),
      .REGISTER_OUTPUT(1'b1)
  ) u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (pool_en),
      .we           (pool_we),
      .addr         (pool_addr),
      .wdata        (pool_wdata),
      .rdata        (pool_rdata),
      .corrected    (pool_corrected),
      .uncorrectable(pool_uncorrectable)
  );

endmodule
