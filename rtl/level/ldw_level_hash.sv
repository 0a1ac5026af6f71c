// Set indices of a level key {instrument, side, price mod 2048} in the two
// hash banks. Bank 0 XOR-folds the key into SET_W bits, which at full size
// gives every (instrument, side) 4,096 distinct sets. Bit r of the bank 1
// index is the parity of the key under mask r. The masks were picked so that
// the two indices together have full rank for every SET_W up to 16, so keys
// that share a bank 0 set spread over bank 1.
module ldw_level_hash
  import ldw_pkg::*;
  import ldw_level_pkg::*;
#(
    parameter int SET_W = 12
) (
    input  instr_t     instrument,
    input  side_e      side,
    input  band_bit_t  band_bit,
    output set_index_t set0,
    output set_index_t set1
);

  localparam int KEY_W = INSTR_W + 1 + BAND_W;
  localparam int MASK_COUNT = 16;
  localparam logic [MASK_COUNT-1:0][KEY_W-1:0] BANK1_MASKS = {
    20'hec052,
    20'hde496,
    20'hb8a0e,
    20'h6da31,
    20'hb0b63,
    20'hc6419,
    20'hf8764,
    20'h5b62d,
    20'h77c67,
    20'hfcca5,
    20'h5a7e4,
    20'h949a5,
    20'h4de27,
    20'h2dc22,
    20'h95bd8,
    20'h147cf
  };

  logic [KEY_W-1:0] key;
  logic [SET_W-1:0] fold0;
  logic [SET_W-1:0] mix1;

  assign key = {instrument, side, band_bit};

  always_comb begin
    fold0 = '0;
    for (int i = 0; i < KEY_W; i++) begin
      fold0[i%SET_W] = fold0[i%SET_W] ^ key[i];
    end
    for (int r = 0; r < SET_W; r++) begin
      mix1[r] = ^(key & BANK1_MASKS[r]);
    end
  end

  assign set0 = SET_INDEX_W'(fold0);
  assign set1 = SET_INDEX_W'(mix1);

  if (SET_W < 1 || SET_W > MASK_COUNT) begin : g_bad_size
    $error("ldw_level_hash supports 2 to 65,536 sets per bank, SET_W is %0d", SET_W);
  end

endmodule
