// SECDED code sizing and layout, shared by the encoder, decoder and RAM wrapper
package ldw_secded_pkg;

  localparam int LDW_SECDED_MAX_DATA_WIDTH = 512;

  // Hamming check bits plus the overall parity bit
  function automatic int ldw_secded_check_bits(int data_width);
    int hamming_bits;
    hamming_bits = 0;
    while ((1 << hamming_bits) < data_width + hamming_bits + 1) begin
      hamming_bits++;
    end
    return hamming_bits + 1;
  endfunction

  // Hamming position of a data bit, counting from 1 and skipping powers of two
  function automatic int ldw_secded_data_position(int data_index);
    int position;
    position = data_index + 1;
    for (int power = 1; power <= position; power = power << 1) begin
      position++;
    end
    return position;
  endfunction

  // Data bits covered by one Hamming check bit
  function automatic logic [LDW_SECDED_MAX_DATA_WIDTH-1:0] ldw_secded_cover_mask(int data_width,
                                                                                 int check_index);
    logic [LDW_SECDED_MAX_DATA_WIDTH-1:0] mask;
    mask = '0;
    for (int i = 0; i < data_width; i++) begin
      mask[i] = ((ldw_secded_data_position(i) >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  // Data bits whose Hamming position has an even bit count. These are the
  // bits that reach the overall parity an odd number of times, so the encoder
  // can form that parity straight from the data.
  function automatic logic [LDW_SECDED_MAX_DATA_WIDTH-1:0] ldw_secded_overall_mask(int data_width);
    logic [LDW_SECDED_MAX_DATA_WIDTH-1:0] mask;
    mask = '0;
    for (int i = 0; i < data_width; i++) begin
      mask[i] = ($countones(ldw_secded_data_position(i)) % 2) == 0;
    end
    return mask;
  endfunction

endpackage
