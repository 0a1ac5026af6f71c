// Clock, reset and cycle count seen by the testbench classes
interface ldw_tb_ctrl_if (
    input logic clk
);
  logic           rst_n;
  longint         cycle;
  logic           irq_error;
  int             reset_violations;

  // Backdoor bit-flip requests, served by the harness
  logic           flip_request;
  int             flip_ram;
  int             flip_copy;
  int             flip_address;
  int             flip_count;
  int             flip_bit;
  int             flip_second_bit;
  logic           flip_restore;
  logic           flip_done;
  int             flip_words;
  int             flip_failures;

  // Backdoor word reads, served by the harness like the flips
  logic           peek_request;
  logic           peek_done;
  logic   [511:0] peek_word;

  // Storage audit, served by the harness
  longint         audit_quiet_cycles;
  logic           audit_request;
  logic           audit_done;
  int             audit_lost_buckets;
  logic           audit_oid_lost;
  int             audit_relaxed_instrument;
  int             audit_violations;

  // What the audit found, for the balance against the loss counters and the
  // model: records and buckets free or in use, and per instrument its live
  // levels, resting orders and order-ID entries
  int             audit_free_levels;
  int             audit_live_levels;
  int             audit_free_buckets;
  int             audit_chain_buckets;
  int             audit_levels_of          [256];
  int             audit_orders_of          [256];
  int             audit_entries_of         [256];
endinterface
