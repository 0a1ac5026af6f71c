// Error log, a 16-entry FIFO in flops read through registers. Several
// sources can report in the same cycle, so every event of a cycle is
// written at once in source order. Events that find no room are dropped
// and raise the overflow pulse.
module ldw_cfg_errlog
  import ldw_pkg::*;
#(
    parameter int ECC_PORTS = 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic       [  ECC_PORTS-1:0] ecc_valid,
    input  ecc_event_t [  ECC_PORTS-1:0] ecc_event,
    input  logic                         sequence_gap,
    // Only the low word of a gap's sequence number is logged
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_t                         gap_sequence,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         framing_error,
    input  logic                         loss_event,
    output logic                         overflow,
    input  logic                         write_enable,
    // The byte offset inside a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [AXIL_ADDR_W-1:0] write_address,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         write_hit,
    output logic                         write_error,
    // The byte offset inside a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [AXIL_ADDR_W-1:0] read_address,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         read_hit,
    output logic       [AXIL_DATA_W-1:0] read_data
);

  localparam int DEPTH = 16;
  localparam int POINTER_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SOURCES = ECC_PORTS + 3;

  localparam logic [7:0] KIND_CORRECTED = 8'd1;
  localparam logic [7:0] KIND_UNCORRECTABLE = 8'd2;
  localparam logic [7:0] KIND_SEQUENCE_GAP = 8'd3;
  localparam logic [7:0] KIND_FRAMING = 8'd4;
  localparam logic [7:0] KIND_LOSS = 8'd5;

  localparam logic [AXIL_ADDR_W-1:0] COUNT_ADDRESS = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] DATA0_ADDRESS = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] DATA1_ADDRESS = 16'h0048;
  localparam logic [AXIL_ADDR_W-1:0] POP_ADDRESS = 16'h004C;

  typedef struct packed {
    logic                   instrument_valid;
    instr_t                 instrument;
    logic [RAM_ID_W-1:0]    ram_id;
    logic [7:0]             kind;
    logic [AXIL_DATA_W-1:0] data1;
  } entry_t;

  entry_t [DEPTH-1:0] entries;
  logic [POINTER_W-1:0] head;
  logic [POINTER_W-1:0] tail;
  logic [COUNT_W-1:0] count;

  // Events of this cycle in source order
  logic [SOURCES-1:0] event_valid;
  entry_t [SOURCES-1:0] event_entry;

  always_comb begin
    for (int p = 0; p < ECC_PORTS; p++) begin
      event_valid[p] = ecc_valid[p];
      event_entry[p].instrument_valid = ecc_event[p].instrument_valid;
      event_entry[p].instrument = ecc_event[p].instrument;
      event_entry[p].ram_id = ecc_event[p].ram_id;
      event_entry[p].kind = ecc_event[p].uncorrectable ? KIND_UNCORRECTABLE : KIND_CORRECTED;
      event_entry[p].data1 = AXIL_DATA_W'(ecc_event[p].address);
    end
    event_valid[ECC_PORTS] = sequence_gap;
    event_entry[ECC_PORTS] = '0;
    event_entry[ECC_PORTS].kind = KIND_SEQUENCE_GAP;
    event_entry[ECC_PORTS].data1 = gap_sequence[AXIL_DATA_W-1:0];
    event_valid[ECC_PORTS+1] = framing_error;
    event_entry[ECC_PORTS+1] = '0;
    event_entry[ECC_PORTS+1].kind = KIND_FRAMING;
    event_valid[ECC_PORTS+2] = loss_event;
    event_entry[ECC_PORTS+2] = '0;
    event_entry[ECC_PORTS+2].kind = KIND_LOSS;
    event_entry[ECC_PORTS+2].ram_id = RAM_OID_ENTRY;
  end

  // Pop by register write
  logic pop;

  assign pop = write_enable && write_address[15:2] == POP_ADDRESS[15:2] && count != '0;

  // Multi-push with room for what fits
  logic [COUNT_W:0] room;
  logic [COUNT_W:0] pushed;
  logic [SOURCES-1:0] event_write;
  logic [POINTER_W-1:0] event_slot[SOURCES];

  always_comb begin
    room = (COUNT_W + 1)'(DEPTH) - (COUNT_W + 1)'(count) + (COUNT_W + 1)'(pop);
    pushed = '0;
    overflow = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      event_write[s] = 1'b0;
      event_slot[s]  = tail + POINTER_W'(pushed);
      if (event_valid[s]) begin
        if (pushed < room) begin
          event_write[s] = 1'b1;
          pushed = pushed + 1'b1;
        end else begin
          overflow = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      head  <= head + POINTER_W'(pop);
      tail  <= tail + POINTER_W'(pushed);
      count <= count + COUNT_W'(pushed) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (event_write[s]) begin
        entries[event_slot[s]] <= event_entry[s];
      end
    end
  end

  // Register access
  entry_t head_entry;

  assign head_entry = (count != '0) ? entries[head] : '0;
  assign read_hit = read_address[15:4] == COUNT_ADDRESS[15:4];
  assign write_hit = write_address[15:4] == COUNT_ADDRESS[15:4];
  assign write_error = write_hit && write_address[3:2] != POP_ADDRESS[3:2];

  always_comb begin
    read_data = '0;
    if (read_hit) begin
      case (read_address[3:2])
        COUNT_ADDRESS[3:2]: read_data = AXIL_DATA_W'(count);
        DATA0_ADDRESS[3:2]: begin
          read_data = AXIL_DATA_W'({
            head_entry.instrument_valid, head_entry.instrument, head_entry.ram_id, head_entry.kind
          });
        end
        DATA1_ADDRESS[3:2]: read_data = head_entry.data1;
        default: read_data = '0;
      endcase
    end
  end

endmodule
