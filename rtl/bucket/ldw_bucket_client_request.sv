// Decodes one update or purge request into a store access and the checks it
// must pass before the arbiter may grant it. An allocation writes a fresh
// bucket at once, or, when it extends a chain, reads the link of the previous
// bucket and finishes through the pending-row table. The pending rows are
// checked against the request's bucket and its previous bucket side by side,
// so the operation decode only picks a result and stays off the compare path.
module ldw_bucket_client_request
  import ldw_pkg::*;
(
    // Only the fields of the named slot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bucket_req_t    req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           port_open,
    input  logic           credit,
    input  logic           window_open,
    input  logic           bucket_hit,
    input  logic           prev_hit,
    input  logic           ecc_room,
    input  logic           pending_room_one,
    input  logic           pending_room_two,
    input  logic           pending_empty,
    input  logic           splice_ready,
    input  bucket_link_t   splice_link,
    input  logic           alloc_available,
    input  logic           alloc_exhausted,
    input  logic           alloc_busy,
    input  bucket_t        alloc_bucket,
    output bucket_t        address,
    output bucket_enable_t read,
    output bucket_enable_t write,
    output bucket_word_t   word,
    output logic           eligible,
    output logic           rmw,
    output logic           chain,
    output logic           alloc,
    output logic           full,
    output logic           bad_op,
    output logic           is_splice,
    output bucket_link_t   new_link,
    output slot_status_t   new_status
);

  localparam bucket_enable_t ALLOC_WRITE = '{link: 1'b1, attr: SLOT_COUNT'(1), status: '1};
  localparam bucket_enable_t LINK_ONLY = '{link: 1'b1, attr: '0, status: '0};

  // New bucket: slot 0 newest, the empty slots ahead of it in time order
  function automatic logic [SLOT_COUNT-1:0][SLOT_W-1:0] alloc_order();
    logic [SLOT_COUNT-1:0][SLOT_W-1:0] order;
    for (int i = 0; i < SLOT_COUNT - 1; i++) begin
      order[i] = slot_t'(i + 1);
    end
    order[SLOT_COUNT-1] = '0;
    return order;
  endfunction

  always_comb begin
    new_link = '{has_next: 1'b0, next: '0, level: req.level, order: alloc_order()};
    new_status = '{valid: 1'b1, quantity: req.word.status[0].quantity};

    address = req.bucket;
    read = '0;
    write = '0;
    word = '0;
    rmw = 1'b0;
    chain = 1'b0;
    alloc = 1'b0;
    full = 1'b0;
    bad_op = 1'b0;
    is_splice = 1'b0;
    eligible = port_open && credit && window_open;

    unique case (req.op)
      BKT_READ: begin
        read = '1;
        eligible = eligible && !bucket_hit && ecc_room;
      end
      BKT_WRITE: begin
        write = req.enable;
        word = req.word;
        eligible = eligible && !bucket_hit;
      end
      BKT_INSERT: begin
        read.link = 1'b1;
        rmw = 1'b1;
        eligible = eligible && !bucket_hit && ecc_room && pending_room_one;
      end
      BKT_ALLOC: begin
        if (alloc_exhausted) begin
          full = 1'b1;
        end else if (req.prev_valid) begin
          address = req.prev;
          read.link = 1'b1;
          rmw = 1'b1;
          chain = 1'b1;
          alloc = 1'b1;
          eligible = eligible && alloc_available && !alloc_busy && !prev_hit && ecc_room &&
              pending_room_two;
        end else begin
          address = alloc_bucket;
          write = ALLOC_WRITE;
          word.link = new_link;
          word.attr[0] = req.word.attr[0];
          word.status[0] = new_status;
          alloc = 1'b1;
          eligible = eligible && alloc_available && !alloc_busy;
        end
      end
      BKT_FREE_CHAIN: begin
        address = req.tail;
        write = LINK_ONLY;
        word.link = splice_link;
        is_splice = 1'b1;
        eligible = eligible && splice_ready && pending_empty;
      end
      default: begin
        bad_op = 1'b1;
      end
    endcase
  end

endmodule
