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

  // Decode of this cycle's events
  always_comb begin
    step = '0;
    for (int t = 0; t < 4; t++) begin
      step[MSG_BASE+t] = STEP_W'(msg_count[t]);
    end
    step[SEQ_GAPS] = STEP_W'(sequence_gap);
    step[FRAMING]  = STEP_W'(framing_error);
    if (snoop_valid_q) begin
      for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
        if (r < int'(snoop_count_q)) begin
          case (snoop_type_q[r])
            REC_TRADE: step[TRADES] = step[TRADES] + 1'b1;
            REC_MASS_CANCEL: step[MASS_REMOVED] = step[MASS_REMOVED] + 1'b1;
            REC_ACK_ADD: step[ACKS] = step[ACKS] + 1'b1;
            REC_REJECT: begin
              if (int'(snoop_code_q[r]) < REJECT_CODES) begin
                step[REJECT_BASE+int'(snoop_code_q[r])] =
                    step[REJECT_BASE+int'(snoop_code_q[r])] + 1'b1;
              end
            end
            REC_STP: begin
              if (int'(snoop_code_q[r]) < STP_CODES) begin
                step[STP_BASE+int'(snoop_code_q[r])] = step[STP_BASE+int'(snoop_code_q[r])] + 1'b1;
              end
            end
            default: ;
          endcase
        end
      end
    end
    for (int p = 0; p < ECC_PORTS; p++) begin
      if (ecc_valid[p] && int'(ecc_event[p].ram_id) < RAM_IDS) begin
        if (ecc_event[p].uncorrectable) begin
          step[UNCORRECTABLE_BASE+int'(ecc_event[p].ram_id)] =
              step[UNCORRECTABLE_BASE+int'(ecc_event[p].ram_id)] + 1'b1;
        end else begin
          step[CORRECTED_BASE+int'(ecc_event[p].ram_id)] =
              step[CORRECTED_BASE+int'(ecc_event[p].ram_id)] + 1'b1;
        end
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
