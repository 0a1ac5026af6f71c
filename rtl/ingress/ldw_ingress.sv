// Message ingress. Four 16-byte beats are assembled into one message, which
// is checked for framing and field errors in the next cycle and then queued
// for dispatch. A broken message becomes a framing reject with all fields
// zero. tready is held low until the storage clear is done and whenever the
// FIFO could not take every message already in the pipeline.
module ldw_ingress
  import ldw_pkg::*;
#(
    // Reduced sizes shadow the package's full sizes on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    parameter int PART_COUNT = ldw_pkg::PART_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int FIFO_DEPTH = 4,
    localparam int HELD_W = $clog2(FIFO_DEPTH + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear_done,
    input  logic             [  MSG_BEAT_W-1:0] s_axis_msg_tdata,
    input  logic             [MSG_BEAT_W/8-1:0] s_axis_msg_tkeep,
    input  logic                                s_axis_msg_tlast,
    input  logic                                s_axis_msg_tvalid,
    output logic                                s_axis_msg_tready,
           ldw_msg_if.source                    msg_out,
    output logic                                framing_error,
    output logic                                sequence_gap,
    output seq_t                                gap_sequence,
    output logic             [             3:0] msg_count,
    output seq_t                                last_sequence,
    output logic             [      HELD_W-1:0] held_count,
    output logic                                held_left
);

  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int PARSED_W = $bits(parsed_msg_t);

  // Beat assembly
  logic [          1:0]                 beat_index;
  logic                                 discarding;
  logic [MSG_BEATS-2:0][MSG_BEAT_W-1:0] beats;
  logic                                 keep_error;
  logic                                 beat_accept;
  logic                                 keep_ok;
  logic                                 last_beat;
  logic                                 message_end;
  logic                                 message_broken;

  assign beat_accept = s_axis_msg_tvalid && s_axis_msg_tready;
  assign keep_ok = &s_axis_msg_tkeep;
  assign last_beat = beat_index == 2'(MSG_BEATS - 1);
  assign message_end = beat_accept && !discarding && (s_axis_msg_tlast || last_beat);
  assign message_broken = keep_error || !keep_ok || !(last_beat && s_axis_msg_tlast);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
      discarding <= 1'b0;
      keep_error <= 1'b0;
    end else if (beat_accept) begin
      if (discarding) begin
        discarding <= !s_axis_msg_tlast;
      end else if (message_end) begin
        beat_index <= '0;
        keep_error <= 1'b0;
        discarding <= last_beat && !s_axis_msg_tlast;
      end else begin
        beat_index <= beat_index + 1'b1;
        keep_error <= keep_error || !keep_ok;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept && !discarding && !last_beat) begin
      beats[beat_index] <= s_axis_msg_tdata;
    end
  end

  // Stage 1, raw message
  logic raw_valid;
  logic raw_broken;
  // Reserved bytes are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  msg_t raw;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
    end else begin
      raw_valid <= message_end;
    end
  end

  always_ff @(posedge clk) begin
    if (message_end) begin
      raw <= msg_t'({s_axis_msg_tdata, beats});
      raw_broken <= message_broken;
    end
  end

  // Sequence state. The next expected number is kept one bit wider so that
  // a last sequence of all ones makes every later number stale.
  logic           baseline_valid;
  seq_t           last_seq;
  logic [SEQ_W:0] next_expected;
  logic           seq_stale;
  logic           seq_gap;

  assign seq_stale = baseline_valid && ({1'b0, raw.seq_num} < next_expected);
  assign seq_gap   = baseline_valid && !seq_stale && ({1'b0, raw.seq_num} != next_expected);

  // Field checks in precedence order
  logic    type_valid;
  logic    is_add;
  logic    is_modify;
  logic    is_mass;
  logic    instrument_known;
  reject_e field_reject;

  assign is_add = raw.msg_type == MSG_ADD;
  assign is_modify = raw.msg_type == MSG_MODIFY;
  assign is_mass = raw.msg_type == MSG_MASS_CANCEL;
  assign type_valid = raw.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_MODIFY, MSG_MASS_CANCEL};
  assign instrument_known = 32'(raw.instrument) < INSTR_COUNT;

  always_comb begin
    field_reject = RJ_NONE;
    if (seq_stale) begin
      field_reject = RJ_SEQUENCE;
    end else if (!type_valid) begin
      field_reject = RJ_MSG_TYPE;
    end else if (!instrument_known) begin
      field_reject = RJ_INSTRUMENT;
    end else if ((is_add || is_modify) && 32'(raw.participant) >= PART_COUNT) begin
      field_reject = RJ_PARTICIPANT;
    end else if (is_add && raw.side > 8'd1) begin
      field_reject = RJ_SIDE;
    end else if (is_add && raw.order_type > ORD_POST_ONLY) begin
      field_reject = RJ_ORDER_TYPE;
    end else if (is_modify && !(raw.order_type inside {ORD_LIMIT, ORD_POST_ONLY})) begin
      field_reject = RJ_ORDER_TYPE;
    end else if ((is_add || is_modify) && raw.policy > 8'(POL_SKIP)) begin
      field_reject = RJ_POLICY;
    end else if ((is_add || is_modify) && raw.quantity == '0) begin
      field_reject = RJ_QUANTITY;
    end else if (is_mass && raw.mc_scope > 8'(MC_FAULTED)) begin
      field_reject = RJ_SCOPE;
    end
  end

  parsed_msg_t parsed;

  always_comb begin
    parsed = '0;
    if (!raw_broken) begin
      parsed.msg_type = msg_type_e'(raw.msg_type);
      parsed.order_type = order_type_e'(raw.order_type);
      parsed.side = side_e'(raw.side[0]);
      parsed.policy = policy_e'(raw.policy[2:0]);
      parsed.instrument = raw.instrument;
      parsed.mc_scope = mc_scope_e'(raw.mc_scope[2:0]);
      parsed.seq_num = raw.seq_num;
      parsed.order_id = raw.order_id;
      parsed.price = raw.price;
      parsed.quantity = raw.quantity;
      parsed.participant = raw.participant;
      parsed.firm = raw.firm;
      parsed.stp_key = raw.stp_key;
      parsed.mc_value = raw.mc_value;
      parsed.reject = field_reject;
      parsed.unordered = !instrument_known;
    end else begin
      parsed.reject = RJ_FRAMING;
      parsed.unordered = 1'b1;
    end
  end

  // Stage 2, checked message and side outputs
  logic        check_valid;
  parsed_msg_t checked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      baseline_valid <= 1'b0;
      last_seq <= '0;
      next_expected <= '0;
      framing_error <= 1'b0;
      sequence_gap <= 1'b0;
      msg_count <= '0;
    end else begin
      check_valid <= raw_valid;
      framing_error <= raw_valid && raw_broken;
      sequence_gap <= raw_valid && !raw_broken && seq_gap;
      msg_count <= '0;
      if (raw_valid && !raw_broken) begin
        if (type_valid) begin
          msg_count[raw.msg_type[1:0]-2'd1] <= 1'b1;
        end
        if (!seq_stale) begin
          baseline_valid <= 1'b1;
          last_seq <= raw.seq_num;
          next_expected <= {1'b0, raw.seq_num} + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (raw_valid) begin
      checked <= parsed;
      gap_sequence <= raw.seq_num;
    end
  end

  assign last_sequence = last_seq;

  // Message FIFO with credit for the two pipeline stages
  logic [FIFO_COUNT_W-1:0] fifo_count;
  // Only the checker reads this, because the credit count never pushes into a full FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    fifo_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    PARSED_W-1:0] fifo_head;
  logic [FIFO_COUNT_W+1:0] committed;

  assign committed = (FIFO_COUNT_W + 2)'(fifo_count) + (FIFO_COUNT_W + 2)'(raw_valid)
      + (FIFO_COUNT_W + 2)'(check_valid);
  assign s_axis_msg_tready = rst_n && clear_done && (committed < (FIFO_COUNT_W + 2)'(FIFO_DEPTH));

  ldw_fifo_flop #(
      .WIDTH(PARSED_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(check_valid),
      .s_ready(fifo_push_ready),
      .s_data (checked),
      .m_valid(msg_out.valid),
      .m_ready(msg_out.ready),
      .m_data (fifo_head),
      .count  (fifo_count)
  );

  assign msg_out.msg = parsed_msg_t'(fifo_head);

  // Complete messages held, for the re-anchor order in cfg. Both outputs are
  // registers because cfg sits in another partition. held_count leaves out a
  // message whose last beat is taken in the current cycle, and held_left
  // flags a message that went to dispatch in the previous cycle.
  logic held_pop;

  assign held_pop = msg_out.valid && msg_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      held_left  <= 1'b0;
    end else begin
      held_count <= held_count + HELD_W'(message_end) - HELD_W'(held_pop);
      held_left  <= held_pop;
    end
  end

endmodule
