// Extended Hamming (SECDED) encoder. The codeword is {overall parity, Hamming
// check bits, data}, so the data keeps its own bit positions.
module ldw_secded_enc
  import ldw_secded_pkg::*;
#(
    parameter  int DATA_WIDTH = 64,
    localparam int CHECK_BITS = ldw_secded_check_bits(DATA_WIDTH),
    localparam int CODE_WIDTH = DATA_WIDTH + CHECK_BITS
) (
    input  logic [DATA_WIDTH-1:0] data,
    output logic [CODE_WIDTH-1:0] codeword
);

  localparam int HAMMING_BITS = CHECK_BITS - 1;
  localparam logic [DATA_WIDTH-1:0] OVERALL_MASK = DATA_WIDTH'(ldw_secded_overall_mask(DATA_WIDTH));

  logic [HAMMING_BITS-1:0] hamming;
  logic overall;

  // Hamming check bits
  for (genvar b = 0; b < HAMMING_BITS; b++) begin : g_check
    localparam logic [DATA_WIDTH-1:0] COVER_MASK = DATA_WIDTH'(ldw_secded_cover_mask(
        DATA_WIDTH, b
    ));
    assign hamming[b] = ^(data & COVER_MASK);
  end

  // Overall parity in one tree, not chained behind the check bits
  assign overall  = ^(data & OVERALL_MASK);

  assign codeword = {overall, hamming, data};

endmodule
