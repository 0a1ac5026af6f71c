// Reference extended Hamming code for the testbenches. It builds the textbook
// Hamming word (check bit b at position 2**b, data in the other positions in
// order) and packs it as {overall parity, check bits, data}.
package tb_secded_ref_pkg;

  localparam int MAX_DATA_WIDTH = 512;
  localparam int MAX_CODE_WIDTH = 528;

  typedef logic [MAX_DATA_WIDTH-1:0] data_t;
  typedef logic [MAX_CODE_WIDTH-1:0] code_t;

  typedef struct packed {
    data_t data;
    logic  corrected;
    logic  uncorrectable;
  } decoded_t;

  function automatic int hamming_bits(int data_width);
    int bits;
    bits = 1;
    while ((1 << bits) < data_width + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  function automatic int code_width(int data_width);
    return data_width + hamming_bits(data_width) + 1;
  endfunction

  function automatic bit is_power_of_two(int value);
    return value > 0 && (value & (value - 1)) == 0;
  endfunction

  // Hamming word, positions 1 to n
  function automatic code_t spread(code_t codeword, int data_width);
    code_t word;
    int    next_data;
    word = '0;
    next_data = 0;
    for (int position = 1; position <= data_width + hamming_bits(data_width); position++) begin
      if (is_power_of_two(position)) begin
        word[position] = codeword[data_width+$clog2(position)];
      end else begin
        word[position] = codeword[next_data];
        next_data++;
      end
    end
    return word;
  endfunction

  // XOR of the positions that hold a one
  function automatic int position_syndrome(code_t word, int last_position);
    int syndrome;
    syndrome = 0;
    for (int position = 1; position <= last_position; position++) begin
      if (word[position]) begin
        syndrome ^= position;
      end
    end
    return syndrome;
  endfunction

  function automatic code_t encode(data_t data, int data_width);
    code_t codeword;
    int    checks;
    int    syndrome;
    checks   = hamming_bits(data_width);
    codeword = '0;
    for (int i = 0; i < data_width; i++) begin
      codeword[i] = data[i];
    end

    // Check bits chosen so that the syndrome of the whole word is zero
    syndrome = position_syndrome(spread(codeword, data_width), data_width + checks);
    for (int b = 0; b < checks; b++) begin
      codeword[data_width+b] = syndrome[b];
    end

    codeword[data_width+checks] = ^codeword;
    return codeword;
  endfunction

  function automatic decoded_t decode(code_t codeword, int data_width);
    decoded_t result;
    code_t    word;
    int       checks;
    int       syndrome;
    bit       parity_error;
    int       next_data;
    checks = hamming_bits(data_width);
    word = spread(codeword, data_width);
    syndrome = position_syndrome(word, data_width + checks);
    parity_error = 1'b0;
    for (int i = 0; i < code_width(data_width); i++) begin
      parity_error ^= codeword[i];
    end

    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    if (parity_error) begin
      if (syndrome > data_width + checks) begin
        result.uncorrectable = 1'b1;
      end else begin
        result.corrected = 1'b1;
        if (syndrome != 0) begin
          word[syndrome] = ~word[syndrome];
        end
      end
    end else if (syndrome != 0) begin
      result.uncorrectable = 1'b1;
    end

    result.data = '0;
    next_data   = 0;
    for (int position = 1; position <= data_width + checks; position++) begin
      if (!is_power_of_two(position)) begin
        result.data[next_data] = word[position];
        next_data++;
      end
    end
    return result;
  endfunction

endpackage
