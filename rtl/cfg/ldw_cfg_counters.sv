// Event counters. Increments are decoded from the ingress pulses, the report
// output snoop and the ECC events, registered, and added in the next cycle.
// The snoop passes one more register before its decode. Every counter is 32
// bits and wraps.
module ldw_cfg_counters
  import ldw_pkg::*;
#(
    parameter int ECC_PORTS = 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic       [            3:0] msg_count,
    input  logic                         sequence_gap,
    input  logic                         framing_error,
    input  logic                         rpt_snoop_valid,
    // Only the count, types and codes of a beat are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  rec_beat_t                    rpt_snoop_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  ECC_PORTS-1:0] ecc_valid,
    input  ecc_event_t [  ECC_PORTS-1:0] ecc_event,
    // The byte offset inside a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [AXIL_ADDR_W-1:0] write_address,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         write_hit,
    // The byte offset inside a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [AXIL_ADDR_W-1:0] read_address,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         read_hit,
    output logic       [AXIL_DATA_W-1:0] read_data
);

  // Counter numbering
  localparam int MSG_BASE = 0;
  localparam int TRADES = 4;
  localparam int SEQ_GAPS = 5;
  localparam int FRAMING = 6;
  localparam int MASS_REMOVED = 7;
  localparam int ACKS = 8;
  localparam int REJECT_BASE = 9;
  localparam int REJECT_CODES = 32;
  localparam int STP_BASE = REJECT_BASE + REJECT_CODES;
  localparam int STP_CODES = 8;
  localparam int CORRECTED_BASE = STP_BASE + STP_CODES;
  localparam int RAM_IDS = 16;
  localparam int UNCORRECTABLE_BASE = CORRECTED_BASE + RAM_IDS;
  localparam int COUNTERS = UNCORRECTABLE_BASE + RAM_IDS;
  localparam int STEP_W = 2;

  // Word offsets from 0x0200
  localparam int REJECT_WORD = 32;
  localparam int STP_WORD = 64;
  localparam int CORRECTED_WORD = 96;
  localparam int UNCORRECTABLE_WORD = 112;

  logic  [        COUNTERS-1:0][     STEP_W-1:0] step;
  logic  [        COUNTERS-1:0][     STEP_W-1:0] step_q;
  logic  [        COUNTERS-1:0][AXIL_DATA_W-1:0] count_q;

  // Report snoop register. The snoop arrives late in the cycle, too late to
  // be decoded and added up before the step register. A clear drops it along
  // with the steps.
  logic                                          snoop_valid_q;
  logic  [                 1:0]                  snoop_count_q;
  code_t [RECORDS_PER_BEAT-1:0]                  snoop_code_q;
  logic  [RECORDS_PER_BEAT-1:0][            7:0] snoop_type_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      snoop_valid_q <= 1'b0;
    end else begin
      snoop_valid_q <= rpt_snoop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rpt_snoop_valid) begin
      snoop_count_q <= rpt_snoop_beat.count;
      for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
        snoop_type_q[r] <= rpt_snoop_beat.records[r].rec_type;
        snoop_code_q[r] <= rpt_snoop_beat.records[r].code;
      end
    end
  end

  // Decode of this cycle's events. Each counter compares every record and
  // ECC event with its own constant and adds up the matches, because a step
  // indexed by the event chains one read-modify-write of the whole vector per
  // event, and that put the ECC and ingress inputs past setup.
  logic [RECORDS_PER_BEAT-1:0]               record_live;
  logic [RECORDS_PER_BEAT-1:0][COUNTERS-1:0] record_hit;
  logic [       ECC_PORTS-1:0][COUNTERS-1:0] ecc_hit;

  always_comb begin
    record_hit = '0;
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      record_live[r] = snoop_valid_q && r < int'(snoop_count_q);
      record_hit[r][TRADES] = record_live[r] && snoop_type_q[r] == REC_TRADE;
      record_hit[r][MASS_REMOVED] = record_live[r] && snoop_type_q[r] == REC_MASS_CANCEL;
      record_hit[r][ACKS] = record_live[r] && snoop_type_q[r] == REC_ACK_ADD;
      for (int c = 0; c < REJECT_CODES; c++) begin
        record_hit[r][REJECT_BASE+c] = record_live[r] && snoop_type_q[r] == REC_REJECT
            && int'(snoop_code_q[r]) == c;
      end
      for (int c = 0; c < STP_CODES; c++) begin
        record_hit[r][STP_BASE+c] = record_live[r] && snoop_type_q[r] == REC_STP
            && int'(snoop_code_q[r]) == c;
      end
    end
  end

  always_comb begin
    ecc_hit = '0;
    for (int p = 0; p < ECC_PORTS; p++) begin
      for (int id = 0; id < RAM_IDS; id++) begin
        ecc_hit[p][CORRECTED_BASE+id] = ecc_valid[p] && !ecc_event[p].uncorrectable
            && int'(ecc_event[p].ram_id) == id;
        ecc_hit[p][UNCORRECTABLE_BASE+id] = ecc_valid[p] && ecc_event[p].uncorrectable
            && int'(ecc_event[p].ram_id) == id;
      end
    end
  end

  always_comb begin
    step = '0;
    for (int t = 0; t < 4; t++) begin
      step[MSG_BASE+t] = STEP_W'(msg_count[t]);
    end
    step[SEQ_GAPS] = STEP_W'(sequence_gap);
    step[FRAMING]  = STEP_W'(framing_error);
    for (int c = 0; c < COUNTERS; c++) begin
      for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
        step[c] = step[c] + STEP_W'(record_hit[r][c]);
      end
      for (int p = 0; p < ECC_PORTS; p++) begin
        step[c] = step[c] + STEP_W'(ecc_hit[p][c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q  <= '0;
      count_q <= '0;
    end else if (clear) begin
      step_q  <= '0;
      count_q <= '0;
    end else begin
      step_q <= step;
      for (int c = 0; c < COUNTERS; c++) begin
        count_q[c] <= count_q[c] + AXIL_DATA_W'(step_q[c]);
      end
    end
  end

  // Register access, read only
  logic       counter_area;
  logic       counter_found;
  logic [6:0] word;
  int         counter_index;

  assign counter_area = read_address[15:10] == 6'd0 && read_address[9];
  assign word = read_address[8:2];

  always_comb begin
    counter_found = 1'b1;
    counter_index = 0;
    if (int'(word) < ACKS + 1) begin
      counter_index = MSG_BASE + int'(word);
    end else if (int'(word) >= REJECT_WORD && int'(word) < REJECT_WORD + REJECT_CODES) begin
      counter_index = REJECT_BASE + int'(word) - REJECT_WORD;
    end else if (int'(word) >= STP_WORD && int'(word) < STP_WORD + STP_CODES) begin
      counter_index = STP_BASE + int'(word) - STP_WORD;
    end else if (int'(word) >= CORRECTED_WORD && int'(word) < CORRECTED_WORD + RAM_IDS) begin
      counter_index = CORRECTED_BASE + int'(word) - CORRECTED_WORD;
    end else if (int'(word) >= UNCORRECTABLE_WORD) begin
      counter_index = UNCORRECTABLE_BASE + int'(word) - UNCORRECTABLE_WORD;
    end else begin
      counter_found = 1'b0;
    end
  end

  assign read_hit  = counter_area && counter_found;
  assign read_data = read_hit ? count_q[counter_index] : '0;

  // Writes to a counter are errors, any other address is not ours
  logic [6:0] write_word;

  assign write_word = write_address[8:2];
  assign write_hit = write_address[15:10] == 6'd0 && write_address[9]
      && (int'(write_word) < ACKS + 1
          || (int'(write_word) >= REJECT_WORD && int'(write_word) < STP_WORD + STP_CODES)
          || int'(write_word) >= CORRECTED_WORD);

endmodule
