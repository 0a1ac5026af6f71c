// Single-port synchronous RAM. Read data appears on rdata in the cycle after
// an enabled read and is undefined in every other cycle, including the cycle
// after a write. Simulation uses a behavioural model that starts from random
// contents and has a backdoor. Synthesis maps arrays over 4,096 bits onto
// tiles of ASAP7 fakeram macros and smaller arrays onto flops.
module ldw_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

`ifndef SYNTHESIS

  logic [WIDTH-1:0] memory          [DEPTH];
  logic             addr_in_range;
  logic             read_last_cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  // Contents start random so tests never depend on a cleared RAM
  initial begin
    for (int a = 0; a < DEPTH; a++) begin
      memory[a] = random_word();
    end
  end

  assign addr_in_range = (ADDR_WIDTH + 1)'(addr) < (ADDR_WIDTH + 1)'(DEPTH);

  // Read data is scrambled once it stops being valid, to catch a client that
  // uses it in the wrong cycle.
  always @(posedge clk) begin
    if (en && we && addr_in_range) begin
      memory[addr] <= wdata;
    end
    if (en && !we) begin
      rdata <= addr_in_range ? memory[addr] : random_word();
    end else if (read_last_cycle) begin
      rdata <= random_word();
    end
    read_last_cycle <= en && !we;
  end

  // Backdoor
  function automatic logic [WIDTH-1:0] backdoor_read(input int unsigned address);
    if (address >= DEPTH) begin
      $fatal(1, "%m: backdoor read of address %0d beyond depth %0d", address, DEPTH);
    end
    return memory[address];
  endfunction

  task automatic backdoor_write(input int unsigned address, input logic [WIDTH-1:0] data);
    if (address >= DEPTH) begin
      $fatal(1, "%m: backdoor write of address %0d beyond depth %0d", address, DEPTH);
    end
    memory[address] = data;
  endtask

  task automatic flip_bit(input int unsigned address, input int unsigned bit_index);
    if (address >= DEPTH || bit_index >= WIDTH) begin
      $fatal(1, "%m: bit flip at address %0d bit %0d is outside the array", address, bit_index);
    end
    memory[address][bit_index] = ~memory[address][bit_index];
  endtask

`else

  localparam int FLOP_LIMIT_BITS = 4096;

  // Macro shapes with their footprint in square microns, including the 2 um
  // placement halo on every side
  typedef struct packed {
    int words;
    int bits;
    int area;
  } shape_t;

  localparam int SHAPES = 15;
  localparam shape_t SHAPE_TABLE[SHAPES] = '{
      '{128, 64, 530},
      '{2048, 39, 4151},
      '{256, 256, 3278},
      '{256, 32, 569},
      '{256, 34, 595},
      '{64, 21, 145},
      '{64, 25, 171},
      '{64, 256, 1892},
      '{64, 28, 186},
      '{256, 128, 1823},
      '{256, 64, 953},
      '{32, 46, 153},
      '{512, 8, 376},
      '{64, 20, 142},
      '{64, 22, 150}
  };

  // Fixed charge per macro for its share of the output mux and pin routing,
  // which tips close calls towards fewer, larger macros
  localparam int MACRO_OVERHEAD_AREA = 200;

  function automatic int pick_shape(int depth, int width);
    int best_cost;
    int cost;
    int best;
    best = 0;
    best_cost = -1;
    for (int s = 0; s < SHAPES; s++) begin
      cost = ((depth + SHAPE_TABLE[s].words - 1) / SHAPE_TABLE[s].words) *
          ((width + SHAPE_TABLE[s].bits - 1) / SHAPE_TABLE[s].bits) *
          (SHAPE_TABLE[s].area + MACRO_OVERHEAD_AREA);
      if (best_cost < 0 || cost < best_cost) begin
        best_cost = cost;
        best = s;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= memory[addr];
      end
    end

  end else begin : g_macros

    localparam int SHAPE = pick_shape(DEPTH, WIDTH);
    localparam int WORDS = SHAPE_TABLE[SHAPE].words;
    localparam int BITS = SHAPE_TABLE[SHAPE].bits;
    localparam int ROWS = (DEPTH + WORDS - 1) / WORDS;
    localparam int COLUMNS = (WIDTH + BITS - 1) / BITS;
    localparam int MACRO_ADDR_WIDTH = $clog2(WORDS);
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * BITS;

    logic [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] full_addr;
    logic [          MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [                 ROW_WIDTH-1:0] row;
    logic [                 ROW_WIDTH-1:0] read_row;
    logic [              PADDED_WIDTH-1:0] padded_wdata;
    logic [              PADDED_WIDTH-1:0] row_rdata      [ROWS];
    logic [              PADDED_WIDTH-1:0] selected_rdata;

    assign full_addr = (MACRO_ADDR_WIDTH + ROW_WIDTH)'(addr);
    assign macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];
    assign padded_wdata = PADDED_WIDTH'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row = full_addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    end else begin : g_one_row
      logic unused_row_bit;
      assign row = '0;
      assign unused_row_bit = full_addr[MACRO_ADDR_WIDTH];
    end

    // Tiles. With several rows, every row gets its own copy of the address,
    // held at zero while the row is idle, so no address net reaches the
    // macros of all rows.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic                        macro_enable;
      logic [MACRO_ADDR_WIDTH-1:0] row_addr;

      assign macro_enable = en && row == ROW_WIDTH'(r);
      assign row_addr = (ROWS > 1 && !macro_enable) ? '0 : macro_addr;

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (WORDS == 128 && BITS == 64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 2048 && BITS == 39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 256 && BITS == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 256 && BITS == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 256 && BITS == 34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 64 && BITS == 21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 64 && BITS == 25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 64 && BITS == 256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 64 && BITS == 28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 256 && BITS == 128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 256 && BITS == 64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 32 && BITS == 46) begin : g_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 512 && BITS == 8) begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 64 && BITS == 20) begin : g_64x20
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end else if (WORDS == 64 && BITS == 22) begin : g_64x22
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (macro_enable),
              .we_in  (we),
              .addr_in(row_addr),
              .wd_in  (padded_wdata[c*BITS+:BITS]),
              .rd_out (row_rdata[r][c*BITS+:BITS])
          );
        end
      end
    end

    // Output mux, selected by the row of the last read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign selected_rdata = row_rdata[read_row];
    assign rdata = selected_rdata[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic unused_padding;
      assign unused_padding = ^selected_rdata[PADDED_WIDTH-1:WIDTH];
    end

  end

`endif

endmodule
