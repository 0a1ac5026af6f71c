// First phase of a message, built from its token
module ldw_update_first
  import ldw_pkg::*;
  import ldw_update_pkg::*;
  import ldw_update_step_pkg::*;
(
    input token_t token,

    output state_e state_next,
    output order_t next,
    output phase_t phase
);

  always_comb begin
    record_t record;

    record = '0;
    next = '0;
    next.purpose = PURPOSE_CANCEL;
    phase = '0;

    next.order_side = token.msg.side;
    next.quantity = token.msg.quantity;
    state_next = ST_FINISH;

    // A payload lost in dispatch ends the message at once. Its resting order,
    // if any, stays as it was, so only an add is terminal.
    if (token.payload_fault) begin
      if (token.kind == TOKEN_REANCHOR) begin
        phase.reanchor_valid  = 1'b1;
        phase.reanchor_result = REANCHOR_FAULT;
      end else begin
        phase.rec_valid = 1'b1;
        phase.rec = one_record(fault_record(token, token.msg.msg_type == MSG_ADD));
      end
    end else if (token.kind == TOKEN_REANCHOR) begin
      if (token.snapshot.state != INST_HALTED) begin
        phase.reanchor_valid  = 1'b1;
        phase.reanchor_result = REANCHOR_NOT_HALTED;
      end else begin
        phase.lvl_valid = 1'b1;
        phase.lvl = level_request(LVL_RANGE, token.msg.instrument, token.reanchor.side,
                                  token.reanchor.anchor, '0, '0);
        state_next = ST_REANCHOR_RANGE;
      end
    end else if (token.msg.reject != RJ_NONE) begin
      phase.rec_valid = 1'b1;
      phase.rec = one_record(reject_record(token, token.msg.reject));
    end else begin
      unique case (token.msg.msg_type)
        MSG_ADD: begin
          if (token.snapshot.state == INST_CLOSED) begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(token, RJ_CLOSED));
          end else begin
            next.probe_insert = 1'b1;
            phase.oid_valid = 1'b1;
            phase.oid = oid_request(OID_INSERT, token.msg.instrument, token.msg.order_id, '0);
            phase.lvl_valid = 1'b1;
            phase.lvl =
                level_request(LVL_BEST, token.msg.instrument, opposite(token.msg.side), '0, '0, '0);
            phase.lvl_next_valid = 1'b1;
            phase.lvl_next = level_request(LVL_LOOKUP, token.msg.instrument, token.msg.side,
                                           token.msg.price, '0, '0);
            state_next = ST_PROBE;
          end
        end
        // A modify looks up its order first, so the closed check waits for the target
        MSG_MODIFY: begin
          next.purpose = PURPOSE_MODIFY;
          phase.oid_valid = 1'b1;
          phase.oid = oid_request(OID_LOOKUP, token.msg.instrument, token.msg.order_id, '0);
          state_next = ST_TARGET_LOOKUP;
        end
        MSG_CANCEL: begin
          phase.oid_valid = 1'b1;
          phase.oid = oid_request(OID_LOOKUP, token.msg.instrument, token.msg.order_id, '0);
          state_next = ST_TARGET_LOOKUP;
        end
        default: begin
          record = message_record(REC_MASS_ACK, token, SIDE_BUY, 1'b0);
          record.order_id = '0;
          record.price = token.snapshot.generation;
          record.quantity = '0;
          record.code = CODE_W'(token.msg.mc_scope);
          record.aux = token.msg.mc_value;
          phase.rec_valid = 1'b1;
          phase.rec = one_record(record);
        end
      endcase
    end
  end

endmodule
