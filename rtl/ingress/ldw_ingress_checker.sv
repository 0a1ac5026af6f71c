// Ingress assertions
module ldw_ingress_checker
  import ldw_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        clear_done,
    input logic        s_axis_msg_tready,
    input logic        msg_valid,
    input logic        msg_ready,
    input parsed_msg_t msg,
    input logic        check_valid,
    input logic        fifo_push_ready,
    input logic        framing_error,
    input logic        sequence_gap,
    input int          committed,
    input int          held_count
);

  // Port closed until the clear
  assert property (@(posedge clk) !clear_done |-> !s_axis_msg_tready);

  // No message dropped at the FIFO
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> fifo_push_ready);

  // Dispatch handshake
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> msg_valid);
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> $stable(msg));

  // Reject classes
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && msg.reject == RJ_FRAMING |-> msg.unordered && msg.seq_num == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && msg.reject == RJ_INSTRUMENT |-> msg.unordered);
  assert property (@(posedge clk) disable iff (!rst_n) !(framing_error && sequence_gap));

  // Held count against the pipeline and FIFO
  assert property (@(posedge clk) disable iff (!rst_n) held_count == committed);

endmodule

bind ldw_ingress ldw_ingress_checker u_ingress_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear_done       (clear_done),
    .s_axis_msg_tready(s_axis_msg_tready),
    .msg_valid        (msg_out.valid),
    .msg_ready        (msg_out.ready),
    .msg              (msg_out.msg),
    .check_valid      (check_valid),
    .fifo_push_ready  (fifo_push_ready),
    .framing_error    (framing_error),
    .sequence_gap     (sequence_gap),
    .committed        (int'(committed)),
    .held_count       (int'(held_count))
);
