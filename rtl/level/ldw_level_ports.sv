// Address and data of the hash, side and bitmap RAMs in every cycle. Each
// operation uses a RAM only in its fixed stages and the issue stage keeps
// those slots apart, so a plain priority order is enough here. After reset
// we clear the hash sets and side rows before the first operation. A hash
// set that a lookup found damaged has no write slot of its own, so we queue
// it, hold the issue stage and write it back empty once the port is idle.
module ldw_level_ports
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    // Size parameters keep the names of the full sizes in ldw_pkg
    /* verilator lint_off VARHIDDEN */
    parameter  int INSTR_COUNT   = ldw_pkg::INSTR_COUNT,
    parameter  int LEVEL_SETS    = ldw_pkg::LEVEL_SETS,
    /* verilator lint_on VARHIDDEN */
    localparam int SET_W         = $clog2(LEVEL_SETS),
    localparam int INSTR_ADDR_W  = $clog2(INSTR_COUNT),
    localparam int SIDE_ADDR_W   = INSTR_ADDR_W + 1,
    localparam int BITMAP_ADDR_W = SIDE_ADDR_W + WORD_INDEX_W
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    output logic                                        clear_done,
    // Only the key fields of the stage registers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_op_t                                   read_stage,
    input  stage_op_t                                   second_stage,
    input  stage_op_t                                   write_stage,
    input  stage_op_t                                   delete_stage,
    input  set_index_t                                  lookup_set0,
    input  set_index_t                                  lookup_set1,
    input  set_index_t                                  repair_set0,
    input  set_index_t                                  repair_set1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  LEVEL_BANKS-1:0]            hash_write,
    input  hash_set_t    [  LEVEL_BANKS-1:0]            hash_row,
    input  logic                                        lookup_read,
    input  logic                                        side_write,
    input  side_row_t                                   side_row,
    input  logic                                        delete_write,
    input  side_row_t                                   delete_row,
    input  logic                                        bitmap_write,
    input  bitmap_word_t                                bitmap_word,
    input  logic                                        second_read,
    input  word_index_t                                 second_word,
    input  logic                                        repair_valid,
    input  logic         [  LEVEL_BANKS-1:0]            repair_banks,
    output logic                                        repair_hold,
    output logic         [  LEVEL_BANKS-1:0]            hash_en,
    output logic         [  LEVEL_BANKS-1:0]            hash_we,
    output logic         [  LEVEL_BANKS-1:0][SET_W-1:0] hash_addr,
    output hash_set_t    [  LEVEL_BANKS-1:0]            hash_wdata,
    output logic                                        side_en,
    output logic                                        side_we,
    output logic         [  SIDE_ADDR_W-1:0]            side_addr,
    output side_row_t                                   side_wdata,
    output logic                                        bitmap_en,
    output logic                                        bitmap_we,
    output logic         [BITMAP_ADDR_W-1:0]            bitmap_addr,
    output bitmap_word_t                                bitmap_wdata
);

  localparam int SIDE_ROWS = 2 * INSTR_COUNT;
  localparam int CLEAR_COUNT = (LEVEL_SETS > SIDE_ROWS) ? LEVEL_SETS : SIDE_ROWS;
  localparam int CLEAR_W = $clog2(CLEAR_COUNT + 1);

  // Clear after reset
  logic [CLEAR_W-1:0] clear_index;
  logic clearing;

  assign clearing = !clear_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_index <= '0;
      clear_done  <= 1'b0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      clear_done  <= clear_index == CLEAR_W'(CLEAR_COUNT - 1);
    end
  end

  // RAM rows, only the low instrument bits address a reduced array
  logic [  SIDE_ADDR_W-1:0] row_addr1;
  logic [  SIDE_ADDR_W-1:0] row_addr3;
  logic [  SIDE_ADDR_W-1:0] row_addr4;
  logic [  SIDE_ADDR_W-1:0] row_addr9;
  logic [BITMAP_ADDR_W-1:0] word_addr1;
  logic [BITMAP_ADDR_W-1:0] word_addr4;

  assign row_addr1  = {read_stage.op.instrument[INSTR_ADDR_W-1:0], read_stage.op.side};
  assign row_addr3  = {second_stage.op.instrument[INSTR_ADDR_W-1:0], second_stage.op.side};
  assign row_addr4  = {write_stage.op.instrument[INSTR_ADDR_W-1:0], write_stage.op.side};
  assign row_addr9  = {delete_stage.op.instrument[INSTR_ADDR_W-1:0], delete_stage.op.side};
  assign word_addr1 = {row_addr1, read_stage.op.price[BAND_W-1:BIT_INDEX_W]};
  assign word_addr4 = {row_addr4, write_stage.op.price[BAND_W-1:BIT_INDEX_W]};

  // Sets to write back empty. Nothing issues while one waits, so the queue
  // only has to take one set from each operation in flight.
  typedef struct packed {
    logic [LEVEL_BANKS-1:0] banks;
    logic [SET_W-1:0]       set0;
    logic [SET_W-1:0]       set1;
  } repair_t;

  localparam int REPAIR_DEPTH = LAST_STAGE;

  repair_t repair_in;
  repair_t repair_head;
  logic repair_pending;
  logic repair_write;
  logic hash_busy;
  // The queue never fills, the bound checker watches ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic repair_ready;
  logic [$clog2(REPAIR_DEPTH + 1)-1:0] repair_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ldw_fifo #(
      .WIDTH($bits(repair_t)),
      .DEPTH(REPAIR_DEPTH),
      .IMPL ("FLOP")
  ) u_repair (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(repair_valid),
      .s_ready(repair_ready),
      .s_data (repair_in),
      .m_valid(repair_pending),
      .m_ready(repair_write),
      .m_data (repair_head),
      .count  (repair_count)
  );

  assign repair_in = '{
          banks: repair_banks,
          set0: SET_W'(repair_set0),
          set1: SET_W'(repair_set1)
      };
  assign repair_hold = repair_valid || repair_pending;
  assign hash_busy = clearing || hash_write != '0 || (read_stage.valid && uses_hash_key(
      read_stage.op.op
  )) || lookup_read;
  assign repair_write = repair_pending && !hash_busy;

  // Hash banks
  always_comb begin
    for (int b = 0; b < LEVEL_BANKS; b++) begin
      hash_en[b] = 1'b0;
      hash_we[b] = 1'b0;
      hash_addr[b] = '0;
      hash_wdata[b] = hash_row[b];
      if (clearing) begin
        hash_en[b] = (CLEAR_W + 1)'(clear_index) < (CLEAR_W + 1)'(LEVEL_SETS);
        hash_we[b] = 1'b1;
        hash_addr[b] = SET_W'(clear_index);
        hash_wdata[b] = '0;
      end else if (hash_write[b]) begin
        hash_en[b]   = 1'b1;
        hash_we[b]   = 1'b1;
        hash_addr[b] = SET_W'(b == 0 ? write_stage.op.set0 : write_stage.op.set1);
      end else if (read_stage.valid && uses_hash_key(read_stage.op.op)) begin
        hash_en[b]   = 1'b1;
        hash_addr[b] = SET_W'(b == 0 ? read_stage.op.set0 : read_stage.op.set1);
      end else if (lookup_read) begin
        hash_en[b]   = 1'b1;
        hash_addr[b] = SET_W'(b == 0 ? lookup_set0 : lookup_set1);
      end else if (repair_write && repair_head.banks[b]) begin
        hash_en[b]    = 1'b1;
        hash_we[b]    = 1'b1;
        hash_addr[b]  = b == 0 ? repair_head.set0 : repair_head.set1;
        hash_wdata[b] = '0;
      end
    end
  end

  // Side rows
  always_comb begin
    side_en = 1'b0;
    side_we = 1'b0;
    side_addr = '0;
    side_wdata = '0;
    if (clearing) begin
      side_en   = (CLEAR_W + 1)'(clear_index) < (CLEAR_W + 1)'(SIDE_ROWS);
      side_we   = 1'b1;
      side_addr = SIDE_ADDR_W'(clear_index);
    end else if (delete_write) begin
      side_en = 1'b1;
      side_we = 1'b1;
      side_addr = row_addr9;
      side_wdata = delete_row;
    end else if (side_write) begin
      side_en = 1'b1;
      side_we = 1'b1;
      side_addr = row_addr4;
      side_wdata = side_row;
    end else if (read_stage.valid && uses_side(read_stage.op.op)) begin
      side_en   = 1'b1;
      side_addr = row_addr1;
    end
  end

  // Bitmap words
  always_comb begin
    bitmap_en = 1'b0;
    bitmap_we = 1'b0;
    bitmap_addr = '0;
    bitmap_wdata = bitmap_word;
    if (bitmap_write) begin
      bitmap_en   = 1'b1;
      bitmap_we   = 1'b1;
      bitmap_addr = word_addr4;
    end else if (second_read) begin
      bitmap_en   = 1'b1;
      bitmap_addr = {row_addr3, second_word};
    end else if (read_stage.valid && read_stage.op.op inside {LVL_CREATE, LVL_DELETE, LVL_NEXT}) begin
      bitmap_en   = 1'b1;
      bitmap_addr = word_addr1;
    end
  end

endmodule
