// XOR-fold row hashes of an order-ID key, one per way
module ldw_oid_hash
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int OID_ROWS = ldw_pkg::OID_ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input  oid_key_t  key,
    output oid_rows_t rows
);

  localparam oid_row_t ROW_MASK = oid_row_t'(OID_ROWS - 1);

  for (genvar w = 0; w < OID_WAYS; w++) begin : g_way
    oid_row_t folded;

    for (genvar b = 0; b < OID_ROW_W; b++) begin : g_bit
      localparam logic [OID_KEY_W-1:0] MASK = oid_hash_mask(w, b);
      assign folded[b] = ^(key & MASK);
    end

    assign rows[w] = folded & ROW_MASK;
  end

endmodule
