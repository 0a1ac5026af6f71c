// Single-port RAM with SECDED on every word. Write data is encoded on the way
// in and the read word is decoded on the way out. With REGISTER_OUTPUT = 0 the
// decoder sits straight after the RAM output and read data and flags are valid
// one cycle after the read. With REGISTER_OUTPUT = 1 they are registered and
// valid two cycles after the read. The flags are low in every other cycle.
module ldw_ram_secded
  import ldw_secded_pkg::*;
#(
    parameter int DEPTH = 256,
    parameter int DATA_WIDTH = 32,
    parameter bit REGISTER_OUTPUT = 1'b1,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CHECK_BITS = ldw_secded_check_bits(DATA_WIDTH),
    localparam int CODE_WIDTH = DATA_WIDTH + CHECK_BITS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [DATA_WIDTH-1:0] wdata,
    output logic [DATA_WIDTH-1:0] rdata,
    output logic                  corrected,
    output logic                  uncorrectable
);

  logic [CODE_WIDTH-1:0] write_codeword;
  logic [CODE_WIDTH-1:0] read_codeword;
  logic [DATA_WIDTH-1:0] decoded_data;
  logic                  decoded_corrected;
  logic                  decoded_uncorrectable;
  logic                  read_valid;

  ldw_secded_enc #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_encoder (
      .data    (wdata),
      .codeword(write_codeword)
  );

  ldw_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(write_codeword),
      .rdata(read_codeword)
  );

  ldw_secded_dec #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_decoder (
      .codeword     (read_codeword),
      .data         (decoded_data),
      .corrected    (decoded_corrected),
      .uncorrectable(decoded_uncorrectable)
  );

  // RAM output holds read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= en && !we;
    end
  end

  if (REGISTER_OUTPUT) begin : g_registered

    logic corrected_q;
    logic uncorrectable_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        corrected_q <= 1'b0;
        uncorrectable_q <= 1'b0;
      end else begin
        corrected_q <= read_valid && decoded_corrected;
        uncorrectable_q <= read_valid && decoded_uncorrectable;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid) begin
        rdata <= decoded_data;
      end
    end

    assign corrected = corrected_q;
    assign uncorrectable = uncorrectable_q;

  end else begin : g_combinational

    assign rdata = decoded_data;
    assign corrected = read_valid && decoded_corrected;
    assign uncorrectable = read_valid && decoded_uncorrectable;

  end

`ifndef SYNTHESIS

  // Backdoor, in codeword bits: data at the bottom, check bits above it
  logic [DATA_WIDTH-1:0] cover_masks  [CHECK_BITS-1];
  logic [DATA_WIDTH-1:0] overall_mask;

  initial begin
    for (int b = 0; b < CHECK_BITS - 1; b++) begin
      cover_masks[b] = DATA_WIDTH'(ldw_secded_cover_mask(DATA_WIDTH, b));
    end
    overall_mask = DATA_WIDTH'(ldw_secded_overall_mask(DATA_WIDTH));
  end

  function automatic logic [CODE_WIDTH-1:0] encode(input logic [DATA_WIDTH-1:0] data);
    logic [CHECK_BITS-2:0] hamming;
    for (int b = 0; b < CHECK_BITS - 1; b++) begin
      hamming[b] = ^(data & cover_masks[b]);
    end
    return {^(data & overall_mask), hamming, data};
  endfunction

  function automatic logic [CODE_WIDTH-1:0] backdoor_read_codeword(input int unsigned address);
    return u_ram.backdoor_read(address);
  endfunction

  task automatic backdoor_write_codeword(input int unsigned address,
                                         input logic [CODE_WIDTH-1:0] codeword);
    u_ram.backdoor_write(address, codeword);
  endtask

  task automatic backdoor_write(input int unsigned address, input logic [DATA_WIDTH-1:0] data);
    u_ram.backdoor_write(address, encode(data));
  endtask

  task automatic flip_bit(input int unsigned address, input int unsigned bit_index);
    u_ram.flip_bit(address, bit_index);
  endtask

`endif

endmodule
