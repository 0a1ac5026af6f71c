// ECC events of the order-ID server. The table pipeline and the delete queue
// each keep the damaged words of four reads, and we send one event per
// damaged word, uncorrectable words first, taking the two buffers in turn.
// Neither buffer can overflow, because the server holds issue and the queue
// holds its pop while the count says an event might not fit. The port is
// driven from a register, and the error log takes every event it is offered.
module ldw_oid_events
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            table_valid,
    input  oid_table_damage_t               table_damage,
    output logic              [COUNT_W-1:0] table_count,
    input  logic                            queue_valid,
    input  oid_queue_damage_t               queue_damage,
    output logic              [COUNT_W-1:0] queue_count,
           ldw_ecc_if.source                ecc
);

  localparam int TABLE_WORDS = OID_WAYS * OID_ENTRIES;
  localparam int TABLE_BITS = 2 * TABLE_WORDS;

  logic                                       table_head_valid;
  oid_table_damage_t                          table_head;
  logic                                       table_pop;
  logic                                       queue_head_valid;
  oid_queue_damage_t                          queue_head;
  logic                                       queue_pop;
  // Read by the checker, since the counts hold pushes back upstream
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       table_ready;
  logic                                       queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                       queue_turn;
  logic                                       serve_table;
  logic              [        TABLE_BITS-1:0] sent;
  logic              [        TABLE_BITS-1:0] words;
  logic              [        TABLE_BITS-1:0] pick;
  logic                                       last;
  logic              [$clog2(TABLE_BITS)-1:0] pick_index;
  logic                                       event_valid;
  ecc_event_t                                 event_data;

  // Buffers
  ldw_fifo #(
      .WIDTH($bits(oid_table_damage_t)),
      .DEPTH(DEPTH),
      .IMPL ("FLOP")
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(table_valid),
      .s_ready(table_ready),
      .s_data (table_damage),
      .m_valid(table_head_valid),
      .m_ready(table_pop),
      .m_data (table_head),
      .count  (table_count)
  );

  ldw_fifo #(
      .WIDTH($bits(oid_queue_damage_t)),
      .DEPTH(DEPTH),
      .IMPL ("FLOP")
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_valid),
      .s_ready(queue_ready),
      .s_data (queue_damage),
      .m_valid(queue_head_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      .count  (queue_count)
  );

  // Words still to report in the head being served
  assign serve_table = table_head_valid && (!queue_head_valid || !queue_turn);

  always_comb begin
    if (serve_table) begin
      words = {table_head.corrected, table_head.uncorrectable} & ~sent;
    end else begin
      words = TABLE_BITS'({queue_head.corrected, queue_head.uncorrectable}) & ~sent;
    end
    pick = '0;
    pick_index = '0;
    for (int b = TABLE_BITS - 1; b >= 0; b--) begin
      if (words[b]) begin
        pick = '0;
        pick[b] = 1'b1;
        pick_index = $clog2(TABLE_BITS)'(b);
      end
    end
    last = (words & ~pick) == '0;
  end

  assign event_valid = table_head_valid || queue_head_valid;
  assign table_pop   = serve_table && last;
  assign queue_pop   = !serve_table && queue_head_valid && last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
      queue_turn <= 1'b0;
    end else if (event_valid) begin
      if (last) begin
        sent <= '0;
        queue_turn <= serve_table;
      end else begin
        sent <= sent | pick;
      end
    end
  end

  // Event of the picked word
  always_comb begin
    int word;
    event_data = '0;
    if (serve_table) begin
      word = int'(pick_index) % TABLE_WORDS;
      event_data.uncorrectable = int'(pick_index) < TABLE_WORDS;
      event_data.ram_id = RAM_OID_ENTRY;
      event_data.instrument_valid = table_head.instrument_valid;
      event_data.instrument = table_head.instrument;
      event_data.address = RAM_ADDR_W'({
        ENTRY_INDEX_W'(word % OID_ENTRIES), table_head.rows[word/OID_ENTRIES]
      });
    end else begin
      word = int'(pick_index) % SLOT_COUNT;
      event_data.uncorrectable = int'(pick_index) < SLOT_COUNT;
      event_data.ram_id = RAM_OID_DELETE;
      event_data.address = queue_head.address;
      event_data.instrument_valid = !event_data.uncorrectable;
      event_data.instrument = event_data.uncorrectable ? '0 : queue_head.instrument[word];
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc.valid <= 1'b0;
    end else begin
      ecc.valid <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    ecc.ecc <= event_data;
  end

endmodule
