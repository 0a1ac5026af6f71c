// Front end of one walk context. It follows the bucket chain of the current
// level one read at a time, with the link word of each read becoming the next
// read address, and fetches the next crossing level (LVL_NEXT, then LVL_READ)
// while the current chain is read, so a level change costs no extra bucket
// cycle. A stop from the fill ends the chain reads; level operations already
// sent run to their response.
module ldw_walk_front
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_cmd_t        start_cmd,
    input  walk_cmd_t        cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             stop,
    output logic             read_valid,
    input  logic             read_ready,
    output bucket_t          read_bucket,
    input  logic             read_rsp_valid,
    // Corrected-error flags are logged by the bucket store, not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bucket_walk_rsp_t read_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             token_room,
    output logic             token_valid,
    output walk_token_t      token,
    output logic             level_valid,
    input  logic             level_ready,
    output walk_level_t      level,
    output logic             lvl_valid,
    input  logic             lvl_ready,
    output level_req_t       lvl_req,
    input  logic             lvl_rsp_valid,
    // Only the next-level and record fields of a response are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  level_rsp_t       lvl_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             idle,
    output logic             done,
    output logic             fault
);

  typedef enum logic [2:0] {
    NL_NONE      = 3'd0,
    NL_NEXT_REQ  = 3'd1,
    NL_NEXT_WAIT = 3'd2,
    NL_READ_REQ  = 3'd3,
    NL_READ_WAIT = 3'd4,
    NL_READY     = 3'd5,
    NL_END       = 3'd6,
    NL_FAULT     = 3'd7
  } next_state_e;

  next_state_e next_state;
  level_t      next_level;
  price_t      next_price;
  walk_level_t next_entry;
  logic        address_valid;
  logic        read_inflight;
  logic        chain_done;
  logic        first_pending;
  bucket_t     address;
  bucket_t     tail;
  logic        enter;
  logic        last_read;
  logic        link_bad;
  logic        read_fire;
  side_e       resting_side;

  assign resting_side = opposite(cmd.side);

  // Bucket reads. The token register must have room for the answer, and
  // room cannot go away while a read waits, so the request stays up once raised.
  assign read_valid = address_valid && token_room;
  assign read_bucket = address;
  assign read_fire = read_valid && read_ready;

  assign link_bad = read_rsp.uncorrectable.link;
  assign last_read = !read_rsp.word.link.has_next || (address == tail) || link_bad;

  // A damaged attribute word counts only under a live slot
  always_comb begin
    token = '0;
    token.bucket = address;
    token.word = read_rsp.word;
    token.fault = link_bad || read_rsp.uncorrectable.status != '0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      token.fault = token.fault || (read_rsp.uncorrectable.attr[s] && read_rsp.word.status[s].valid);
    end
    token.first = first_pending;
    token.last  = last_read;
    token.tail  = address == tail;
  end
  assign token_valid = read_rsp_valid && read_inflight;

  // Next level
  assign enter = chain_done && next_state == NL_READY && !stop && level_ready;
  assign level_valid = chain_done && next_state == NL_READY && !stop;
  assign level = next_entry;

  always_comb begin
    lvl_req = '0;
    lvl_req.op = (next_state == NL_NEXT_REQ) ? LVL_NEXT : LVL_READ;
    lvl_req.instrument = cmd.instrument;
    lvl_req.side = resting_side;
    lvl_req.price = next_price;
    lvl_req.level = next_level;
  end
  assign lvl_valid = next_state == NL_NEXT_REQ || next_state == NL_READ_REQ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_state <= NL_NONE;
      address_valid <= 1'b0;
      read_inflight <= 1'b0;
      chain_done <= 1'b1;
      first_pending <= 1'b0;
    end else begin
      read_inflight <= read_fire;

      if (start) begin
        chain_done <= 1'b1;
        next_state <= crosses(
            start_cmd.order_type, start_cmd.side, start_cmd.limit_price, start_cmd.level_price
        ) ? NL_READ_REQ : NL_END;
      end else begin
        unique case (next_state)
          NL_NEXT_REQ: if (lvl_ready) next_state <= NL_NEXT_WAIT;
          NL_READ_REQ: if (lvl_ready) next_state <= NL_READ_WAIT;
          NL_NEXT_WAIT: begin
            if (lvl_rsp_valid) begin
              if (lvl_rsp.status == LVL_FAULT) begin
                next_state <= NL_FAULT;
              end else if (lvl_rsp.status == LVL_OK && crosses(
                      cmd.order_type, cmd.side, cmd.limit_price, lvl_rsp.price
                  ) && !stop) begin
                next_state <= NL_READ_REQ;
              end else begin
                next_state <= NL_END;
              end
            end
          end
          NL_READ_WAIT: begin
            if (lvl_rsp_valid) begin
              if (lvl_rsp.status == LVL_FAULT) begin
                next_state <= NL_FAULT;
              end else if (lvl_rsp.status == LVL_OK && lvl_rsp.record.valid && !stop) begin
                next_state <= NL_READY;
              end else begin
                next_state <= NL_END;
              end
            end
          end
          NL_READY: if (enter) next_state <= NL_NEXT_REQ;
          default: ;
        endcase

        if (enter) begin
          chain_done <= 1'b0;
          address_valid <= 1'b1;
          first_pending <= 1'b1;
        end else begin
          if (read_fire) begin
            address_valid <= 1'b0;
          end
          if (read_rsp_valid && read_inflight) begin
            first_pending <= 1'b0;
            if (last_read || stop) begin
              chain_done <= 1'b1;
            end else begin
              address_valid <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      next_level <= start_cmd.level;
      next_price <= start_cmd.level_price;
    end else if (next_state == NL_NEXT_WAIT && lvl_rsp_valid) begin
      next_level <= lvl_rsp.level;
      next_price <= lvl_rsp.price;
    end
    if (next_state == NL_READ_WAIT && lvl_rsp_valid) begin
      next_entry.level <= next_level;
      next_entry.price <= lvl_rsp.record.price;
      next_entry.head <= lvl_rsp.record.head;
      next_entry.tail <= lvl_rsp.record.tail;
      next_entry.tail_free <= lvl_rsp.record.tail_free;
      next_entry.bucket_count <= lvl_rsp.record.bucket_count;
      next_entry.order_count <= lvl_rsp.record.order_count;
      next_entry.total_quantity <= lvl_rsp.record.total_quantity;
    end
    if (enter) begin
      address <= next_entry.head;
      tail <= next_entry.tail;
    end else if (read_rsp_valid && read_inflight) begin
      address <= read_rsp.word.link.next;
    end
  end

  assign idle = !address_valid && !read_inflight && next_state != NL_NEXT_REQ
      && next_state != NL_NEXT_WAIT && next_state != NL_READ_REQ && next_state != NL_READ_WAIT;
  assign done = idle && chain_done && (next_state == NL_END || next_state == NL_FAULT);
  assign fault = next_state == NL_FAULT;

endmodule
