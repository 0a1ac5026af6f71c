// Dispatch payload store and token register. A message is written once into
// its slot of a one-port RAM as two SECDED codewords, the whole payload and a
// copy of its key fields, so a message whose payload word does not decode can
// still end with a FAULT. The message type is kept in slot flops, and the
// re-anchor flag and snapshot generation come from the slot queue, never from
// the RAM. A clean read goes on the token
// straight from the RAM in the cycle after the issue, and a read with any
// error goes on one cycle later from the decoded copy, so the decoders never
// drive the token port.
module ldw_dispatch_payload
  import ldw_pkg::*;
  import ldw_secded_pkg::*;
#(
    parameter  int QUEUE_DEPTH = DISPATCH_DEPTH,
    localparam int INDEX_W     = $clog2(QUEUE_DEPTH)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      write,
    input  logic        [INDEX_W-1:0] write_index,
    // The instrument and reject of the message are not stored from here
    /* verilator lint_off UNUSEDSIGNAL */
    input  parsed_msg_t               write_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  reject_e                   write_reject,
    // The generation is kept by the slot queue
    /* verilator lint_off UNUSEDSIGNAL */
    input  snapshot_t                 write_snapshot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      issue,
    input  logic        [INDEX_W-1:0] issue_index,
    input  logic                      issue_reanchor,
    input  tag_t                      issue_tag,
    input  instr_t                    issue_instrument,
    input  gen_t                      issue_generation,
    output logic                      token_free,
    input  logic                      token_ready,
    output logic                      token_valid,
    output token_t                    token,
    output logic                      ecc_valid,
    output ecc_event_t                ecc
);

  // A re-anchor keeps its side and anchor in the side and price fields
  typedef struct packed {
    order_type_e order_type;
    side_e       side;
    policy_e     policy;
    mc_scope_e   mc_scope;
    seq_t        seq_num;
    order_id_t   order_id;
    price_t      price;
    qty_t        quantity;
    part_t       participant;
    firm_t       firm;
    stp_key_t    stp_key;
    logic [15:0] mc_value;
    reject_e     reject;
    epoch_t      epoch;
    inst_state_e state;
    scope_e      scope;
    policy_e     part_policy;
  } payload_t;

  // Fields a faulted message still needs
  typedef struct packed {
    seq_t      seq_num;
    order_id_t order_id;
    epoch_t    epoch;
  } key_t;

  localparam int PAYLOAD_W = $bits(payload_t);
  localparam int KEY_W = $bits(key_t);
  localparam int PAYLOAD_CODE_W = PAYLOAD_W + ldw_secded_check_bits(PAYLOAD_W);
  localparam int KEY_CODE_W = KEY_W + ldw_secded_check_bits(KEY_W);

  payload_t new_payload;
  key_t     new_key;

  always_comb begin
    new_payload.order_type = write_msg.order_type;
    new_payload.side = write_msg.side;
    new_payload.policy = write_msg.policy;
    new_payload.mc_scope = write_msg.mc_scope;
    new_payload.seq_num = write_msg.seq_num;
    new_payload.order_id = write_msg.order_id;
    new_payload.price = write_msg.price;
    new_payload.quantity = write_msg.quantity;
    new_payload.participant = write_msg.participant;
    new_payload.firm = write_msg.firm;
    new_payload.stp_key = write_msg.stp_key;
    new_payload.mc_value = write_msg.mc_value;
    new_payload.reject = write_reject;
    new_payload.epoch = write_snapshot.epoch;
    new_payload.state = write_snapshot.state;
    new_payload.scope = write_snapshot.scope;
    new_payload.part_policy = write_snapshot.part_policy;
  end

  always_comb begin
    new_key.seq_num  = new_payload.seq_num;
    new_key.order_id = new_payload.order_id;
    new_key.epoch    = new_payload.epoch;
  end

  // Payload array, key codeword above the payload codeword
  logic     [           PAYLOAD_CODE_W-1:0] payload_code;
  logic     [               KEY_CODE_W-1:0] key_code;
  logic     [KEY_CODE_W+PAYLOAD_CODE_W-1:0] read_word;
  logic     [                PAYLOAD_W-1:0] payload_read;
  logic     [                    KEY_W-1:0] key_read;
  logic                                     payload_corrected;
  logic                                     payload_uncorrectable;
  logic                                     key_corrected;
  logic                                     key_uncorrectable;
  payload_t                                 raw_payload;
  payload_t                                 decoded_payload;
  key_t                                     decoded_key;
  payload_t                                 fresh_payload;
  logic                                     fresh_fault;
  logic                                     fresh_clean;

  ldw_secded_enc #(
      .DATA_WIDTH(PAYLOAD_W)
  ) u_payload_encoder (
      .data    (new_payload),
      .codeword(payload_code)
  );

  ldw_secded_enc #(
      .DATA_WIDTH(KEY_W)
  ) u_key_encoder (
      .data    (new_key),
      .codeword(key_code)
  );

  ldw_ram_1p #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(KEY_CODE_W + PAYLOAD_CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (write || issue),
      .we   (write),
      .addr (write ? write_index : issue_index),
      .wdata({key_code, payload_code}),
      .rdata(read_word)
  );

  ldw_secded_dec #(
      .DATA_WIDTH(PAYLOAD_W)
  ) u_payload_decoder (
      .codeword     (read_word[PAYLOAD_CODE_W-1:0]),
      .data         (payload_read),
      .corrected    (payload_corrected),
      .uncorrectable(payload_uncorrectable)
  );

  ldw_secded_dec #(
      .DATA_WIDTH(KEY_W)
  ) u_key_decoder (
      .codeword     (read_word[PAYLOAD_CODE_W+:KEY_CODE_W]),
      .data         (key_read),
      .corrected    (key_corrected),
      .uncorrectable(key_uncorrectable)
  );

  assign raw_payload = payload_t'(read_word[PAYLOAD_W-1:0]);
  assign decoded_payload = payload_t'(payload_read);
  assign decoded_key = key_t'(key_read);

  // Slot headers. Whether a faulted slot ends as a FAULT record or a fault
  // result, and whether its FAULT is terminal, must not hang on a RAM word
  // that may not decode, so the type lives in flops here and the re-anchor
  // flag comes from the queue, which holds the one re-anchor slot. The
  // generation comes from the queue's own slot headers.
  msg_type_e [QUEUE_DEPTH-1:0] slot_msg_type;

  always_ff @(posedge clk) begin
    if (write) begin
      slot_msg_type[write_index] <= write_msg.msg_type;
    end
  end

  // A payload word that does not decode gives way to the key copy. A bad key
  // word alone still faults the message, with the payload's own fields.
  always_comb begin
    fresh_payload = decoded_payload;
    if (payload_uncorrectable) begin
      fresh_payload.seq_num = decoded_key.seq_num;
      fresh_payload.order_id = decoded_key.order_id;
      fresh_payload.epoch = decoded_key.epoch;
    end
    fresh_fault = payload_uncorrectable || key_uncorrectable;
    fresh_clean = !(payload_corrected || payload_uncorrectable || key_corrected
        || key_uncorrectable);
  end

  // Token register. The RAM data is valid only in the cycle after the read
  // (token_fresh). A clean read is shown from the raw word in that cycle and
  // a read with any error waits one cycle for the decoded copy, so only the
  // error flags reach token_valid and no decoder output reaches the token
  // fields. The copy also holds a clean token that update has not taken.
  logic                    token_fresh;
  logic                    token_held;
  tag_t                    token_tag;
  instr_t                  token_instrument;
  gen_t                    token_generation;
  logic                    token_reanchor;
  msg_type_e               token_msg_type;
  logic      [INDEX_W-1:0] read_index;
  payload_t                held_payload;
  logic                    held_fault;
  payload_t                token_payload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_fresh <= 1'b0;
      token_held <= 1'b0;
      token_tag <= '0;
      token_instrument <= '0;
      token_reanchor <= 1'b0;
      token_msg_type <= MSG_ADD;
    end else begin
      token_fresh <= issue;
      if (token_fresh) begin
        token_held <= !(fresh_clean && token_ready);
      end else if (token_ready) begin
        token_held <= 1'b0;
      end
      if (issue) begin
        token_tag <= issue_tag;
        token_instrument <= issue_instrument;
        token_reanchor <= issue_reanchor;
        token_msg_type <= slot_msg_type[issue_index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_index <= issue_index;
      token_generation <= issue_generation;
    end
  end

  always_ff @(posedge clk) begin
    if (token_fresh) begin
      held_payload <= fresh_payload;
      held_fault   <= fresh_fault;
    end
  end

  assign token_valid = token_fresh ? fresh_clean : token_held;
  assign token_free = token_valid ? token_ready : !token_fresh;
  assign token_payload = token_fresh ? raw_payload : held_payload;

  always_comb begin
    token.tag = token_tag;
    token.kind = token_reanchor ? TOKEN_REANCHOR : TOKEN_MESSAGE;
    token.msg.msg_type = token_msg_type;
    token.msg.order_type = token_payload.order_type;
    token.msg.side = token_reanchor ? SIDE_BUY : token_payload.side;
    token.msg.policy = token_payload.policy;
    token.msg.instrument = token_instrument;
    token.msg.mc_scope = token_payload.mc_scope;
    token.msg.seq_num = token_payload.seq_num;
    token.msg.order_id = token_payload.order_id;
    token.msg.price = token_reanchor ? '0 : token_payload.price;
    token.msg.quantity = token_payload.quantity;
    token.msg.participant = token_payload.participant;
    token.msg.firm = token_payload.firm;
    token.msg.stp_key = token_payload.stp_key;
    token.msg.mc_value = token_payload.mc_value;
    token.msg.reject = token_payload.reject;
    token.msg.unordered = 1'b0;
    token.snapshot.epoch = token_payload.epoch;
    token.snapshot.generation = token_generation;
    token.snapshot.state = token_payload.state;
    token.snapshot.scope = token_payload.scope;
    token.snapshot.part_policy = token_payload.part_policy;
    token.reanchor.side = token_reanchor ? token_payload.side : SIDE_BUY;
    token.reanchor.anchor = token_reanchor ? token_payload.price : '0;
    token.payload_fault = !token_fresh && held_fault;
  end

  // ECC event, one per read
  logic ecc_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_valid_q <= 1'b0;
    end else begin
      ecc_valid_q <= token_fresh && !fresh_clean;
    end
  end

  always_ff @(posedge clk) begin
    if (token_fresh) begin
      ecc.uncorrectable <= fresh_fault;
      ecc.ram_id <= RAM_DISPATCH_PAYLOAD;
      ecc.address <= RAM_ADDR_W'(read_index);
      ecc.instrument_valid <= 1'b1;
      ecc.instrument <= token_instrument;
    end
  end

  assign ecc_valid = ecc_valid_q;

endmodule
