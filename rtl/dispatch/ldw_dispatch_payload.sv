// Dispatch payload store and token register. A message is written once into
// its slot of a one-port RAM and read by slot index when it issues. The token
// takes the payload straight from the RAM in the cycle after the issue and
// from a copy while update holds the token back.
module ldw_dispatch_payload
  import ldw_pkg::*;
#(
    parameter  int QUEUE_DEPTH = DISPATCH_DEPTH,
    localparam int INDEX_W     = $clog2(QUEUE_DEPTH)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        write,
    input  logic          [INDEX_W-1:0] write_index,
    input  logic                        write_reanchor,
    // The instrument and reject of the message are not stored from here
    /* verilator lint_off UNUSEDSIGNAL */
    input  parsed_msg_t                 write_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  reanchor_cmd_t               write_command,
    input  reject_e                     write_reject,
    input  snapshot_t                   write_snapshot,
    input  logic                        issue,
    input  logic          [INDEX_W-1:0] issue_index,
    input  tag_t                        issue_tag,
    input  instr_t                      issue_instrument,
    input  logic                        token_ready,
    output logic                        token_valid,
    output token_t                      token
);

  // A re-anchor keeps its side and anchor in the side and price fields, which
  // are zero in its message.
  typedef struct packed {
    logic        reanchor;
    msg_type_e   msg_type;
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
    snapshot_t   snapshot;
  } payload_t;

  payload_t new_payload;

  always_comb begin
    new_payload.reanchor = write_reanchor;
    new_payload.msg_type = write_msg.msg_type;
    new_payload.order_type = write_msg.order_type;
    new_payload.side = write_reanchor ? write_command.side : write_msg.side;
    new_payload.policy = write_msg.policy;
    new_payload.mc_scope = write_msg.mc_scope;
    new_payload.seq_num = write_msg.seq_num;
    new_payload.order_id = write_msg.order_id;
    new_payload.price = write_reanchor ? write_command.anchor : write_msg.price;
    new_payload.quantity = write_msg.quantity;
    new_payload.participant = write_msg.participant;
    new_payload.firm = write_msg.firm;
    new_payload.stp_key = write_msg.stp_key;
    new_payload.mc_value = write_msg.mc_value;
    new_payload.reject = write_reject;
    new_payload.snapshot = write_snapshot;
  end

  // Payload array
  logic     [$bits(payload_t)-1:0] payload_read;
  payload_t                        fresh_payload;

  ldw_ram_1p #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(payload_t))
  ) u_ram (
      .clk  (clk),
      .en   (write || issue),
      .we   (write),
      .addr (write ? write_index : issue_index),
      .wdata(new_payload),
      .rdata(payload_read)
  );

  assign fresh_payload = payload_t'(payload_read);

  // Token register
  logic     token_valid_q;
  logic     token_fresh;
  tag_t     token_tag;
  instr_t   token_instrument;
  payload_t held_payload;
  payload_t token_payload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_fresh <= 1'b0;
      token_tag <= '0;
      token_instrument <= '0;
    end else begin
      token_fresh <= issue;
      if (issue) begin
        token_valid_q <= 1'b1;
        token_tag <= issue_tag;
        token_instrument <= issue_instrument;
      end else if (token_ready) begin
        token_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (token_fresh) begin
      held_payload <= fresh_payload;
    end
  end

  assign token_payload = token_fresh ? fresh_payload : held_payload;

  always_comb begin
    token.tag = token_tag;
    token.kind = token_payload.reanchor ? TOKEN_REANCHOR : TOKEN_MESSAGE;
    token.msg.msg_type = token_payload.msg_type;
    token.msg.order_type = token_payload.order_type;
    token.msg.side = token_payload.reanchor ? SIDE_BUY : token_payload.side;
    token.msg.policy = token_payload.policy;
    token.msg.instrument = token_instrument;
    token.msg.mc_scope = token_payload.mc_scope;
    token.msg.seq_num = token_payload.seq_num;
    token.msg.order_id = token_payload.order_id;
    token.msg.price = token_payload.reanchor ? '0 : token_payload.price;
    token.msg.quantity = token_payload.quantity;
    token.msg.participant = token_payload.participant;
    token.msg.firm = token_payload.firm;
    token.msg.stp_key = token_payload.stp_key;
    token.msg.mc_value = token_payload.mc_value;
    token.msg.reject = token_payload.reject;
    token.msg.unordered = 1'b0;
    token.snapshot = token_payload.snapshot;
    token.reanchor.side = token_payload.reanchor ? token_payload.side : SIDE_BUY;
    token.reanchor.anchor = token_payload.reanchor ? token_payload.price : '0;
  end

  assign token_valid = token_valid_q;

endmodule
