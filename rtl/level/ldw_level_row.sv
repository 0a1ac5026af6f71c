// What a read of a level record row means. A record whose identity does not
// decode, or that carries the lost mark in a codeword that decodes, answers
// a fault with no record. One whose body alone does not decode answers a
// fault with its identity and the counts kept there. We also build the row
// that marks a record lost and the loss it reports. A free record is never
// marked, because it is still on the free stack. A held record is not free.
module ldw_level_row
  import ldw_pkg::*;
  import ldw_level_pkg::*;
(
    input  level_row_t       row,
    input  logic       [1:0] uncorrectable,
    output level_rec_t       record,
    output logic             fault,
    output logic             lost,
    output logic             free,
    output logic             held,
    output level_row_t       marked,
    output loss_t            loss
);

  logic identity_ok;
  logic body_ok;
  logic [LEVEL_COUNT_W-1:0] orders;
  logic [CHAIN_COUNT_W-1:0] buckets;

  assign identity_ok = !uncorrectable[CODE_IDENTITY];
  assign body_ok = !uncorrectable[CODE_BODY];
  assign lost = (identity_ok && row.identity.lost) || (body_ok && row.body.lost);
  assign fault = !identity_ok || !body_ok || lost;
  assign free = identity_ok ? !row.identity.valid && !row.identity.lost && !row.identity.held :
      body_ok && !row.body.valid && !row.body.lost && !row.body.held;

  // Held is answered only under an identity that decodes, so that a held
  // record whose identity is lost is marked like any other
  assign held = identity_ok && !lost && row.identity.held;

  // Counts of whichever codeword decoded, the body first
  always_comb begin
    orders  = '0;
    buckets = '0;
    if (body_ok) begin
      orders  = row.body.order_count;
      buckets = row.body.bucket_count;
    end else if (identity_ok) begin
      orders  = row.identity.order_count;
      buckets = row.identity.bucket_count;
    end
  end

  // Answer record
  always_comb begin
    record = '0;
    if (identity_ok && !lost) begin
      record.valid = row.identity.valid;
      record.instrument = row.identity.instrument;
      record.side = row.identity.side;
      record.price = row.identity.price;
      record.order_count = orders;
      record.bucket_count = buckets;
      if (body_ok) begin
        record.head = row.body.head;
        record.tail = row.body.tail;
        record.tail_free = row.body.tail_free;
        record.total_quantity = row.body.total_quantity;
      end
    end
  end

  // Lost mark in both codewords, fresh check bits on the way in
  always_comb begin
    marked.identity = identity_ok ? row.identity : '0;
    marked.identity.valid = 1'b1;
    marked.identity.lost = 1'b1;
    marked.identity.order_count = orders;
    marked.identity.bucket_count = buckets;
    marked.body = body_ok ? row.body : '0;
    marked.body.valid = 1'b1;
    marked.body.lost = 1'b1;
    marked.body.order_count = orders;
    marked.body.bucket_count = buckets;
  end

  assign loss = '{level: 1'b1, buckets: (BUCKET_W + 1)'(buckets), orders: orders};

endmodule
