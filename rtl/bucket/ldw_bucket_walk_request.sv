// Decodes one walk request into a store access. A read needs room for its ECC
// flags and a splice needs the free list and an empty pending-row table. The
// pending rows are checked against the request's bucket whatever the
// operation, because only a read or write looks at the result.
module ldw_bucket_walk_request
  import ldw_pkg::*;
(
    // The splice count goes to the free list directly
    /* verilator lint_off UNUSEDSIGNAL */
    input  bucket_walk_req_t req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             port_open,
    input  logic             bucket_hit,
    input  logic             ecc_room,
    input  logic             pending_empty,
    input  logic             splice_ready,
    input  bucket_link_t     splice_link,
    output bucket_t          address,
    output bucket_enable_t   read,
    output bucket_enable_t   write,
    output bucket_word_t     word,
    output logic             is_read,
    output logic             is_splice,
    output logic             eligible
);

  localparam bucket_enable_t LINK_ONLY = '{link: 1'b1, attr: '0, status: '0};

  always_comb begin
    address = req.bucket;
    read = '0;
    write = '0;
    word = '0;
    is_read = 1'b0;
    is_splice = 1'b0;
    unique case (req.op)
      BW_READ: begin
        is_read = 1'b1;
        read = '1;
      end
      BW_WRITE: begin
        write = req.enable;
        word  = req.word;
      end
      BW_FREE_CHAIN: begin
        is_splice = 1'b1;
        address = req.tail;
        write = LINK_ONLY;
        word.link = splice_link;
      end
      default: begin
      end
    endcase

    eligible = port_open && !bucket_hit;
    if (is_read) begin
      eligible = eligible && ecc_room;
    end
    if (is_splice) begin
      eligible = port_open && splice_ready && pending_empty;
    end
  end

endmodule
