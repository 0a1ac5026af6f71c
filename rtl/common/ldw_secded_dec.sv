// Extended Hamming (SECDED) decoder for the codeword of ldw_secded_enc. A
// single flipped bit anywhere in the codeword is corrected and flagged. Two
// flipped bits, or a syndrome that names no codeword position, are flagged
// uncorrectable and the data is passed through unchanged.
module ldw_secded_dec
  import ldw_secded_pkg::*;
#(
    parameter  int DATA_WIDTH = 64,
    localparam int CHECK_BITS = ldw_secded_check_bits(DATA_WIDTH),
    localparam int CODE_WIDTH = DATA_WIDTH + CHECK_BITS
) (
    input  logic [CODE_WIDTH-1:0] codeword,
    output logic [DATA_WIDTH-1:0] data,
    output logic                  corrected,
    output logic                  uncorrectable
);

  localparam int HAMMING_BITS = CHECK_BITS - 1;
  localparam int LAST_POSITION = DATA_WIDTH + HAMMING_BITS;

  logic [  DATA_WIDTH-1:0] stored_data;
  logic [HAMMING_BITS-1:0] stored_hamming;
  logic [HAMMING_BITS-1:0] syndrome;
  logic                    parity_error;
  logic                    syndrome_invalid;

  assign stored_data = codeword[DATA_WIDTH-1:0];
  assign stored_hamming = codeword[DATA_WIDTH+:HAMMING_BITS];

  // Syndrome and overall parity
  for (genvar b = 0; b < HAMMING_BITS; b++) begin : g_syndrome
    localparam logic [DATA_WIDTH-1:0] COVER_MASK = DATA_WIDTH'(ldw_secded_cover_mask(
        DATA_WIDTH, b
    ));
    assign syndrome[b] = stored_hamming[b] ^ (^(stored_data & COVER_MASK));
  end

  assign parity_error = ^codeword;

  if ((2 ** HAMMING_BITS) - 1 > LAST_POSITION) begin : g_invalid
    assign syndrome_invalid = syndrome > HAMMING_BITS'(LAST_POSITION);
  end else begin : g_no_invalid
    assign syndrome_invalid = 1'b0;
  end

  // Correction
  for (genvar i = 0; i < DATA_WIDTH; i++) begin : g_correct
    localparam int POSITION = ldw_secded_data_position(i);
    assign data[i] = stored_data[i] ^ (parity_error && syndrome == HAMMING_BITS'(POSITION));
  end

  assign corrected = parity_error && !syndrome_invalid;
  assign uncorrectable = parity_error ? syndrome_invalid : syndrome != '0;

endmodule
